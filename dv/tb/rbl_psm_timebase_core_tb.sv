`timescale 1ps / 1fs

// Unit testbench of the sleep timebase core
module rbl_psm_timebase_core_tb
  import rbl_psm_pkg::*;
  import rbl_psm_drift_pkg::*;
#(
    parameter int FRAC_WIDTH = 32
);

  localparam int WAKE_W = 33;
  localparam int PHASE_FW = PHASE_W + FRAC_WIDTH;
  localparam int RATIO_FW = RATIO_INT_W + FRAC_WIDTH;
  localparam int TICKS_200MS = 6554;
  localparam int FRAMES_200MS = 1600;
  localparam real PHASE_TARGET = 622.0;
  localparam int RX_DOMAINS = 4;

  // Sleep clock and the core
  logic                sleep_clk;
  logic                rst_n;
  logic                up;
  logic                main_up;
  logic                main_seen;
  logic                rx_sync;
  logic                arm_valid;
  logic                arm_wake_en;
  logic [  WAKE_W-1:0] arm_wake;
  logic [  TICK_W-1:0] arm_tick;
  logic                arm_anchor_valid;
  logic [   SFC_W-1:0] arm_sfc;
  logic [PHASE_FW-1:0] arm_phase;
  logic [RATIO_FW-1:0] arm_ratio;
  logic                snap_valid;
  logic                snap_ready;
  logic [  TICK_W-1:0] snap_tick;
  logic [   SFC_W-1:0] snap_sfc;
  logic [PHASE_FW-1:0] snap_phase;
  logic [  TICK_W-1:0] tick_gray;
  logic                wake;

  rbl_psm_sleep_osc osc (.o_clk(sleep_clk));

  rbl_psm_timebase_core #(
      .FRAC_WIDTH(FRAC_WIDTH),
      .WAKE_W    (WAKE_W)
  ) dut (
      .i_clk             (sleep_clk),
      .i_rst_n           (rst_n),
      .o_up              (up),
      .i_main_up         (main_up),
      .o_main_seen       (main_seen),
      .i_rx_sync         (rx_sync),
      .i_arm_valid       (arm_valid),
      .i_arm_wake_en     (arm_wake_en),
      .i_arm_wake        (arm_wake),
      .i_arm_tick        (arm_tick),
      .i_arm_anchor_valid(arm_anchor_valid),
      .i_arm_sfc         (arm_sfc),
      .i_arm_phase       (arm_phase),
      .i_arm_ratio       (arm_ratio),
      .o_snap_valid      (snap_valid),
      .i_snap_ready      (snap_ready),
      .o_snap_tick       (snap_tick),
      .o_snap_sfc        (snap_sfc),
      .o_snap_phase      (snap_phase),
      .o_tick_gray       (tick_gray),
      .o_wake            (wake)
  );

  // Test state
  string              test_name;
  int unsigned        seed;
  drift_random        rng;
  int                 errors = 0;
  real                start_wall;

  // Oscillator edge of each tick count value, and what the monitor saw
  longint             edge_of_count               [65536];
  logic        [15:0] count_now;
  longint             negedges = 0;
  longint             wake_edge = -1;
  logic        [15:0] wake_count;
  bit                 wake_seen = 1'b0;
  int                 wake_rises = 0;
  bit                 snap_in_reset = 1'b0;
  bit                 snap_while_main_down = 1'b0;
  bit                 main_seen_low = 1'b0;
  bit                 sfc_wrapped = 1'b0;
  int                 main_down_edges = 0;
  int                 snap_ready_percent = 100;

  // Snapshots taken at the next edge
  typedef struct {
    logic [15:0] tick;
    longint      sfc;
    longint      phase;
    longint      osc_edge;
  } snapshot_t;
  snapshot_t        snapshots              [$];

  // Anchor of the current arm, as the testbench gave it
  logic      [15:0] anchor_count;
  longint           anchor_edge;
  longint           anchor_phase;
  longint           anchor_sfc;
  longint           anchor_ratio;
  real              anchor_error;
  real              arm_ratio_cycles;
  longint           arm_wake_cycles;

  // Results
  real              worst_error = 0.0;
  real              worst_wake_error = 0.0;
  int               checked_snapshots = 0;

  task automatic fail(input string reason);
    errors++;
    $display("ERROR %0t %s", $time, reason);
  endtask

  // Oscillator segments into the drift model
  initial begin
    if (rbl_drift_self_check() != 0) fail("drift model self-check");
    rbl_drift_reset();
    void'(rbl_drift_osc_segment(0.0, 0.5, 0.0, 0.0, 1));
    forever begin
      @(osc.seg_changed);
      if (rbl_drift_osc_segment(
              osc.seg_start_ps, osc.seg_phase, osc.seg_ppm, osc.seg_wander, int'(osc.seg_running)
          ) < 0)
        fail("drift model refused an oscillator segment");
    end
  end

  // The oscillator's edges must agree with the model's tick times
  initial begin
    forever begin
      @(osc.rise);
      if (abs_real(osc.last_rise_ps - rbl_drift_tick_time(osc.tick_count)) > 1.0e-3)
        fail($sformatf(
             "oscillator edge %0d at %.4f ps, model says %.4f ps",
             osc.tick_count,
             osc.last_rise_ps,
             rbl_drift_tick_time(
                 osc.tick_count
             )
             ));
    end
  end

  // Monitor, between edges where every output is stable
  initial begin
    logic [15:0] last_count;
    last_count = 16'hFFFF;
    forever begin
      @(negedge sleep_clk);
      negedges++;
      count_now = gray_to_binary(tick_gray);
      if (count_now !== last_count) edge_of_count[count_now] = osc.tick_count;
      last_count = count_now;
      if (wake === 1'b1 && !wake_seen) begin
        wake_seen  = 1'b1;
        wake_edge  = osc.tick_count;
        wake_count = count_now;
        wake_rises++;
      end
      if (!rst_n && snap_valid === 1'b1) snap_in_reset = 1'b1;
      main_down_edges = main_up ? 0 : main_down_edges + 1;
      if (main_seen === 1'b0) main_seen_low = 1'b1;
      if (main_down_edges >= 3 && snap_valid === 1'b1) snap_while_main_down = 1'b1;
      if (snap_valid === 1'b1 && snap_ready === 1'b1 && rst_n) begin
        snapshot_t snap;
        snap.tick = snap_tick;
        snap.sfc = longint'(snap_sfc);
        snap.phase = longint'(snap_phase);
        snap.osc_edge = osc.tick_count + 1;
        snapshots.push_back(snap);
      end
      snap_ready = (rng.range(1, 100) <= snap_ready_percent);
    end
  end

  // Drive helpers, all at the falling edge
  task automatic wait_edges(input int count);
    repeat (count) @(negedge sleep_clk);
  endtask

  // Sleep reset from a falling edge; every output must drop at the first
  // edge in reset
  task automatic reset_core(input int cycles);
    rst_n = 1'b0;
    wait_edges(1);
    if (up !== 1'b0) fail("out-of-reset flag high in reset");
    if (wake !== 1'b0) fail("timed wake high in reset");
    if (snap_valid !== 1'b0) fail("snapshot offered in reset");
    wait_edges(cycles - 1);
    rst_n = 1'b1;
  endtask

  task automatic wait_up(input int limit);
    int waited = 0;
    while (!(up === 1'b1 && main_seen === 1'b1) && waited < limit) begin
      wait_edges(1);
      waited++;
    end
    if (!(up === 1'b1 && main_seen === 1'b1)) fail("core not up with the main flag seen");
  endtask

  // Arm the core with the anchor the main side would send: the reference tick
  // a few counts back, the true SFC, the true phase at that tick cut to whole
  // cycles as the stamps are, and the model's ratio off by ratio_ppm. Called
  // at a falling edge, it offers the transfer in the cycle that follows.
  task automatic arm_core(input longint wake_cycles, input bit wake_en, input bit anchor,
                          input int back, input real ratio_ppm);
    real    tick_ps;
    real    true_phase;
    logic [15:0] reference;
    #1;
    reference = count_now - 16'(back);
    tick_ps = rbl_drift_tick_time(edge_of_count[reference]);
    true_phase = rbl_drift_phase_at(tick_ps);
    if (anchor) begin
      anchor_count = reference;
      anchor_edge = edge_of_count[reference];
      anchor_phase = rbl_drift_cycles_to_fixed($floor(true_phase), FRAC_WIDTH);
      anchor_sfc = rbl_drift_sfc_at(tick_ps);
      arm_ratio_cycles = rbl_drift_true_ratio(tick_ps) * (1.0 + 1.0e-6 * ratio_ppm);
      anchor_ratio = rbl_drift_cycles_to_fixed(arm_ratio_cycles, FRAC_WIDTH);
      arm_ratio_cycles = rbl_drift_fixed_to_cycles(anchor_ratio, FRAC_WIDTH);
      anchor_error = $floor(true_phase) - true_phase;
    end
    arm_wake_cycles = wake_cycles;
    arm_valid = 1'b1;
    arm_wake_en = wake_en;
    arm_wake = WAKE_W'(wake_cycles);
    arm_tick = reference;
    arm_anchor_valid = anchor;
    arm_sfc = SFC_W'(anchor_sfc);
    arm_phase = PHASE_FW'(anchor_phase);
    arm_ratio = RATIO_FW'(anchor_ratio);
    wake_seen = 1'b0;
    if (anchor) snapshots.delete();
    @(negedge sleep_clk);
    arm_valid = 1'b0;
    arm_wake_en = 1'b0;
    arm_anchor_valid = 1'b0;
  endtask

  // Early-wake point of an interval, as the main side computes it with the
  // register defaults
  function automatic longint wake_point(input int frames);
    longint interval = longint'(frames) * FRAME_CYCLES;
    longint lock = longint'(RX_DOMAINS) * longint'(RST_LOCK_TIME);
    longint guard = (longint'(frames) * longint'(RST_DRIFT_GUARD)) >>> 8;
    return interval - lock - guard - longint'($ceil(NOMINAL_RATIO));
  endfunction

  // Check one snapshot: exact against the accumulator law, then in true time
  // against the drift model
  task automatic check_snapshot(input snapshot_t snap, output real error);
    longint ticks;
    longint phase_expected;
    longint sfc_expected;
    real    snap_ps;
    real    expected_error;
    ticks = longint'(16'(snap.tick - anchor_count));
    rbl_drift_fixed_advance(anchor_phase, anchor_sfc, anchor_ratio, ticks, FRAC_WIDTH,
                            phase_expected, sfc_expected);
    if (snap.phase != phase_expected || snap.sfc != sfc_expected)
      fail($sformatf(
           "snapshot at tick %0d: SFC %0d phase %h, expected SFC %0d phase %h",
           snap.tick,
           snap.sfc,
           snap.phase,
           sfc_expected,
           phase_expected
           ));
    snap_ps = rbl_drift_tick_time(edge_of_count[snap.tick]);
    error =
        rbl_drift_phase_error(snap.sfc, rbl_drift_fixed_to_cycles(snap.phase, FRAC_WIDTH), snap_ps);
    if (snap.sfc < anchor_sfc) sfc_wrapped = 1'b1;
    expected_error = anchor_error + rbl_drift_sleep_error(
        anchor_edge, edge_of_count[snap.tick] - anchor_edge, arm_ratio_cycles);
    if (abs_real(error - expected_error) > 0.01)
      fail($sformatf(
           "snapshot at tick %0d: phase error %.4f cycles, model expects %.4f",
           snap.tick,
           error,
           expected_error
           ));
    checked_snapshots++;
  endtask

  // Sleep of a given length in ticks after the arm, checking every snapshot,
  // the snapshot spacing and the timed wake
  task automatic sleep_and_check(input int ticks, input bit spacing, output real wake_error,
                                 output real worst);
    int     expected_wake;
    longint last_tick;
    real    error;
    bit     wake_checked;
    wake_error = 0.0;
    worst = 0.0;
    wake_checked = 1'b0;
    last_tick = -1;
    rx_sync = 1'b0;
    expected_wake = int'($ceil(real'(arm_wake_cycles) / arm_ratio_cycles));
    while (16'(count_now - anchor_count) < 16'(ticks + 8) ||
           (!wake_checked && 16'(count_now - anchor_count) < 16'(ticks + 64))) begin
      wait_edges(1);
      while (snapshots.size() > 0) begin
        snapshot_t snap = snapshots.pop_front();
        check_snapshot(snap, error);
        if (abs_real(error) > abs_real(worst)) worst = error;
        if (spacing && last_tick >= 0 && 16'(snap.tick - 16'(last_tick)) > 16'd8)
          fail($sformatf("snapshots %0d ticks apart", 16'(snap.tick - 16'(last_tick))));
        last_tick = snap.tick;
        if (wake_seen && !wake_checked && 16'(snap.tick - wake_count) < 16'h8000) begin
          wake_error   = error;
          wake_checked = 1'b1;
        end
      end
    end
    if (!wake_seen) fail("no timed wake");
    else begin
      int seen = int'(16'(wake_count - anchor_count));
      if (seen < expected_wake - 1 || seen > expected_wake + 1)
        fail($sformatf("timed wake %0d ticks after the reference, expected %0d", seen, expected_wake
             ));
    end
    if (!wake_checked) fail("no snapshot at or after the timed wake");
    if (last_tick < 0) fail("no snapshot during the sleep");
    rx_sync = 1'b1;
  endtask

  // Snapshots must stop once the receiver is back in sync
  task automatic check_snapshots_stop();
    wait_edges(4);
    snapshots.delete();
    wait_edges(16);
    if (snapshots.size() != 0)
      fail($sformatf("%0d snapshots after the receiver regained sync", snapshots.size()));
    snapshots.delete();
  endtask

  // Set the oscillator, and let the setting land before any anchor refers
  // to a tick
  task automatic set_osc(input real ppm, input real wander);
    osc.set_offset_ppm(ppm);
    osc.set_wander_ppm_per_s(wander);
    wait_edges(8);
  endtask

  // Tests

  task automatic test_sweep_200ms();
    real sweep_start;
    int  sleeps = 0;
    sweep_start = rbl_drift_wall_seconds();
    for (int offset = -150; offset <= 150; offset += 25) begin
      for (int wander_sign = -1; wander_sign <= 1; wander_sign += 2) begin
        for (int ratio_sign = -1; ratio_sign <= 1; ratio_sign += 2) begin
          real wake_error;
          real worst;
          real bound;
          set_osc(real'(offset), real'(wander_sign));
          snap_ready_percent = (sleeps % 2 == 0) ? 100 : 70;
          arm_core(wake_point(FRAMES_200MS), 1'b1, 1'b1, rng.range(0, 3), 2.0 * ratio_sign);
          sleep_and_check(TICKS_200MS, snap_ready_percent == 100, wake_error, worst);
          bound = rbl_drift_wake_bound(real'(TICKS_200MS), 2.0, 1.0);
          $display(
              "sweep offset %0d ppm wander %0d ppm/s ratio %0d ppm: wake error %.1f cycles, worst %.1f, bound %.1f",
              offset, wander_sign, 2 * ratio_sign, wake_error, worst, bound);
          if (abs_real(worst) > PHASE_TARGET)
            fail($sformatf("phase error %.1f cycles over the 622-cycle target", worst));
          if (abs_real(worst) > bound)
            fail($sformatf("phase error %.1f cycles over the model bound %.1f", worst, bound));
          if (abs_real(worst) > abs_real(worst_error)) worst_error = worst;
          if (abs_real(wake_error) > abs_real(worst_wake_error)) worst_wake_error = wake_error;
          check_snapshots_stop();
          sleeps++;
        end
      end
    end
    $display("METRIC %s sleeps %0d", test_name, sleeps);
    $display("METRIC %s worst_phase_cycles %.1f", test_name, abs_real(worst_error));
    $display("METRIC %s worst_phase_us %.3f", test_name, abs_real(worst_error) / CYCLES_PER_US);
    $display("METRIC %s worst_wake_phase_cycles %.1f", test_name, abs_real(worst_wake_error));
    $display("METRIC %s sweep_run_time_s %.2f", test_name, rbl_drift_wall_seconds() - sweep_start);
  endtask

  task automatic test_sfc_wrap();
    real wake_error;
    real worst;
    set_osc(-120.0, 1.0);
    // Frames numbered so that the count wraps about 100 frames into the sleep
    rbl_drift_frames($realtime - rng.uniform(0.0, 125.0e6), (longint'(1) << SFC_W) - 100);
    arm_core(wake_point(FRAMES_200MS), 1'b1, 1'b1, 1, 2.0);
    if (anchor_sfc < (longint'(1) << SFC_W) - 101)
      fail($sformatf("anchor SFC %0d not near the wrap", anchor_sfc));
    sfc_wrapped = 1'b0;
    sleep_and_check(TICKS_200MS, 1'b0, wake_error, worst);
    if (!sfc_wrapped) fail("no snapshot after the SFC wrapped");
    if (abs_real(worst) > PHASE_TARGET)
      fail($sformatf("phase error %.1f cycles across the wrap", worst));
    $display("METRIC %s worst_phase_cycles %.1f", test_name, abs_real(worst));
    check_snapshots_stop();
  endtask

  // After a loss of the target, nothing may fire or be offered until a new arm
  task automatic expect_idle(input int ticks, input string when);
    int snaps;
    snapshots.delete();
    wake_seen = 1'b0;
    wait_edges(ticks);
    snaps = snapshots.size();
    if (wake_seen) fail($sformatf("timed wake %s without a new arm", when));
    if (snaps != 0) fail($sformatf("%0d snapshots %s without a new arm", snaps, when));
    snapshots.delete();
  endtask

  // A short checked sleep, armed in the first cycle the core can take it
  task automatic sleep_after_reset(input string when);
    real wake_error;
    real worst;
    arm_core(wake_point(160), 1'b1, 1'b1, 0, -2.0);
    sleep_and_check(655, 1'b0, wake_error, worst);
    if (abs_real(worst) > PHASE_TARGET)
      fail($sformatf("phase error %.1f cycles on the first sleep %s", worst, when));
    check_snapshots_stop();
  endtask

  task automatic test_sleep_reset_mid_sleep();
    // The target is lost: nothing fires where the old one would have
    set_osc(75.0, -1.0);
    arm_core(wake_point(FRAMES_200MS), 1'b1, 1'b1, 2, 0.0);
    rx_sync = 1'b0;
    wait_edges(3000);
    reset_core(3);
    expect_idle(TICKS_200MS - 3000 + 200, "after a sleep reset mid-sleep");
    // Reset again mid-sleep and arm in the first cycle the core is back
    wait_up(8);
    arm_core(wake_point(FRAMES_200MS), 1'b1, 1'b1, 1, 0.0);
    wait_edges(1000);
    reset_core(2);
    wait_up(8);
    sleep_after_reset("after a sleep reset mid-sleep");
    if (snap_in_reset) fail("snapshot offered in reset");
  endtask

  task automatic test_sleep_reset_mid_arm();
    set_osc(-75.0, 1.0);
    rx_sync = 1'b0;
    // Reset lands on the arm transfer itself, which must not complete
    for (int round = 0; round < 2; round++) begin
      fork
        arm_core(wake_point(160), 1'b1, 1'b1, 1, 0.0);
        reset_core(2 + round);
      join
      if (round == 0) expect_idle(800, "after a sleep reset mid-arm");
    end
    wait_up(8);
    sleep_after_reset("after a sleep reset mid-arm");
    if (snap_in_reset) fail("snapshot offered in reset");
  endtask

  // Main reset seen as a drop of the synchronized main flag, for one sleep
  // cycle (a short reset that happened to be sampled) and for several
  task automatic main_drop(input int cycles);
    set_osc(140.0, 1.0);
    arm_core(wake_point(FRAMES_200MS), 1'b1, 1'b1, 1, 0.0);
    rx_sync = 1'b0;
    wait_edges(2000);
    main_seen_low = 1'b0;
    main_up = 1'b0;
    wait_edges(cycles);
    main_up = 1'b1;
  endtask

  task automatic test_main_reset();
    for (int round = 0; round < 2; round++) begin
      int cycles = (round == 0) ? 1 : 6;
      string when = $sformatf("after a main flag drop of %0d cycles", cycles);
      main_drop(cycles);
      expect_idle(TICKS_200MS - 2000 + 200, when);
      if (!main_seen_low) fail($sformatf("seen flag never low %s", when));
      if (snap_while_main_down) fail("snapshot offered while the main side was down");
      // Again, then arm in the first cycle the seen flag is back
      main_drop(cycles);
      wait_up(8);
      sleep_after_reset(when);
    end
  endtask

  task automatic test_osc_stop();
    real    wake_error;
    real    worst;
    logic [15:0] frozen;
    real    stop_ps;
    real    model_shift;
    set_osc(-30.0, 0.0);
    arm_core(wake_point(FRAMES_200MS), 1'b1, 1'b1, 1, 0.0);
    rx_sync = 1'b0;
    wait_edges(2000);
    frozen = count_now;
    osc.stop();
    stop_ps = $realtime;
    #(3.0e9);
    if (gray_to_binary(tick_gray) > frozen + 16'd1)
      fail("tick count moved with the oscillator stopped");
    frozen = gray_to_binary(tick_gray);
    osc.restart();
    wait_edges(2);
    if (16'(count_now - frozen) > 16'd2) fail("tick count jumped at the restart");
    // The prediction goes on counting ticks, so it falls behind true time by
    // the stop; the model says how far, and the core must match it exactly
    sleep_and_check(TICKS_200MS, 1'b0, wake_error, worst);
    model_shift = 3.0e9 / MAIN_PERIOD_PS;
    if (wake_error > -0.9 * model_shift || wake_error < -1.1 * model_shift - 700.0)
      fail($sformatf(
           "phase error %.1f after a 3 ms stop, model shift %.1f", wake_error, -model_shift));
    $display("METRIC %s phase_after_stop_cycles %.1f", test_name, wake_error);
    check_snapshots_stop();
  endtask

  task automatic test_short_interval();
    real error;
    set_osc(10.0, 0.0);
    // A zero early-wake point fires at once
    arm_core(0, 1'b1, 1'b1, 1, 0.0);
    rx_sync = 1'b0;
    wait_edges(4);
    if (!wake_seen) fail("zero early-wake point did not fire within 4 ticks");
    // An anchor alone moves the prediction and arms nothing
    arm_core(wake_point(10), 1'b0, 1'b1, 1, 1.0);
    wake_seen = 1'b0;
    snapshots.delete();
    wait_edges(200);
    if (wake_seen) fail("timed wake from an anchor without the wake enable");
    if (snapshots.size() == 0) fail("no snapshot after an anchor alone");
    while (snapshots.size() > 0) check_snapshot(snapshots.pop_front(), error);
    rx_sync = 1'b1;
    check_snapshots_stop();
  endtask

  // Timed wake with the reference tick well behind the arm, so the early-wake
  // point falls while steps are still owed. The expected tick is the first n
  // with n times the ratio at or past the point, and never the landing tick.
  task automatic test_catch_up();
    longint one = longint'(1) << FRAC_WIDTH;
    longint nominal = 18984 * one + 3 * (one >> 3);
    int rounds = 0;
    int owed_rounds = 0;
    snap_ready_percent = 100;
    for (int back = 0; back <= 8; back++) begin
      for (int n = 0; n <= back + 6; n++) begin
        for (int delta = -1; delta <= 1; delta++) begin
          longint        ratio;
          longint        point;
          longint        first;
          int            landing;
          int            expected;
          int            seen;
          logic   [15:0] reference;
          ratio = nominal + longint'(rng.range(-2850, 2850)) * (one / 1000) +
              longint'(rng.range(0, 65535));
          point = ((longint'(n) * ratio) >> FRAC_WIDTH) + delta;
          if (back == 3 && n == 4 && delta == 0) point = ((9 * ratio) >> (FRAC_WIDTH + 1));
          if (point < 0) point = 0;
          first = ((point << FRAC_WIDTH) + ratio - 1) / ratio;
          landing = back + 1;
          expected = (first > landing) ? int'(first) : landing + 1;
          if (expected < 2 * landing - 2) owed_rounds++;
          // Arm at a falling edge, so it lands at the next rising edge
          #1;
          reference = count_now - 16'(back);
          arm_valid = 1'b1;
          arm_wake_en = 1'b1;
          arm_wake = WAKE_W'(point);
          arm_tick = reference;
          arm_anchor_valid = 1'b1;
          arm_sfc = '0;
          arm_phase = '0;
          arm_ratio = RATIO_FW'(ratio);
          wake_seen = 1'b0;
          @(negedge sleep_clk);
          arm_valid = 1'b0;
          arm_wake_en = 1'b0;
          arm_anchor_valid = 1'b0;
          while (!wake_seen && 16'(count_now - reference) < 16'(expected + 8)) wait_edges(1);
          if (!wake_seen) begin
            fail($sformatf("no timed wake, reference back %0d, point %0d", back, point));
          end else begin
            seen = int'(16'(wake_count - reference));
            if (seen != expected)
              fail($sformatf(
                   "timed wake %0d ticks after the reference, expected %0d (back %0d, point %0d, ratio %h)",
                   seen,
                   expected,
                   back,
                   point,
                   ratio
                   ));
          end
          snapshots.delete();
          rounds++;
        end
      end
    end
    if (owed_rounds == 0) fail("no expected wake fell inside the catch-up");
    $display("METRIC %s arms %0d", test_name, rounds);
    $display("METRIC %s arms_waking_in_catch_up %0d", test_name, owed_rounds);
  endtask

  // Run
  initial begin
    bit known;
    rst_n = 1'b0;
    main_up = 1'b1;
    rx_sync = 1'b1;
    arm_valid = 1'b0;
    arm_wake_en = 1'b0;
    arm_wake = '0;
    arm_tick = '0;
    arm_anchor_valid = 1'b0;
    arm_sfc = '0;
    arm_phase = '0;
    arm_ratio = '0;
    snap_ready = 1'b1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unit_timebase_core_sweep_200ms";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng = new(seed);
    start_wall = rbl_drift_wall_seconds();
    #1;
    rbl_drift_frames(rng.uniform(0.0, 125.0e6), longint'(rng.next()));
    wait_edges(4);
    rst_n = 1'b1;
    wait_up(8);
    wait_edges(rng.range(1, 20));
    known = 1'b1;
    case (test_name)
      "unit_timebase_core_sweep_200ms": test_sweep_200ms();
      "unit_timebase_core_sfc_wrap": test_sfc_wrap();
      "unit_timebase_core_sleep_reset_mid_sleep": test_sleep_reset_mid_sleep();
      "unit_timebase_core_sleep_reset_mid_arm": test_sleep_reset_mid_arm();
      "unit_timebase_core_main_reset": test_main_reset();
      "unit_timebase_core_osc_stop": test_osc_stop();
      "unit_timebase_core_short_interval": test_short_interval();
      "unit_timebase_core_catch_up": test_catch_up();
      default: known = 1'b0;
    endcase
    $display("METRIC %s snapshots_checked %0d", test_name, checked_snapshots);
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
