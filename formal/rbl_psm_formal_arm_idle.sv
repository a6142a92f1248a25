// Formal harness: the engine asks for an arm only while the timebase has no arm
// in progress
module rbl_psm_formal_arm_idle
  import rbl_psm_pkg::*;
#(
    parameter int FRAC_WIDTH = 24
) (
    input logic i_clk,
    input logic i_rst_n,

    input psm_cfg_t i_cfg,

    // Engine inputs from the rest of the block
    input logic                 i_traffic,
    input logic                 i_forced,
    input logic                 i_sw_wake,
    input logic [NUM_MODES-1:0] i_allow_mask,
    input logic                 i_acked,
    input logic [          1:0] i_acked_type,
    input logic                 i_req_fail,
    input logic [          1:0] i_fail_type,
    input logic                 i_burst,
    input logic                 i_grant_hold,
    input logic                 i_est_lock,

    // Timebase inputs from the framer, the estimator and the core side
    input logic                              i_rx_sync,
    input logic                              i_frame_sync,
    input logic [                 SFC_W-1:0] i_sfc,
    input logic [RATIO_INT_W+FRAC_WIDTH-1:0] i_ratio,
    input logic                              i_core_up,
    input logic                              i_core_main_seen,
    input logic [                TICK_W-1:0] i_tick_count,
    input logic                              i_core_wake,
    input logic                              i_arm_ready,
    input logic                              i_snap_valid,
    input logic [                TICK_W-1:0] i_snap_tick,
    input logic [                 SFC_W-1:0] i_snap_sfc,
    input logic [    PHASE_W+FRAC_WIDTH-1:0] i_snap_phase
);

  localparam int WAKE_W = 33;

  // Code of the idle arm state, the first of the timebase's arm states
  localparam logic [1:0] ARM_IDLE = 2'd0;

  // First cycle in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // Engine and timebase main side, connected as in the top level
  logic frame_tick;
  logic timed_wake;
  logic tb_fault;
  logic armed;
  logic arm_busy;
  logic arm_req;
  logic [FRAMES_W-1:0] arm_frames;
  logic rx_off;

  logic send_valid;
  req_type_e send_type;
  psm_state_e state;
  pwr_target_e target;
  logic tx_allowed;
  wake_cause_e cause;
  logic [4:0] ev_wake;
  logic [2:0] ev_entry;

  rbl_psm_engine u_engine (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_frame_tick(frame_tick),
      .i_cfg       (i_cfg),
      .i_traffic   (i_traffic),
      .i_forced    (i_forced),
      .i_sw_wake   (i_sw_wake),
      .i_timed_wake(timed_wake),
      .i_tb_fault  (tb_fault),
      .i_allow_mask(i_allow_mask),
      .i_acked     (i_acked),
      .i_acked_type(req_type_e'(i_acked_type)),
      .i_req_fail  (i_req_fail),
      .i_fail_type (req_type_e'(i_fail_type)),
      .o_send_valid(send_valid),
      .o_send_type (send_type),
      .i_burst     (i_burst),
      .i_grant_hold(i_grant_hold),
      .i_est_lock  (i_est_lock),
      .i_armed     (armed),
      .i_arm_busy  (arm_busy),
      .o_arm_req   (arm_req),
      .o_arm_frames(arm_frames),
      .o_state     (state),
      .o_target    (target),
      .o_tx_allowed(tx_allowed),
      .o_rx_off    (rx_off),
      .o_cause     (cause),
      .o_ev_wake   (ev_wake),
      .o_ev_entry  (ev_entry)
  );

  logic [TIME_W-1:0] local_time;
  logic pred_frame_start;
  logic [SFC_W-1:0] pred_sfc;
  logic pred_valid;
  logic tick_valid;
  logic [TIME_W-1:0] tick_stamp;
  logic [ERR_W-1:0] phase_err;
  logic phase_err_valid;
  logic ev_osc_fault;
  logic up;
  logic link;
  logic arm_valid;
  logic arm_wake_en;
  logic [WAKE_W-1:0] arm_wake;
  logic [TICK_W-1:0] arm_tick;
  logic arm_anchor_valid;
  logic [SFC_W-1:0] arm_sfc;
  logic [PHASE_W+FRAC_WIDTH-1:0] arm_phase;
  logic [RATIO_INT_W+FRAC_WIDTH-1:0] arm_ratio;

  rbl_psm_timebase_main #(
      .NUM_DOMAINS(4),
      .FRAC_WIDTH (FRAC_WIDTH),
      .WAKE_W     (WAKE_W)
  ) u_main (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rx_sync         (i_rx_sync),
      .i_frame_sync      (i_frame_sync),
      .i_sfc             (i_sfc),
      .i_rx_off          (rx_off),
      .i_cfg             (i_cfg),
      .i_ratio           (i_ratio),
      .i_arm_req         (arm_req),
      .i_arm_frames      (arm_frames),
      .o_armed           (armed),
      .o_arm_busy        (arm_busy),
      .o_timed_wake      (timed_wake),
      .o_tb_fault        (tb_fault),
      .o_local_time      (local_time),
      .o_frame_tick      (frame_tick),
      .o_pred_frame_start(pred_frame_start),
      .o_pred_sfc        (pred_sfc),
      .o_pred_valid      (pred_valid),
      .o_tick_valid      (tick_valid),
      .o_tick_stamp      (tick_stamp),
      .o_phase_err       (phase_err),
      .o_phase_err_valid (phase_err_valid),
      .o_ev_osc_fault    (ev_osc_fault),
      .o_up              (up),
      .o_link            (link),
      .i_core_up         (i_core_up),
      .i_core_main_seen  (i_core_main_seen),
      .i_tick_count      (i_tick_count),
      .i_core_wake       (i_core_wake),
      .o_arm_valid       (arm_valid),
      .i_arm_ready       (i_arm_ready),
      .o_arm_wake_en     (arm_wake_en),
      .o_arm_wake        (arm_wake),
      .o_arm_tick        (arm_tick),
      .o_arm_anchor_valid(arm_anchor_valid),
      .o_arm_sfc         (arm_sfc),
      .o_arm_phase       (arm_phase),
      .o_arm_ratio       (arm_ratio),
      .i_snap_valid      (i_snap_valid),
      .i_snap_tick       (i_snap_tick),
      .i_snap_sfc        (i_snap_sfc),
      .i_snap_phase      (i_snap_phase)
  );

  // Arm sequence of the timebase: a request waiting, a job being worked out or
  // sent, or the busy flag the engine sees
  logic arm_in_progress;

  assign arm_in_progress = u_main.pend_r || u_main.busy_r || (u_main.arm_state_r != ARM_IDLE);

  // Property
  always_comb begin
    if (!init_r && i_rst_n) begin
      arm_when_idle : assert (!(arm_req && arm_in_progress));
    end
  end

  // Reachability: arms from each arming state, one two cycles after the last
  // one was busy, and one that finds the armed flag of an earlier arm high
  logic [1:0] busy_prev_r;

  always_ff @(posedge i_clk) begin
    busy_prev_r <= {busy_prev_r[0], arm_busy};
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      arm_from_sleep_aware : cover (arm_req && (state == ST_SLEEP_AWARE));
      arm_from_watch_aware : cover (arm_req && (state == ST_WATCH_AWARE));
      arm_from_watch_on : cover (arm_req && (state == ST_WATCH_ON));
      arm_after_busy : cover (arm_req && busy_prev_r[1]);
      arm_while_armed : cover (arm_req && armed);
    end
  end

endmodule
