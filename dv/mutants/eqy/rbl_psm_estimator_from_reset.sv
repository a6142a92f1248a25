// Estimator held in reset in the first cycle, for equivalence from reset.
// Ports pass straight through and are matched by name.
module rbl_psm_estimator_from_reset
  import rbl_psm_pkg::*;
#(
    parameter int FRAC_WIDTH = 32
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic     [                TIME_W-1:0] i_local_time,
    input  psm_cfg_t                              i_cfg,
    input  logic                                  i_tick_valid,
    input  logic     [                TIME_W-1:0] i_tick_stamp,
    input  logic                                  i_frame_sync,
    input  logic                                  i_rx_sync,
    input  logic                                  i_rx_off,
    input  logic                                  i_freeze,
    input  logic                                  i_ratio_load,
    input  logic     [            RATIO_SW_W-1:0] i_ratio_load_value,
    output logic     [RATIO_INT_W+FRAC_WIDTH-1:0] o_ratio,
    output logic     [            RATIO_SW_W-1:0] o_ratio_sw,
    output logic                                  o_lock,
    output logic     [                 ERR_W-1:0] o_err,
    output logic                                  o_ev_outlier,
    output logic                                  o_ev_reinit
);

  // The only initialized flop: it forces reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
  end

  rbl_psm_estimator #(
      .FRAC_WIDTH(FRAC_WIDTH)
  ) u_unit (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n && started),
      .i_local_time      (i_local_time),
      .i_cfg             (i_cfg),
      .i_tick_valid      (i_tick_valid),
      .i_tick_stamp      (i_tick_stamp),
      .i_frame_sync      (i_frame_sync),
      .i_rx_sync         (i_rx_sync),
      .i_rx_off          (i_rx_off),
      .i_freeze          (i_freeze),
      .i_ratio_load      (i_ratio_load),
      .i_ratio_load_value(i_ratio_load_value),
      .o_ratio           (o_ratio),
      .o_ratio_sw        (o_ratio_sw),
      .o_lock            (o_lock),
      .o_err             (o_err),
      .o_ev_outlier      (o_ev_outlier),
      .o_ev_reinit       (o_ev_reinit)
  );

endmodule
