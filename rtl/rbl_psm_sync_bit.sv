// Bit synchronizer wrapper
module rbl_psm_sync_bit #(
    parameter int   STAGES    = 2,
    parameter logic RESET_VAL = 1'b0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_d,
    output logic o_q
);

  // A library synchronizer cell replaces this chain in a production netlist.
  logic [STAGES-1:0] chain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_r <= {STAGES{RESET_VAL}};
    end else begin
      chain_r <= {chain_r[STAGES-2:0], i_d};
    end
  end

  assign o_q = chain_r[STAGES-1];

  initial begin
    assert (STAGES >= 2)
    else $error("synchronizer needs at least two stages");
  end

endmodule
