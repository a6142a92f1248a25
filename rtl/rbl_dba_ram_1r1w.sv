// RAM wrapper with one read and one write port and a synchronous read. Up to
// 4,096 bits it is built from flops. Above that it tiles the kit's fakeregfile
// macros, which have a true read port and a write port, so a read and a write
// never wait for each other as they would on two banks of one-port macros. A
// read of the word written in the same cycle returns the old word.
module rbl_dba_ram_1r1w
  import rbl_dba_macro_pkg::*;
#(
    parameter int DEPTH,
    parameter int WIDTH
) (
    input  logic                     i_clk,
    input  logic                     i_wr_en,
    input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input  logic [        WIDTH-1:0] i_wr_data,
    input  logic                     i_rd_en,
    input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic [        WIDTH-1:0] o_rd_data
);

  localparam int ADDR_W = $clog2(DEPTH);

  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops
    logic [WIDTH-1:0] mem_r     [DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
      if (i_rd_en) begin
        rd_data_r <= mem_r[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;

  end else begin : g_macros
    localparam int KIND = ram_1r1w_kind(DEPTH, WIDTH);
    localparam int MACRO_DEPTH = ram_1r1w_depth(KIND);
    localparam int MACRO_WIDTH = ram_1r1w_width(KIND);
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;
    logic [MACRO_ADDR_W-1:0] macro_wr_addr;
    logic [MACRO_ADDR_W-1:0] macro_rd_addr;
    logic [PADDED_W-1:0] padded_wr_data;
    logic [ROWS-1:0][PADDED_W-1:0] row_rd_data;

    // Row from the high address bits, word within the macro from the low ones
    if (ROWS > 1) begin : g_row
      assign wr_row = i_wr_addr[ADDR_W-1:MACRO_ADDR_W];
      assign rd_row = i_rd_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    if (ADDR_W >= MACRO_ADDR_W) begin : g_addr
      assign macro_wr_addr = i_wr_addr[MACRO_ADDR_W-1:0];
      assign macro_rd_addr = i_rd_addr[MACRO_ADDR_W-1:0];
    end else begin : g_short_addr
      assign macro_wr_addr = MACRO_ADDR_W'(i_wr_addr);
      assign macro_rd_addr = MACRO_ADDR_W'(i_rd_addr);
    end

    if (PADDED_W > WIDTH) begin : g_pad
      assign padded_wr_data = {(PADDED_W - WIDTH)'(0), i_wr_data};
    end else begin : g_no_pad
      assign padded_wr_data = i_wr_data;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      for (genvar c = 0; c < COLUMNS; c++) begin : g_columns
        rbl_dba_macro_1r1w #(
            .KIND(KIND)
        ) u_macro (
            .i_clk    (i_clk),
            .i_wr_en  (i_wr_en && wr_row == ROW_W'(r)),
            .i_wr_addr(macro_wr_addr),
            .i_wr_data(padded_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .i_rd_en  (i_rd_en && rd_row == ROW_W'(r)),
            .i_rd_addr(macro_rd_addr),
            .o_rd_data(row_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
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
        .i_rd_en   (i_rd_en),
        .i_rd_row  (rd_row),
        .i_row_data(row_rd_data),
        .o_rd_data (o_rd_data)
    );
  end

`ifndef SYNTHESIS
  // Assertions

  // The requesting units hold reset from time 0, so their request flops are
  // defined from the second edge on and the checks start there.
  logic check_armed;

  initial begin
    check_armed = 1'b0;
    @(posedge i_clk);
    check_armed <= 1'b1;
  end

  assert property (@(posedge i_clk) check_armed && i_wr_en |-> 32'(i_wr_addr) < DEPTH)
  else $error("write address %0d out of range", i_wr_addr);

  assert property (@(posedge i_clk) check_armed && i_rd_en |-> 32'(i_rd_addr) < DEPTH)
  else $error("read address %0d out of range", i_rd_addr);
`endif

endmodule
