// Formal harness: once the target, transmitter demand and receiver sync hold
// still, every power request reaches its wanted level within a bound
module rbl_psm_formal_progress
  import rbl_psm_pkg::*;
#(
    parameter int NUM_DOMAINS = 3,
    parameter domain_kinds_t DOMAIN_KIND = {
      DK_TX, DK_TX, DK_TX, DK_TX, DK_TX, DK_TX, DK_RX, DK_PLL
    },
    parameter int TIMEOUT_MAX = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [1:0] i_target,
    input logic i_tx_demand,
    input logic i_rx_sync,

    // PMU choices
    input logic [NUM_DOMAINS-1:0] i_finish,
    input logic [NUM_DOMAINS-1:0] i_drop
);

  // Between two request changes the sequencer may finish the transition in
  // flight and take down every other domain, each within a round trip of twice
  // the timeout plus four cycles, and needs one cycle more to start.
  localparam int GAP_MAX = NUM_DOMAINS * (2 * TIMEOUT_MAX + 5) + 4;
  localparam int GAP_W = $clog2(GAP_MAX + 1);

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

  // Small constant timeouts, one per domain, free at the start and then held
  logic [NUM_DOMAINS-1:0][CYC_W-1:0] timeout;

  always_ff @(posedge i_clk) begin
    timeout <= timeout;
  end

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      assume (timeout[d] <= CYC_W'(TIMEOUT_MAX));
    end
    assume (i_target != 2'd3);
  end

  // Unit under proof and the PMU
  logic [NUM_DOMAINS-1:0] pwr_req;
  logic [NUM_DOMAINS-1:0] pwr_ack;
  logic [NUM_DOMAINS-1:0] pmu_busy;
  logic [NUM_DOMAINS-1:0] ack_sync;
  logic tx_ready;
  logic [NUM_DOMAINS-1:0] fault;
  logic ev_timeout;
  logic ev_drop;

  rbl_psm_sequencer #(
      .NUM_DOMAINS(NUM_DOMAINS),
      .DOMAIN_KIND(DOMAIN_KIND)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_target    (pwr_target_e'(i_target)),
      .i_tx_demand (i_tx_demand),
      .i_rx_sync   (i_rx_sync),
      .i_timeout   (timeout),
      .o_pwr_req   (pwr_req),
      .i_pwr_ack   (pwr_ack),
      .o_ack_sync  (ack_sync),
      .o_tx_ready  (tx_ready),
      .o_fault     (fault),
      .o_ev_timeout(ev_timeout),
      .o_ev_drop   (ev_drop)
  );

  rbl_psm_formal_pmu #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_pmu (
      .i_clk   (i_clk),
      .i_req   (pwr_req),
      .i_finish(i_finish),
      .i_drop  (i_drop),
      .o_ack   (pwr_ack),
      .o_busy  (pmu_busy)
  );

  // Wanted level of each domain, from the table in the Power sequencer section
  // of the Rubellite-PSM specification
  logic [NUM_DOMAINS-1:0] wanted;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (kind_is_tx(DOMAIN_KIND[d])) begin
        wanted[d] = i_rx_sync && ((i_target == TGT_FULL) || ((i_target == TGT_RX) && i_tx_demand));
      end else begin
        wanted[d] = (i_target == TGT_FULL) || (i_target == TGT_RX);
      end
    end
  end

  // Inputs of the previous cycle
  logic [1:0] target_prev_r;
  logic demand_prev_r;
  logic sync_prev_r;
  logic run_prev_r;
  logic [NUM_DOMAINS-1:0] req_prev_r;
  logic [NUM_DOMAINS-1:0] wanted_prev_r;
  logic still;
  logic moved;

  always_ff @(posedge i_clk) begin
    target_prev_r <= i_target;
    demand_prev_r <= i_tx_demand;
    sync_prev_r <= i_rx_sync;
    run_prev_r <= i_rst_n;
    req_prev_r <= pwr_req;
    wanted_prev_r <= wanted;
  end

  assign still = run_prev_r && (i_target == target_prev_r) && (i_tx_demand == demand_prev_r)
      && (i_rx_sync == sync_prev_r);
  assign moved = pwr_req != req_prev_r;

  // Gap bound from the largest timeout
  logic [CYC_W-1:0] timeout_max;
  logic [GAP_W-1:0] gap_limit;

  always_comb begin
    timeout_max = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (timeout[d] > timeout_max) begin
        timeout_max = timeout[d];
      end
    end
  end

  assign gap_limit = GAP_W'(NUM_DOMAINS) * (GAP_W'(timeout_max) * GAP_W'(2) + GAP_W'(5))
      + GAP_W'(4);

  // Cycles since the inputs last moved or a request last changed
  logic [GAP_W-1:0] gap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !still || moved) begin
      gap_r <= '0;
    end else if (gap_r != GAP_W'(GAP_MAX)) begin
      gap_r <= gap_r + GAP_W'(1);
    end
  end

  // Properties
  always_comb begin
    if (!init_r && run_prev_r) begin
      // A request moves only to the level wanted in the cycle before
      moves_toward_wanted : assert (((pwr_req ^ req_prev_r) & (pwr_req ^ wanted_prev_r)) == '0);

      // While the inputs hold still and some request is not at its wanted
      // level, the requests never stand still for longer than the gap
      no_stall : assert ((gap_r < gap_limit) || !still || (pwr_req == wanted));

      all_raised : cover (still && (gap_r != '0) && (pwr_req == '1));
    end
  end

endmodule
