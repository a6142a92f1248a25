// Behaviour of a one-port fakeram macro for simulation and lint. A read
// returns the word on the next edge and rd_out holds until the next read. A
// write cycle leaves rd_out as it was.
module rbl_dba_fakeram_model #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_r[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem_r[addr_in];
    end
  end

endmodule
