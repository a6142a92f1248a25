// Forced-wake latency checks for a new assertion section at the end of rbl_psm

`ifndef SYNTHESIS
  // Assertions

  // A record's forced-wake flag counts in the first cycle it is offered.
  logic check_offer_held_r;
  logic check_first_forced;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_offer_held_r <= 1'b0;
    end else begin
      check_offer_held_r <= i_grant_valid && !o_grant_ready;
    end
  end

  assign check_first_forced = i_grant_valid && i_grant_forced && !check_offer_held_r;

  // The engine is in active-held two cycles after the flag.
  forced_wake_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_first_forced |-> ##2 o_state == ST_ACTIVE_HELD);

  // A request may move in the cycle the wake reaches the sequencer when the
  // quiet cycles after reset are over, nothing is being taken down, and either
  // no transition is in flight and some request differs from the full target,
  // or the one in flight was started by the walk and now wants to turn back.
  // Raising keeps the dependency order, so a reversal upward also needs every
  // lower domain up or not wanted.
  logic [2:0] check_since_reset_r;
  logic [NUM_DOMAINS-1:0] check_wanted_full;
  logic [NUM_DOMAINS-1:0] check_in_flight;
  logic [NUM_DOMAINS-1:0] check_need;
  logic [NUM_DOMAINS-1:0] check_lower_rising;
  logic check_may_move;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_since_reset_r <= '0;
    end else if (check_since_reset_r != '1) begin
      check_since_reset_r <= check_since_reset_r + 3'd1;
    end
  end

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      check_wanted_full[d] = kind_is_tx(DOMAIN_KIND[d]) ? rx_sync_r : 1'b1;
      check_lower_rising[d] = 1'b0;
      for (int lower = 0; lower < d; lower++) begin
        if (!o_pwr_req[lower] && check_wanted_full[lower]) begin
          check_lower_rising[d] = 1'b1;
        end
      end
    end
  end

  assign check_in_flight = u_sequencer.open_r;
  assign check_need = o_pwr_req ^ check_wanted_full;
  assign check_may_move = (check_since_reset_r >= 3'd4) && (u_sequencer.reopen == '0)
      && ((check_in_flight & ~u_sequencer.driven_r) == '0) && ($countones(check_in_flight) <= 1)
      && (((check_in_flight == '0) && (check_need != '0))
      || ((check_in_flight & check_need & ~(check_lower_rising & check_wanted_full)) != '0));

  // A power request moves within three cycles of the flag when one may move.
  forced_wake_request_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_first_forced ##2 check_may_move |=> (o_pwr_req != $past(o_pwr_req))
      || ($past(o_pwr_req) != $past(o_pwr_req, 2)) || ($past(o_pwr_req, 2) != $past(o_pwr_req, 3)));
`endif
