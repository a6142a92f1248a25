// One-read one-write RAM wrapper, built from flops below 4,096 bits
module rbl_psm_ram_1r1w #(
    parameter int DEPTH  = 16,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  // Storage holds data only, so it carries no reset; readers qualify every
  // entry with their own valid state.
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= i_wr_data;
    end
  end

  // Asynchronous read, one flop array deep. Addresses past a depth that is no
  // power of two read zero, so no read is left undefined.
  if (DEPTH == (1 << ADDR_W)) begin : g_full_read
    assign o_rd_data = mem_r[i_rd_addr];
  end else begin : g_bounded_read
    assign o_rd_data = (32'(i_rd_addr) < DEPTH) ? mem_r[i_rd_addr] : '0;
  end

`ifndef SYNTHESIS
  // Assertions

  initial begin
    assert (DEPTH * WIDTH <= 4096)
    else $error("array over 4,096 bits needs a memory macro");
  end

  // The write port is driven from state that is arbitrary until the first
  // reset edge, so the address check starts after that edge and then checks
  // every write. The flag is set with the edge's own updates, because a check
  // run at that edge would still see the state from before it.
  logic check_reset_seen;

  initial begin
    check_reset_seen = 1'b0;
    @(posedge i_clk iff !i_rst_n);
    check_reset_seen <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (check_reset_seen && i_wr_en) begin
      assert (32'(i_wr_addr) < DEPTH)
      else $error("write address out of range");
    end
  end
`endif

endmodule
