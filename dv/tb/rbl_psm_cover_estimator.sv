// Estimator cover points, bound into every estimator instance
module rbl_psm_cover_estimator (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ev_outlier,
    input logic i_ev_reinit
);

  // Sampled only at the edges with an event, as in the top's cover points
  logic cover_tick = 1'b0;
  logic cover_rst_n = 1'b0;

  always @(posedge i_clk) begin
    if (i_ev_outlier || i_ev_reinit) begin
      cover_tick  <= !cover_tick;
      cover_rst_n <= i_rst_n;
    end
  end

  outlier_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) i_ev_outlier);
  outlier_reinit_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) i_ev_reinit);

endmodule

bind rbl_psm_estimator rbl_psm_cover_estimator u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_ev_outlier(o_ev_outlier),
    .i_ev_reinit (o_ev_reinit)
);
