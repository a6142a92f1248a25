// Formal harness: the engine asks for an arm only once the main side of the
// timebase has raised its flag
module rbl_psm_formal_arm_link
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

    // Estimator inputs from software
    input logic                  i_ratio_load,
    input logic [RATIO_SW_W-1:0] i_ratio_load_value,

    // Timebase inputs from the framer and the core side
    input logic                          i_rx_sync,
    input logic                          i_frame_sync,
    input logic [             SFC_W-1:0] i_sfc,
    input logic                          i_core_up,
    input logic                          i_core_main_seen,
    input logic [            TICK_W-1:0] i_tick_count,
    input logic                          i_core_wake,
    input logic                          i_arm_ready,
    input logic                          i_snap_valid,
    input logic [            TICK_W-1:0] i_snap_tick,
    input logic [             SFC_W-1:0] i_snap_sfc,
    input logic [PHASE_W+FRAC_WIDTH-1:0] i_snap_phase
);

  localparam int WAKE_W = 33;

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

  // Engine, timebase main side and estimator, connected as in the top level
  logic frame_tick;
  logic timed_wake;
  logic tb_fault;
  logic armed;
  logic arm_busy;
  logic arm_req;
  logic [FRAMES_W-1:0] arm_frames;
  logic rx_off;
  logic est_lock;
  logic [RATIO_INT_W+FRAC_WIDTH-1:0] ratio;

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
      .i_est_lock  (est_lock),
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
      .i_ratio           (ratio),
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

  logic [RATIO_SW_W-1:0] ratio_sw;
  logic [ERR_W-1:0] est_err;
  logic ev_outlier;
  logic ev_reinit;

  rbl_psm_estimator #(
      .FRAC_WIDTH(FRAC_WIDTH)
  ) u_estimator (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_local_time      (local_time),
      .i_cfg             (i_cfg),
      .i_tick_valid      (tick_valid),
      .i_tick_stamp      (tick_stamp),
      .i_frame_sync      (i_frame_sync),
      .i_rx_sync         (i_rx_sync),
      .i_rx_off          (rx_off),
      .i_freeze          (tb_fault),
      .i_ratio_load      (i_ratio_load),
      .i_ratio_load_value(i_ratio_load_value),
      .o_ratio           (ratio),
      .o_ratio_sw        (ratio_sw),
      .o_lock            (est_lock),
      .o_err             (est_err),
      .o_ev_outlier      (ev_outlier),
      .o_ev_reinit       (ev_reinit)
  );

  // Property
  always_comb begin
    if (!init_r && i_rst_n) begin
      arm_with_link : assert (!(arm_req && !up));
    end
  end

  // Reachability: an arm from each arming state, and one while the core's
  // flag is low after the link was up
  always_comb begin
    if (!init_r && i_rst_n) begin
      arm_from_sleep_aware : cover (arm_req && (state == ST_SLEEP_AWARE));
      arm_from_watch_aware : cover (arm_req && (state == ST_WATCH_AWARE));
      arm_core_down : cover (arm_req && !link);
    end
  end

endmodule
