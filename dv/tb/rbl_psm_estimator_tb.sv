`timescale 1ps / 1fs

// Unit testbench of the drift estimator
//
// Every stamp comes from the drift model: the true time of tick k under the
// sleep oscillator's law, turned into main cycles under the main clock's law
// (OLT-traceable, or off by some ppm while the CDR is down), plus the two
// synchronizer cycles. One clock of the estimator is one main cycle of local
// time, and local time follows the virtual cycle count. Inside a receiver-off
// interval we skip idle cycles between events to keep 200 ms intervals short,
// always a whole number of frames in all.
module rbl_psm_estimator_tb
  import rbl_psm_pkg::*;
  import rbl_psm_drift_pkg::*;
#(
    parameter int FRAC_WIDTH = 32
);

  localparam int RATIO_FW = RATIO_INT_W + FRAC_WIDTH;
  localparam int SYNC_CYCLES = 2;
  localparam longint SERIAL_WINDOW = 3000;
  localparam real SETTLE_TARGET_PPM = 2.0;
  localparam real PHASE_TARGET = 622.0;
  localparam int TICKS_200MS = 6554;
  localparam real SLEEP_200MS_PS = 200.0e9;
  localparam int CDR_LOCK_CYCLES = 4 * 12_442;
  localparam real RESET_RATIO = 18_984.375;
  localparam real RATIO_BUDGET_PPM = 2.0;

  // Clock and the estimator
  logic                      clk = 1'b0;
  logic                      rst_n;
  logic     [    TIME_W-1:0] local_time;
  psm_cfg_t                  cfg;
  logic                      tick_valid;
  logic     [    TIME_W-1:0] tick_stamp;
  logic                      frame_sync;
  logic                      rx_sync;
  logic                      rx_off;
  logic                      freeze;
  logic                      ratio_load;
  logic     [RATIO_SW_W-1:0] ratio_load_value;
  logic     [  RATIO_FW-1:0] ratio;
  logic     [RATIO_SW_W-1:0] ratio_sw;
  logic                      lock;
  logic     [     ERR_W-1:0] err;
  logic                      ev_outlier;
  logic                      ev_reinit;

  always #(MAIN_PERIOD_PS / 2.0) clk = ~clk;

  rbl_psm_estimator #(
      .FRAC_WIDTH(FRAC_WIDTH)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_local_time      (local_time),
      .i_cfg             (cfg),
      .i_tick_valid      (tick_valid),
      .i_tick_stamp      (tick_stamp),
      .i_frame_sync      (frame_sync),
      .i_rx_sync         (rx_sync),
      .i_rx_off          (rx_off),
      .i_freeze          (freeze),
      .i_ratio_load      (ratio_load),
      .i_ratio_load_value(ratio_load_value),
      .o_ratio           (ratio),
      .o_ratio_sw        (ratio_sw),
      .o_lock            (lock),
      .o_err             (err),
      .o_ev_outlier      (ev_outlier),
      .o_ev_reinit       (ev_reinit)
  );

  // Test state
  string       test_name;
  int unsigned seed;
  drift_random rng;
  int          errors = 0;
  real         start_wall;

  task automatic fail(input string reason);
    errors++;
    $display("ERROR %0t cycle %0d: %s", $time, vcycle, reason);
  endtask

  // Virtual local time and the event stream
  longint                vcycle = 0;
  longint                stamp_origin;
  longint                next_tick;
  longint                next_stamp;
  longint                next_frame;
  longint                next_frame_cycle;
  longint                skip_budget = 0;
  bit                    running = 1'b0;
  event                  cycle_done;
  event                  strobe_next;
  event                  strobe_seen;

  // Controls the driver applies from the next cycle
  bit                    rx_sync_ctl = 1'b1;
  bit                    rx_off_ctl = 1'b0;
  longint                stamp_offset = 0;
  longint                spike = 0;

  // What the driver and the monitor saw
  longint                insync_strobes = 0;
  longint                ticks_sent = 0;
  longint                last_tick_sent;
  int                    outliers = 0;
  int                    reinits = 0;
  longint                updates_seen = 0;
  logic   [RATIO_FW-1:0] last_ratio;
  longint                last_ratio_change = -1;

  function automatic real true_now();
    return rbl_drift_main_time(real'(vcycle));
  endfunction

  function automatic longint stamp_of(input longint tick);
    return longint'($ceil(rbl_drift_main_cycles(rbl_drift_tick_time(tick)))) + SYNC_CYCLES;
  endfunction

  function automatic longint cycle_of_frame(input longint frame);
    return longint'($ceil(rbl_drift_main_cycles(rbl_drift_frame_start(frame))));
  endfunction

  // Recompute the pending events after a change of either clock's law
  function automatic void refresh_events();
    while (stamp_of(next_tick) <= vcycle) next_tick++;
    next_stamp = stamp_of(next_tick);
    while (cycle_of_frame(next_frame) <= vcycle) next_frame++;
    next_frame_cycle = cycle_of_frame(next_frame);
  endfunction

  function automatic real ratio_cycles();
    return rbl_drift_fixed_to_cycles(longint'(ratio), FRAC_WIDTH);
  endfunction

  function automatic real ratio_ppm();
    return rbl_drift_ratio_error_ppm(ratio_cycles(), true_now());
  endfunction

  // Driver: inputs change at the falling edge, one virtual cycle per clock
  always @(negedge clk) begin
    tick_valid = 1'b0;
    frame_sync = 1'b0;
    if (running) begin
      vcycle++;
      if (skip_budget > 0) begin
        longint jump;
        jump = ((next_stamp < next_frame_cycle) ? next_stamp : next_frame_cycle) - 16 - vcycle;
        if (jump > skip_budget) jump = skip_budget;
        if (jump > 0) begin
          vcycle += jump;
          skip_budget -= jump;
        end
      end
      local_time = TIME_W'(vcycle + stamp_origin);
      rx_off = rx_off_ctl;
      rx_sync = rx_sync_ctl;
      if (vcycle == next_stamp) begin
        tick_valid = 1'b1;
        tick_stamp = TIME_W'(next_stamp + stamp_origin + stamp_offset + spike);
        spike = 0;
        last_tick_sent = next_tick;
        ticks_sent++;
        next_tick++;
        next_stamp = stamp_of(next_tick);
      end
      if (vcycle == next_frame_cycle) begin
        frame_sync = 1'b1;
        if (rx_sync_ctl) begin
          insync_strobes++;
          ->strobe_seen;
        end
        next_frame++;
        next_frame_cycle = cycle_of_frame(next_frame);
      end
      if (rx_sync_ctl && next_frame_cycle == vcycle + 1)->strobe_next;
    end
    ->cycle_done;
  end

  // Monitor
  always @(posedge clk) begin
    if (rst_n) begin
      if (ev_outlier === 1'b1) outliers++;
      if (ev_reinit === 1'b1) reinits++;
      if (ratio !== last_ratio) begin
        updates_seen++;
        last_ratio_change = vcycle;
      end
      last_ratio <= ratio;
    end
  end

  // Expected error at the first two strobes taken after a reset or a wake,
  // from the drift model's stamps and the Estimator section's rules: after a
  // reset the prediction starts at the stamp of the first tick and runs on
  // the reset ratio, the first strobe taken reloads it from the latest stamp,
  // and a tick less than 2 cycles before a strobe counts as after it. After a
  // wake the ratio is the estimator's own, so the second error is held to the
  // true ratio within the settling budget.
  typedef struct {
    bit     valid;
    longint arrival;
    longint stamp;
    longint index;
  } tick_seen_t;

  tick_seen_t last_seen;
  tick_seen_t prev_seen;
  tick_seen_t ref_seen;
  longint     ticks_seen = 0;
  int         takes_since_restart = 0;
  bit         restart_by_reset = 1'b1;
  bit         check_errors = 1'b0;
  int         error_checks = 0;
  longint     check_cycle = -1;
  longint     check_expected;
  real        check_margin;
  string      check_what;

  function automatic longint round_half_up(input real value);
    return longint'($floor(value + 0.5));
  endfunction

  task automatic schedule_error_check(input tick_seen_t latest, input real ratio, input real margin,
                                      input string what);
    real exact;
    exact = real'(latest.stamp - ref_seen.stamp) - real'(latest.index - ref_seen.index) * ratio;
    check_expected = round_half_up(exact);
    check_margin = margin;
    check_what = what;
    // EST_ERR shows the error 2 cycles after the strobe
    check_cycle = vcycle + 4;
  endtask

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      last_seen.valid = 1'b0;
      prev_seen.valid = 1'b0;
      ref_seen.valid = 1'b0;
      takes_since_restart = 0;
      restart_by_reset = 1'b1;
      check_cycle = -1;
    end else begin
      if (check_errors && vcycle == check_cycle) begin
        string  line;
        longint seen;
        seen = longint'($signed(err));
        error_checks++;
        line = $sformatf(
            "estimator error %0d %s, expected %0d within %.1f",
            seen,
            check_what,
            check_expected,
            check_margin
        );
        $display("%s", line);
        if (abs_real(real'(seen - check_expected)) > check_margin) fail(line);
      end
      if (rx_off || !rx_sync || freeze || ratio_load) begin
        takes_since_restart = 0;
        if (rx_off) restart_by_reset = 1'b0;
      end else if (frame_sync) begin
        tick_seen_t latest;
        latest = (last_seen.valid && last_seen.arrival <= vcycle - 2) ? last_seen : prev_seen;
        if (latest.valid) begin
          takes_since_restart++;
          if (takes_since_restart == 1) begin
            if (restart_by_reset)
              schedule_error_check(latest, RESET_RATIO, 0.0, "at the first strobe after a reset");
            ref_seen = latest;
          end else if (takes_since_restart == 2) begin
            real ticks;
            ticks = real'(latest.index - ref_seen.index);
            if (restart_by_reset)
              schedule_error_check(latest, RESET_RATIO, 0.0, "at the second strobe after a reset");
            else
              schedule_error_check(latest, rbl_drift_true_ratio(true_now()),
                                   ticks * NOMINAL_RATIO * RATIO_BUDGET_PPM * 1.0e-6 + 2.0,
                                   "at the second strobe after a wake");
          end
        end
      end
      if (tick_valid) begin
        prev_seen = last_seen;
        ticks_seen++;
        last_seen = '{1'b1, vcycle, vcycle + stamp_offset, ticks_seen};
        if (!ref_seen.valid) ref_seen = last_seen;
      end
    end
  end

  task automatic cycles(input longint count);
    repeat (count) @(cycle_done);
  endtask

  task automatic wait_strobes(input longint count);
    longint goal = insync_strobes + count;
    while (insync_strobes < goal) @(strobe_seen);
    @(cycle_done);
  endtask

  // Up to the cycle before the next in-sync strobe, where the update of the
  // last one has long finished
  task automatic wait_before_strobe();
    @(strobe_next);
  endtask

  task automatic wait_cycle(input longint goal);
    if (skip_budget == 0 && goal > vcycle + 2) repeat (goal - vcycle - 1) @(negedge clk);
    while (vcycle < goal) @(cycle_done);
  endtask

  // Oscillator law from now on
  task automatic set_osc(input real ppm, input real wander);
    real now = true_now();
    void'(rbl_drift_osc_segment(now, rbl_drift_osc_phase(now), ppm, wander, 1));
    refresh_events();
  endtask

  task automatic set_main_error(input real ppm);
    void'(rbl_drift_main_segment(true_now(), ppm));
    refresh_events();
  endtask

  task automatic load_ratio(input real cycles_per_tick);
    longint value = rbl_drift_cycles_to_fixed(cycles_per_tick, RATIO_SW_FRAC_W);
    ratio_load_value = RATIO_SW_W'(value);
    ratio_load = 1'b1;
    @(cycle_done);
    ratio_load = 1'b0;
  endtask

  task automatic wait_lock(input int frames, input string when);
    longint goal = insync_strobes + frames;
    while (lock !== 1'b1 && insync_strobes < goal) @(cycle_done);
    if (lock !== 1'b1) fail($sformatf("no lock within %0d frames %s", frames, when));
  endtask

  // Start locked on the true ratio at the given offset
  task automatic start_locked(input real ppm, input real wander);
    set_osc(ppm, wander);
    cycles(16);
    load_ratio(rbl_drift_true_ratio(true_now()));
    wait_lock(int'(RST_LOCK_RUN) + 24, "from a loaded ratio");
    wait_strobes(2);
  endtask

  // One receiver-off interval: the main clock is off by main_ppm while the CDR
  // is down, then the CDR relocks and the framer syncs at a frame start
  task automatic receiver_off(input real duration_ps, input real main_ppm,
                              input longint lock_cycles);
    real    start_ps;
    longint end_cycle;
    start_ps = true_now();
    rx_off_ctl = 1'b1;
    rx_sync_ctl = 1'b0;
    set_main_error(main_ppm);
    end_cycle = longint'($ceil(rbl_drift_main_cycles(start_ps + duration_ps)));
    if (end_cycle - vcycle > 4 * FRAME_CYCLES)
      skip_budget = (end_cycle - vcycle - 4 * FRAME_CYCLES) / FRAME_CYCLES * FRAME_CYCLES;
    wait_cycle(end_cycle);
    if (skip_budget != 0) fail("skip budget left at the end of an interval");
    rx_off_ctl = 1'b0;
    set_main_error(0.0);
    wait_cycle(vcycle + lock_cycles);
    rx_sync_ctl = 1'b1;
  endtask

  // Tests

  task automatic test_step(input real step_ppm);
    real start_ppm;
    real at_64;
    real worst_after = 0.0;
    start_ppm = rng.uniform(-100.0, 100.0);
    start_locked(start_ppm, 0.0);
    wait_before_strobe();
    cycles(rng.range(2, 70000));
    set_osc(start_ppm + step_ppm, 0.0);
    $display("step from %.2f to %.2f ppm at cycle %0d, ratio error %.2f ppm", start_ppm,
             start_ppm + step_ppm, vcycle, ratio_ppm());
    wait_strobes(64);
    wait_before_strobe();
    at_64 = ratio_ppm();
    $display("METRIC %s settle_ppm_at_frame_64 %.3f", test_name, at_64);
    if (abs_real(at_64) > SETTLE_TARGET_PPM)
      fail($sformatf("ratio %.3f ppm off at frame 64 after a %.0f ppm step", at_64, step_ppm));
    for (int frame = 65; frame <= 72; frame++) begin
      wait_strobes(1);
      wait_before_strobe();
      if (abs_real(ratio_ppm()) > abs_real(worst_after)) worst_after = ratio_ppm();
    end
    $display("METRIC %s worst_ppm_frames_65_to_72 %.3f", test_name, worst_after);
    if (abs_real(worst_after) > SETTLE_TARGET_PPM)
      fail($sformatf("ratio %.3f ppm off after frame 64", worst_after));
    if (outliers != 0) fail($sformatf("%0d outliers counted on a 50 ppm step", outliers));
  endtask

  task automatic test_acquire(input real ppm);
    real at_64;
    set_osc(ppm, 0.0);
    if (ratio_sw !== RATIO_NOMINAL_SW) fail("ratio out of reset is not 18,984.375");
    wait_strobes(64);
    wait_before_strobe();
    at_64 = ratio_ppm();
    $display("METRIC %s acquire_ppm_at_frame_64 %.3f", test_name, at_64);
    if (abs_real(at_64) > SETTLE_TARGET_PPM)
      fail($sformatf("ratio %.3f ppm off at frame 64 from reset at %.0f ppm", at_64, ppm));
    wait_lock(int'(RST_LOCK_RUN), "after acquisition");
  endtask

  // Repeated sleeps with main-clock error: the wake error is far over the
  // outlier threshold, so the ratio must come through the wake unchanged and
  // nothing may be counted
  task automatic test_sleep_main_error();
    real main_errors[6] = '{100.0, -100.0, 50.0, -37.0, 12.0, -100.0};
    start_locked(rng.uniform(-150.0, 150.0), 0.0);
    for (int sleep = 0; sleep < 6; sleep++) begin
      real    ppm_before;
      real    ppm_after;
      real    moved;
      longint wake_error;
      wait_before_strobe();
      cycles(SERIAL_WINDOW / 2);
      ppm_before = ratio_ppm();
      receiver_off(SLEEP_200MS_PS, main_errors[sleep], CDR_LOCK_CYCLES);
      wake_error = longint'(main_errors[sleep] * 1.0e-6 * SLEEP_200MS_PS / MAIN_PERIOD_PS);
      wait_strobes(1);
      cycles(SERIAL_WINDOW);
      // The wake correction may remove the ratio's own error, never add the
      // main clock's
      ppm_after = ratio_ppm();
      moved = ppm_after - ppm_before;
      $display(
          "sleep %0d: main error %.0f ppm (about %0d cycles), estimator error %0d, ratio %.3f ppm before, %.3f after the wake",
          sleep, main_errors[sleep], wake_error, $signed(err), ppm_before, ppm_after);
      if (abs_real(
              moved
          ) > abs_real(
              ppm_before
          ) + 0.3 || abs_real(
              ppm_after
          ) > ((abs_real(
              ppm_before
          ) > 0.3) ? abs_real(
              ppm_before
          ) : 0.3))
        fail($sformatf(
             "ratio moved by %.3f ppm at the wake after %.0f ppm of main-clock error",
             moved,
             main_errors[sleep]
             ));
      if (lock !== 1'b1) fail("lock lost at a wake");
      wait_strobes(8);
      if (abs_real(ratio_ppm()) > SETTLE_TARGET_PPM)
        fail($sformatf("ratio %.3f ppm off 8 frames after a wake", ratio_ppm()));
    end
    // A loss of sync alone also reloads with the ratio kept
    begin
      logic [RATIO_FW-1:0] held_ratio;
      wait_before_strobe();
      held_ratio  = ratio;
      rx_sync_ctl = 1'b0;
      wait_cycle(vcycle + 10 * FRAME_CYCLES + rng.range(0, 70000));
      // The relock may slip the main clock, which the reload must absorb
      stamp_offset = 5000;
      rx_sync_ctl  = 1'b1;
      wait_strobes(1);
      cycles(SERIAL_WINDOW);
      if (ratio !== held_ratio) fail("ratio moved at the first strobe after a sync loss");
      wait_strobes(8);
    end
    if (outliers != 0) fail($sformatf("%0d outliers counted around wakes", outliers));
    if (reinits != 0) fail($sformatf("%0d re-initializations around wakes", reinits));
  endtask

  task automatic test_outlier();
    logic [RATIO_FW-1:0] held_ratio;
    int outliers_before;
    start_locked(rng.uniform(-100.0, 100.0), 0.0);
    // One spike is rejected and counted, and the ratio stays
    // The spike goes on the last tick before a strobe
    while (!(next_stamp < next_frame_cycle - 4 && stamp_of(
        next_tick + 1
    ) > next_frame_cycle + 4))
      @(cycle_done);
    held_ratio = ratio;
    outliers_before = outliers;
    spike = 300;
    wait_strobes(1);
    cycles(SERIAL_WINDOW);
    if (outliers != outliers_before + 1)
      fail($sformatf("%0d outliers counted for one spike", outliers - outliers_before));
    if (ratio !== held_ratio) fail("ratio moved on a rejected sample");
    if ($signed(err) < 200 || $signed(err) > 400)
      fail($sformatf("estimator error %0d for a 300-cycle spike", $signed(err)));
    if (lock !== 1'b1) fail("lock lost on a single outlier");
    wait_strobes(4);
    if (outliers != outliers_before + 1) fail("outliers counted after the spike");
    if (reinits != 0) fail("re-initialization after one outlier");
    // A step of the stamps gives a run of outliers and one re-initialization
    wait_strobes(1);
    cycles(SERIAL_WINDOW);
    held_ratio = ratio;
    outliers_before = outliers;
    stamp_offset += 700;
    wait_strobes(int'(RST_OUTLIER_RUN));
    cycles(SERIAL_WINDOW);
    if (outliers != outliers_before + int'(RST_OUTLIER_RUN))
      fail($sformatf(
           "%0d outliers counted for a run of %0d", outliers - outliers_before, RST_OUTLIER_RUN));
    if (reinits != 1) fail($sformatf("%0d re-initializations after a run of outliers", reinits));
    if (ratio !== held_ratio) fail("ratio moved across the re-initialization");
    if (lock !== 1'b0) fail("lock still set after a re-initialization");
    wait_strobes(4);
    if (outliers != outliers_before + int'(RST_OUTLIER_RUN))
      fail("outliers go on after the re-initialization");
    wait_lock(int'(RST_LOCK_RUN) + 4, "after a re-initialization");
    if (abs_real(ratio_ppm()) > SETTLE_TARGET_PPM)
      fail($sformatf("ratio %.3f ppm off after the re-initialization", ratio_ppm()));
  endtask

  task automatic test_lock_rules();
    longint strobes_at_start;
    logic [RATIO_FW-1:0] held_ratio;
    set_osc(rng.uniform(-100.0, 100.0), 0.0);
    // Lock after a run of accepted updates, and not before
    wait_before_strobe();
    load_ratio(rbl_drift_true_ratio(true_now()));
    strobes_at_start = insync_strobes;
    while (lock !== 1'b1 && insync_strobes < strobes_at_start + RST_LOCK_RUN + 24) @(cycle_done);
    $display("METRIC %s strobes_to_lock %0d", test_name, insync_strobes - strobes_at_start);
    if (insync_strobes - strobes_at_start < RST_LOCK_RUN)
      fail($sformatf(
           "lock after %0d strobes, the run is %0d", insync_strobes - strobes_at_start, RST_LOCK_RUN
           ));
    if (lock !== 1'b1) fail($sformatf("no lock %0d strobes after a ratio load", RST_LOCK_RUN + 24));
    // A timebase fault clears lock and freezes the ratio
    wait_before_strobe();
    held_ratio = ratio;
    freeze = 1'b1;
    cycles(4);
    if (lock !== 1'b0) fail("lock still set with the estimator frozen");
    wait_strobes(6);
    cycles(SERIAL_WINDOW);
    if (ratio !== held_ratio) fail("ratio moved while frozen");
    freeze = 1'b0;
    wait_lock(int'(RST_LOCK_RUN) + 8, "after a freeze");
    // Loss of sync and frame strobes out of sync do not touch the ratio
    wait_before_strobe();
    held_ratio  = ratio;
    rx_sync_ctl = 1'b0;
    wait_cycle(vcycle + 5 * FRAME_CYCLES);
    if (ratio !== held_ratio) fail("ratio moved on strobes out of sync");
    rx_sync_ctl = 1'b1;
    // A reset clears lock
    wait_strobes(4);
    rst_n = 1'b0;
    cycles(4);
    rst_n = 1'b1;
    cycles(1);
    if (lock !== 1'b0) fail("lock set after reset");
    if (ratio_sw !== RATIO_NOMINAL_SW) fail("ratio after reset is not 18,984.375");
  endtask

  task automatic test_ratio_load();
    real    loaded;
    longint latency;
    longint strobe_cycle;
    logic [RATIO_SW_W-1:0] expected_sw;
    start_locked(rng.uniform(-100.0, 100.0), 0.0);
    if (lock !== 1'b1) fail("no lock before the load");
    // A load replaces the ratio at once and clears lock
    loaded = rbl_drift_true_ratio(true_now()) * (1.0 + 1.0e-6 * rng.uniform(-20.0, 20.0));
    load_ratio(loaded);
    expected_sw = RATIO_SW_W'(rbl_drift_cycles_to_fixed(loaded, RATIO_SW_FRAC_W));
    cycles(2);
    if (lock !== 1'b0) fail("lock still set after a ratio load");
    if ((ratio_sw >> (RATIO_SW_FRAC_W - FRAC_WIDTH)) !== (expected_sw >> (RATIO_SW_FRAC_W - FRAC_WIDTH)))
      fail($sformatf("ratio %h after loading %h", ratio_sw, expected_sw));
    if (ratio !== RATIO_FW'(expected_sw >> (RATIO_SW_FRAC_W - FRAC_WIDTH)))
      fail("internal ratio differs from the loaded value");
    wait_lock(int'(RST_LOCK_RUN) + 40, "after a ratio load");
    // The loop has settled by the lock and its updates are mostly zero, so
    // load a ratio 6 ppm off first to have updates to find
    load_ratio(rbl_drift_true_ratio(true_now()) * (1.0 + 6.0e-6));
    wait_strobes(2);
    // Find the cycle where an update lands, then load in exactly that cycle
    wait_before_strobe();
    cycles(1);
    strobe_cycle = vcycle;
    wait_cycle(vcycle + SERIAL_WINDOW);
    latency = last_ratio_change - strobe_cycle;
    if (last_ratio_change <= strobe_cycle) begin
      // The update may have been zero; try the next frames
      for (int tries = 0; tries < 8 && last_ratio_change <= strobe_cycle; tries++) begin
        wait_before_strobe();
        cycles(1);
        strobe_cycle = vcycle;
        wait_cycle(vcycle + SERIAL_WINDOW);
      end
      latency = last_ratio_change - strobe_cycle;
    end
    $display("METRIC %s update_latency_cycles %0d", test_name, latency);
    if (latency <= 0) fail("no ratio update seen after a strobe");
    else begin
      // Offset 0 is the update's own cycle, where the load must win exactly.
      // A load just before the update must not be undone by it either.
      for (int offset = -2; offset <= 0; offset++) begin
        real moved;
        wait_before_strobe();
        cycles(1);
        strobe_cycle = vcycle;
        wait_cycle(strobe_cycle + latency - 1 + offset);
        loaded = rbl_drift_true_ratio(true_now()) * (1.0 + 1.0e-6 * (rng.range(0, 1) ? 6.0 : -6.0));
        load_ratio(loaded);
        cycles(SERIAL_WINDOW);
        expected_sw = RATIO_SW_W'(rbl_drift_cycles_to_fixed(loaded, RATIO_SW_FRAC_W));
        moved = (ratio_cycles() - loaded) / NOMINAL_RATIO * 1.0e6;
        if (offset == 0 && ratio !== RATIO_FW'(expected_sw >> (RATIO_SW_FRAC_W - FRAC_WIDTH)))
          fail($sformatf("load in the update cycle lost: ratio %h, loaded %h", ratio_sw, expected_sw
               ));
        if (abs_real(moved) > 0.5)
          fail($sformatf(
               "load %0d cycles from the update undone: ratio %.3f ppm from the load", offset, moved
               ));
        wait_strobes(2);
      end
    end
  endtask

  // Reset in mid-traffic, then a ratio load in the first cycle after it: the
  // loaded ratio must hold, and the loop must settle from it, not from the
  // reset value
  task automatic load_first_cycle(input string when, input string key);
    real loaded;
    logic [RATIO_SW_W-1:0] expected_sw;
    loaded = rbl_drift_true_ratio(true_now());
    load_ratio(loaded);
    cycles(2);
    expected_sw = RATIO_SW_W'(rbl_drift_cycles_to_fixed(loaded, RATIO_SW_FRAC_W));
    if (lock !== 1'b0) fail($sformatf("lock set %s", when));
    if (ratio !== RATIO_FW'(expected_sw >> (RATIO_SW_FRAC_W - FRAC_WIDTH)))
      fail($sformatf(
           "load in the first cycle %s lost: ratio %h, loaded %h", when, ratio_sw, expected_sw));
    wait_strobes(4);
    $display("METRIC %s ratio_ppm_4_frames_%s %.3f", test_name, key, ratio_ppm());
    if (abs_real(ratio_ppm()) > SETTLE_TARGET_PPM)
      fail($sformatf("ratio %.3f ppm off 4 frames after a load %s", ratio_ppm(), when));
    wait_lock(int'(RST_LOCK_RUN) + 8, $sformatf("after a load %s", when));
  endtask

  task automatic test_load_after_reset();
    set_osc(rng.uniform(100.0, 150.0), 0.0);
    load_first_cycle("after power-on", "power_on");
    wait_before_strobe();
    cycles(rng.range(1, 60000));
    rst_n = 1'b0;
    cycles(rng.range(1, 8));
    rst_n = 1'b1;
    load_first_cycle("after a reset in mid-traffic", "mid_traffic");
  endtask

  // Watchful sleep with wander: 200 ms intervals and the shortest listen
  // window, one in-sync frame strobe, over more than 10 s of intervals. At
  // every arm the ratio must keep the next sleep inside the phase target.
  task automatic test_wander_sleeps(input real main_ppm_limit);
    real worst_phase = 0.0;
    real worst_ppm = 0.0;
    int  sleeps = 52;
    start_locked(rng.uniform(-140.0, 130.0), 1.0);
    wait_before_strobe();
    for (int sleep = 0; sleep < sleeps; sleep++) begin
      real    main_ppm;
      real    predicted;
      longint arm_tick;
      cycles(SERIAL_WINDOW / 2);
      arm_tick  = last_tick_sent;
      predicted = rbl_drift_sleep_error(arm_tick, TICKS_200MS, ratio_cycles()) + 11.0;
      if (abs_real(predicted) > abs_real(worst_phase)) worst_phase = predicted;
      if (abs_real(ratio_ppm()) > abs_real(worst_ppm)) worst_ppm = ratio_ppm();
      if (sleep % 8 == 0 || abs_real(predicted) > PHASE_TARGET)
        $display(
            "sleep %0d: osc %.2f ppm, ratio error %.3f ppm, next sleep phase %.1f cycles",
            sleep,
            rbl_drift_osc_ppm(
                true_now()
            ),
            ratio_ppm(),
            predicted
        );
      if (abs_real(predicted) > PHASE_TARGET)
        fail($sformatf("sleep %0d would end %.1f cycles off", sleep, predicted));
      main_ppm = rng.uniform(-main_ppm_limit, main_ppm_limit);
      receiver_off(SLEEP_200MS_PS, main_ppm, CDR_LOCK_CYCLES);
      wait_strobes(1);
      cycles(1);
    end
    $display("METRIC %s intervals %0d", test_name, sleeps);
    $display("METRIC %s simulated_s %.2f", test_name, true_now() / 1.0e12);
    $display("METRIC %s worst_ratio_ppm %.3f", test_name, abs_real(worst_ppm));
    $display("METRIC %s worst_phase_cycles %.1f", test_name, abs_real(worst_phase));
    $display("METRIC %s worst_phase_us %.3f", test_name, abs_real(worst_phase) / CYCLES_PER_US);
    if (outliers != 0) fail($sformatf("%0d outliers counted over the sleeps", outliers));
  endtask

  // Short receiver-off intervals back to back, each ended by the first
  // in-sync strobe after the wake, and every fifth one 1.4 to 2.4 ms long.
  // Below 32 ticks a wake must leave the ratio bit for bit, and after every
  // wake the ratio must keep a 200 ms sleep inside the phase target.
  task automatic test_short_wakes();
    real worst_phase = 0.0;
    int  wakes = 40;
    start_locked(rng.uniform(-150.0, 150.0), rng.range(0, 1) ? 1.0 : -1.0);
    wait_strobes(1);
    cycles(SERIAL_WINDOW);
    for (int wake = 0; wake < wakes; wake++) begin
      logic   [RATIO_FW-1:0] held_ratio;
      longint                ticks_before;
      longint                ticks;
      bit                    short_wake;
      real                   predicted;
      real                   duration_ps;
      short_wake   = wake % 5 != 4;
      held_ratio   = ratio;
      ticks_before = ticks_sent;
      if (short_wake) duration_ps = real'(rng.range(100, 4000)) * MAIN_PERIOD_PS;
      else duration_ps = rng.uniform(1.4e9, 2.4e9);
      receiver_off(duration_ps, rng.uniform(-100.0, 100.0), CDR_LOCK_CYCLES);
      wait_strobes(1);
      ticks = ticks_sent - ticks_before;
      cycles(SERIAL_WINDOW);
      predicted = rbl_drift_sleep_error(last_tick_sent, TICKS_200MS, ratio_cycles()) + 11.0;
      if (abs_real(predicted) > abs_real(worst_phase)) worst_phase = predicted;
      $display("wake %0d: about %0d ticks, ratio error %.3f ppm, next 200 ms sleep %.1f cycles",
               wake, ticks, ratio_ppm(), predicted);
      if (short_wake && ticks > 24)
        fail($sformatf("short interval of %0d ticks, too long for the check", ticks));
      if (!short_wake && ticks < 40)
        fail($sformatf("interval of %0d ticks, too short for a correction", ticks));
      if (short_wake && ratio !== held_ratio)
        fail($sformatf("ratio moved after %0d ticks, %.3f ppm off", ticks, ratio_ppm()));
      if (abs_real(predicted) > PHASE_TARGET)
        fail($sformatf("a 200 ms sleep after wake %0d would end %.1f cycles off", wake, predicted));
      if (lock !== 1'b1) fail("lock lost at a short wake");
    end
    $display("METRIC %s wakes %0d", test_name, wakes);
    $display("METRIC %s worst_phase_cycles %.1f", test_name, abs_real(worst_phase));
    $display("METRIC %s final_ratio_ppm %.3f", test_name, ratio_ppm());
    if (outliers != 0) fail($sformatf("%0d outliers counted around short wakes", outliers));
  endtask

  // No outlier after a start, a reset or a wake, with the error of the first
  // two strobes checked against the expected one
  task automatic check_restart(input string when, input int checks);
    int outliers_before = outliers;
    int reinits_before = reinits;
    int checks_before = error_checks;
    wait_strobes(16);
    cycles(SERIAL_WINDOW);
    $display("METRIC %s outliers_%s %0d", test_name, when, outliers - outliers_before);
    if (outliers != outliers_before)
      fail($sformatf("%0d outliers counted in 16 frames %s", outliers - outliers_before, when));
    if (reinits != reinits_before)
      fail($sformatf("%0d re-initializations in 16 frames %s", reinits - reinits_before, when));
    if (error_checks - checks_before != checks)
      fail($sformatf(
           "%0d errors checked %s, expected %0d", error_checks - checks_before, when, checks));
  endtask

  task automatic test_restart(input real ppm);
    check_errors = 1'b1;
    set_osc(ppm, 0.0);
    check_restart("after_start", 2);
    cycles(rng.range(1, 70000));
    rst_n = 1'b0;
    cycles(rng.range(1, 8));
    rst_n = 1'b1;
    check_restart("after_reset", 2);
    wait_lock(int'(RST_LOCK_RUN) + 24, "after the reset");
    wait_before_strobe();
    cycles(SERIAL_WINDOW / 2);
    receiver_off(SLEEP_200MS_PS, rng.uniform(-100.0, 100.0), CDR_LOCK_CYCLES);
    check_restart("after_wake", 1);
  endtask

  // Run
  initial begin
    bit known;
    rst_n = 1'b0;
    tick_valid = 1'b0;
    tick_stamp = '0;
    frame_sync = 1'b0;
    rx_sync = 1'b1;
    rx_off = 1'b0;
    freeze = 1'b0;
    ratio_load = 1'b0;
    ratio_load_value = '0;
    cfg = '0;
    cfg.kp = RST_KP;
    cfg.ki = RST_KI;
    cfg.outlier_thresh = RST_OUTLIER_THRESH;
    cfg.outlier_run = RST_OUTLIER_RUN;
    cfg.lock_bound = RST_LOCK_BOUND;
    cfg.lock_run = RST_LOCK_RUN;
    cfg.drift_guard = RST_DRIFT_GUARD;
    cfg.wdog_thresh = RST_WDOG_THRESH;
    cfg.wdog_run = RST_WDOG_RUN;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unit_estimator_step_up";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng = new(seed);
    start_wall = rbl_drift_wall_seconds();
    if (rbl_drift_self_check() != 0) fail("drift model self-check");

    // Clocks and frames: the main clock is traceable from true time zero
    rbl_drift_reset();
    void'(rbl_drift_main_segment(0.0, 0.0));
    void'(rbl_drift_osc_segment(0.0, rng.uniform(0.0, 1.0), 0.0, 0.0, 1));
    rbl_drift_frames(rng.uniform(0.0, 125.0e6), longint'(rng.next()));
    stamp_origin = longint'(rng.next()) + 64'h1_0000_0000 - 64'd100_000_000;
    vcycle = 1000;
    local_time = TIME_W'(vcycle + stamp_origin);
    next_tick = 1;
    next_frame = 0;
    refresh_events();
    // Reset ends right after a driver cycle, as every later control does,
    // so a transfer offered at once lands in the first cycle out of reset
    repeat (8) @(negedge clk);
    running = 1'b1;
    @(cycle_done);
    rst_n = 1'b1;
    last_ratio = ratio;

    known = 1'b1;
    case (test_name)
      "unit_estimator_step_up": test_step(50.0);
      "unit_estimator_step_down": test_step(-50.0);
      "unit_estimator_acquire_pos": test_acquire(150.0);
      "unit_estimator_acquire_neg": test_acquire(-150.0);
      "unit_estimator_sleep_main_error": test_sleep_main_error();
      "unit_estimator_outlier": test_outlier();
      "unit_estimator_lock_rules": test_lock_rules();
      "unit_estimator_ratio_load": test_ratio_load();
      "unit_estimator_load_after_reset": test_load_after_reset();
      "unit_estimator_wander_sleeps": test_wander_sleeps(0.0);
      "unit_estimator_wander_main_error": test_wander_sleeps(100.0);
      "unit_estimator_restart_pos": test_restart(150.0);
      "unit_estimator_restart_neg": test_restart(-150.0);
      "unit_estimator_short_wakes": test_short_wakes();
      default: known = 1'b0;
    endcase
    $display("METRIC %s simulated_cycles %0d", test_name, vcycle);
    $display("METRIC %s run_time_s %.2f", test_name, rbl_drift_wall_seconds() - start_wall);
    if (!known) begin
      $display("RESULT FAIL %s: unknown test", test_name);
      $fatal(1);
    end else if (errors != 0) begin
      $display("RESULT FAIL %s: %0d errors", test_name, errors);
      $fatal(1);
    end else begin
      $display("RESULT PASS %s", test_name);
      $finish;
    end
  end

endmodule
