// Formal harness: the grant scheduler holds the engine in every cycle of a
// burst, so a burst never starts without a held grant
module rbl_psm_formal_burst_hold
  import rbl_psm_pkg::*;
#(
    parameter int GRANT_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input psm_cfg_t i_cfg,

    // Grant port, local time and transmitter state
    input logic                i_grant_valid,
    input grant_t              i_grant,
    input logic   [TIME_W-1:0] i_local_time,
    input logic                i_tx_allowed,
    input logic                i_tx_ready,
    input logic                i_rx_sync
);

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

  // The proof leaves the local time free. The cover task counts it from zero
  // after reset, as the timebase does, so that its traces follow real times.
  logic [TIME_W-1:0] local_time;

`ifdef COUNTED_TIME
  logic [TIME_W-1:0] time_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r <= '0;
    end else begin
      time_r <= time_r + 1'b1;
    end
  end

  assign local_time = time_r;
`else
  assign local_time = i_local_time;
`endif

  // Unit under proof
  logic grant_ready;
  logic miss_valid;
  logic [TAG_W-1:0] miss_tag;
  miss_reason_e miss_reason;
  logic forced;
  logic tx_demand;
  logic burst;
  logic grant_hold;
  logic ev_served;
  logic ev_miss;

  rbl_psm_grant_sched #(
      .GRANT_DEPTH(GRANT_DEPTH)
  ) u_grant_sched (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_grant_valid(i_grant_valid),
      .o_grant_ready(grant_ready),
      .i_grant      (i_grant),
      .o_miss_valid (miss_valid),
      .o_miss_tag   (miss_tag),
      .o_miss_reason(miss_reason),
      .i_local_time (local_time),
      .i_tx_allowed (i_tx_allowed),
      .i_tx_ready   (i_tx_ready),
      .i_rx_sync    (i_rx_sync),
      .o_forced     (forced),
      .o_tx_demand  (tx_demand),
      .o_burst      (burst),
      .o_hold       (grant_hold),
      .o_ev_served  (ev_served),
      .o_ev_miss    (ev_miss)
  );

  // Property
  always_comb begin
    if (!init_r && i_rst_n) begin
      burst_with_hold : assert (!(burst && !grant_hold));
    end
  end

  // Reachability: a burst that starts with its record still counted in the
  // queue, and one that starts after its record has left it
  logic burst_prev_r;
  logic burst_start;
  logic records_queued;

  always_ff @(posedge i_clk) begin
    burst_prev_r <= burst;
  end

  assign burst_start = burst && !burst_prev_r;
  assign records_queued = u_grant_sched.occupancy_r != '0;

  always_comb begin
    if (!init_r && i_rst_n) begin
      burst_start_queued : cover (burst_start && records_queued);
      burst_start_left : cover (burst_start && !records_queued && !i_grant_valid);
    end
  end

endmodule
