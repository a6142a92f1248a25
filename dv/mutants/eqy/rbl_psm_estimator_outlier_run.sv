// Estimator held in reset in the first cycle, with a flag that records whether
// the outlier count has been cleared since the last reset
module rbl_psm_estimator_outlier_run
  import rbl_psm_pkg::*;
#(
    parameter int FRAC_WIDTH = 32
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic     [    TIME_W-1:0] i_local_time,
    input psm_cfg_t                  i_cfg,
    input logic                      i_tick_valid,
    input logic     [    TIME_W-1:0] i_tick_stamp,
    input logic                      i_frame_sync,
    input logic                      i_rx_sync,
    input logic                      i_rx_off,
    input logic                      i_freeze,
    input logic                      i_ratio_load,
    input logic     [RATIO_SW_W-1:0] i_ratio_load_value
);

  // The only initialized flop: it forces reset in the first cycle
  logic started = 1'b0;
  logic reset_n;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
  end

  assign reset_n = i_rst_n && started;

  logic [RATIO_INT_W+FRAC_WIDTH-1:0] ratio;
  logic [RATIO_SW_W-1:0] ratio_sw;
  logic lock;
  logic [ERR_W-1:0] err;
  logic ev_outlier;
  logic ev_reinit;

  rbl_psm_estimator #(
      .FRAC_WIDTH(FRAC_WIDTH)
  ) u_unit (
      .i_clk             (i_clk),
      .i_rst_n           (reset_n),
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
      .o_ratio           (ratio),
      .o_ratio_sw        (ratio_sw),
      .o_lock            (lock),
      .o_err             (err),
      .o_ev_outlier      (ev_outlier),
      .o_ev_reinit       (ev_reinit)
  );

  // Events on which the unit writes zero to the count: an abort, and a
  // classification in reload mode. The synthesis front end cannot reach the
  // unit's state names, so the classify state goes by its place in the list.
  localparam logic [3:0] SEQ_CLASSIFY = 4'd3;

  logic classify;
  logic clear;
  logic clear_r;
  logic cleared_r;

  assign classify = u_unit.state_r == SEQ_CLASSIFY;
  assign clear = u_unit.abort || (classify && u_unit.reload_mode_r);

  always_ff @(posedge i_clk) begin
    clear_r <= reset_n && clear;
    if (!reset_n) begin
      cleared_r <= 1'b0;
    end else if (clear) begin
      cleared_r <= 1'b1;
    end
  end

  // The count is read only by a classification outside reload mode. Each such
  // read comes after a clear since reset, so the reset value never reaches it.
  always_comb begin
    if (started) begin
      count_zeroed : assert (!clear_r || u_unit.outlier_run_r == '0);
      if (reset_n && classify && !u_unit.reload_mode_r) begin
        count_cleared_before_read : assert (cleared_r);
      end
    end
  end

endmodule
