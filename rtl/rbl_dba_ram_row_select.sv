// Row select on the read side of a RAM wrapper's macro tiling
module rbl_dba_ram_row_select #(
    parameter int ROWS,
    parameter int ROW_W,
    parameter int PADDED_W,
    parameter int WIDTH
) (
    // A single row needs no select, so the clock, enable and row go unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                           i_clk,
    input  logic                           i_rd_en,
    input  logic [ROW_W-1:0]               i_rd_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ ROWS-1:0][PADDED_W-1:0] i_row_data,
    output logic [WIDTH-1:0]               o_rd_data
);

  // Pad bits of the last column are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PADDED_W-1:0] read_word;
  /* verilator lint_on UNUSEDSIGNAL */

  // Rows past the last one read as zero, so the select never leaves the array
  if (ROWS > 1) begin : g_row_select
    logic [ROW_W-1:0] read_row_r;
    logic [(1 << ROW_W)-1:0][PADDED_W-1:0] rows_padded;

    // The row select is a data path flop like the macro outputs it steers
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        read_row_r <= i_rd_row;
      end
    end

    for (genvar r = 0; r < (1 << ROW_W); r++) begin : g_pad_rows
      if (r < ROWS) begin : g_used
        assign rows_padded[r] = i_row_data[r];
      end else begin : g_empty
        assign rows_padded[r] = '0;
      end
    end

    assign read_word = rows_padded[read_row_r];
  end else begin : g_single_row
    assign read_word = i_row_data[0];
  end

  assign o_rd_data = read_word[WIDTH-1:0];

endmodule
