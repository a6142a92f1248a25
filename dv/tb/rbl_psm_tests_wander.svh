// Timekeeping tests with a wandering oscillator, and the estimator's first
// samples after each start

// ---------------------------------------------------------------------------
// 200 ms cyclic sleeps at the extreme offsets with 1 ppm/s of wander. The
// wander points inwards, so the oscillator stays inside +-150 ppm for the
// whole run, and the two runs cover both signs of it.

task automatic test_wander_200ms(input real offset, input real wander, input real main_ppm);
  real    start_wall;
  real    ratio_ppm;
  real    ppm_entry;
  longint entry;
  start_wall = rbl_drift_wall_seconds();
  max_cycles = 400_000_000;
  sleep_set_osc(offset, wander);
  sleep_start(.t_lowpower(1600), .default_lock(1'b1));
  main_ppm_oos = main_ppm;

  // settle from the reset ratio over 128 frames, as the plain 200 ms runs do
  for (int frame = 0; frame < 128; frame += 16) begin
    sleep_wait_frames(16);
    sleep_ratio_ppm(ratio_ppm);
    $display("frame %0d: oscillator %.3f ppm, ratio %.3f ppm off", frame + 16, rbl_drift_osc_ppm($realtime),
             ratio_ppm);
  end
  metric("ratio_ppm_before_sleep", $sformatf("%.3f", ratio_ppm));

  sleep_enter(MODE_CYCLIC, 4_000_000, "cyclic entry");
  entry = cyc;
  ppm_entry = rbl_drift_osc_ppm($realtime);
  sleep_slow_middle(1600, main_ppm);
  sleep_one_interval(1600, "200 ms interval with wander");
  metric("osc_ppm_at_entry", $sformatf("%.3f", ppm_entry));
  metric("osc_ppm_at_wake", $sformatf("%.3f", rbl_drift_osc_ppm(sleep_wake_ps)));
  metric("phase_at_wake_cycles", $sformatf("%.1f", sleep_relock_error));
  metric("phase_at_wake_us", $sformatf("%.3f", sleep_relock_error / SLEEP_CYCLES_PER_US));
  metric("sleep_main_cycles", $sformatf("%0d", sleep_relock_cycle - entry));
  metric("run_time_s", $sformatf("%.1f", rbl_drift_wall_seconds() - start_wall));
  check(abs_real(rbl_drift_osc_ppm(sleep_wake_ps) - ppm_entry) > 0.1, "oscillator wandered during the sleep");
endtask

// ---------------------------------------------------------------------------
// Watchful sleep over eight 200 ms intervals in one low-power period, with
// the oscillator wandering at 1 ppm/s and the main clock off in alternate
// directions while the receiver is. Only the few listen frames between the
// intervals and the wake correction keep the ratio on the wander.

task automatic test_wander_watchful();
  int     intervals = 8;
  int     frames = 1600;
  real    start_wall;
  real    ppm_first;
  real    ratio_ppm;
  logic [31:0] data;
  string  what;
  start_wall = rbl_drift_wall_seconds();
  max_cycles = 400_000_000;
  sleep_set_osc(-120.0, 1.0);
  sleep_start(.t_lowpower(20_000), .t_listen(3), .t_sleep(frames), .default_lock(1'b1));
  sleep_enter(MODE_WATCH, 8_000_000, "watchful entry");
  ppm_first = rbl_drift_osc_ppm($realtime);

  for (int round = 0; round < intervals; round++) begin
    real main_ppm;
    what = $sformatf("watchful interval %0d", round);
    main_ppm = round % 2 == 0 ? 100.0 : -100.0;
    if (round > 0) begin
      wait_state(ST_WATCH_OFF, 20 * FRAME_CYCLES, {what, ": watch-off"});
      @(negedge clk);
      check(sleep_entry_cycle > sleep_relock_cycle, $sformatf("%s: watch-off at cycle %0d, before the relock at %0d",
                                                             what, sleep_entry_cycle, sleep_relock_cycle));
    end
    sleep_slow_middle(frames, main_ppm);
    sleep_wait_wake(longint'(frames + 8) * FRAME_CYCLES, {what, ": timed wake"});
    check(state == ST_WATCH_ON, $sformatf("%s: timed wake went to %s", what, state.name()));
    sleep_wait_relock(8 * FRAME_CYCLES, {what, ": relock"});
    sleep_check_interval(frames, what);

    // the wake correction lands about 106 cycles after the first in-sync strobe
    wait_cycles(2_000);
    sleep_ratio_ppm(ratio_ppm);
    $display("%s: oscillator %.3f ppm, ratio %.3f ppm off after the wake, phase at wake %.1f cycles", what,
             rbl_drift_osc_ppm($realtime), ratio_ppm, sleep_relock_error);
    metric($sformatf("phase_at_wake_%0d_cycles", round), $sformatf("%.1f", sleep_relock_error));
    metric($sformatf("ratio_ppm_after_wake_%0d", round), $sformatf("%.3f", ratio_ppm));
  end

  check(sleep_intervals >= intervals, $sformatf("%0d receiver-off intervals", sleep_intervals));
  sleep_peek(ADDR_COUNTER_BASE + 12'(4 * CNT_ENTRY_WATCH), data);
  check(data == 1, $sformatf("%0d watchful entries counted, expected 1", data));
  metric("osc_ppm_wandered", $sformatf("%.3f", rbl_drift_osc_ppm($realtime) - ppm_first));
  metric("worst_phase_cycles", $sformatf("%.1f", abs_real(sleep_worst_relock_error)));
  metric("run_time_s", $sformatf("%.1f", rbl_drift_wall_seconds() - start_wall));
  check(abs_real(rbl_drift_osc_ppm($realtime) - ppm_first) > 1.0, "oscillator wandered over the intervals");
endtask

// ---------------------------------------------------------------------------
// Estimator start. The first in-sync strobe the estimator takes after a start
// only loads the prediction and counts nothing, and from then on the ratio is
// at most 150 ppm off, about 12 cycles a frame, far inside EST_OUTLIER.THRESH.
// So no outlier may be counted after a power-up in each release order, after
// a main reset alone, or after a wake. We read the outlier counter and
// EST_ERR after every frame sync, past the decision 4 cycles after the
// strobe. A main reset clears the counter, so a start and a reset are both
// checked against 0.

task automatic wander_est_watch(input int frames, input logic [31:0] base, input string what, inout string errors);
  logic [31:0] count;
  logic [31:0] error;
  int worst;
  worst = 0;
  for (int frame = 1; frame <= frames; frame++) begin
    int magnitude;
    sleep_wait_frames(1);
    repeat (200) @(posedge clk);
    sleep_peek(ADDR_EST_ERR, error);
    sleep_peek(ADDR_COUNTER_BASE + 12'(4 * CNT_EST_OUTLIER), count);
    magnitude = $signed(error) < 0 ? -$signed(error) : $signed(error);
    $display("%s: in-sync frame %0d, EST_ERR %0d, %0d outliers", what, frame, $signed(error), count);
    if (magnitude > worst) worst = magnitude;
    if (count != base) begin
      errors = {errors, $sformatf("; %s: %0d outliers by in-sync frame %0d (EST_ERR %0d)", what, count - base, frame,
                                  $signed(error))};
      break;
    end
  end
  metric($sformatf("%s_worst_error_cycles", what), $sformatf("%0d", worst));
endtask

task automatic test_wander_est_start(input real offset, input real main_ppm);
  logic [31:0] data;
  logic [31:0] before_sleep;
  string errors;
  errors = "";
  sleep_set_osc(offset, 0.0);

  // power-up in each release order, ending with the sleep domain first
  boot(MAIN_FIRST);
  configure(.t_hold(0), .t_aware(1), .t_lowpower(40));
  wander_est_watch(8, 32'd0, "start_main_first", errors);
  boot(BOTH_TOGETHER);
  configure(.t_hold(0), .t_aware(1), .t_lowpower(40));
  wander_est_watch(8, 32'd0, "start_together", errors);
  sleep_start(.t_lowpower(40));
  wander_est_watch(16, 32'd0, "start_sleep_first", errors);

  // main reset alone: the estimator restarts from the reset ratio
  main_reset(100);
  configure(.t_hold(0), .t_aware(1), .t_lowpower(40));
  reg_write(ADDR_T_LISTEN, 32'd4);
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  wander_est_watch(16, 32'd0, "reset", errors);

  // a cyclic sleep, and the receiver kept on after the wake
  port_wait_lock(4_000_000, "estimator lock");
  olt_allow(3'b110);
  sleep_peek(ADDR_COUNTER_BASE + 12'(4 * CNT_EST_OUTLIER), before_sleep);
  main_ppm_oos = main_ppm;
  sleep_enter(MODE_CYCLIC, 8 * FRAME_CYCLES, "cyclic entry");
  sleep_slow_middle(40, main_ppm);
  sleep_wait_wake(48 * FRAME_CYCLES, "timed wake");
  reg_write(ADDR_CTRL, sleep_ctrl(1'b0, MODE_CYCLIC));
  sleep_wait_relock(8 * FRAME_CYCLES, "relock");
  wander_est_watch(16, before_sleep, "wake", errors);

  sleep_peek(ADDR_IRQ_STATUS, data);
  if (data[IRQ_EST_REINIT]) errors = {errors, "; estimator re-initialized"};
  if (errors != "") tb_fail(errors.substr(2, errors.len() - 1));
endtask

// ---------------------------------------------------------------------------
// Short traffic wakes. The engine sleeps with the true ratio loaded, and a
// class occupancy wakes it 100 to 4,000 cycles into each receiver-off
// interval, or 40 ticks into every sixth so that its correction is made.
// The occupancy holds until the estimator has taken the first
// in-sync strobe after the wake, whose reload applies the wake correction
// over the few ticks since the strobe before the sleep, and then clears, so
// the engine sleeps again on the corrected ratio. The phase budget leaves
// about 4.8 ppm for the ratio, so the ratio must stay that close to the true
// one after every wake, or the next 200 ms sleep ends more than 1 us off.

localparam real WANDER_RATIO_SHARE_PPM = 4.8;

task automatic test_wander_short_wakes(input int wakes);
  real osc_ppm;
  real ratio_ppm;
  real worst;
  logic [31:0] status;
  osc_ppm = real'($urandom_range(0, 300)) - 150.0;
  sleep_set_osc(osc_ppm, 0.0);
  sleep_start(.t_lowpower(16));
  reg_write(ADDR_T_AWARE, 32'd0);
  reg_write(ADDR_EST_LOCK, (32'd2 << 16) | 32'd30);
  reg_write(ADDR_THRESH_BASE, 32'd100);
  early_load_true_ratio();
  port_wait_lock(4_000_000, "estimator lock");
  sleep_ratio_ppm(ratio_ppm);
  $display("oscillator %.3f ppm, ratio %.3f ppm off before the first sleep", osc_ppm, ratio_ppm);
  check(abs_real(ratio_ppm) <= WANDER_RATIO_SHARE_PPM, $sformatf("loaded ratio %.3f ppm off", ratio_ppm));
  reg_write(ADDR_CTRL, sleep_ctrl(1'b1, MODE_CYCLIC));

  worst = 0.0;
  for (int wake = 0; wake < wakes; wake++) begin
    string what;
    int delay;
    what = $sformatf("wake %0d", wake);
    wait_state(ST_ASLEEP, 16 * FRAME_CYCLES, {what, ": asleep"});
    delay = $urandom_range(100, 4000);
    if (wake % 6 == 5) delay = 40 * int'(SLEEP_TICK_CYCLES);
    wait_cycles(delay);
    set_occ(0, 16'd200);
    sleep_wait_relock(8 * FRAME_CYCLES, {what, ": first in-sync frame after the traffic wake"});

    // the wake correction lands about 106 cycles after the strobe
    wait_cycles(400);
    sleep_ratio_ppm(ratio_ppm);
    sleep_read_status(status);
    clear_occ();
    $display("%s: traffic %0d cycles into the interval, ratio %.3f ppm off, lock %0b", what, delay, ratio_ppm,
             status[9]);
    metric($sformatf("ratio_ppm_after_wake_%0d", wake), $sformatf("%.3f", ratio_ppm));
    if (abs_real(ratio_ppm) > worst) worst = abs_real(ratio_ppm);
    check(abs_real(ratio_ppm) <= WANDER_RATIO_SHARE_PPM,
          $sformatf("%s: ratio %.3f ppm off the true one after the wake correction, the budget leaves %.1f", what,
                    ratio_ppm, WANDER_RATIO_SHARE_PPM));
  end
  metric("worst_ratio_ppm", $sformatf("%.3f", worst));
endtask

// ---------------------------------------------------------------------------
// Dispatcher

task automatic run_wander_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "sleep_200ms_pos150_wander": test_wander_200ms(150.0, -1.0, -100.0);
    "sleep_200ms_neg150_wander": test_wander_200ms(-150.0, 1.0, 100.0);
    "sleep_watchful_wander": test_wander_watchful();
    "sleep_est_start_pos150": test_wander_est_start(150.0, -100.0);
    "sleep_est_start_neg150": test_wander_est_start(-150.0, 100.0);
    "sleep_short_wakes": test_wander_short_wakes(12);
    default: known = 1'b0;
  endcase
endtask
