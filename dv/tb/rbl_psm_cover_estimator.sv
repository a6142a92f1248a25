// Estimator cover points, bound into every estimator instance
module rbl_psm_cover_estimator (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ev_outlier,
    input logic i_ev_reinit
);

  outlier_c :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ev_outlier);
  outlier_reinit_c :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ev_reinit);

endmodule

bind rbl_psm_estimator rbl_psm_cover_estimator u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_ev_outlier(o_ev_outlier),
    .i_ev_reinit (o_ev_reinit)
);
