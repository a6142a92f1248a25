// Main-clock timebase held in reset in the first cycle, for equivalence from
// reset. Ports pass straight through and are matched by name.
module rbl_psm_timebase_main_from_reset
  import rbl_psm_pkg::*;
#(
    parameter int FRAC_WIDTH = 32,
    parameter int WAKE_W = 33
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rx_sync,
    input logic i_frame_sync,
    input logic [SFC_W-1:0] i_sfc,
    input logic i_rx_off,
    input psm_cfg_t i_cfg,
    input logic [RATIO_INT_W+FRAC_WIDTH-1:0] i_ratio,
    input logic i_arm_req,
    input logic [FRAMES_W-1:0] i_arm_frames,
    output logic o_armed,
    output logic o_arm_busy,
    output logic o_timed_wake,
    output logic o_tb_fault,
    output logic [TIME_W-1:0] o_local_time,
    output logic o_frame_tick,
    output logic o_pred_frame_start,
    output logic [SFC_W-1:0] o_pred_sfc,
    output logic o_pred_valid,
    output logic o_tick_valid,
    output logic [TIME_W-1:0] o_tick_stamp,
    output logic [ERR_W-1:0] o_phase_err,
    output logic o_phase_err_valid,
    output logic o_ev_osc_fault,
    output logic o_up,
    output logic o_link,
    input logic i_core_up,
    input logic i_core_main_seen,
    input logic [TICK_W-1:0] i_tick_count,
    input logic i_core_wake,
    output logic o_arm_valid,
    input logic i_arm_ready,
    output logic o_arm_wake_en,
    output logic [WAKE_W-1:0] o_arm_wake,
    output logic [TICK_W-1:0] o_arm_tick,
    output logic o_arm_anchor_valid,
    output logic [SFC_W-1:0] o_arm_sfc,
    output logic [PHASE_W+FRAC_WIDTH-1:0] o_arm_phase,
    output logic [RATIO_INT_W+FRAC_WIDTH-1:0] o_arm_ratio,
    input logic i_snap_valid,
    input logic [TICK_W-1:0] i_snap_tick,
    input logic [SFC_W-1:0] i_snap_sfc,
    input logic [PHASE_W+FRAC_WIDTH-1:0] i_snap_phase
);

  // The only initialized flop: it forces reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
  end

  rbl_psm_timebase_main #(
      .FRAC_WIDTH(FRAC_WIDTH),
      .WAKE_W    (WAKE_W)
  ) u_unit (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n && started),
      .i_rx_sync         (i_rx_sync),
      .i_frame_sync      (i_frame_sync),
      .i_sfc             (i_sfc),
      .i_rx_off          (i_rx_off),
      .i_cfg             (i_cfg),
      .i_ratio           (i_ratio),
      .i_arm_req         (i_arm_req),
      .i_arm_frames      (i_arm_frames),
      .o_armed           (o_armed),
      .o_arm_busy        (o_arm_busy),
      .o_timed_wake      (o_timed_wake),
      .o_tb_fault        (o_tb_fault),
      .o_local_time      (o_local_time),
      .o_frame_tick      (o_frame_tick),
      .o_pred_frame_start(o_pred_frame_start),
      .o_pred_sfc        (o_pred_sfc),
      .o_pred_valid      (o_pred_valid),
      .o_tick_valid      (o_tick_valid),
      .o_tick_stamp      (o_tick_stamp),
      .o_phase_err       (o_phase_err),
      .o_phase_err_valid (o_phase_err_valid),
      .o_ev_osc_fault    (o_ev_osc_fault),
      .o_up              (o_up),
      .o_link            (o_link),
      .i_core_up         (i_core_up),
      .i_core_main_seen  (i_core_main_seen),
      .i_tick_count      (i_tick_count),
      .i_core_wake       (i_core_wake),
      .o_arm_valid       (o_arm_valid),
      .i_arm_ready       (i_arm_ready),
      .o_arm_wake_en     (o_arm_wake_en),
      .o_arm_wake        (o_arm_wake),
      .o_arm_tick        (o_arm_tick),
      .o_arm_anchor_valid(o_arm_anchor_valid),
      .o_arm_sfc         (o_arm_sfc),
      .o_arm_phase       (o_arm_phase),
      .o_arm_ratio       (o_arm_ratio),
      .i_snap_valid      (i_snap_valid),
      .i_snap_tick       (i_snap_tick),
      .i_snap_sfc        (i_snap_sfc),
      .i_snap_phase      (i_snap_phase)
  );

endmodule
