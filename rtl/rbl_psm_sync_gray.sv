// Gray counter synchronizer wrapper
module rbl_psm_sync_gray #(
    parameter int WIDTH  = 16,
    parameter int STAGES = 2
) (
    input  logic             i_clk,    // destination clock
    input  logic             i_rst_n,  // destination reset, synchronous, active low
    input  logic [WIDTH-1:0] i_gray,   // Gray count, registered in the source domain
    output logic [WIDTH-1:0] o_gray,   // synchronized Gray count
    output logic [WIDTH-1:0] o_bin     // binary of o_gray, one cycle later
);

  logic [WIDTH-1:0] bin_nxt;
  logic [WIDTH-1:0] bin_r;

  // One synchronizer per bit. A Gray count moves one bit per step, so the
  // bits may resolve on different cycles and still give a neighbouring count.
  for (genvar i = 0; i < WIDTH; i++) begin : g_bit
    rbl_psm_sync_bit #(
        .STAGES(STAGES)
    ) u_sync (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (i_gray[i]),
        .o_q    (o_gray[i])
    );
  end

  // Gray to binary
  always_comb begin
    bin_nxt[WIDTH-1] = o_gray[WIDTH-1];
    for (int i = WIDTH - 2; i >= 0; i--) begin
      bin_nxt[i] = bin_nxt[i+1] ^ o_gray[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin_r <= '0;
    end else begin
      bin_r <= bin_nxt;
    end
  end

  assign o_bin = bin_r;

  initial begin
    assert (WIDTH >= 2)
    else $error("Gray synchronizer needs at least two bits");
  end

endmodule
