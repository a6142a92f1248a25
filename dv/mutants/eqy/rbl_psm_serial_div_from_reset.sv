// Divider held in reset in the first cycle, for equivalence from reset. The
// outputs leave through one register, so that no output of the divider is a
// match point of the proof.
module rbl_psm_serial_div_from_reset #(
    parameter int DIVIDEND_W = 48,
    parameter int DIVISOR_W  = 24
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_start,
    input  logic                                i_abort,
    input  logic [DIVIDEND_W-1:0]               i_dividend,
    input  logic [ DIVISOR_W-1:0]               i_divisor,
    output logic [DIVIDEND_W+DIVISOR_W+1:0] o_all
);

  // The only initialized flop: it forces reset in the first cycle
  logic started = 1'b0;
  logic busy;
  logic done;
  logic [DIVIDEND_W-1:0] quotient;
  logic [DIVISOR_W-1:0] remainder;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
    o_all   <= {busy, done, quotient, remainder};
  end

  rbl_psm_serial_div #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (DIVISOR_W)
  ) u_unit (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n && started),
      .i_start    (i_start),
      .i_abort    (i_abort),
      .i_dividend (i_dividend),
      .i_divisor  (i_divisor),
      .o_busy     (busy),
      .o_done     (done),
      .o_quotient (quotient),
      .o_remainder(remainder)
  );

endmodule
