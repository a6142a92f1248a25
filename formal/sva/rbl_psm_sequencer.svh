// Progress checks for the assertion section of rbl_psm_sequencer

  // Largest timeout since reset, which bounds every transition
  logic [CYC_W-1:0] check_timeout_max_r;
  logic [CYC_W-1:0] check_timeout_max;

  always_comb begin
    check_timeout_max = check_timeout_max_r;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (i_timeout[d] > check_timeout_max) begin
        check_timeout_max = i_timeout[d];
      end
    end
  end

  // Cycles since the inputs or a request last moved
  localparam logic [31:0] CHECK_DOMAINS = NUM_DOMAINS;

  pwr_target_e check_target_r;
  logic check_demand_r;
  logic check_sync_r;
  logic check_run_r;
  logic check_still;
  logic [31:0] check_gap_r;
  logic [31:0] check_gap_limit;

  assign check_still = check_run_r && (i_target == check_target_r)
      && (i_tx_demand == check_demand_r) && (i_rx_sync == check_sync_r);
  assign check_gap_limit = CHECK_DOMAINS * (32'(check_timeout_max) * 32'd2 + 32'd5) + 32'd4;

  always_ff @(posedge i_clk) begin
    check_target_r <= i_target;
    check_demand_r <= i_tx_demand;
    check_sync_r   <= i_rx_sync;
    check_run_r    <= i_rst_n;
    if (!i_rst_n) begin
      check_timeout_max_r <= '0;
      check_gap_r <= '0;
    end else begin
      check_timeout_max_r <= check_timeout_max;
      if (!check_still || (o_pwr_req != req_delay_r[1])) begin
        check_gap_r <= '0;
      end else if (check_gap_r != '1) begin
        check_gap_r <= check_gap_r + 32'd1;
      end
    end
  end

  // A request moves only to the level wanted in the cycle before.
  moves_toward_wanted_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_run_r |-> ((o_pwr_req ^ req_delay_r[1]) & (o_pwr_req ^ $past(wanted))) == '0);

  // While the inputs hold still, the requests never stand still for longer
  // than one round trip per domain unless they are all at their wanted levels.
  no_stall_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_still && (check_gap_r >= check_gap_limit) |-> o_pwr_req == wanted);
