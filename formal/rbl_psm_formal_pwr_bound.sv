// Formal harness: every power transition is acknowledged or timed out within
// its bound, and one that ends without a timeout ends with the PMU at the
// requested level.
module rbl_psm_formal_pwr_bound
  import rbl_psm_pkg::*;
#(
    parameter int NUM_DOMAINS = 4,
    parameter domain_kinds_t DOMAIN_KIND = DOMAIN_KIND_MIN,
    parameter int TIMEOUT_MIN = 0,
    parameter int TIMEOUT_MAX = 3,
    parameter bit DROPS = 1'b1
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

  localparam int AGE_W = $clog2(2 * TIMEOUT_MAX + PWR_ROUND_TRIP_SLACK + 2) + 1;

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

  // Small constant timeouts, one per domain. The register has no reset and
  // keeps its value, so the proof starts from every value at once.
  logic [NUM_DOMAINS-1:0][CYC_W-1:0] timeout;

  always_ff @(posedge i_clk) begin
    timeout <= timeout;
  end

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      assume ((timeout[d] >= CYC_W'(TIMEOUT_MIN)) && (timeout[d] <= CYC_W'(TIMEOUT_MAX)));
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
      .i_drop  (i_drop & {NUM_DOMAINS{DROPS}}),
      .o_ack   (pwr_ack),
      .o_busy  (pmu_busy)
  );

  // Acknowledgment as the synchronizer and the sequencer's previous-value
  // flop see it. A domain is quiet when the PMU is idle and every stage
  // behind it shows the request.
  logic [NUM_DOMAINS-1:0] ack_stage1_r;
  logic [NUM_DOMAINS-1:0] ack_stage2_r;
  logic [NUM_DOMAINS-1:0] ack_stage3_r;
  logic [NUM_DOMAINS-1:0] quiet_level;
  logic [NUM_DOMAINS-1:0] quiet_level_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_stage1_r <= '0;
      ack_stage2_r <= '0;
      ack_stage3_r <= '0;
    end else begin
      ack_stage1_r <= pwr_ack;
      ack_stage2_r <= ack_stage1_r;
      ack_stage3_r <= ack_stage2_r;
    end
    quiet_level_r <= quiet_level;
  end

  assign quiet_level = ~pmu_busy & ~(pwr_ack ^ pwr_req) & ~(ack_stage1_r ^ pwr_req)
      & ~(ack_stage2_r ^ pwr_req) & ~(ack_stage3_r ^ pwr_req);

  // Requests, take-downs and flags of the previous cycles
  logic [NUM_DOMAINS-1:0] req_prev_r;
  logic [NUM_DOMAINS-1:0] reopen_r;
  logic [NUM_DOMAINS-1:0] in_flight_prev_r;
  logic [3:1][NUM_DOMAINS-1:0] busy_delay_r;
  logic [3:1][NUM_DOMAINS-1:0] ack_delay_r;
  logic run_prev_r;

  always_ff @(posedge i_clk) begin
    req_prev_r <= pwr_req;
    reopen_r <= u_dut.reopen & {NUM_DOMAINS{i_rst_n}};
    in_flight_prev_r <= u_dut.open_r;
    busy_delay_r <= {busy_delay_r[2:1], pmu_busy};
    ack_delay_r <= {ack_delay_r[2:1], pwr_ack};
    run_prev_r <= i_rst_n;
  end

  // Properties
  logic check_r = 1'b0;

  always_ff @(posedge i_clk) begin
    check_r <= !init_r;
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    // A transition starts when the request changes, or when the sequencer
    // takes down a domain it finds high without a request, as after a reset.
    logic in_flight;
    logic changed;
    logic ended;
    logic [AGE_W-1:0] age;
    logic [AGE_W-1:0] age_r;
    logic single_r;
    logic [AGE_W-1:0] single_limit;
    logic [AGE_W-1:0] round_trip_limit;

    assign in_flight = u_dut.open_r[d];
    assign changed = run_prev_r && (pwr_req[d] != req_prev_r[d]);
    assign ended = in_flight_prev_r[d] && !in_flight && run_prev_r;
    assign age = (changed || reopen_r[d]) ? AGE_W'(1) : age_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        age_r <= '0;
        single_r <= 1'b0;
      end else begin
        age_r <= (age == '1) ? age : age + AGE_W'(1);
        if (changed || reopen_r[d]) begin
          single_r <= changed && quiet_level_r[d];
        end
      end
    end

    assign single_limit = AGE_W'(pwr_leg_bound(timeout[d]));
    assign round_trip_limit = AGE_W'(pwr_round_trip_bound(timeout[d]));

    always_comb begin
      if (check_r) begin
        // One leg ends within the timeout, a round trip within twice that
        single_leg_bound : assert (!(in_flight && !changed && single_r) || (age <= single_limit));
        round_trip_bound : assert (!in_flight || (age <= round_trip_limit));

        // A transition ends acknowledged or timed out: an end without the fault
        // bit saw the PMU idle at the requested level. The synchronized
        // acknowledgment is two cycles old when the end is decided, and a
        // dropped acknowledgment may follow that on its own.
        ends_on_level :
        assert (!(ended && !fault[d]) || (!busy_delay_r[3][d]
            && (ack_delay_r[3][d] == req_prev_r[d])));

        // Reachability of both bounds at the longest timeout
        single_leg_full :
        cover (in_flight && single_r && (age == single_limit)
            && (timeout[d] == CYC_W'(TIMEOUT_MAX)));
        round_trip_full :
        cover (in_flight && (age == round_trip_limit) && (timeout[d] == CYC_W'(TIMEOUT_MAX)));
      end
    end
  end

  // Transmitter ready
  // Ready must mean that the PMU has finished the latest rise of every TX
  // domain, as far as the synchronizer shows it. A TX request that rises while
  // the PMU is still taking the domain down marks a reversal, so the cover can
  // reach ready at the end of such a round trip.
  logic [NUM_DOMAINS-1:0] tx_domain;
  logic [NUM_DOMAINS-1:0] tx_up;
  logic [NUM_DOMAINS-1:0] tx_reversed_r;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      tx_domain[d] = kind_is_tx(DOMAIN_KIND[d]);
    end
  end

  assign tx_up = pwr_req & ~busy_delay_r[2] & ack_delay_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_reversed_r <= '0;
    end else begin
      tx_reversed_r <= (tx_reversed_r & pwr_req)
          | (tx_domain & pwr_req & ~req_prev_r & pmu_busy & pwr_ack);
    end
  end

  always_comb begin
    if (check_r) begin
      tx_ready_up : assert (!tx_ready || ((tx_domain & ~tx_up) == '0));

      tx_ready_reached : cover (tx_ready);
      tx_ready_after_reversal : cover (tx_ready && ((tx_reversed_r & tx_domain) != '0));
    end
  end

endmodule
