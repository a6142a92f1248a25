// Random reads and writes on one RAM wrapper, checked against an array
module rbl_dba_ram_check #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter bit TWO_PORT = 1'b0,
    parameter int OPS = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rdata;

  if (TWO_PORT) begin : g_two
    rbl_dba_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk    (clk),
        .i_wr_en  (en),
        .i_wr_addr(addr),
        .i_wr_data(wdata),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(rdata)
    );
  end else begin : g_one
    rbl_dba_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk  (clk),
        .i_en   (en),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(rdata)
    );
  end

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'($urandom);
    return word;
  endfunction

  // Half the accesses go to a few addresses, so that deep arrays read back
  // words that were written
  logic [ADDR_W-1:0] hot[16];

  function automatic logic [ADDR_W-1:0] random_addr();
    if ($urandom_range(1)) return hot[$urandom_range(15)];
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    bit expect_valid;
    logic [WIDTH-1:0] expect_word;
    int reads;
    done = 1'b0;
    errors = 0;
    reads = 0;
    en = 1'b0;
    we = 1'b0;
    rd_en = 1'b0;
    addr = '0;
    rd_addr = '0;
    wdata = '0;
    expect_valid = 1'b0;
    expect_word = '0;
    foreach (hot[i]) hot[i] = ADDR_W'($urandom_range(DEPTH - 1));
    repeat (3) @(posedge clk);
    for (int op = 0; op < OPS; op++) begin
      // Drive this cycle's requests
      if (TWO_PORT) begin
        en = $urandom_range(99) < 60;
        rd_en = $urandom_range(99) < 60;
        addr = random_addr();
        rd_addr = ($urandom_range(99) < 25) ? addr : random_addr();
        wdata = random_word();
        we = 1'b0;
      end else begin
        en = $urandom_range(99) < 80;
        we = en && ($urandom_range(99) < 50);
        addr = random_addr();
        wdata = random_word();
      end
      @(posedge clk);
      // Check the read of the last cycle, then take this cycle's
      if (expect_valid) begin
        reads++;
        if (rdata !== expect_word) begin
          errors++;
          $display("RAM %0dx%0d %s: read 0x%0h, expected 0x%0h", DEPTH, WIDTH,
                   TWO_PORT ? "1r1w" : "1p", rdata, expect_word);
        end
      end
      expect_valid = 1'b0;
      if (TWO_PORT) begin
        if (rd_en && written[rd_addr]) begin
          expect_valid = 1'b1;
          expect_word  = model[rd_addr];
        end
        if (en) begin
          model[addr]   = wdata;
          written[addr] = 1'b1;
        end
      end else if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else if (en && written[addr]) begin
        expect_valid = 1'b1;
        expect_word  = model[addr];
      end
      #1;
    end
    en = 1'b0;
    we = 1'b0;
    rd_en = 1'b0;
    @(posedge clk);
    if (expect_valid && rdata !== expect_word) errors++;
    if (reads < OPS / 10) begin
      errors++;
      $display("RAM %0dx%0d: only %0d reads checked", DEPTH, WIDTH, reads);
    end
    done = 1'b1;
  end

endmodule
