// Serial restoring divider, unsigned, two quotient bits per cycle.
// Each step compares four times the partial remainder plus the next two
// dividend bits with one, two and three times the divisor in parallel, so a
// step costs one subtract of the divisor width and a 4:1 select. Three times
// the divisor is formed when the divide starts.
module rbl_dba_divider #(
    parameter int DIVIDEND_W = 32,
    parameter int DIVISOR_W  = 18
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_start,
    input  logic [DIVIDEND_W-1:0] i_dividend,
    input  logic [ DIVISOR_W-1:0] i_divisor,
    output logic                  o_busy,
    output logic                  o_done,
    output logic [DIVIDEND_W-1:0] o_quotient
);

  localparam int STEPS = DIVIDEND_W / 2;
  localparam int STEP_W = $clog2(STEPS + 1);
  localparam logic [STEP_W-1:0] LAST_STEP = 1;
  localparam int PART_W = DIVISOR_W + 2;
  localparam int TRIAL_W = PART_W + 1;

  // Control
  logic busy_r;
  logic done_r;
  logic [STEP_W-1:0] steps_r;

  // The dividend shifts out of the quotient register two bits a step while
  // the quotient digits shift in at the bottom.
  logic [DIVISOR_W-1:0] divisor_r;
  logic [PART_W-1:0] divisor3_r;
  logic [DIVISOR_W-1:0] remainder_r;
  logic [DIVIDEND_W-1:0] quotient_r;

  // Trial subtractions, the top bit of each is the borrow
  logic [PART_W-1:0] partial;
  logic [TRIAL_W-1:0] trial1;
  logic [TRIAL_W-1:0] trial2;
  logic [TRIAL_W-1:0] trial3;
  logic [1:0] digit;
  logic [DIVISOR_W-1:0] remainder_next;

  assign partial = {remainder_r, quotient_r[DIVIDEND_W-1-:2]};
  assign trial1  = {1'b0, partial} - TRIAL_W'(divisor_r);
  assign trial2  = {1'b0, partial} - TRIAL_W'({divisor_r, 1'b0});
  assign trial3  = {1'b0, partial} - TRIAL_W'(divisor3_r);

  always_comb begin
    if (!trial3[TRIAL_W-1]) begin
      digit = 2'd3;
      remainder_next = trial3[DIVISOR_W-1:0];
    end else if (!trial2[TRIAL_W-1]) begin
      digit = 2'd2;
      remainder_next = trial2[DIVISOR_W-1:0];
    end else if (!trial1[TRIAL_W-1]) begin
      digit = 2'd1;
      remainder_next = trial1[DIVISOR_W-1:0];
    end else begin
      digit = 2'd0;
      remainder_next = partial[DIVISOR_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      done_r  <= 1'b0;
      steps_r <= '0;
    end else begin
      done_r <= 1'b0;
      if (i_start && !busy_r) begin
        busy_r  <= 1'b1;
        steps_r <= STEP_W'(STEPS);
      end else if (busy_r) begin
        steps_r <= steps_r - 1'b1;
        if (steps_r == LAST_STEP) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end
      end
    end
  end

  // Datapath
  always_ff @(posedge i_clk) begin
    if (i_start && !busy_r) begin
      divisor_r   <= i_divisor;
      divisor3_r  <= PART_W'(i_divisor) + PART_W'({i_divisor, 1'b0});
      remainder_r <= '0;
      quotient_r  <= i_dividend;
    end else if (busy_r) begin
      remainder_r <= remainder_next;
      quotient_r  <= {quotient_r[DIVIDEND_W-3:0], digit};
    end
  end

  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_quotient = quotient_r;

`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Operands kept for the result check
  logic [DIVIDEND_W-1:0] check_dividend_r;

  always_ff @(posedge i_clk) begin
    if (i_start && !busy_r) begin
      check_dividend_r <= i_dividend;
    end
  end

  // Start only when idle and never by zero, even dividend width
  a_even_width :
  assert property (DIVIDEND_W % 2 == 0);

  a_start_idle :
  assert property (i_start |-> !busy_r);

  a_divisor_nonzero :
  assert property (i_start |-> i_divisor != '0);

  // Fixed latency, done for one cycle
  a_latency :
  assert property (i_start |-> ##(STEPS+1) o_done);

  a_done_pulse :
  assert property (o_done |=> !o_done);

  // Remainder below the divisor at every step
  a_remainder_range :
  assert property (busy_r |-> remainder_r < divisor_r);

  // Quotient checked by multiplication: q * d <= n < (q + 1) * d
  localparam int CHECK_W = DIVIDEND_W + DIVISOR_W + 1;
  logic [CHECK_W-1:0] product;
  assign product = CHECK_W'(o_quotient) * CHECK_W'(divisor_r);

  a_quotient :
  assert property (o_done |-> product <= CHECK_W'(check_dividend_r)
      && product + CHECK_W'(divisor_r) > CHECK_W'(check_dividend_r));
`endif

endmodule
