// Serial shift-add multiplier, two's complement multiplicand by unsigned multiplier
module rbl_psm_serial_mult #(
    parameter int A_W = 17,
    parameter int B_W = 16,
    parameter int P_W = A_W + B_W
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_start,
    input  logic           i_abort,
    input  logic [A_W-1:0] i_a,
    input  logic [B_W-1:0] i_b,
    output logic           o_busy,
    output logic           o_done,
    output logic [P_W-1:0] o_product
);

  localparam int COUNT_W = $clog2(B_W + 1);
  localparam logic [COUNT_W-1:0] STEPS = COUNT_W'(B_W);
  localparam logic [COUNT_W-1:0] LAST = 1;

  // Control
  logic busy_r;
  logic done_r;
  logic [COUNT_W-1:0] count_r;

  // Operands and partial product, high part one bit wider than the multiplicand
  logic [A_W-1:0] multiplicand_r;
  logic [A_W:0] high_r;
  logic [B_W-1:0] low_r;
  logic [A_W:0] high_sum;

  // One multiplier bit per cycle, LSB first
  assign high_sum = low_r[0] ? high_r + {multiplicand_r[A_W-1], multiplicand_r} : high_r;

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
      multiplicand_r <= i_a;
      high_r <= '0;
      low_r <= i_b;
    end else if (busy_r) begin
      {high_r, low_r} <= {high_sum[A_W], high_sum, low_r[B_W-1:1]};
    end
  end

  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_product = P_W'({high_r, low_r});

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Reference operands for the result check
  logic [A_W-1:0] check_a_r;
  logic [B_W-1:0] check_b_r;

  always_ff @(posedge i_clk) begin
    if (i_start && !busy_r) begin
      check_a_r <= i_a;
      check_b_r <= i_b;
    end
  end

  initial begin
    assert (P_W >= A_W + B_W)
    else $error("product narrower than its operands");
  end

  // Start only when idle
  a_start_idle :
  assert property (i_start |-> !o_busy);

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
  assert property (disable iff (!i_rst_n || i_abort) i_start |-> ##(B_W+1) o_done);

  // Product against the simulator's own multiply
  logic [P_W-1:0] expected_product;
  assign expected_product = unsigned'(P_W'($signed(check_a_r) * $signed({1'b0, check_b_r})));

  a_product :
  assert property (o_done |-> o_product == expected_product);
`endif

endmodule
