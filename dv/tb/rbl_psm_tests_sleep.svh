// Sleep and timekeeping tests

// The framer's frame timing is set by start_up; hand it to the model
task automatic sleep_model_frames();
  rbl_drift_frames(u_framer.frame0_ps, longint'(u_framer.sfc0));
endtask

// ---------------------------------------------------------------------------
// Helpers

// Register access outside the reference model's checks, for the timekeeping
// values the model leaves open
task automatic sleep_peek(input logic [ADDR_W-1:0] addr, output logic [31:0] data);
  bit error;
  string protocol;
  u_apb.access(1'b0, addr, 32'h0, 4'h0, data, error, protocol);
  if (protocol != "") tb_fail({"APB: ", protocol});
  if (error) tb_fail($sformatf("PSLVERR on read of 0x%03h", addr));
endtask

function automatic logic [31:0] sleep_ctrl(input bit ps_en, input int mode);
  return 32'(ps_en) | (32'(mode) << 1);
endfunction

// Ratio as software reads it, in cycles per tick
task automatic sleep_read_ratio(output real ratio);
  logic [31:0] int_part;
  logic [31:0] frac_part;
  sleep_peek(ADDR_RATIO_INT, int_part);
  sleep_peek(ADDR_RATIO_FRAC, frac_part);
  ratio = real'(int_part[14:0]) + real'(frac_part) / 4294967296.0;
endtask

task automatic sleep_read_status(output logic [31:0] status);
  sleep_peek(ADDR_STATUS, status);
endtask

// Oscillator setting, landed before anything refers to it
task automatic sleep_set_osc(input real ppm, input real wander);
  u_osc.set_offset_ppm(ppm);
  u_osc.set_wander_ppm_per_s(wander);
  repeat (4) @(posedge sleep_clk);
endtask

// Start-up for a sleep test: both resets, framer sync, the timers, the
// estimator's own lock settings, and sleep allowed for cyclic and watchful
task automatic sleep_start(input int t_lowpower, input int t_listen = 4, input int t_sleep = 16,
                           input bit default_lock = 1'b0);
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(t_lowpower));
  sleep_model_frames();
  reg_write(ADDR_T_LISTEN, 32'(t_listen));
  reg_write(ADDR_T_SLEEP, 32'(t_sleep));
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  if (default_lock) reg_write(ADDR_EST_LOCK, (32'(RST_LOCK_RUN) << 16) | 32'(RST_LOCK_BOUND));
  olt_allow(3'b110);
endtask

// Lead of the early wake before an interval's end, in nominal cycles, with
// the receive-path lock times start_up programs
function automatic real sleep_wake_lead(input int frames);
  int rx_domains;
  rx_domains = 0;
  for (int d = 0; d < NUM_DOMAINS; d++) if (DOMAIN_KIND[d] != DK_TX) rx_domains++;
  return real'(rx_domains) * 600.0 + real'(frames) * real'(RST_DRIFT_GUARD) / 256.0 + SLEEP_TICK_CYCLES;
endfunction

// Check one receiver-off interval after the relock: the timed wake against
// the interval and its lead, the phase at the relock against the model and
// against PHASE_ERR
task automatic sleep_check_interval(input int frames, input string what);
  real    interval_ps;
  real    lead_ps;
  real    offset;
  real    slept_ps;
  logic [31:0] phase_reg;
  if (!sleep_pred_seen || $realtime - sleep_pred_ps > 1.1 * FRAME_PS)
    tb_fail($sformatf("%s: no predicted frame start in the frame before the relock", what));
  offset = rbl_drift_osc_ppm($realtime);
  interval_ps = real'(frames) * FRAME_PS / (1.0 + 1.0e-6 * offset);
  lead_ps = sleep_wake_lead(frames) * MAIN_PERIOD_PS / (1.0 + 1.0e-6 * offset);
  slept_ps = sleep_wake_ps - sleep_entry_ps;
  // The interval starts at the arm, a few ticks before the entry
  if (slept_ps > interval_ps - lead_ps + 2.0 * MAIN_PERIOD_PS * SLEEP_TICK_CYCLES ||
      slept_ps < interval_ps - lead_ps - 5.0 * MAIN_PERIOD_PS * SLEEP_TICK_CYCLES)
    tb_fail($sformatf("%s: timed wake %.1f us after entry, interval %.1f us with lead %.1f us", what,
                      slept_ps / 1.0e6, interval_ps / 1.0e6, lead_ps / 1.0e6));
  $display("%s: slept %.1f us, wake error %.1f cycles at the last predicted frame start (%0d seen)", what,
           slept_ps / 1.0e6, sleep_relock_error, sleep_pred_count);
  if (abs_real(sleep_relock_error) > SLEEP_PHASE_TARGET)
    tb_fail($sformatf("%s: phase at wake %.1f cycles, target 622", what, sleep_relock_error));
  sleep_peek(ADDR_PHASE_ERR, phase_reg);
  if (abs_real(real'($signed(phase_reg)) - sleep_relock_error) > 16.0)
    tb_fail($sformatf("%s: PHASE_ERR %0d cycles, the model measures %.1f", what, $signed(phase_reg),
                      sleep_relock_error));
endtask

// Wait for the next relock after a wake
task automatic sleep_wait_relock(input longint limit, input string what);
  wait_deadline = cyc + limit;
  wait_what = what;
  @(sleep_relocked);
  wait_deadline = 0;
endtask

task automatic sleep_wait_wake(input longint limit, input string what);
  wait_deadline = cyc + limit;
  wait_what = what;
  @(sleep_woke);
  wait_deadline = 0;
endtask

// Stop the oscillator after its next rising edge and measure the first rise
// of o_pwr_req from the watchdog threshold. The stop lands on the falling
// edge half a tick later, so the rising edge is the last tick. An edge lies
// between main edges E and E + 1 and is stamped at edge E + 3, and the
// counter restarts from 0 a cycle later, so it reaches WDOG.THRESH at edge
// E + 4 + WDOG.THRESH.
task automatic sleep_osc_stop_latency(input psm_state_e where, input string what, output int latency);
  longint last_edge;
  longint threshold_cycle;
  longint deadline;
  @(posedge sleep_clk);
  last_edge = cyc;
  u_osc.stop();
  if (state != where) tb_fail($sformatf("%s: oscillator stopped in %s, not %s", what, state.name(), where.name()));
  threshold_cycle = last_edge + 4 + longint'(RST_WDOG_THRESH);
  osc_stop_first_rise = -1;
  osc_stop_first_move = -1;
  osc_stop_watch_from = last_edge;
  deadline = threshold_cycle + 2_000;
  wait_cycles(threshold_cycle - 64 - cyc);
  while (osc_stop_first_rise < 0 && cyc < deadline) @(posedge clk);
  osc_stop_watch_from = -1;
  $display("%s: last tick edge in cycle %0d, watchdog threshold %0d, engine left %s at %0d for %s, first request rise at %0d",
           what, last_edge, threshold_cycle, where.name(), osc_stop_first_move, osc_stop_first_state.name(),
           osc_stop_first_rise);
  if (osc_stop_first_rise < 0)
    tb_fail($sformatf("%s: no power request rose within 2000 cycles of the watchdog threshold", what));
  latency = int'(osc_stop_first_rise - threshold_cycle);
  metric($sformatf("wake_latency_%s", what), $sformatf("%0d", latency));
  if (osc_stop_first_move < 0) tb_fail($sformatf("%s: engine stayed in %s", what, where.name()));
  if (osc_stop_first_move < threshold_cycle)
    tb_fail($sformatf("%s: engine left %s %0d cycles before the watchdog threshold", what, where.name(),
                      threshold_cycle - osc_stop_first_move));
  if (osc_stop_first_state != ST_ACTIVE_HELD)
    tb_fail($sformatf("%s: stopped oscillator moved the engine to %s", what, osc_stop_first_state.name()));
  if (latency < 0 || latency > 6)
    tb_fail($sformatf("%s: first power request %0d cycles after the watchdog threshold, the bound is 6", what,
                      latency));
  if (osc_stop_first_move - threshold_cycle != SLEEP_STOP_ENGINE_CYCLES)
    tb_fail($sformatf("%s: engine in active-held %0d cycles after the watchdog threshold, the specification gives %0d",
                      what, osc_stop_first_move - threshold_cycle, SLEEP_STOP_ENGINE_CYCLES));
  if (latency != SLEEP_STOP_REQUEST_CYCLES)
    tb_fail($sformatf("%s: first power request %0d cycles after the watchdog threshold, the specification gives %0d",
                      what, latency, SLEEP_STOP_REQUEST_CYCLES));
endtask

// ---------------------------------------------------------------------------
// Wake latency in cyclic sleep: timed wake, timebase fault, and the local and
// forced causes with every domain off

// The timebase fault leaves the estimator, oscillator-fault and phase figures
// to the timekeeping tests
function automatic void timebase_disturbed();
  hint_tb_fault = XX;
  rbl_psm_model_counter_unknown(model, CNT_OSC_FAULT);
  rbl_psm_model_counter_unknown(model, CNT_EST_OUTLIER);
  rbl_psm_model_irq_unknown(model, IRQ_OSC_FAULT);
  rbl_psm_model_irq_unknown(model, IRQ_EST_REINIT);
  rbl_psm_model_ratio_unknown(model);
endfunction

task automatic test_wake_sleep();
  string causes[$];
  causes = '{"timed_wake", "traffic", "forced", "timebase_reset", "timed_wake", "timebase_stop", "traffic"};
  start_up(.t_hold(0), .t_aware(0), .t_lowpower(2));
  reg_write(ADDR_T_LISTEN, 32'd1);
  reg_write(ADDR_IRQ_ENABLE, 32'h0F);
  reg_write(ADDR_THRESH_BASE, 32'd100);
  olt_allow(3'b111);
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 1));

  foreach (causes[i]) begin
    longint cause_cycle;
    wait_state(ST_ASLEEP, 40 * FRAME_CYCLES, {"asleep before ", causes[i]});
    case (causes[i])
      "timed_wake": begin
        wait_state(ST_LISTEN, 4 * FRAME_CYCLES, "timed wake");
        // the cause is the sleep-clock edge on which the core fired
        cause_cycle = last_sleep_edge_cycle;
        wait_rise(cause_cycle, "timed_wake", 0);
      end
      "traffic": begin
        wait_pwr_settled(20_000);
        @(posedge clk);
        set_occ(0, 16'd200);
        cause_cycle = cyc;
        wait_rise(cause_cycle, "traffic_asleep", 4);
        wait_cycles(4);
        clear_occ();
      end
      "forced": begin
        logic [TAG_W-1:0] tag;
        wait_pwr_settled(20_000);
        tag = TAG_W'(grant_tag_next++);
        @(negedge clk);
        grant_send(local_time - 32'd16, 17'd1, 1'b1, tag);
        @(posedge clk iff grant_valid === 1'b1);
        cause_cycle = cyc - 1;
        wait_rise(cause_cycle, "forced_asleep", 3);
      end
      "timebase_reset": begin
        wait_pwr_settled(20_000);
        timebase_disturbed();
        @(posedge sleep_clk);
        #1 sleep_rst_n = 1'b0;
        @(posedge sleep_clk);
        cause_cycle = cyc;
        wait_rise(cause_cycle, "timebase_sleep_reset", 0);
        @(posedge sleep_clk);
        #1 sleep_rst_n = 1'b1;
      end
      "timebase_stop": begin
        int latency;
        wait_pwr_settled(20_000);
        timebase_disturbed();
        sleep_osc_stop_latency(ST_ASLEEP, "timebase_stop", latency);
        u_osc.restart();
      end
      default: ;
    endcase
    wait_pwr_settled(40_000);
  end
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// Tests

// Enter cyclic or watchful sleep and wait for the first receiver-off state
task automatic sleep_enter(input int mode, input longint limit, input string what);
  reg_write(ADDR_CTRL, sleep_ctrl(1'b1, mode));
  wait_state(mode == MODE_CYCLIC ? ST_ASLEEP : ST_WATCH_OFF, limit, what);
endtask

// One receiver-off interval from the entry to the relock, checked
task automatic sleep_one_interval(input int frames, input string what);
  sleep_wait_wake(longint'(frames + 8) * FRAME_CYCLES, {what, ": timed wake"});
  sleep_wait_relock(8 * FRAME_CYCLES, {what, ": relock"});
  sleep_check_interval(frames, what);
endtask

// Ratio against the model's true ratio now, in ppm
task automatic sleep_ratio_ppm(output real ppm);
  real ratio;
  sleep_read_ratio(ratio);
  ppm = rbl_drift_ratio_error_ppm(ratio, $realtime);
endtask

// Cyclic sleep end to end: several short intervals, each timed wake and each
// relock phase checked, entries counted
task automatic test_sleep_cyclic();
  logic [31:0] data;
  sleep_set_osc(80.0, 0.5);
  sleep_start(.t_lowpower(40));
  sleep_enter(MODE_CYCLIC, 4_000_000, "cyclic entry");
  for (int round = 0; round < 3; round++) begin
    sleep_slow_middle(40, main_ppm_oos);
    sleep_wait_wake(48 * FRAME_CYCLES, $sformatf("timed wake %0d", round));
    check(state == ST_LISTEN, "timed wake goes to listen");
    sleep_wait_relock(8 * FRAME_CYCLES, $sformatf("relock %0d", round));
    sleep_check_interval(40, $sformatf("cyclic interval %0d", round));
    if (round < 2) wait_state(ST_ASLEEP, 40 * FRAME_CYCLES, "next cyclic entry");
  end
  sleep_peek(ADDR_COUNTER_BASE + 12'(4 * CNT_ENTRY_CYCLIC), data);
  check(data == 3, $sformatf("%0d cyclic entries counted, expected 3", data));
  sleep_peek(ADDR_IRQ_STATUS, data);
  check(data[IRQ_PHASE_ERR], "phase error interrupt after a relock");
  metric("worst_phase_cycles", $sformatf("%.1f", abs_real(sleep_worst_relock_error)));
endtask

// Slowed main clock in mid-sleep. The design must never carry downstream
// time on main cycles across a receiver-off interval, so we may run the main
// clock at a 256th in the middle of one and at its offset before and after.
// That only stresses the rule and keeps the run short. +SLEEP_FULL_SPEED
// keeps the main clock at its offset throughout.
function automatic bit sleep_full_speed();
  return $test$plusargs("SLEEP_FULL_SPEED");
endfunction

task automatic sleep_slow_to(input real end_ps);
  real offset_ppm;
  if (sleep_full_speed() || $realtime >= end_ps) return;
  offset_ppm = main_ppm_oos;
  main_ppm_oos = -996_093.75;
  /* verilator lint_off ZERODLY */
  #(end_ps - $realtime);
  /* verilator lint_on ZERODLY */
  main_ppm_oos = offset_ppm;
endtask

// Slowed middle of a whole interval, from 8 ticks after the entry to 24
// ticks before the timed wake. Those ticks give the main side six snapshots
// at full speed before the predicted frame starts that the relock is
// measured on. The entry time is read once the monitor has stamped it.
task automatic sleep_slow_middle(input int frames, input real main_ppm);
  real interval_ps;
  real lead_ps;
  main_ppm_oos = main_ppm;
  if (sleep_full_speed()) return;
  interval_ps = real'(frames) * FRAME_PS / (1.0 + 1.0e-6 * rbl_drift_osc_ppm($realtime));
  lead_ps = sleep_wake_lead(frames) * MAIN_PERIOD_PS;
  repeat (8) @(posedge sleep_clk);
  sleep_slow_to(sleep_entry_ps + interval_ps - lead_ps - 24.0 * 1.0e12 / SLEEP_HZ_NOMINAL);
endtask

// What wait_cycles would wait, in true time, for a reset or a stop in
// mid-sleep. The main clock is slowed from 8 ticks on until 16 ticks before
// the end, and runs at its offset from there to the first edge after it.
task automatic sleep_slow_cycles(input longint cycles);
  real end_ps;
  end_ps = $realtime + real'(cycles) * MAIN_PERIOD_PS / (1.0 + 1.0e-6 * main_ppm_oos);
  if (!sleep_full_speed()) begin
    repeat (8) @(posedge sleep_clk);
    sleep_slow_to(end_ps - 16.0 * 1.0e12 / SLEEP_HZ_NOMINAL);
  end
  /* verilator lint_off ZERODLY */
  if (end_ps > $realtime) #(end_ps - $realtime);
  /* verilator lint_on ZERODLY */
  @(posedge clk);
endtask

// The same for a count of sleep edges, with the first and last 8 of them at
// full speed
task automatic sleep_slow_ticks(input int ticks);
  real offset_ppm;
  if (sleep_full_speed() || ticks <= 16) begin
    repeat (ticks) @(posedge sleep_clk);
    return;
  end
  offset_ppm = main_ppm_oos;
  repeat (8) @(posedge sleep_clk);
  main_ppm_oos = -996_093.75;
  repeat (ticks - 16) @(posedge sleep_clk);
  main_ppm_oos = offset_ppm;
  repeat (8) @(posedge sleep_clk);
endtask

// In-sync frame syncs at the port, as wait_frame takes them, with the wait
// up to a little before each frame start on time rather than on every edge.
// A frame start within a few cycles of the call may already have its pulse
// pending, so the first wait sleeps only when none is near.
task automatic sleep_wait_frames(input int count);
  real start_ps;
  real next_ps;
  for (int i = 0; i < count; i++) begin
    if (i == 0) begin
      start_ps = $realtime - 4.0 * MAIN_PERIOD_PS;
      next_ps = u_framer.frame0_ps + FRAME_PS * ($floor((start_ps - u_framer.frame0_ps) / FRAME_PS) + 1.0);
    end else begin
      // the pulse just taken belongs to the last frame start
      next_ps = u_framer.frame0_ps + FRAME_PS * ($floor(($realtime - u_framer.frame0_ps) / FRAME_PS) + 1.0);
    end
    /* verilator lint_off ZERODLY */
    if (next_ps - $realtime > 64.0 * MAIN_PERIOD_PS) #(next_ps - $realtime - 32.0 * MAIN_PERIOD_PS);
    /* verilator lint_on ZERODLY */
    wait_frame();
  end
endtask

// A 200 ms cyclic sleep at an extreme offset, after the estimator has had
// 128 frames to settle
task automatic test_sleep_200ms(input real offset, input real main_ppm);
  real    start_wall;
  real    ratio_ppm;
  longint entry;
  start_wall = rbl_drift_wall_seconds();
  max_cycles = 400_000_000;
  sleep_set_osc(offset, 0.0);
  sleep_start(.t_lowpower(1600), .default_lock(1'b1));
  main_ppm_oos = main_ppm;
  // Let the loop settle from the reset ratio before the sleep
  for (int frame = 0; frame < 128; frame += 16) begin
    sleep_wait_frames(16);
    sleep_ratio_ppm(ratio_ppm);
    $display("frame %0d: ratio %.3f ppm off", frame + 16, ratio_ppm);
  end
  metric("ratio_ppm_before_sleep", $sformatf("%.3f", ratio_ppm));
  sleep_enter(MODE_CYCLIC, 4_000_000, "cyclic entry");
  entry = cyc;
  sleep_slow_middle(1600, main_ppm);
  sleep_one_interval(1600, "200 ms interval");
  metric("phase_at_wake_cycles", $sformatf("%.1f", sleep_relock_error));
  metric("phase_at_wake_us", $sformatf("%.3f", sleep_relock_error / SLEEP_CYCLES_PER_US));
  metric("sleep_main_cycles", $sformatf("%0d", sleep_relock_cycle - entry));
  metric("run_time_s", $sformatf("%.1f", rbl_drift_wall_seconds() - start_wall));
endtask

// The superframe count wraps at 2^51 during a sleep
task automatic test_sleep_sfc_wrap();
  longint index;
  sleep_set_osc(-60.0, 0.0);
  sleep_start(.t_lowpower(40));
  // Renumber the frames so the count wraps 20 frames from now
  index = longint'($floor(($realtime - u_framer.frame0_ps) / FRAME_PS));
  u_framer.sfc0 = (longint'(1) << SFC_W) - index - 20;
  sleep_model_frames();
  sleep_pred_wrapped = 1'b0;
  sleep_enter(MODE_CYCLIC, 4_000_000, "cyclic entry");
  sleep_one_interval(40, "interval across the SFC wrap");
  check(sleep_pred_wrapped, "predicted SFC wrapped during the sleep");
  check(sfc < 1000, "framer SFC wrapped");
  check(pred_sfc < 1000, "predicted SFC after the wrap");
endtask

// The oscillator dies mid-sleep: wake on the watchdog, fault, prediction
// invalid, interrupt and count; no cyclic entry while it lasts; recovery after
// the restart with a checked sleep
task automatic test_sleep_osc_dies();
  logic [31:0] data;
  real    stop_ps;
  longint stop_cycle;
  sleep_set_osc(-110.0, 0.0);
  sleep_start(.t_lowpower(80));
  sleep_enter(MODE_CYCLIC, 4_000_000, "cyclic entry");
  sleep_slow_cycles(2 * 622_080);
  u_osc.stop();
  @(u_osc.seg_changed);
  stop_cycle = cyc;
  stop_ps = $realtime;
  wait_deadline = cyc + longint'(RST_WDOG_THRESH) + 200;
  wait_what = "wake on the oscillator watchdog";
  wait (state != ST_ASLEEP);
  wait_deadline = 0;
  metric("watchdog_wake_cycles", $sformatf("%0d", cyc - stop_cycle));
  check(cyc - stop_cycle >= longint'(RST_WDOG_THRESH) - 8, "watchdog waited its threshold");
  check(state == ST_ACTIVE_HELD, "oscillator fault wakes to active-held");
  wait_cycles(8);
  check(pred_valid === 1'b0, "prediction invalid with the oscillator stopped");
  check(irq === 1'b1, "interrupt raised");
  sleep_peek(ADDR_IRQ_STATUS, data);
  check(data[IRQ_OSC_FAULT], "oscillator fault interrupt pending");
  sleep_peek(ADDR_CAUSE, data);
  check(data[2:0] == CAUSE_TIMEBASE, $sformatf("wake cause %0d, expected timebase", data[2:0]));
  sleep_read_status(data);
  check(data[12], "timebase fault in STATUS");
  check(!data[9], "estimator lock cleared by the fault");
  sleep_peek(ADDR_COUNTER_BASE + 12'(4 * CNT_OSC_FAULT), data);
  check(data == 1, $sformatf("%0d oscillator faults counted", data));
  sleep_peek(ADDR_COUNTER_BASE + 12'(4 * CNT_WAKE_TIMEBASE), data);
  check(data == 1, $sformatf("%0d timebase wakes counted", data));
  // No cyclic entry while the oscillator is stopped
  wait_cycles(8 * FRAME_CYCLES);
  check(state != ST_ASLEEP && state != ST_SLEEP_AWARE, "no cyclic sleep while the oscillator is stopped");
  u_osc.restart();
  repeat (int'(RST_WDOG_RUN) + 2) @(posedge sleep_clk);
  wait_cycles(64);
  sleep_read_status(data);
  check(!data[12], "timebase fault cleared after the restart");
  // Recovery: a checked sleep
  sleep_peek(ADDR_IRQ_STATUS, data);
  wait_state(ST_ASLEEP, 200 * FRAME_CYCLES, "cyclic entry after recovery");
  sleep_slow_middle(80, main_ppm_oos);
  sleep_one_interval(80, "interval after the oscillator recovered");
endtask

// STATUS read with the cycle of its setup
task automatic sleep_read_fault(output bit fault, output longint setup);
  logic [31:0] status;
  sleep_read_status(status);
  fault = status[12];
  setup = recovery_setup_cycle;
endtask

task automatic sleep_recovery_round(input int run, input string what);
  longint read_cycles[$];
  bit     read_faults[$];
  longint last_edge;
  longint setup;
  longint deadline;
  longint stop_cycle;
  longint good_last;
  longint good_before;
  bit     seen_set_late;
  bit     seen_clear;
  bit     fault;

  // Stop and wait for the fault
  u_osc.stop();
  @(u_osc.seg_changed);
  stop_cycle = cyc;
  last_edge = last_sleep_edge_cycle;
  deadline = stop_cycle + longint'(RST_WDOG_THRESH) + 400;
  do begin
    sleep_read_fault(fault, setup);
    if (cyc > deadline) tb_fail($sformatf("%s: no timebase fault %0d cycles after the stop", what, cyc - stop_cycle));
  end while (!fault);
  check(setup + 2 >= last_edge + longint'(RST_WDOG_THRESH),
        $sformatf("%s: fault read %0d cycles after the last tick, threshold %0d", what, setup + 2 - last_edge,
                  RST_WDOG_THRESH));

  // Restart and poll through the run. The first tick after the restart ends
  // a gap past the threshold, so the good ticks start at the second.
  recovery_edges.delete();
  recovery_collect = 1'b1;
  u_osc.restart();
  deadline = cyc + longint'(run + 4) * longint'(SLEEP_TICK_CYCLES * 1.1);
  forever begin
    sleep_read_fault(fault, setup);
    read_cycles.push_back(setup);
    read_faults.push_back(fault);
    if (recovery_edges.size() > run && setup >= recovery_edges[run] + 16) break;
    if (cyc > deadline) tb_fail($sformatf("%s: %0d ticks in %0d cycles after the restart", what,
                                          recovery_edges.size(), cyc - stop_cycle));
  end
  recovery_collect = 1'b0;

  for (int i = 1; i <= run; i++)
    check(recovery_edges[i] - recovery_edges[i - 1] < longint'(RST_WDOG_THRESH),
          $sformatf("%s: tick %0d after the restart is not good", what, i));
  good_last = recovery_edges[run];
  good_before = recovery_edges[run - 1];

  // A tick edge lies 2 to 3 cycles before its stamp, and a read returns its
  // data two cycles after the setup, so a read set up before the RUN-th good
  // edge sees the fault and one set up 5 cycles after it sees it cleared
  seen_set_late = 1'b0;
  seen_clear = 1'b0;
  foreach (read_cycles[i]) begin
    if (read_cycles[i] < good_last) begin
      check(read_faults[i], $sformatf("%s: fault clear at cycle %0d, %0d cycles before good tick %0d", what,
                                      read_cycles[i], good_last - read_cycles[i], run));
      if (read_cycles[i] >= good_before + 5) seen_set_late = 1'b1;
    end else if (read_cycles[i] >= good_last + 5) begin
      check(!read_faults[i], $sformatf("%s: fault still set %0d cycles after good tick %0d", what,
                                       read_cycles[i] - good_last, run));
      seen_clear = 1'b1;
    end
  end
  check(seen_set_late, $sformatf("%s: no read between good ticks %0d and %0d", what, run - 1, run));
  check(seen_clear, $sformatf("%s: no read after good tick %0d", what, run));
  foreach (read_cycles[i])
    if (!read_faults[i]) begin
      metric($sformatf("clear_after_good_tick_run%0d", run), $sformatf("%0d", read_cycles[i] + 2 - good_last));
      break;
    end
endtask

task automatic test_sleep_osc_recovery();
  logic [31:0] data;
  sleep_set_osc(-110.0, 0.0);
  sleep_start(.t_lowpower(80));
  wait_cycles(4 * 622_080 / 10);

  // Default run of 4 good ticks
  sleep_peek(ADDR_WDOG, data);
  check(data[31:24] == 8'd4 && data[23:0] == 24'd60_000, $sformatf("WDOG 0x%08h at reset", data));
  sleep_recovery_round(4, "default_run");

  // Programmed run of 2
  wait_cycles(4 * 622_080 / 10);
  reg_write(ADDR_WDOG, (32'd2 << 24) | 32'd60_000);
  sleep_peek(ADDR_WDOG, data);
  check(data[31:24] == 8'd2, $sformatf("WDOG 0x%08h after writing a run of 2", data));
  sleep_recovery_round(2, "run_of_two");
endtask

// Watchful sleep over several intervals: each timed wake and each relock
task automatic test_sleep_watchful();
  logic [31:0] data;
  sleep_set_osc(135.0, -1.0);
  // The listen window covers the power-up, the sync and the next arm
  sleep_start(.t_lowpower(1000), .t_listen(3), .t_sleep(40), .default_lock(1'b1));
  sleep_enter(MODE_WATCH, 8_000_000, "watchful entry");
  for (int round = 0; round < 4; round++) begin
    sleep_slow_middle(40, main_ppm_oos);
    sleep_wait_wake(48 * FRAME_CYCLES, $sformatf("watchful wake %0d", round));
    check(state == ST_WATCH_ON, "timed wake goes to watch-on");
    sleep_wait_relock(8 * FRAME_CYCLES, $sformatf("watchful relock %0d", round));
    sleep_check_interval(40, $sformatf("watchful interval %0d", round));
    if (round < 3) begin
      wait_state(ST_WATCH_OFF, 20 * FRAME_CYCLES, "next watch-off");
      @(negedge clk);
      check(sleep_entry_cycle > sleep_relock_cycle,
            $sformatf("next watch-off at cycle %0d, before the relock at %0d (wake at %0d)",
                      sleep_entry_cycle, sleep_relock_cycle, sleep_wake_cycle));
    end
  end
  check(sleep_intervals >= 4, "four receiver-off intervals");
  sleep_peek(ADDR_COUNTER_BASE + 12'(4 * CNT_ENTRY_WATCH), data);
  check(data == 1, $sformatf("%0d watchful entries counted, expected 1", data));
  metric("worst_phase_cycles", $sformatf("%.1f", abs_real(sleep_worst_relock_error)));
endtask

// Sleep requested right after reset at a given offset: no receiver-off
// interval before the estimator's lock run, then the target holds for the
// longest sleep
task automatic test_sleep_after_reset(input real offset);
  logic [31:0] data;
  longint syncs;
  longint first_sync;
  real ratio_ppm;
  max_cycles = 400_000_000;
  sleep_set_osc(offset, 0.0);
  sleep_start(.t_lowpower(1600), .default_lock(1'b1));
  first_sync = u_framer.frames_sent;
  reg_write(ADDR_CTRL, sleep_ctrl(1'b1, MODE_CYCLIC));
  wait_state(ST_ASLEEP, 400 * FRAME_CYCLES, "cyclic entry after lock");
  syncs = u_framer.frames_sent - first_sync;
  metric("frames_before_entry", $sformatf("%0d", syncs));
  sleep_read_status(data);
  check(data[9], "estimator locked at the entry");
  check(syncs >= longint'(RST_LOCK_RUN), $sformatf("entry after %0d frames, before a lock run of %0d", syncs,
                                                   RST_LOCK_RUN));
  sleep_ratio_ppm(ratio_ppm);
  metric("ratio_ppm_at_entry", $sformatf("%.3f", ratio_ppm));
  sleep_slow_middle(1600, -100.0);
  sleep_one_interval(1600, "first 200 ms interval after reset");
  metric("phase_at_wake_cycles", $sformatf("%.1f", sleep_relock_error));
endtask

// Repeated sleeps with the main clock off while the CDR is down. The wake
// error on the stamps carries the main clock's error (about 311 cycles for
// 100 ppm over 5 ms), far above the outlier threshold. The ratio may take the
// correction for the drift the interval really had, which the model knows,
// but never the main clock's error, and nothing may be counted as an outlier.
task automatic test_sleep_main_error();
  logic [31:0] data;
  real main_errors[4] = '{100.0, -100.0, 60.0, -100.0};
  real ratio_before;
  real ratio_after;
  real ppm_before;
  real ppm_after;
  real moved;
  real allowed;
  real interval_ticks;
  sleep_set_osc(-40.0, 0.0);
  sleep_start(.t_lowpower(40), .default_lock(1'b1));
  sleep_enter(MODE_CYCLIC, 8_000_000, "cyclic entry");
  interval_ticks = 40.0 * FRAME_PS * 1.0e-12 * SLEEP_HZ_NOMINAL;
  for (int round = 0; round < 4; round++) begin
    main_ppm_oos = main_errors[round];
    sleep_read_ratio(ratio_before);
    ppm_before = rbl_drift_ratio_error_ppm(ratio_before, $realtime);
    sleep_wait_wake(48 * FRAME_CYCLES, "timed wake");
    sleep_wait_relock(8 * FRAME_CYCLES, "relock");
    wait_cycles(4000);
    sleep_read_ratio(ratio_after);
    ppm_after = rbl_drift_ratio_error_ppm(ratio_after, $realtime);
    sleep_peek(ADDR_EST_ERR, data);
    moved = (ratio_after - ratio_before) / ratio_before * 1.0e6;
    // The drift of the interval is at most the ratio error before it, plus
    // the phase at wake spread over the interval, plus a margin of 1 ppm
    allowed = abs_real(ppm_before) + abs_real(sleep_pred_error) / interval_ticks / SLEEP_TICK_CYCLES * 1.0e6
        + 1.0;
    $display("wake %0d, main clock %.0f ppm: ratio %.3f ppm before, %.3f ppm after, moved %.3f (allowed %.3f), estimator error %0d",
             round, main_errors[round], ppm_before, ppm_after, moved, allowed, $signed(data));
    check(abs_real(moved) <= allowed, $sformatf("ratio moved by %.3f ppm at a wake with %.0f ppm of main-clock error",
                                                moved, main_errors[round]));
    check(abs_real(ppm_after) <= abs_real(ppm_before) + 1.0, "ratio farther from the truth after the wake");
    sleep_check_interval(40, $sformatf("interval %0d", round));
    if (round < 3) wait_state(ST_ASLEEP, 40 * FRAME_CYCLES, "next cyclic entry");
  end
  sleep_peek(ADDR_COUNTER_BASE + 12'(4 * CNT_EST_OUTLIER), data);
  check(data == 0, $sformatf("%0d estimator outliers counted over the wakes", data));
  sleep_peek(ADDR_IRQ_STATUS, data);
  check(!data[IRQ_EST_REINIT], "estimator re-initialized over the wakes");
endtask

// Sleep-domain reset alone mid-sleep: timebase fault and wake, prediction
// invalid, lock and armed cleared, an access in the first cycle after it, and
// a checked sleep once the core is back
task automatic test_sleep_reset_sleep(input bit mid_arm);
  logic [31:0] data;
  bit error;
  string protocol;
  sleep_set_osc(45.0, 0.0);
  sleep_start(.t_lowpower(80));
  reg_write(ADDR_CTRL, sleep_ctrl(1'b1, MODE_CYCLIC));
  if (mid_arm) begin
    // The arm is asked for once the sleep request is acknowledged and the
    // aware timer has run, and takes a few sleep ticks to cross
    wait_state(ST_SLEEP_AWARE, 4_000_000, "sleep-aware");
    wait (u_olt.acked_count[REQ_SLEEP] > 0);
    repeat (2) @(posedge sleep_clk);
  end else begin
    wait_state(ST_ASLEEP, 4_000_000, "cyclic entry");
    sleep_slow_cycles(2 * 622_080);
  end
  sleep_reset_pulse();
  @(posedge clk);
  u_apb.access(1'b0, ADDR_ID, 32'h0, 4'h0, data, error, protocol);
  check(protocol == "" && !error && data == ID_VALUE, "ID read in the first cycle after the sleep reset");
  wait_cycles(4 * 622_080 / 100);
  check(state != ST_ASLEEP, "no receiver-off state after a sleep reset");
  check(pred_valid === 1'b0 || rx_sync === 1'b1, "prediction invalid after a sleep reset");
  sleep_read_status(data);
  check(!data[11], "armed flag cleared by the sleep reset");
  check(!data[9], "estimator lock cleared by the sleep reset");
  sleep_peek(ADDR_CAUSE, data);
  if (!mid_arm || sleep_intervals > 0)
    check(data[2:0] == CAUSE_TIMEBASE, $sformatf("wake cause %0d after a sleep reset, expected timebase", data[2:0]));
  wait_state(ST_ASLEEP, 200 * FRAME_CYCLES, "cyclic entry after the sleep reset");
  sleep_slow_middle(80, main_ppm_oos);
  sleep_one_interval(80, "interval after the sleep reset");
endtask

// Main reset alone mid-sleep: the core must disarm even for a short reset,
// the block restarts, an access works in the first cycle after the reset,
// and the next sleep arms once and wakes on time with the phase in target
task automatic test_sleep_reset_main(input int cycles);
  logic [31:0] data;
  bit error;
  string protocol;
  sleep_set_osc(-95.0, 0.0);
  sleep_start(.t_lowpower(80));
  sleep_enter(MODE_CYCLIC, 4_000_000, "cyclic entry");
  sleep_slow_cycles(3 * 622_080);
  main_reset(cycles);
  u_apb.access(1'b0, ADDR_ID, 32'h0, 4'h0, data, error, protocol);
  check(protocol == "" && !error && data == ID_VALUE, "ID read in the first cycle after the main reset");
  check(state == ST_ACTIVE_HELD, "engine restarts in active-held");
  wait_sync(400_000);
  sleep_read_status(data);
  check(!data[11], "armed flag low after a main reset");
  // Settings again, then a checked sleep
  reg_write(ADDR_T_HOLD, 32'd0);
  reg_write(ADDR_T_AWARE, 32'd1);
  reg_write(ADDR_T_LOWPOWER, 32'd80);
  reg_write(ADDR_T_LISTEN, 32'd4);
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    reg_write(ADDR_TIMEOUT_BASE + 12'(4 * d), 32'd20_000);
    reg_write(ADDR_LOCK_TIME_BASE + 12'(4 * d), 32'd600);
  end
  reg_write(ADDR_EST_LOCK, 32'h0002_0008);
  olt_allow(3'b110);
  sleep_intervals = 0;
  sleep_enter(MODE_CYCLIC, 8_000_000, "cyclic entry after the main reset");
  sleep_slow_middle(80, main_ppm_oos);
  sleep_one_interval(80, "interval after the main reset");
  check(sleep_intervals == 1, "one interval for one arm");
endtask

// The estimator targets at the top level: acquisition from the reset ratio
// at an extreme offset, then a 50 ppm step, each measured 64 in-sync frames
// later against the model's true ratio
task automatic test_sleep_est_settle(input real offset, input real step);
  logic [31:0] data;
  real ppm;
  int  err_changes;
  logic [31:0] err_prev;
  string failures;
  failures = "";
  sleep_set_osc(offset, 0.0);
  // Count in-sync frames from the first after reset
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(40));
  sleep_model_frames();
  sleep_wait_frames(63);
  wait_cycles(FRAME_CYCLES / 2);
  sleep_ratio_ppm(ppm);
  metric("acquire_ppm_at_frame_64", $sformatf("%.3f", ppm));
  if (abs_real(ppm) > 2.0) failures = $sformatf("ratio %.3f ppm off 64 frames after reset at %.0f ppm; ", ppm, offset);
  // The step lands mid-frame
  sleep_set_osc(offset + step, 0.0);
  err_changes = 0;
  sleep_peek(ADDR_EST_ERR, err_prev);
  for (int frame = 0; frame < 16; frame++) begin
    sleep_wait_frames(1);
    wait_cycles(2000);
    sleep_peek(ADDR_EST_ERR, data);
    if (data != err_prev) err_changes++;
    err_prev = data;
  end
  sleep_wait_frames(48);
  metric("estimator_error_changes_in_16_frames", $sformatf("%0d", err_changes));
  wait_cycles(FRAME_CYCLES / 2);
  sleep_ratio_ppm(ppm);
  metric("settle_ppm_at_frame_64", $sformatf("%.3f", ppm));
  if (abs_real(ppm) > 2.0) failures = {failures, $sformatf("ratio %.3f ppm off 64 frames after a %.0f ppm step", ppm, step)};
  if (failures != "") tb_fail(failures);
endtask

// Wake on a stopped oscillator in every place the watchdog can meet: asleep
// and watch-off with every domain down, listen and watch-on after the relock
// with the transmitter off, and watch-on while the next arm is crossing
task automatic sleep_osc_restart();
  u_osc.restart();
  repeat (int'(RST_WDOG_RUN) + 2) @(posedge sleep_clk);
endtask

// In watch-on after the relock, hold the next arm back with a grant and
// return the cycle in which its burst ends. The engine may arm only from
// then on, because a queued grant or a burst in progress blocks the arm.
task automatic sleep_watch_on_burst(input int t_listen, output longint burst_end);
  logic [TAG_W-1:0] tag;
  logic [TIME_W-1:0] start;
  wait_state(ST_WATCH_ON, 40 * FRAME_CYCLES, "watch-on");
  wait_sync(4 * FRAME_CYCLES);
  tag = TAG_W'(grant_tag_next++);
  start = local_time + TIME_W'(t_listen * FRAME_CYCLES + FRAME_CYCLES / 2);
  grant_send(start, 17'd2_000, 1'b0, tag);
  wait (signed'(local_time - (start + 32'd2_000)) >= 0);
  burst_end = cyc;
  check(state == ST_WATCH_ON, $sformatf("left watch-on for %s before the burst ended", state.name()));
endtask

task automatic test_sleep_osc_stop_wake();
  int latency;
  int worst;
  longint burst_end;
  real tick_cycles;
  sleep_set_osc(-70.0, 0.0);
  sleep_start(.t_lowpower(6), .t_listen(4), .t_sleep(6));
  worst = 0;

  // Asleep, every domain down
  sleep_enter(MODE_CYCLIC, 8_000_000, "cyclic entry");
  wait_pwr_settled(40_000);
  sleep_osc_stop_latency(ST_ASLEEP, "osc_stop_asleep", latency);
  worst = latency > worst ? latency : worst;
  sleep_osc_restart();

  // Listen, receiver in sync and the transmitter off
  wait_state(ST_LISTEN, 60 * FRAME_CYCLES, "listen after the restart");
  wait_sync(4 * FRAME_CYCLES);
  wait_pwr_settled(40_000);
  sleep_osc_stop_latency(ST_LISTEN, "osc_stop_listen", latency);
  worst = latency > worst ? latency : worst;

  // Watch-off, every domain down. CTRL.MODE is read in active-free, where
  // the engine waits for the fault to clear and the lock to return.
  reg_write(ADDR_T_LOWPOWER, 32'd1000);
  reg_write(ADDR_T_LISTEN, 32'd2);
  reg_write(ADDR_CTRL, sleep_ctrl(1'b1, MODE_WATCH));
  sleep_osc_restart();
  wait_state(ST_WATCH_OFF, 60 * FRAME_CYCLES, "watch-off after the restart");
  wait_pwr_settled(40_000);
  sleep_osc_stop_latency(ST_WATCH_OFF, "osc_stop_watch_off", latency);
  worst = latency > worst ? latency : worst;
  sleep_osc_restart();

  // The arm from watch-on: first check that it goes out when the burst ends,
  // by the entry 2 to 4 ticks later, then stop the oscillator one edge into
  // the transfer, before the core can complete it
  tick_cycles = SLEEP_TICK_CYCLES / (1.0 + 1.0e-6 * rbl_drift_osc_ppm($realtime));
  sleep_watch_on_burst(2, burst_end);
  wait_state(ST_WATCH_OFF, 4 * FRAME_CYCLES, "watch-off after the burst");
  @(negedge clk);
  metric("arm_to_watch_off_cycles", $sformatf("%0d", sleep_entry_cycle - burst_end));
  check(sleep_entry_cycle - burst_end >= longint'(SLEEP_ARM_TICKS_MIN * tick_cycles) &&
        sleep_entry_cycle - burst_end <= longint'(SLEEP_ARM_TICKS_MAX * tick_cycles) + 64,
        $sformatf("watch-off %0d cycles after the burst end, the arm takes 3 to 4 ticks",
                  sleep_entry_cycle - burst_end));
  sleep_watch_on_burst(2, burst_end);
  wait_cycles(16);
  sleep_osc_stop_latency(ST_WATCH_ON, "osc_stop_arm_transfer", latency);
  worst = latency > worst ? latency : worst;
  metric("wake_latency_osc_stop_worst", $sformatf("%0d", worst));
endtask

// From sleep-aware, wait for the next sleep acknowledgment at the port while
// reading STATUS, and fail on an armed flag seen before it
task automatic late_ack_wait(input int acks_before, input string what);
  logic [31:0] status;
  wait_deadline = cyc + 12 * FRAME_CYCLES;
  wait_what = {what, ": sleep acknowledgment"};
  while (olt_sleep_acks == acks_before) begin
    sleep_read_status(status);
    if (olt_sleep_acks == acks_before && status[11])
      tb_fail($sformatf("%s: armed flag set in %s before the acknowledgment", what, state.name()));
    wait_cycles(400);
  end
  wait_deadline = 0;
endtask

// The arm goes out once the acknowledgment acts, so the entry follows it by
// the transfer (2 to 4 ticks), and the timed wake by the interval less its
// lead, up to a tick late
task automatic late_ack_check(input longint ack_cycle, input int frames, input string what);
  logic [31:0] status;
  longint entry;
  longint expected;
  real tick_cycles;
  tick_cycles = SLEEP_TICK_CYCLES / (1.0 + 1.0e-6 * rbl_drift_osc_ppm($realtime));
  wait_state(ST_ASLEEP, 4 * FRAME_CYCLES, {what, ": entry after the acknowledgment"});
  @(negedge clk);
  entry = sleep_entry_cycle;
  sleep_read_status(status);
  check(status[11], {what, ": asleep without the armed flag"});
  metric({what, "_ack_to_entry_cycles"}, $sformatf("%0d", entry - ack_cycle));
  check(entry - ack_cycle >= longint'(SLEEP_ARM_TICKS_MIN * tick_cycles) &&
        entry - ack_cycle <= longint'(SLEEP_ARM_TICKS_MAX * tick_cycles) + 64,
        $sformatf("%s: entry %0d cycles after the acknowledgment, the arm takes 3 to 4 ticks", what,
                  entry - ack_cycle));
  sleep_wait_wake(longint'(frames + 2) * FRAME_CYCLES, {what, ": timed wake"});
  check(state == ST_LISTEN, $sformatf("%s: timed wake went to %s", what, state.name()));
  expected = ack_cycle + longint'(frames) * FRAME_CYCLES - longint'(sleep_wake_lead(frames));
  metric({what, "_wake_after_point_cycles"}, $sformatf("%0d", sleep_wake_cycle - expected));
  check(sleep_wake_cycle >= expected - 16 && sleep_wake_cycle <= expected + longint'(tick_cycles) + 32,
        $sformatf("%s: timed wake %0d cycles from the point of an arm made at the acknowledgment", what,
                  sleep_wake_cycle - expected));
  sleep_wait_relock(4 * FRAME_CYCLES, {what, ": relock"});
  sleep_check_interval(frames, what);
  metric({what, "_phase_at_wake_cycles"}, $sformatf("%.1f", sleep_relock_error));
endtask

// Two unanswered sends and a retry interval of 2 frames put the acknowledgment
// more than 3 frames after the aware entry, past the early-wake point that an
// arm made at the entry would have had
task automatic late_ack_start(output longint aware_cycle);
  start_up(.t_hold(0), .t_aware(0), .t_lowpower(3), .retry_interval(2), .retry_limit(3));
  sleep_model_frames();
  reg_write(ADDR_T_LISTEN, 32'd4);
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  olt_allow(3'b111);
  reg_write(ADDR_THRESH_BASE, 32'd100);
  u_olt.ignore_next[REQ_SLEEP] = 2;
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 1));
  wait_state(ST_SLEEP_AWARE, 8 * FRAME_CYCLES, "sleep-aware");
  @(negedge clk);
  aware_cycle = last_state_change_cycle;
endtask

task automatic test_review_late_ack();
  longint aware_cycle;
  longint ack_cycle;
  int acks;
  acks = olt_sleep_acks;
  late_ack_start(aware_cycle);
  late_ack_wait(acks, "late acknowledgment");
  ack_cycle = olt_sleep_ack_cycle;
  metric("aware_to_ack_cycles", $sformatf("%0d", ack_cycle - aware_cycle));
  check(ack_cycle - aware_cycle > 3 * FRAME_CYCLES - longint'(sleep_wake_lead(3)),
        "acknowledgment before the early-wake point of an arm made at the aware entry");
  late_ack_check(ack_cycle, 3, "late_ack");

  // The next interval is armed again from sleep-aware after listen
  wait_state(ST_ASLEEP, 8 * FRAME_CYCLES, "second entry");
  sleep_one_interval(3, "late_ack_second");
  set_occ(0, 16'd200);
  wait_state(ST_ACTIVE_FREE, 40_000, "traffic wake");
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 1));
  clear_occ();
  wait_pwr_settled(40_000);
  finish_control_test();
endtask

// The sleep domain resets after the late acknowledgment, while the arm is
// crossing: no entry on the lost arm, a timebase wake, and a checked sleep on
// the arm made once the core is back and the estimator has locked again
task automatic test_review_late_ack_sleep_reset();
  logic [31:0] data;
  longint aware_cycle;
  longint ack_cycle;
  int acks;
  int unsigned held_visits;
  acks = olt_sleep_acks;
  late_ack_start(aware_cycle);
  late_ack_wait(acks, "late acknowledgment");
  ack_cycle = olt_sleep_ack_cycle;

  // 32 cycles after the acknowledgment the arm is out. The reset is applied
  // just after the next sleep edge, so the core sees at most one edge of the
  // transfer before it.
  wait_cycles(32);
  timebase_disturbed();
  sleep_intervals = 0;
  held_visits = state_visits[ST_ACTIVE_HELD];
  @(posedge sleep_clk);
  metric("ack_to_sleep_reset_cycles", $sformatf("%0d", cyc - ack_cycle));
  #1 sleep_rst_n = 1'b0;
  repeat (2) @(posedge sleep_clk);
  #1 sleep_rst_n = 1'b1;
  wait_deadline = cyc + 200_000;
  wait_what = "timebase wake after the sleep reset";
  wait (state_visits[ST_ACTIVE_HELD] != held_visits);
  wait_deadline = 0;
  check(sleep_intervals == 0, "entered a receiver-off state on the arm lost to the sleep reset");
  wait_cycles(64);
  sleep_peek(ADDR_CAUSE, data);
  check(data[2:0] == CAUSE_TIMEBASE, $sformatf("wake cause %0d after the sleep reset, expected timebase", data[2:0]));
  sleep_read_status(data);
  check(!data[11], "armed flag set after the sleep reset");

  // The engine goes back to sleep-aware by itself once the lock returns
  acks = olt_sleep_acks;
  wait_state(ST_SLEEP_AWARE, 200 * FRAME_CYCLES, "sleep-aware after the sleep reset");
  late_ack_wait(acks, "acknowledgment after the sleep reset");
  late_ack_check(olt_sleep_ack_cycle, 3, "after_sleep_reset");
  check(sleep_intervals == 1, "one receiver-off interval for the arm after the sleep reset");
  set_occ(0, 16'd200);
  wait_state(ST_ACTIVE_FREE, 40_000, "traffic wake");
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 1));
  clear_occ();
  wait_pwr_settled(40_000);
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// Local time wrap, in the test build that starts the local time near it

// Wait until the local time is a given number of cycles before its wrap
task automatic sleep_wait_before_wrap(input longint cycles_before);
  longint to_go;
  to_go = (longint'(1) << 32) - longint'(local_time) - cycles_before;
  if (to_go < 0) tb_fail($sformatf("local time 0x%08h is already within %0d cycles of its wrap", local_time,
                                   cycles_before));
  wait_cycles(to_go);
endtask

task automatic sleep_read_outliers(output logic [31:0] count);
  sleep_peek(ADDR_COUNTER_BASE + 12'(4 * CNT_EST_OUTLIER), count);
endtask

// A cyclic sleep whose receiver-off interval spans the wrap, with the main
// clock off while the receiver is. Then the phase at the wake, the ratio
// after the wake correction (whose frame-grid fold spans the wrap) and a
// second sleep armed after the wrap.
task automatic test_sleep_time_wrap();
  logic [31:0] data;
  logic [31:0] outliers;
  logic [31:0] entry_time;
  logic [31:0] wake_time;
  real ppm;
  sleep_set_osc(-120.0, 0.5);
  sleep_start(.t_lowpower(24), .default_lock(1'b1));
  main_ppm_oos = 80.0;
  sleep_wait_before_wrap(8 * FRAME_CYCLES);
  sleep_ratio_ppm(ppm);
  metric("ratio_ppm_before_sleep", $sformatf("%.3f", ppm));
  sleep_read_outliers(outliers);

  sleep_enter(MODE_CYCLIC, 8 * FRAME_CYCLES, "cyclic entry before the wrap");
  entry_time = local_time;
  sleep_one_interval(24, "interval across the wrap");
  wake_time = local_time;
  $display("receiver off from local time 0x%08h to 0x%08h", entry_time, wake_time);
  check(entry_time > 32'hF000_0000 && wake_time < 32'h1000_0000, "receiver-off interval spans the local time wrap");
  metric("phase_at_wake_cycles", $sformatf("%.1f", sleep_relock_error));

  // The wake correction lands about 106 cycles after the first in-sync strobe
  wait_cycles(2_000);
  sleep_ratio_ppm(ppm);
  metric("ratio_ppm_after_wake", $sformatf("%.3f", ppm));
  check(abs_real(ppm) <= 2.0, $sformatf("ratio %.3f ppm off after the wake across the wrap", ppm));
  sleep_read_status(data);
  check(data[9], "estimator lock kept over the wake across the wrap");

  // A second interval, armed and anchored after the wrap
  wait_state(ST_ASLEEP, 40 * FRAME_CYCLES, "cyclic entry after the wrap");
  sleep_slow_middle(24, main_ppm_oos);
  sleep_one_interval(24, "interval after the wrap");
  metric("phase_at_second_wake_cycles", $sformatf("%.1f", sleep_relock_error));
  sleep_read_outliers(data);
  check(data == outliers, $sformatf("%0d estimator outliers counted across the wrap", data - outliers));
  sleep_peek(ADDR_IRQ_STATUS, data);
  check(!data[IRQ_EST_REINIT], "estimator re-initialized across the wrap");
endtask

// The estimator in sync across the wrap: the error of every frame from 16
// before to 16 after it, no outlier, the lock kept, and the ratio within
// 2 ppm of the truth on both sides
task automatic test_sleep_est_time_wrap();
  logic [31:0] data;
  logic [31:0] outliers;
  logic [31:0] time_prev;
  real ppm;
  int worst_before;
  int worst_after;
  int err;
  bit wrapped;
  sleep_set_osc(75.0, 0.0);
  sleep_start(.t_lowpower(40), .default_lock(1'b1));
  sleep_wait_before_wrap(16 * FRAME_CYCLES + FRAME_CYCLES / 2);
  sleep_ratio_ppm(ppm);
  metric("ratio_ppm_before_wrap", $sformatf("%.3f", ppm));
  check(abs_real(ppm) <= 2.0, $sformatf("ratio %.3f ppm off before the wrap", ppm));
  sleep_read_outliers(outliers);
  worst_before = 0;
  worst_after = 0;
  wrapped = 1'b0;
  time_prev = local_time;
  for (int frame = 0; frame < 32; frame++) begin
    sleep_wait_frames(1);
    repeat (64) @(posedge clk);
    if (local_time < time_prev) wrapped = 1'b1;
    time_prev = local_time;
    sleep_peek(ADDR_EST_ERR, data);
    err = $signed(data);
    err = err < 0 ? -err : err;
    if (!wrapped && err > worst_before) worst_before = err;
    if (wrapped && err > worst_after) worst_after = err;
    if (err > int'(RST_OUTLIER_THRESH))
      tb_fail($sformatf("estimator error %0d cycles at local time 0x%08h, %s the wrap", $signed(data), local_time,
                        wrapped ? "after" : "before"));
  end
  check(wrapped, "local time wrapped during the 32 frames");
  metric("worst_error_before_wrap_cycles", $sformatf("%0d", worst_before));
  metric("worst_error_after_wrap_cycles", $sformatf("%0d", worst_after));
  sleep_read_outliers(data);
  check(data == outliers, $sformatf("%0d estimator outliers counted across the wrap", data - outliers));
  sleep_read_status(data);
  check(data[9], "estimator lock kept across the wrap");
  sleep_peek(ADDR_IRQ_STATUS, data);
  check(!data[IRQ_EST_REINIT], "estimator re-initialized across the wrap");
  sleep_ratio_ppm(ppm);
  metric("ratio_ppm_after_wrap", $sformatf("%.3f", ppm));
  check(abs_real(ppm) <= 2.0, $sformatf("ratio %.3f ppm off after the wrap", ppm));
endtask

// ---------------------------------------------------------------------------
// Power-up with the sleep oscillator starting late

// The main domain comes up and syncs long before the oscillator's first edge,
// with the sleep reset held until two edges after it. Nothing from the core
// may be used before then: no fault, no lock, and cyclic sleep closed. After
// it the block must link, lock and sleep with the phase in target.
task automatic test_sleep_late_osc_start();
  logic [31:0] data;
  real    start_ps;
  longint start_cycle;
  longint release_cycle;
  longint frames_at_start;
  int unsigned aware_visits;
  int unsigned oos_reads;

  // The first edge would come 15 us into the run, so this goes first
  start_ps = 1.5e9;
  u_osc.start_late(start_ps);
  u_osc.set_offset_ppm(-135.0);
  u_osc.set_wander_ppm_per_s(0.8);

  // Main reset released at once, the sleep reset held
  rst_n <= 1'b0;
  sleep_rst_n = 1'b0;
  u_framer.sfc0 = 64'($urandom) << 8;
  repeat (16) @(posedge clk);
  rst_n <= 1'b1;
  release_cycle = cyc;
  u_framer.frame0_ps = $realtime + (4_000.0 + real'($urandom % 4_000) + 0.5) * MAIN_PERIOD_PS;
  sleep_model_frames();
  wait_sync(400_000);
  reg_write(ADDR_T_HOLD, 32'd0);
  reg_write(ADDR_T_AWARE, 32'd1);
  reg_write(ADDR_T_LOWPOWER, 32'd40);
  reg_write(ADDR_T_LISTEN, 32'd4);
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    reg_write(ADDR_TIMEOUT_BASE + 12'(4 * d), 32'd20_000);
    reg_write(ADDR_LOCK_TIME_BASE + 12'(4 * d), 32'd600);
  end
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  olt_allow(3'b110);
  restart_hold();
  reg_write(ADDR_CTRL, sleep_ctrl(1'b1, MODE_CYCLIC));
  aware_visits = state_visits[ST_SLEEP_AWARE];

  // Until the oscillator starts, the main side runs alone
  oos_reads = 0;
  while ($realtime < start_ps - 20.0 * MAIN_PERIOD_PS * SLEEP_TICK_CYCLES / 10.0) begin
    sleep_read_status(data);
    check(!data[12], "timebase fault before the oscillator started");
    check(!data[9], "estimator locked before the oscillator started");
    check(!data[10] || rx_sync === 1'b1, "prediction valid before the oscillator started");
    oos_reads++;
    wait_cycles(FRAME_CYCLES / 4);
  end
  check(u_osc.tick_count == 0, "sleep clock edge before the late start");
  check(state_visits[ST_SLEEP_AWARE] == aware_visits, "cyclic sleep opened before the oscillator started");
  check(state == ST_ACTIVE_FREE, $sformatf("engine in %s before the oscillator started", state.name()));
  check(&pwr_req === 1'b1, "power requests not all up before the oscillator started");
  frames_at_start = u_framer.frames_sent;
  metric("status_reads_before_start", $sformatf("%0d", oos_reads));

  // First edges, then the sleep reset ends
  @(posedge sleep_clk);
  start_cycle = cyc;
  @(posedge sleep_clk);
  #1 sleep_rst_n = 1'b1;
  metric("first_edge_after_main_reset_us", $sformatf("%.1f", real'(start_cycle - release_cycle) / SLEEP_CYCLES_PER_US));

  // Link, lock and a checked cyclic sleep
  wait_state(ST_ASLEEP, 200 * FRAME_CYCLES, "cyclic entry after the late start");
  metric("frames_from_start_to_entry", $sformatf("%0d", u_framer.frames_sent - frames_at_start));
  sleep_slow_middle(40, main_ppm_oos);
  sleep_one_interval(40, "first interval after the late start");
  metric("phase_at_wake_cycles", $sformatf("%.1f", sleep_relock_error));
  sleep_peek(ADDR_COUNTER_BASE + 12'(4 * CNT_OSC_FAULT), data);
  check(data == 0, $sformatf("%0d oscillator faults counted for a late start", data));
  sleep_peek(ADDR_IRQ_STATUS, data);
  check(!data[IRQ_OSC_FAULT], "oscillator fault interrupt for a late start");
endtask

// The crossing tests force flops inside the timebase, so the gate-level
// testbench leaves them out
`ifndef RBL_PSM_NETLIST

// ---------------------------------------------------------------------------
// Crossing reset race: a reset of one domain while a toggle crosses, with the
// other side's view of the out-of-reset flag resolving a cycle late

// The late flags are forced by processes of the sleep monitors
task automatic crossing_core_flag_late(input string what);
  crossing_what = what;
  ->crossing_core_start;
  @(crossing_done);
endtask

task automatic crossing_main_flag_late(input string what);
  crossing_what = what;
  ->crossing_main_start;
  @(crossing_done);
endtask

task automatic crossing_read_entries(output logic [31:0] count);
  sleep_peek(ADDR_COUNTER_BASE + 12'(4 * CNT_ENTRY_CYCLIC), count);
endtask

// After a sleep reset: the timebase wake, no receiver-off state on the lost
// core, the armed flag low and the prediction invalid
task automatic crossing_check_sleep_reset(input int intervals, input logic [31:0] entries,
                                          input int unsigned held_visits, input string what);
  logic [31:0] data;
  wait_deadline = cyc + 200_000;
  wait_what = {what, ": timebase wake"};
  while (state_visits[ST_ACTIVE_HELD] == held_visits) @(posedge clk);
  wait_deadline = 0;
  wait_cycles(64);
  check(sleep_intervals == intervals, $sformatf("%s: %0d receiver-off entries after the sleep reset", what,
                                                sleep_intervals - intervals));
  crossing_read_entries(data);
  check(data == entries, $sformatf("%s: cyclic entry count %0d, %0d before the reset", what, data, entries));
  sleep_read_status(data);
  check(!data[11], {what, ": armed flag set after the sleep reset"});
  check(pred_valid === 1'b0 || rx_sync === 1'b1, {what, ": prediction valid after the sleep reset"});
  sleep_peek(ADDR_CAUSE, data);
  check(data[2:0] == CAUSE_TIMEBASE, $sformatf("%s: wake cause %0d, expected timebase", what, data[2:0]));
endtask

// Three rounds, each followed by a checked sleep. The sleep domain resets
// while an arm leaves the main side towards a core that acknowledged the one
// before, then while the main side holds an acknowledged snapshot, and the
// main domain resets once the core has acknowledged an arm. In each round the
// cleared toggle differs from the other side's own, so it would read as a
// transfer or an acknowledgment if it arrived before the flag.
task automatic test_sleep_crossing_late_flag();
  logic [31:0] entries;
  int intervals;
  int unsigned held_visits;
  sleep_set_osc(70.0, 0.0);
  sleep_start(.t_lowpower(40));
  sleep_enter(MODE_CYCLIC, 4_000_000, "cyclic entry");
  sleep_slow_middle(40, main_ppm_oos);
  sleep_one_interval(40, "first interval");

  // Sleep reset, arm crossing
  wait (u_dut.u_timebase.u_arm_xfer.req_r === 1'b1);
  intervals = sleep_intervals;
  crossing_read_entries(entries);
  wait (u_dut.u_timebase.u_arm_xfer.req_r === 1'b0 && u_dut.u_timebase.u_arm_xfer.ack_r === 1'b1);
  check(state == ST_SLEEP_AWARE, $sformatf("arm crossing in %s, not sleep-aware", state.name()));
  held_visits = state_visits[ST_ACTIVE_HELD];
  #1 sleep_rst_n = 1'b0;
  @(posedge sleep_clk);
  crossing_core_flag_late("sleep reset mid-arm");
  @(posedge sleep_clk);
  #1 sleep_rst_n = 1'b1;
  crossing_check_sleep_reset(intervals, entries, held_visits, "sleep reset mid-arm");
  wait_state(ST_ASLEEP, 200 * FRAME_CYCLES, "cyclic entry after the sleep reset mid-arm");
  sleep_slow_middle(40, main_ppm_oos);
  sleep_one_interval(40, "interval after the sleep reset mid-arm");
  check(sleep_intervals == intervals + 1, "one interval after the sleep reset mid-arm");
  metric("phase_after_sleep_reset_mid_arm", $sformatf("%.1f", sleep_relock_error));

  // Sleep reset, snapshot crossing
  wait_state(ST_ASLEEP, 40 * FRAME_CYCLES, "cyclic entry before the snapshot round");
  wait_cycles(4);
  intervals = sleep_intervals;
  crossing_read_entries(entries);
  wait (u_dut.u_timebase.u_snap_xfer.ack_r === 1'b0);
  wait (u_dut.u_timebase.u_snap_xfer.ack_r === 1'b1);
  check(state == ST_ASLEEP, $sformatf("snapshot taken in %s, not asleep", state.name()));
  held_visits = state_visits[ST_ACTIVE_HELD];
  #1 sleep_rst_n = 1'b0;
  @(posedge sleep_clk);
  crossing_core_flag_late("sleep reset mid-snapshot");
  @(posedge sleep_clk);
  #1 sleep_rst_n = 1'b1;
  crossing_check_sleep_reset(intervals, entries, held_visits, "sleep reset mid-snapshot");
  wait_state(ST_ASLEEP, 200 * FRAME_CYCLES, "cyclic entry after the sleep reset mid-snapshot");
  sleep_slow_middle(40, main_ppm_oos);
  sleep_one_interval(40, "interval after the sleep reset mid-snapshot");
  check(sleep_intervals == intervals + 1, "one interval after the sleep reset mid-snapshot");
  metric("phase_after_sleep_reset_mid_snapshot", $sformatf("%.1f", sleep_relock_error));

  // Main reset, arm crossing
  wait (u_dut.u_timebase.u_arm_xfer.ack_r === 1'b0);
  wait (u_dut.u_timebase.u_arm_xfer.ack_r === 1'b1);
  check(u_dut.u_timebase.u_arm_xfer.req_r === 1'b1, "main request toggle low when the core acknowledged");
  intervals = sleep_intervals;
  main_reset(100);
  crossing_main_flag_late("main reset mid-arm");
  check(state == ST_ACTIVE_HELD, "engine restarts in active-held");
  wait_sync(400_000);
  reg_write(ADDR_T_HOLD, 32'd0);
  reg_write(ADDR_T_AWARE, 32'd1);
  reg_write(ADDR_T_LOWPOWER, 32'd40);
  reg_write(ADDR_T_LISTEN, 32'd4);
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    reg_write(ADDR_TIMEOUT_BASE + 12'(4 * d), 32'd20_000);
    reg_write(ADDR_LOCK_TIME_BASE + 12'(4 * d), 32'd600);
  end
  reg_write(ADDR_EST_LOCK, 32'h0002_0008);
  olt_allow(3'b110);
  check(sleep_intervals == intervals, "receiver-off state after the main reset before sleep was enabled");
  sleep_intervals = 0;
  sleep_enter(MODE_CYCLIC, 8_000_000, "cyclic entry after the main reset mid-arm");
  sleep_slow_middle(40, main_ppm_oos);
  sleep_one_interval(40, "interval after the main reset mid-arm");
  check(sleep_intervals == 1, "one interval for one arm after the main reset mid-arm");
  metric("phase_after_main_reset_mid_arm", $sformatf("%.1f", sleep_relock_error));
endtask

`endif  // RBL_PSM_NETLIST

// ---------------------------------------------------------------------------
// Early-wake point inside the catch-up. Watchful sleep with T_SLEEP 2, and
// receive-path lock times chosen so that the point lies 1 to 8 ticks after
// the arm's reference tick. The arm goes out at the frame strobe that ends the
// listen window, two cycles after the frame sync, and lands on the last
// sleep-clock edge before the watch-off entry. The core must fire at the
// first tick after R whose count since R times the ratio reaches the point,
// and never on or before the landing tick.

// Load the true ratio now, so the wake follows the point alone
task automatic early_load_true_ratio();
  real ratio;
  longint fixed;
  ratio = rbl_drift_true_ratio($realtime);
  fixed = longint'(ratio * 4294967296.0);
  reg_write(ADDR_RATIO_INT, 32'(fixed >> 32));
  reg_write(ADDR_RATIO_FRAC, fixed[31:0]);
  reg_write(ADDR_RATIO_LOAD, 32'h1);
endtask

// Receive-path lock times summing to about the given cycles; returns the sum
task automatic early_set_lock(input int total, output int programmed);
  int rx_domains;
  int each;
  rx_domains = 0;
  for (int d = 0; d < NUM_DOMAINS; d++) if (DOMAIN_KIND[d] != DK_TX) rx_domains++;
  each = total / rx_domains;
  programmed = 0;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    if (DOMAIN_KIND[d] != DK_TX) begin
      reg_write(ADDR_LOCK_TIME_BASE + 12'(4 * d), 32'(each));
      programmed += each;
    end
  end
endtask

// Index of the last sleep-clock edge in a cycle before the given one
function automatic int early_edge_before(input longint cycle);
  for (int i = early_edges.size() - 1; i >= 0; i--) if (early_edges[i] < cycle) return i;
  return -1;
endfunction

task automatic early_check_round(input int frames, input int lock_sum, input real ratio, input string what,
                                 inout int offset_seen, inout int checked);
  longint arm;
  longint point;
  int reference;
  int landing;
  int fired;
  int ticks;
  int expected;
  int offset;
  real reach;

  // point in cycles after the reference stamp, from the specification's terms
  arm = early_arm_frame + 2;
  reference = early_edge_before(arm - 2);
  landing = early_edge_before(early_entry_cycle);
  fired = early_edge_before(early_wake_cycle);
  if (reference < 0 || landing < reference || fired < 0)
    tb_fail($sformatf("%s: sleep-clock edges not recorded around the arm and the wake", what));
  point = longint'(frames) * FRAME_CYCLES + (arm - (early_edges[reference] + 3)) + 3 - longint'($floor(ratio)) - 1 -
          longint'(lock_sum) - longint'(frames * int'(RST_DRIFT_GUARD) / 256) - 1;
  ticks = 1;
  while (real'(ticks) * ratio < real'(point)) ticks++;
  expected = reference + ticks > landing ? reference + ticks : landing + 1;
  offset = int'(early_wake_cycle - early_edges[fired]);
  reach = real'(point) / ratio;
  $display("%s: arm at %0d, reference edge at %0d, landing on R + %0d, point %0d cycles (%.3f ticks) after R", what,
           arm, early_edges[reference], landing - reference, point, reach);
  $display("%s: fire expected on R + %0d, watch-on at %0d, %0d cycles after the edge of R + %0d", what,
           expected - reference, early_wake_cycle, offset, fired - reference);

  // a point within a few cycles of a tick boundary could go either way
  if (abs_real(reach - $floor(reach + 0.5)) * ratio < 8.0) begin
    $display("%s: point too close to a tick to judge, round not counted", what);
    return;
  end
  checked++;
  metric($sformatf("%s_point_ticks", what), $sformatf("%.3f", reach));
  metric($sformatf("%s_fired_tick", what), $sformatf("%0d", fired - reference));
  check(fired == expected, $sformatf("%s: timed wake on tick R + %0d, the point %.3f ticks after R gives R + %0d", what,
                                     fired - reference, reach, expected - reference));
  check(offset >= 1 && offset <= 8, $sformatf("%s: watch-on %0d cycles after the sleep-clock edge", what, offset));
  if (offset_seen < 0) offset_seen = offset;
  check(offset == offset_seen, $sformatf("%s: watch-on %0d cycles after the sleep-clock edge, %0d in the first round",
                                         what, offset, offset_seen));
endtask

task automatic test_sleep_early_point();
  int frames = 2;
  int offset_seen = -1;
  int checked = 0;
  int lock_sum;
  real ratio;
  real osc_ppm;
  real targets[12];
  osc_ppm = real'($urandom_range(0, 280)) - 140.0;
  sleep_set_osc(osc_ppm, 0.0);
  sleep_start(.t_lowpower(1000), .t_listen(4), .t_sleep(frames));
  reg_write(ADDR_EST_LOCK, (32'd2 << 16) | 32'd30);
  early_load_true_ratio();
  port_wait_lock(4_000_000, "estimator lock");
  early_collect = 1'b1;
  sleep_enter(MODE_WATCH, 8 * FRAME_CYCLES, "watchful entry");
  sleep_wait_wake(longint'(frames + 4) * FRAME_CYCLES, "first timed wake");

  // Lock times for points about 0.5 to 7.5 ticks after R, then four more
  // across the ticks right after the landing, where the catch-up still runs.
  // The arm's cycle within its tick moves each point by up to half a tick.
  targets = '{0.5, 1.5, 2.5, 3.5, 4.5, 5.5, 6.5, 7.5, 4.25, 4.75, 5.25, 5.75};
  foreach (targets[round]) begin
    string what;
    what = $sformatf("point_%0d", round + 1);
    early_set_lock(136_514 + 9_492 - int'(targets[round] * SLEEP_TICK_CYCLES), lock_sum);
    sleep_wait_relock(8 * FRAME_CYCLES, {what, ": relock"});
    wait_cycles(2_000);
    sleep_read_ratio(ratio);
    wait_state(ST_WATCH_OFF, 12 * FRAME_CYCLES, {what, ": watch-off"});
    sleep_wait_wake(longint'(frames + 4) * FRAME_CYCLES, {what, ": timed wake"});
    @(negedge clk);
    check(state == ST_WATCH_ON, $sformatf("%s: timed wake went to %s", what, state.name()));
    early_check_round(frames, lock_sum, ratio, what, offset_seen, checked);
  end
  metric("rounds_checked", $sformatf("%0d", checked));
  metric("watch_on_cycles_after_edge", $sformatf("%0d", offset_seen));
  check(checked >= 10, $sformatf("%0d of 12 rounds could be judged", checked));
endtask

task automatic run_sleep_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "sleep_cyclic": test_sleep_cyclic();
    "sleep_200ms_pos150": test_sleep_200ms(150.0, -100.0);
    "sleep_200ms_neg150": test_sleep_200ms(-150.0, 100.0);
    "sleep_sfc_wrap": test_sleep_sfc_wrap();
    "sleep_osc_dies": test_sleep_osc_dies();
    "sleep_osc_recovery": test_sleep_osc_recovery();
    "sleep_watchful": test_sleep_watchful();
    "sleep_after_reset_pos150": test_sleep_after_reset(150.0);
    "sleep_after_reset_neg150": test_sleep_after_reset(-150.0);
    "sleep_main_error": test_sleep_main_error();
    "sleep_reset_sleep_mid_sleep": test_sleep_reset_sleep(1'b0);
    "sleep_reset_sleep_mid_arm": test_sleep_reset_sleep(1'b1);
    "sleep_reset_main_mid_sleep": test_sleep_reset_main(2000);
    "sleep_reset_main_short": test_sleep_reset_main(100);
    "sleep_est_settle_pos150": test_sleep_est_settle(150.0, -50.0);
    "sleep_est_settle_neg150": test_sleep_est_settle(-150.0, 50.0);
    "sleep_osc_stop_wake": test_sleep_osc_stop_wake();
    "ctl_review_late_ack_sleep_reset": test_review_late_ack_sleep_reset();
    "sleep_time_wrap": test_sleep_time_wrap();
    "sleep_est_time_wrap": test_sleep_est_time_wrap();
    "sleep_late_osc_start": test_sleep_late_osc_start();
`ifndef RBL_PSM_NETLIST
    "sleep_crossing_late_flag": test_sleep_crossing_late_flag();
`endif
    "sleep_after_reset_pos20": test_sleep_after_reset(20.0);
    "sleep_after_reset_neg20": test_sleep_after_reset(-20.0);
    "sleep_after_reset_pos3": test_sleep_after_reset(3.0);
    "sleep_early_point": test_sleep_early_point();
    default: known = 1'b0;
  endcase
endtask
