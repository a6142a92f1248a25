// Negotiation with the OLT.
// OLT events are registered at the port and act one cycle later on the
// sleep-allow mask and the request queue. The head of the queue is either on
// the request port or in flight waiting for its acknowledgment, and a new
// request from the engine replaces it. An offer must stay on the port until
// the PLOAM engine takes it, so one that is dropped or replaced is sent as an
// orphan and then forgotten, with the new request pending behind it.
module rbl_psm_negotiation
  import rbl_psm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_frame_tick,
    // Only the retry fields of the configuration are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input psm_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // OLT events
    input  logic                       i_olt_valid,
    output logic                       o_olt_ready,
    input  olt_event_e                 i_olt_event,
    input  logic       [NUM_MODES-1:0] i_olt_mask,
    input  req_type_e                  i_olt_ack_type,

    // Requests to the PLOAM engine
    output logic      o_req_valid,
    input  logic      i_req_ready,
    output req_type_e o_req_type,

    // Engine
    input  logic                      i_send_valid,
    input  req_type_e                 i_send_type,
    output logic      [NUM_MODES-1:0] o_allow_mask,
    output logic                      o_acked,
    output req_type_e                 o_acked_type,
    output logic                      o_req_fail,
    output req_type_e                 o_fail_type,

    // Events
    output logic o_ev_retry,
    output logic o_ev_supersede,
    output logic o_ev_fail,
    output logic o_ev_mismatch
);

  localparam int RETRY_W = 4;

  typedef enum logic [2:0] {
    HEAD_IDLE   = 3'd0,
    HEAD_OFFER  = 3'd1,
    HEAD_WAIT   = 3'd2,
    HEAD_RESEND = 3'd3,
    HEAD_ORPHAN = 3'd4
  } head_state_e;

  // Registers
  logic event_valid_r;
  olt_event_e event_r;
  logic [NUM_MODES-1:0] event_mask_r;
  req_type_e event_ack_type_r;
  logic [NUM_MODES-1:0] allow_mask_r;
  logic [NUM_MODES-1:0] allow_mask_nxt;
  head_state_e head_r;
  head_state_e head_nxt;
  req_type_e head_type_r;
  req_type_e head_type_nxt;
  logic pend_valid_r;
  logic pend_valid_nxt;
  req_type_e pend_type_r;
  req_type_e pend_type_nxt;
  logic [RETRY_W-1:0] retries_r;
  logic [RETRY_W-1:0] retries_nxt;
  logic [FRAMES_W-1:0] interval_r;
  logic [FRAMES_W-1:0] interval_nxt;
  logic interval_load_r;
  logic acked_r;
  logic acked_nxt;
  req_type_e acked_type_r;
  req_type_e acked_type_nxt;
  logic fail_r;
  logic fail_nxt;
  req_type_e fail_type_r;
  logic retry_r;
  logic retry_nxt;
  logic supersede_r;
  logic supersede_nxt;
  logic mismatch_r;
  logic mismatch_nxt;

  // Port state
  logic orphan;
  logic offering;
  logic taken;
  logic in_flight;
  logic interval_done;

  assign orphan = head_r == HEAD_ORPHAN;
  assign offering = (head_r == HEAD_OFFER) || (head_r == HEAD_RESEND) || orphan;
  assign taken = offering && i_req_ready;
  assign in_flight = (head_r == HEAD_WAIT) || (head_r == HEAD_RESEND);
  // Retry interval
  // A send sets a load flag and the interval is taken in the next cycle, so
  // the PLOAM engine's ready never reaches the decrement.
  logic [FRAMES_W-1:0] interval;

  assign interval = interval_load_r ? i_cfg.retry_interval : interval_r;
  assign interval_done = (head_r == HEAD_WAIT)
      && ((interval == '0) || ((interval == FRAMES_W'(1'b1)) && i_frame_tick));

  always_comb begin
    interval_nxt = interval;
    if ((head_r == HEAD_WAIT) && i_frame_tick && (interval != '0)) begin
      interval_nxt = interval - FRAMES_W'(1'b1);
    end
  end

  // Queue update
  // The steps run in order within one cycle: the port transfer, the OLT event,
  // the engine's new request, the retry interval, and the move of the pending
  // request to the head.
  always_comb begin
    head_nxt = head_r;
    head_type_nxt = head_type_r;
    pend_valid_nxt = pend_valid_r;
    pend_type_nxt = pend_type_r;
    retries_nxt = retries_r;
    allow_mask_nxt = allow_mask_r;
    acked_nxt = acked_r;
    acked_type_nxt = acked_type_r;
    fail_nxt = 1'b0;
    retry_nxt = 1'b0;
    supersede_nxt = 1'b0;
    mismatch_nxt = 1'b0;

    // Port transfer
    if (taken) begin
      if (orphan) begin
        head_nxt = HEAD_IDLE;
      end else begin
        head_nxt = HEAD_WAIT;
        if (head_r == HEAD_OFFER) begin
          retries_nxt = '0;
        end
      end
    end

    // OLT event
    if (event_valid_r) begin
      unique case (event_r)
        OLT_ALLOW_ON:  allow_mask_nxt = event_mask_r;
        OLT_ALLOW_OFF: allow_mask_nxt = '0;
        OLT_ACK: begin
          if (in_flight && (event_ack_type_r == head_type_r)) begin
            acked_nxt = 1'b1;
            acked_type_nxt = event_ack_type_r;
            head_nxt = (head_nxt == HEAD_RESEND) ? HEAD_ORPHAN : HEAD_IDLE;
          end else begin
            mismatch_nxt = 1'b1;
          end
        end
        OLT_OS_LOST: begin
          allow_mask_nxt = '0;
          acked_nxt = 1'b0;
          pend_valid_nxt = 1'b0;
          if ((head_nxt == HEAD_OFFER) || (head_nxt == HEAD_RESEND)) begin
            head_nxt = HEAD_ORPHAN;
          end else if (head_nxt == HEAD_WAIT) begin
            head_nxt = HEAD_IDLE;
          end
        end
      endcase
    end

    // New request from the engine
    // The engine never hands over the type of a head that is offered or in
    // flight, so a new request replaces whatever is at the head without a
    // type compare. An offer on the port is left there as an orphan.
    if (i_send_valid) begin
      acked_nxt = 1'b0;
      case (head_nxt)
        HEAD_IDLE: begin
          head_nxt = HEAD_OFFER;
          head_type_nxt = i_send_type;
          pend_valid_nxt = 1'b0;
        end
        HEAD_WAIT: begin
          supersede_nxt = 1'b1;
          head_nxt = HEAD_OFFER;
          head_type_nxt = i_send_type;
          pend_valid_nxt = 1'b0;
        end
        HEAD_RESEND: begin
          supersede_nxt = 1'b1;
          head_nxt = HEAD_ORPHAN;
          pend_valid_nxt = 1'b1;
          pend_type_nxt = i_send_type;
        end
        // HEAD_OFFER, HEAD_ORPHAN and the unused encodings
        default: begin
          head_nxt = HEAD_ORPHAN;
          pend_valid_nxt = 1'b1;
          pend_type_nxt = i_send_type;
        end
      endcase
    end

    // Retry interval
    // An acknowledgment or a supersede in this cycle has already moved the head
    // out of the waiting state, so both win over the interval.
    if (interval_done && (head_nxt == HEAD_WAIT)) begin
      if (retries_r < i_cfg.retry_limit) begin
        head_nxt = HEAD_RESEND;
        retries_nxt = retries_r + RETRY_W'(1'b1);
        retry_nxt = 1'b1;
      end else begin
        head_nxt = HEAD_IDLE;
        fail_nxt = 1'b1;
      end
    end

    // Pending request to the head
    if ((head_nxt == HEAD_IDLE) && pend_valid_nxt) begin
      head_nxt = HEAD_OFFER;
      head_type_nxt = pend_type_nxt;
      pend_valid_nxt = 1'b0;
    end
  end

  // State registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r <= 1'b0;
      event_r <= OLT_ALLOW_ON;
      event_mask_r <= '0;
      event_ack_type_r <= REQ_AWAKE;
      allow_mask_r <= '0;
      head_r <= HEAD_IDLE;
      head_type_r <= REQ_AWAKE;
      pend_valid_r <= 1'b0;
      pend_type_r <= REQ_AWAKE;
      retries_r <= '0;
      interval_r <= '0;
      interval_load_r <= 1'b0;
      acked_r <= 1'b0;
      acked_type_r <= REQ_AWAKE;
      fail_r <= 1'b0;
      fail_type_r <= REQ_AWAKE;
      retry_r <= 1'b0;
      supersede_r <= 1'b0;
      mismatch_r <= 1'b0;
    end else begin
      event_valid_r <= i_olt_valid;
      if (i_olt_valid) begin
        event_r <= i_olt_event;
        event_mask_r <= i_olt_mask;
        event_ack_type_r <= i_olt_ack_type;
      end
      allow_mask_r <= allow_mask_nxt;
      head_r <= head_nxt;
      head_type_r <= head_type_nxt;
      pend_valid_r <= pend_valid_nxt;
      pend_type_r <= pend_type_nxt;
      retries_r <= retries_nxt;
      interval_r <= interval_nxt;
      interval_load_r <= taken && !orphan;
      acked_r <= acked_nxt;
      acked_type_r <= acked_type_nxt;
      fail_r <= fail_nxt;
      if (fail_nxt) begin
        fail_type_r <= head_type_r;
      end
      retry_r <= retry_nxt;
      supersede_r <= supersede_nxt;
      mismatch_r <= mismatch_nxt;
    end
  end

  // Outputs
  // Ready follows the reset directly so that an event offered in the first
  // cycle after reset is taken.
  assign o_olt_ready = i_rst_n;
  // Valid is gated the same way, so a request left on the port when a reset
  // comes is not taken and then forgotten.
  assign o_req_valid = offering && i_rst_n;
  assign o_req_type = head_type_r;
  assign o_allow_mask = allow_mask_r;
  assign o_acked = acked_r;
  assign o_acked_type = acked_type_r;
  assign o_req_fail = fail_r;
  assign o_fail_type = fail_type_r;
  assign o_ev_retry = retry_r;
  assign o_ev_supersede = supersede_r;
  assign o_ev_fail = fail_r;
  assign o_ev_mismatch = mismatch_r;

`ifndef SYNTHESIS
  // Assertions

  // Sends of the request at the head, frame strobes since the last send, and
  // the interval as it was taken in the cycle after the send
  logic [RETRY_W:0] check_sends_r;
  logic [FRAMES_W:0] check_ticks_r;
  logic [FRAMES_W-1:0] check_interval_r;
  logic [FRAMES_W-1:0] check_interval;
  logic check_fresh_r;

  assign check_interval = interval_load_r ? i_cfg.retry_interval : check_interval_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_sends_r <= '0;
      check_ticks_r <= '0;
      check_interval_r <= '0;
      check_fresh_r <= 1'b0;
    end else begin
      check_fresh_r <= 1'b0;
      check_interval_r <= check_interval;
      if (taken && !orphan) begin
        check_sends_r <= (head_r == HEAD_OFFER) ? (RETRY_W + 1)'(1'b1)
            : check_sends_r + (RETRY_W + 1)'(1'b1);
        check_ticks_r <= '0;
        check_fresh_r <= 1'b1;
      end else if (i_frame_tick) begin
        check_ticks_r <= check_ticks_r + (FRAMES_W + 1)'(1'b1);
      end
    end
  end

  req_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req_type
  ));

  // One in flight and one pending: a request waits in the pending slot only
  // behind an orphan on the port.
  pending_behind_orphan_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_valid_r |-> orphan);

  head_state_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_r <= HEAD_ORPHAN);

  // Retries and failure follow the limit, each one interval after a send.
  retry_within_limit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retry_nxt |-> check_sends_r <= (RETRY_W + 1)'(i_cfg.retry_limit));

  fail_after_limit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fail_nxt |-> check_sends_r >= (RETRY_W + 1)'(i_cfg.retry_limit) + (RETRY_W + 1)'(1'b1));

  interval_frames_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      interval_done |-> (check_interval == '0) ? check_fresh_r
      : (check_ticks_r + (FRAMES_W + 1)'(i_frame_tick) == (FRAMES_W + 1)'(check_interval)));

  // Outcome pulses come one at a time for the head.
  outcome_exclusive_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {retry_nxt, fail_nxt, supersede_nxt}
  ));

  allow_two_cycles_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_olt_valid && (i_olt_event == OLT_ALLOW_OFF) |=> ##1 o_allow_mask == '0);


  // Request model built from the ports and the registered OLT events. An offer
  // starts in a cycle that does not continue one held from the cycle before.
  // owed: the latest engine request has not been offered yet
  // live: the offer on the port goes in flight when taken
  // in flight: taken and not yet acknowledged, failed, superseded or dropped
  logic check_held_r;
  logic check_owed_r;
  req_type_e check_latest_r;
  logic check_live_r;
  logic check_flight_r;
  req_type_e check_flight_type_r;
  logic check_supersede_r;

  logic check_os_lost;
  logic check_offer_start;
  logic check_new_offer;
  logic check_take;
  logic check_live;
  logic check_in_flight;
  logic check_taken_live;
  logic check_acked;
  logic check_superseded;
  req_type_e check_flight_type;

  assign check_os_lost = event_valid_r && (event_r == OLT_OS_LOST);
  assign check_offer_start = o_req_valid && !check_held_r;
  assign check_new_offer = check_offer_start && !o_ev_retry;
  assign check_take = o_req_valid && i_req_ready;
  assign check_live = check_new_offer || o_ev_retry || (check_live_r && o_req_valid && check_held_r);
  assign check_in_flight = check_flight_r && !o_req_fail;
  assign check_taken_live = check_take && check_live;
  assign check_flight_type = check_taken_live ? o_req_type : check_flight_type_r;
  assign check_acked = event_valid_r && (event_r == OLT_ACK) && check_in_flight
      && (event_ack_type_r == check_flight_type_r);
  assign check_superseded = i_send_valid && (check_taken_live || check_in_flight) && !check_acked
      && !check_os_lost;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_held_r <= 1'b0;
      check_owed_r <= 1'b0;
      check_live_r <= 1'b0;
      check_flight_r <= 1'b0;
      check_supersede_r <= 1'b0;
      check_flight_type_r <= REQ_AWAKE;
      check_latest_r <= REQ_AWAKE;
    end else begin
      check_held_r <= o_req_valid && !i_req_ready;
      check_owed_r <= (check_owed_r && !check_new_offer && !check_os_lost) || i_send_valid;
      check_live_r <= check_live && !check_take && !check_os_lost && !check_acked && !i_send_valid;
      check_flight_r <= (check_taken_live || check_in_flight) && !check_acked && !check_os_lost
          && !check_superseded;
      check_supersede_r <= check_superseded;
      check_flight_type_r <= check_flight_type;
      if (i_send_valid) begin
        check_latest_r <= i_send_type;
      end
    end
  end

  // A new offer is the latest engine request, never an older or a repeated one.
  new_offer_latest_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_new_offer |-> check_owed_r && (o_req_type == check_latest_r));

  // A new offer waits until nothing is in flight, unless it supersedes.
  one_in_flight_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_new_offer |-> !check_in_flight || o_ev_supersede);

  // A retry resends the request in flight.
  retry_resends_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ev_retry |-> check_offer_start && check_in_flight && (o_req_type == check_flight_type_r));

  // A supersede is counted exactly when a new request replaces one in flight.
  supersede_counted_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_supersede == check_supersede_r);

  // The engine hands over a new type whenever the head is offered or in flight.
  // The hand-over above relies on it, and the handover proof shows it for the
  // engine.
  new_type_at_handover_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_send_valid && ((head_r == HEAD_OFFER) || in_flight) |-> i_send_type != head_type_r);
`endif

endmodule
