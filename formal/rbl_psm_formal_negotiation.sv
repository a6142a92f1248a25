// Formal harness: negotiation holds one request in flight and one pending,
// and sends nothing twice and loses nothing. A request model built from the
// ports and the registered OLT events follows the Negotiation section of the
// Rubellite-PSM specification, and every offer, retry, supersede and failure
// on the outputs must match it.
module rbl_psm_formal_negotiation
  import rbl_psm_pkg::*;
#(
    parameter int RETRY_LIMIT_MAX = 2,
    parameter int INTERVAL_MAX = 2,
    // A request never waits behind one in flight, only for an orphan on the
    // port to be taken, which the fair PLOAM engine does in the next cycle
    parameter int OWED_BOUND = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_frame_tick,

    input logic       i_olt_valid,
    input logic [1:0] i_olt_event,
    input logic [2:0] i_olt_mask,
    input logic [1:0] i_olt_ack_type,

    input logic i_req_ready,

    input logic       i_send_valid,
    input logic [1:0] i_send_type
);

  localparam int COUNT_W = 5;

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

  // Small retry settings, free at the start and then held
  logic [FRAMES_W-1:0] retry_interval;
  logic [3:0] retry_limit;

  always_ff @(posedge i_clk) begin
    retry_interval <= retry_interval;
    retry_limit <= retry_limit;
  end

  always_comb begin
    assume (retry_interval <= FRAMES_W'(INTERVAL_MAX));
    assume (retry_limit <= 4'(RETRY_LIMIT_MAX));
  end

  // With FAIR defined, the PLOAM engine never leaves an offer for two cycles
  // in a row and every cycle carries a frame strobe, so a bound on waiting can
  // be checked. A one-cycle stall is what leaves an orphan on the port with a
  // request pending behind it.
`ifdef FAIR
  logic ready_prev_r = 1'b1;

  always_ff @(posedge i_clk) begin
    ready_prev_r <= i_req_ready;
  end

  always_comb begin
    assume (i_req_ready || ready_prev_r);
    assume (i_frame_tick);
  end
`endif

  psm_cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.retry_interval = retry_interval;
    cfg.retry_limit = retry_limit;
  end

  // Unit under proof
  logic olt_ready;
  logic req_valid;
  req_type_e req_type;
  logic [NUM_MODES-1:0] allow_mask;
  logic acked;
  req_type_e acked_type;
  logic req_fail;
  req_type_e fail_type;
  logic ev_retry;
  logic ev_supersede;
  logic ev_fail;
  logic ev_mismatch;

  rbl_psm_negotiation u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_frame_tick  (i_frame_tick),
      .i_cfg         (cfg),
      .i_olt_valid   (i_olt_valid),
      .o_olt_ready   (olt_ready),
      .i_olt_event   (olt_event_e'(i_olt_event)),
      .i_olt_mask    (i_olt_mask),
      .i_olt_ack_type(req_type_e'(i_olt_ack_type)),
      .o_req_valid   (req_valid),
      .i_req_ready   (i_req_ready),
      .o_req_type    (req_type),
      .i_send_valid  (i_send_valid),
      .i_send_type   (req_type_e'(i_send_type)),
      .o_allow_mask  (allow_mask),
      .o_acked       (acked),
      .o_acked_type  (acked_type),
      .o_req_fail    (req_fail),
      .o_fail_type   (fail_type),
      .o_ev_retry    (ev_retry),
      .o_ev_supersede(ev_supersede),
      .o_ev_fail     (ev_fail),
      .o_ev_mismatch (ev_mismatch)
  );

  // OLT events act in the cycle after they are taken
  logic event_valid_r;
  logic [1:0] event_r;
  logic [1:0] event_ack_type_r;
  logic os_lost;
  logic ack_event;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r <= 1'b0;
    end else begin
      event_valid_r <= i_olt_valid;
    end
    event_r <= i_olt_event;
    event_ack_type_r <= i_olt_ack_type;
  end

  assign os_lost   = event_valid_r && (event_r == OLT_OS_LOST);
  assign ack_event = event_valid_r && (event_r == OLT_ACK);

  // Port transfers. An offer starts in a cycle that does not continue one
  // held from the cycle before.
  logic held_r;
  logic [1:0] held_type_r;
  logic offer_start;
  logic take;
  logic fresh_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else begin
      held_r <= req_valid && !i_req_ready;
    end
    held_type_r <= req_type;
  end

  assign offer_start = req_valid && !held_r;
  assign take = req_valid && i_req_ready;
  assign fresh_start = offer_start && !ev_retry;

  // Request model
  // owed: the latest engine request has not been offered yet
  // live: the offer on the port goes in flight when taken
  // in flight: a request taken and not yet acknowledged, failed, superseded
  // or dropped
  logic owed_r;
  logic [1:0] latest_type_r;
  logic live_r;
  logic in_flight_r;
  logic [1:0] flight_type_r;
  logic [COUNT_W-1:0] retries_r;
  logic supersede_r;
  logic [COUNT_W-1:0] owed_age_r;

  logic live;
  logic in_flight;
  logic taken_live;
  logic [1:0] flight_type;
  logic acked_now;
  logic superseded;

  // Offers and the failure reported in this cycle were decided in the one before
  assign live = fresh_start || ev_retry || (live_r && req_valid && held_r);
  assign in_flight = in_flight_r && !req_fail;

  always_comb begin
    taken_live  = take && live;
    flight_type = taken_live ? req_type : flight_type_r;
    acked_now   = ack_event && in_flight && (event_ack_type_r == flight_type_r);
    superseded  = i_send_valid && (taken_live || in_flight) && !acked_now && !os_lost;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= 1'b0;
      live_r <= 1'b0;
      in_flight_r <= 1'b0;
      retries_r <= '0;
      supersede_r <= 1'b0;
      owed_age_r <= '0;
    end else begin
      owed_r <= (owed_r && !fresh_start && !os_lost) || i_send_valid;
      live_r <= live && !take && !os_lost && !i_send_valid && !acked_now;
      in_flight_r <= (taken_live || in_flight) && !acked_now && !os_lost && !superseded;
      flight_type_r <= flight_type;
      if (fresh_start) begin
        retries_r <= '0;
      end else if (ev_retry && (retries_r != '1)) begin
        retries_r <= retries_r + COUNT_W'(1);
      end
      supersede_r <= superseded;
      if (i_send_valid || !owed_r) begin
        owed_age_r <= '0;
      end else if (owed_age_r != '1) begin
        owed_age_r <= owed_age_r + COUNT_W'(1);
      end
    end
    if (i_send_valid) begin
      latest_type_r <= i_send_type;
    end
  end

  // Properties, out of reset only, because the reset takes the offer off the
  // port at once while the registered event pulses still show the cycle before
  logic check_r = 1'b0;

  always_ff @(posedge i_clk) begin
    check_r <= !init_r;
  end

  always_comb begin
    if (check_r && i_rst_n) begin
      // An offer stays on the port, unchanged, until it is taken
      offer_held : assert (!held_r || (req_valid && (req_type == held_type_r)));

      // A new offer is the latest engine request, never an older or a repeated one
      fresh_is_latest : assert (!fresh_start || (owed_r && (req_type == latest_type_r)));

      // A new offer waits until nothing is in flight, unless it supersedes
      one_in_flight : assert (!fresh_start || !in_flight || ev_supersede);

      // A retry resends the request in flight, within the limit
      retry_resends :
      assert (!ev_retry || (offer_start && in_flight && (req_type == flight_type_r)));
      retry_limit_kept : assert (!ev_retry || (retries_r < COUNT_W'(retry_limit)));

      // A failure ends the request in flight after exactly the limit of retries
      fail_after_limit :
      assert (!req_fail || (in_flight_r && (fail_type == flight_type_r)
          && (retries_r == COUNT_W'(retry_limit))));

      // A supersede is counted exactly when a new request replaces one in flight
      supersede_counted : assert (ev_supersede == supersede_r);

`ifdef FAIR
      // An engine request not dropped by a loss of operational state is offered
      // within the bound
      owed_offered : assert (owed_age_r <= COUNT_W'(OWED_BOUND));
`endif
    end
  end

  // Reachability
  always_comb begin
    if (check_r) begin
      retry_then_fail : cover (req_fail && (retry_limit == 4'(RETRY_LIMIT_MAX)));
      supersede_seen : cover (ev_supersede && fresh_start);
      pending_behind_flight : cover (fresh_start && (owed_age_r > COUNT_W'(2)));
    end
  end

endmodule
