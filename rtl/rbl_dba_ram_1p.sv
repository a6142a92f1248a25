// One-port RAM wrapper with a synchronous read. Up to 4,096 bits it is built
// from flops, above that from a tiling of the kit's one-port fakeram7 macros,
// the kind with the least area, halo included. A read in cycle t gives its word
// in cycle t + 1, and the output holds until the next read.
module rbl_dba_ram_1p
  import rbl_dba_macro_pkg::*;
#(
    parameter int DEPTH,
    parameter int WIDTH
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int ADDR_W = $clog2(DEPTH);

  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros
    localparam int KIND = ram_1p_kind(DEPTH, WIDTH);
    localparam int MACRO_DEPTH = ram_1p_depth(KIND);
    localparam int MACRO_WIDTH = ram_1p_width(KIND);
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [ROW_W-1:0] row;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [PADDED_W-1:0] padded_wdata;
    logic [ROWS-1:0][PADDED_W-1:0] row_rdata;

    // Row from the high address bits, word within the macro from the low ones
    if (ROWS > 1) begin : g_row
      assign row = i_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign row = '0;
    end

    if (ADDR_W >= MACRO_ADDR_W) begin : g_addr
      assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
    end else begin : g_short_addr
      assign macro_addr = MACRO_ADDR_W'(i_addr);
    end

    if (PADDED_W > WIDTH) begin : g_pad
      assign padded_wdata = {(PADDED_W - WIDTH)'(0), i_wdata};
    end else begin : g_no_pad
      assign padded_wdata = i_wdata;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      for (genvar c = 0; c < COLUMNS; c++) begin : g_columns
        rbl_dba_macro_1p #(
            .KIND(KIND)
        ) u_macro (
            .i_clk  (i_clk),
            .i_ce   (i_en && row == ROW_W'(r)),
            .i_we   (i_we),
            .i_addr (macro_addr),
            .i_wdata(padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .o_rdata(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    rbl_dba_ram_row_select #(
        .ROWS    (ROWS),
        .ROW_W   (ROW_W),
        .PADDED_W(PADDED_W),
        .WIDTH   (WIDTH)
    ) u_row_select (
        .i_clk     (i_clk),
        .i_rd_en   (i_en && !i_we),
        .i_rd_row  (row),
        .i_row_data(row_rdata),
        .o_rd_data (o_rdata)
    );
  end

`ifndef SYNTHESIS
  // Assertions

  // The requesting units hold reset from time 0, so their request flops are
  // defined from the second edge on and the check starts there.
  logic check_armed;

  initial begin
    check_armed = 1'b0;
    @(posedge i_clk);
    check_armed <= 1'b1;
  end

  assert property (@(posedge i_clk) check_armed && i_en |-> 32'(i_addr) < DEPTH)
  else $error("address %0d out of range", i_addr);
`endif

endmodule
