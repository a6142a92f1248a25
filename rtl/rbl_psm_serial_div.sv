// Serial restoring divider, unsigned, one quotient bit per cycle
module rbl_psm_serial_div #(
    parameter int DIVIDEND_W = 48,
    parameter int DIVISOR_W  = 24
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_start,
    input  logic                  i_abort,
    input  logic [DIVIDEND_W-1:0] i_dividend,
    input  logic [ DIVISOR_W-1:0] i_divisor,
    output logic                  o_busy,
    output logic                  o_done,
    output logic [DIVIDEND_W-1:0] o_quotient,
    output logic [ DIVISOR_W-1:0] o_remainder
);

  localparam int COUNT_W = $clog2(DIVIDEND_W + 1);
  localparam logic [COUNT_W-1:0] STEPS = COUNT_W'(DIVIDEND_W);
  localparam logic [COUNT_W-1:0] LAST = 1;

  // Control
  logic busy_r;
  logic done_r;
  logic [COUNT_W-1:0] count_r;

  // The dividend shifts out of the quotient register MSB first while quotient
  // bits shift in at the bottom.
  logic [DIVISOR_W-1:0] divisor_r;
  logic [DIVISOR_W-1:0] remainder_r;
  logic [DIVIDEND_W-1:0] quotient_r;

  // Trial subtraction, the top bit is the borrow
  logic [DIVISOR_W+1:0] trial;
  logic fits;

  assign trial = {1'b0, remainder_r, quotient_r[DIVIDEND_W-1]} - {2'b00, divisor_r};
  assign fits  = !trial[DIVISOR_W+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      done_r  <= 1'b0;
      count_r <= '0;
    end else begin
      done_r <= 1'b0;
      if (i_abort) begin
        busy_r <= 1'b0;
      end else if (i_start) begin
        busy_r  <= 1'b1;
        count_r <= STEPS;
      end else if (busy_r) begin
        count_r <= count_r - 1'b1;
        if (count_r == LAST) begin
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
      remainder_r <= '0;
      quotient_r  <= i_dividend;
    end else if (busy_r) begin
      remainder_r <= fits ? trial[DIVISOR_W-1:0] : {remainder_r[DIVISOR_W-2:0],
                                                    quotient_r[DIVIDEND_W-1]};
      quotient_r <= {quotient_r[DIVIDEND_W-2:0], fits};
    end
  end

  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_quotient = quotient_r;
  assign o_remainder = remainder_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Reference operands for the result check
  logic [DIVIDEND_W-1:0] check_dividend_r;
  logic [ DIVISOR_W-1:0] check_divisor_r;

  always_ff @(posedge i_clk) begin
    if (i_start && !busy_r) begin
      check_dividend_r <= i_dividend;
      check_divisor_r  <= i_divisor;
    end
  end

  // Start only when idle, never by zero
  a_start_idle :
  assert property (i_start |-> !o_busy);

  a_divisor_nonzero :
  assert property (i_start |-> i_divisor != '0);

  // Busy from start until done, done one cycle
  a_start_busy :
  assert property (i_start && !i_abort |=> o_busy);

  a_done_idle :
  assert property (o_done |-> !o_busy);

  a_done_pulse :
  assert property (o_done |=> !o_done);

  a_busy_ends :
  assert property ($fell(o_busy) |-> o_done || $past(i_abort));

  a_latency :
  assert property (disable iff (!i_rst_n || i_abort) i_start |-> ##(DIVIDEND_W+1) o_done);

  // Quotient and remainder checked by multiplication, no divide needed
  localparam int CHECK_W = DIVIDEND_W + DIVISOR_W;
  logic [CHECK_W-1:0] rebuilt_dividend;
  assign rebuilt_dividend = CHECK_W'(o_quotient) * CHECK_W'(check_divisor_r) + CHECK_W'(o_remainder);

  a_result :
  assert property (o_done |-> o_remainder < check_divisor_r
      && rebuilt_dividend == CHECK_W'(check_dividend_r));
`endif

endmodule
