// Formal harness: a transmitter request is high only after receiver sync
module rbl_psm_formal_tx_sync
  import rbl_psm_pkg::*;
#(
    parameter int NUM_DOMAINS = 4,
    parameter domain_kinds_t DOMAIN_KIND = {DK_TX, DK_TX, DK_TX, DK_TX, DK_TX, DK_TX, DK_RX, DK_PLL}
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [1:0] i_target,
    input logic i_tx_demand,
    input logic i_rx_sync,
    input logic [NUM_DOMAINS-1:0][CYC_W-1:0] i_timeout,
    input logic [NUM_DOMAINS-1:0] i_pwr_ack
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

  // Unit under proof, with the acknowledgments and timeouts left free
  logic [NUM_DOMAINS-1:0] pwr_req;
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
      .i_timeout   (i_timeout),
      .o_pwr_req   (pwr_req),
      .i_pwr_ack   (i_pwr_ack),
      .o_ack_sync  (ack_sync),
      .o_tx_ready  (tx_ready),
      .o_fault     (fault),
      .o_ev_timeout(ev_timeout),
      .o_ev_drop   (ev_drop)
  );

  // Receiver sync of the previous cycle
  logic sync_prev_r;

  always_ff @(posedge i_clk) begin
    sync_prev_r <= i_rx_sync;
  end

  // Transmitter requests
  logic [NUM_DOMAINS-1:0] tx_domain;
  logic tx_without_sync;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      tx_domain[d] = kind_is_tx(DOMAIN_KIND[d]);
    end
  end

  assign tx_without_sync = ((pwr_req & tx_domain) != '0) && !sync_prev_r;

  always_comb begin
    if (!init_r) begin
      tx_needs_sync : assert (!tx_without_sync);
    end
  end

  // Reachability of a raised transmitter
  always_comb begin
    if (!init_r) begin
      tx_raised : cover ((pwr_req & tx_domain) != '0);
    end
  end

endmodule
