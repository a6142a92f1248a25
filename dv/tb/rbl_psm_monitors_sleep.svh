// Drift model and monitors of the sleep tests, at module scope

import rbl_psm_drift_pkg::rbl_drift_reset;
import rbl_psm_drift_pkg::rbl_drift_osc_segment;
import rbl_psm_drift_pkg::rbl_drift_osc_ppm;
import rbl_psm_drift_pkg::rbl_drift_tick_time;
import rbl_psm_drift_pkg::rbl_drift_frames;
import rbl_psm_drift_pkg::rbl_drift_phase_error;
import rbl_psm_drift_pkg::rbl_drift_true_ratio;
import rbl_psm_drift_pkg::rbl_drift_ratio_error_ppm;
import rbl_psm_drift_pkg::rbl_drift_wake_bound;
import rbl_psm_drift_pkg::rbl_drift_wall_seconds;
import rbl_psm_drift_pkg::rbl_drift_self_check;
import rbl_psm_drift_pkg::abs_real;

localparam real SLEEP_PHASE_TARGET = 622.0;
localparam real SLEEP_CYCLES_PER_US = 622.08;
localparam real SLEEP_TICK_CYCLES = 18_984.375;
localparam real SLEEP_HZ_NOMINAL = 32_768.0;

// The armed flag rises on the 3rd or 4th tick after the request, so an entry
// follows the request by more than 2 and at most 4 ticks
localparam real SLEEP_ARM_TICKS_MIN = 2.0;
localparam real SLEEP_ARM_TICKS_MAX = 4.0;

// Stopped oscillator, from the cycle the watchdog reaches its threshold
localparam int SLEEP_STOP_ENGINE_CYCLES = 2;
localparam int SLEEP_STOP_REQUEST_CYCLES = 3;

// ---------------------------------------------------------------------------
// Drift model: the oscillator's law and the OLT frames

initial begin
  if (rbl_drift_self_check() != 0) $display("ERROR drift model self-check failed");
  rbl_drift_reset();
  void'(rbl_drift_osc_segment(0.0, 0.5, 0.0, 0.0, 1));
  forever begin
    @(u_osc.seg_changed);
    void'(rbl_drift_osc_segment(u_osc.seg_start_ps, u_osc.seg_phase, u_osc.seg_ppm, u_osc.seg_wander,
                                int'(u_osc.seg_running)));
  end
end

// ---------------------------------------------------------------------------
// Observers: receiver-off intervals, predicted frame starts and the phase at
// each relock, all in true time against the drift model

longint sleep_entry_cycle = -1;
real    sleep_entry_ps = 0.0;
longint sleep_wake_cycle = -1;
real    sleep_wake_ps = 0.0;
int     sleep_intervals = 0;
int     sleep_relocks = 0;
bit     sleep_after_wake = 1'b0;
bit     sleep_pred_seen = 1'b0;
real    sleep_pred_error = 0.0;
real    sleep_pred_ps = 0.0;
real    sleep_worst_pred_error = 0.0;
real    sleep_relock_error = 0.0;
real    sleep_worst_relock_error = 0.0;
longint sleep_relock_cycle = -1;
int     sleep_pred_count = 0;
bit     sleep_pred_wrapped = 1'b0;
psm_state_e sleep_state_prev = ST_ACTIVE_HELD;
event   sleep_relocked;
event   sleep_woke;

