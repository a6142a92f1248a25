// Port-level request checks for the assertion section of rbl_psm_negotiation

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
      && !check_os_lost && (i_send_type != check_flight_type);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_held_r <= 1'b0;
      check_owed_r <= 1'b0;
      check_live_r <= 1'b0;
      check_flight_r <= 1'b0;
      check_supersede_r <= 1'b0;
    end else begin
      check_held_r <= o_req_valid && !i_req_ready;
      check_owed_r <= (check_owed_r && !check_new_offer && !check_os_lost) || i_send_valid;
      check_live_r <= check_live && !check_take && !check_os_lost && !check_acked
          && !(i_send_valid && (i_send_type != o_req_type));
      check_flight_r <= (check_taken_live || check_in_flight) && !check_acked && !check_os_lost
          && !check_superseded;
      check_supersede_r <= check_superseded;
    end
    check_flight_type_r <= check_flight_type;
    if (i_send_valid) begin
      check_latest_r <= i_send_type;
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