always @(posedge clk) begin
  if (state !== sleep_state_prev) begin
    if (state == ST_ASLEEP || state == ST_WATCH_OFF) begin
      sleep_entry_cycle = cyc;
      sleep_entry_ps = $realtime;
      sleep_intervals++;
      sleep_pred_seen = 1'b0;
    end
    if ((sleep_state_prev == ST_ASLEEP || sleep_state_prev == ST_WATCH_OFF) && state != ST_ASLEEP &&
        state != ST_WATCH_OFF) begin
      sleep_wake_cycle = cyc;
      sleep_wake_ps = $realtime;
      sleep_after_wake = 1'b1;
      ->sleep_woke;
    end
    sleep_state_prev = state;
  end

  // Every predicted frame start from the entry until the framer has synced;
  // the last one before the relock is at most a frame before it
  if (pred_frame_start === 1'b1 && pred_valid === 1'b1) begin
    sleep_pred_ps = $realtime;
    sleep_pred_error = rbl_drift_phase_error(longint'(pred_sfc), 0.0, $realtime);
    if (abs_real(sleep_pred_error) > abs_real(sleep_worst_pred_error)) sleep_worst_pred_error = sleep_pred_error;
    if (pred_sfc < 1000) sleep_pred_wrapped = 1'b1;
    sleep_pred_seen = 1'b1;
    sleep_pred_count++;
  end

  // The first in-sync frame start after a wake
  if (sleep_after_wake && rx_sync === 1'b1 && frame_sync === 1'b1) begin
    sleep_after_wake = 1'b0;
    sleep_relocks++;
    sleep_relock_cycle = cyc;
    sleep_relock_error = sleep_pred_error;
    if (sleep_pred_seen && abs_real(sleep_relock_error) > abs_real(sleep_worst_relock_error))
      sleep_worst_relock_error = sleep_relock_error;
    ->sleep_relocked;
  end
end

// ---------------------------------------------------------------------------
// Stopped oscillator: the wake cause is the cycle in which the watchdog,
// counting main cycles from the stamp of the last tick, reaches WDOG.THRESH

longint osc_stop_watch_from = -1;
longint osc_stop_first_rise = -1;
longint osc_stop_first_move = -1;
psm_state_e osc_stop_first_state = ST_ACTIVE_HELD;
logic [NUM_DOMAINS-1:0] osc_stop_req_prev = '0;
psm_state_e osc_stop_state_prev = ST_ACTIVE_HELD;

// A change seen at an edge was made at the edge before it
always @(posedge clk) begin
  if (osc_stop_watch_from >= 0 && cyc - 1 >= osc_stop_watch_from) begin
    if (osc_stop_first_rise < 0 && (pwr_req & ~osc_stop_req_prev) != 0) osc_stop_first_rise = cyc - 1;
    if (osc_stop_first_move < 0 && state != osc_stop_state_prev) begin
      osc_stop_first_move  = cyc - 1;
      osc_stop_first_state = state;
    end
  end
  osc_stop_req_prev   = pwr_req;
  osc_stop_state_prev = state;
end

// Watchdog recovery: the fault holds through RUN - 1 good ticks after a
// restart and is gone one stamp and one read after the RUN-th, for the
// default run and for a programmed one
longint recovery_edges[$];
bit     recovery_collect = 1'b0;
longint recovery_setup_cycle = -1;

always @(posedge sleep_clk) if (recovery_collect) recovery_edges.push_back(cyc);
always @(posedge clk) if (psel === 1'b1 && penable === 1'b0) recovery_setup_cycle = cyc;

// ---------------------------------------------------------------------------
// Early-wake point: sleep-clock edges, the last in-sync frame sync before each
// watch-off entry, and the entry and the timed wake, in the cycle numbers of
// the control monitors

longint early_edges[$];
longint early_frame_cycle = -1;
longint early_arm_frame = -1;
longint early_entry_cycle = -1;
longint early_wake_cycle = -1;
bit     early_collect = 1'b0;
psm_state_e early_state_prev = ST_ACTIVE_HELD;

always @(posedge sleep_clk) if (early_collect) early_edges.push_back(cyc);

always @(posedge clk) begin
  if (early_collect) begin
    if (frame_sync === 1'b1 && rx_sync === 1'b1) early_frame_cycle = cyc - 1;
    if (state !== early_state_prev && state == ST_WATCH_OFF) begin
      early_entry_cycle = cyc - 1;
      early_arm_frame = early_frame_cycle;
    end
    if (state !== early_state_prev && early_state_prev == ST_WATCH_OFF) early_wake_cycle = cyc - 1;
  end
  early_state_prev = state;
end

// ---------------------------------------------------------------------------
// Late acknowledgment of the sleep request

// Sleep acknowledgments taken at the OLT port
longint olt_sleep_ack_cycle = -1;
int     olt_sleep_acks = 0;

always @(posedge clk)
  if (olt_valid === 1'b1 && olt_ready === 1'b1 && olt_event == OLT_ACK && olt_ack_type == REQ_SLEEP) begin
    olt_sleep_ack_cycle = cyc;
    olt_sleep_acks++;
  end

// The crossing tests force flops inside the timebase, so the gate-level
// testbench leaves them out
`ifndef RBL_PSM_NETLIST

// ---------------------------------------------------------------------------
// Crossing reset race: a reset of one domain while a toggle crosses, with the
// other side's view of the out-of-reset flag resolving a cycle late

// A force from a class method does not act as a force in the open simulator,
// so the two late flags are forced by the processes below. A test sets
// crossing_what, triggers the side's start event and waits for crossing_done.
string crossing_what = "";
event  crossing_core_start;
event  crossing_main_start;
event  crossing_done;

// Late resolution of the core's flag on the main side. The first flop of its
// synchronizer samples the flag low at the first main edge after the reset
// edge and is then held high for that cycle, as a metastable flop that settles
// the wrong way would be. The whole chain is forced, because a bit of a
// variable cannot be, and every stage still holds the old high value then.
initial
  forever begin
    @(crossing_core_start);
    @(posedge clk);
    #1;
    check(u_dut.u_timebase.u_core_up_sync.chain_r[0] === 1'b0,
          $sformatf("%s: core flag not sampled low at the first main edge after the reset", crossing_what));
    force u_dut.u_timebase.u_core_up_sync.chain_r = '1;
    @(negedge clk);
    release u_dut.u_timebase.u_core_up_sync.chain_r;
    @(posedge clk);
    #1;
    check(u_dut.u_timebase.core_up_main === 1'b1,
          $sformatf("%s: core flag fell before its late edge", crossing_what));
    @(posedge clk);
    #1;
    check(u_dut.u_timebase.core_up_main === 1'b0,
          $sformatf("%s: core flag still high after its late edge", crossing_what));
    ->crossing_done;
  end

// The same for the main flag in the sleep domain, from the first sleep edge
// after a main reset
initial
  forever begin
    @(crossing_main_start);
    @(posedge sleep_clk);
    #1;
    check(u_dut.u_timebase.u_main_up_sync.chain_r[0] === 1'b0,
          $sformatf("%s: main flag not sampled low at the first sleep edge after the reset", crossing_what));
    force u_dut.u_timebase.u_main_up_sync.chain_r = '1;
    @(negedge sleep_clk);
    release u_dut.u_timebase.u_main_up_sync.chain_r;
    @(posedge sleep_clk);
    #1;
    check(u_dut.u_timebase.main_up_sleep === 1'b1,
          $sformatf("%s: main flag fell before its late edge", crossing_what));
    @(posedge sleep_clk);
    #1;
    check(u_dut.u_timebase.main_up_sleep === 1'b0,
          $sformatf("%s: main flag still high after its late edge", crossing_what));
    ->crossing_done;
  end

`endif  // RBL_PSM_NETLIST
