// Unit bench of the register block: reset values, byte strobes, slave errors,
// table commands and their refusals, the interrupt and the event counters
module rbl_dba_regs_tb
  import rbl_dba_pkg::*;
#(
    parameter int NUM_ALLOC   = 64,
    parameter int NUM_ONU     = 16,
    parameter int MAP_RECORDS = 64
);

  localparam int SNAP_ADDR_W = $clog2(NUM_ALLOC) + SNAP_SLOT_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #804 clk = ~clk;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [ADDR_W-1:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic enable;
  build_cfg_t regs_cfg;
  logic sw_valid;
  logic sw_write;
  table_e sw_table;
  logic [SNAP_ADDR_W-1:0] sw_index;
  logic [CONFIG_W-1:0] sw_wdata;
  logic sw_done = 1'b0;
  logic [CONFIG_W-1:0] sw_rdata = '0;
  logic init_done = 1'b0;
  logic build_busy = 1'b0;
  logic published = 1'b0;
  logic [SEQ_W-1:0] last_seq = '0;
  logic [BUILD_CYC_W-1:0] build_last = '0;
  logic [BUILD_CYC_W-1:0] build_worst = '0;
  logic [NUM_COUNTERS-1:0] events = '0;

  rbl_dba_regs #(
      .NUM_ALLOC  (NUM_ALLOC),
      .NUM_ONU    (NUM_ONU),
      .MAP_RECORDS(MAP_RECORDS)
  ) dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_psel                (psel),
      .i_penable             (penable),
      .i_pwrite              (pwrite),
      .i_paddr               (paddr),
      .i_pwdata              (pwdata),
      .i_pstrb               (pstrb),
      .i_pprot               (3'b000),
      .o_prdata              (prdata),
      .o_pready              (pready),
      .o_pslverr             (pslverr),
      .o_irq                 (irq),
      .o_enable              (enable),
      .o_regs_cfg            (regs_cfg),
      .o_sw_valid            (sw_valid),
      .o_sw_write            (sw_write),
      .o_sw_table            (sw_table),
      .o_sw_index            (sw_index),
      .o_sw_wdata            (sw_wdata),
      .i_sw_done             (sw_done),
      .i_sw_rdata            (sw_rdata),
      .i_init_done           (init_done),
      .i_build_busy          (build_busy),
      .i_published           (published),
      .i_last_seq            (last_seq),
      .i_build_last          (build_last),
      .i_build_worst         (build_worst),
      .i_cnt_map             (events[0]),
      .i_cnt_overrun         (events[1]),
      .i_cnt_report          (events[2]),
      .i_cnt_stale           (events[3]),
      .i_cnt_shortfall       (events[4]),
      .i_cnt_record_cut      (events[5]),
      .i_cnt_order_error     (events[6]),
      .i_cnt_skipped         (events[7]),
      .i_cnt_directed        (events[8]),
      .i_cnt_directed_dropped(events[9])
  );

  string test_name;
  int seed;
  int errors = 0;
  int cycle = 0;

  always @(posedge clk) cycle++;

  function automatic void fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  // Register map of the interface document
  localparam int A_ID = 'h000;
  localparam int A_CTRL = 'h004;
  localparam int A_FRAME_WORDS = 'h008;
  localparam int A_DBRU_WORDS = 'h00C;
  localparam int A_PLOAMU_WORDS = 'h010;
  localparam int A_OVERHEAD0 = 'h014;
  localparam int A_TBL_INDEX = 'h030;
  localparam int A_TBL_DATA0 = 'h034;
  localparam int A_TBL_CMD = 'h044;
  localparam int A_STATUS = 'h050;
  localparam int A_BUILD_LAST = 'h054;
  localparam int A_BUILD_WORST = 'h058;
  localparam int A_IRQ_STATUS = 'h060;
  localparam int A_IRQ_ENABLE = 'h064;
  localparam int A_IRQ_TEST = 'h068;
  localparam int A_COUNTER0 = 'h080;

  // Cause bit of each counter, -1 where it has none
  int cause_of_counter[NUM_COUNTERS] = '{0, 1, -1, 6, 3, 4, 5, 2, -1, -1};

  // Counter events to drive in the access cycle of the next transfer
  logic [NUM_COUNTERS-1:0] access_events = '0;
  longint unsigned count_model[NUM_COUNTERS];

  // One APB transfer: setup, then one access cycle in which PREADY must be high
  task automatic apb(input logic write, input int addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    #1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = ADDR_W'(addr);
    pwdata = wdata;
    pstrb = write ? strb : 4'b0000;
    @(posedge clk);
    #1;
    penable = 1'b1;
    events  = access_events;
    if (pready !== 1'b1) fail($sformatf("no PREADY in the first access cycle at 0x%03h", addr));
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    events = '0;
    access_events = '0;
  endtask

  task automatic read_check(input int addr, input logic [31:0] want, input string what);
    logic [31:0] data;
    logic err;
    apb(1'b0, addr, '0, '0, data, err);
    if (err !== 1'b0) fail($sformatf("%s: PSLVERR %b on read", what, err));
    if (data !== want) fail($sformatf("%s: read 0x%08h, expected 0x%08h", what, data, want));
  endtask

  task automatic write_ok(input int addr, input logic [31:0] data, input logic [3:0] strb);
    logic [31:0] ignored;
    logic err;
    apb(1'b1, addr, data, strb, ignored, err);
    if (err !== 1'b0) fail($sformatf("PSLVERR %b on write to 0x%03h", err, addr));
  endtask

  task automatic write_expect_error(input int addr, input logic [31:0] data);
    logic [31:0] ignored;
    logic err;
    apb(1'b1, addr, data, 4'hF, ignored, err);
    if (err !== 1'b1) fail($sformatf("PSLVERR %b on write to 0x%03h, expected an error", err, addr));
  endtask

  function automatic logic [31:0] strobe_merge(input logic [31:0] old, input logic [31:0] data,
                                               input logic [3:0] strb);
    logic [31:0] merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[lane*8+:8] = strb[lane] ? data[lane*8+:8] : old[lane*8+:8];
    end
    return merged;
  endfunction

  // Tables side: answer a command after a few cycles
  task automatic finish_command(input logic [CONFIG_W-1:0] data);
    repeat ($urandom_range(1, 6)) @(posedge clk);
    #1;
    sw_done  = 1'b1;
    sw_rdata = data;
    @(posedge clk);
    #1;
    sw_done  = 1'b0;
    sw_rdata = '0;
  endtask

  task automatic check_counters(input string when);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      logic [31:0] want;
      want = count_model[i] > 32'hFFFF_FFFF ? 32'hFFFF_FFFF : 32'(count_model[i]);
      read_check(A_COUNTER0 + 4 * i, want, $sformatf("%s: counter %0d", when, i));
    end
  endtask

  // Event model: every pulse that is not lost to a counter write counts
  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        if (events[i]) count_model[i]++;
      end
    end
  end

  initial begin
    logic [31:0] data;
    logic err;
    logic [31:0] model_rw[int];
    int rw_addr[$];
    int rw_width[int];
    int unmapped[$] = '{
        'h024,
        'h028,
        'h02C,
        'h048,
        'h04C,
        'h05C,
        'h06C,
        'h07C,
        'h0A8,
        'h0FC,
        'hFFC
    };
    logic [NUM_COUNTERS-1:0][31:0] counts;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unit_regs_random";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    foreach (count_model[i]) count_model[i] = 0;

    // PREADY low in every reset cycle, the first included
    #1;
    psel = 1'b1;
    penable = 1'b1;
    repeat (3) begin
      #1 if (pready !== 1'b0) fail("PREADY in reset");
      @(posedge clk);
    end
    psel = 1'b0;
    penable = 1'b0;
    #1 rst_n = 1'b1;
    @(posedge clk);

    // Reset values
    read_check(A_ID, 32'h4442_0100, "ID");
    read_check(A_CTRL, 0, "CTRL");
    read_check(A_FRAME_WORDS, 38_880, "FRAME_WORDS");
    read_check(A_DBRU_WORDS, 2, "DBRU_WORDS");
    read_check(A_PLOAMU_WORDS, 12, "PLOAMU_WORDS");
    for (int p = 0; p < 4; p++) read_check(A_OVERHEAD0 + 4 * p, 64, "OVERHEAD");
    read_check(A_TBL_INDEX, 0, "TBL_INDEX");
    for (int w = 0; w < 4; w++) read_check(A_TBL_DATA0 + 4 * w, 0, "TBL_DATA");
    read_check(A_TBL_CMD, 0, "TBL_CMD");
    read_check(A_STATUS, 0, "STATUS");
    read_check(A_IRQ_STATUS, 0, "IRQ_STATUS");
    read_check(A_IRQ_ENABLE, 0, "IRQ_ENABLE");
    read_check(A_IRQ_TEST, 0, "IRQ_TEST");
    check_counters("reset");
    if (regs_cfg.frame_words !== 16'd38_880 || regs_cfg.dbru_words !== 8'd2
        || regs_cfg.ploamu_words !== 8'd12 || regs_cfg.overhead !== {4{12'd64}}) begin
      fail("build settings after reset");
    end

    // Read-write registers with random data and strobes
    rw_addr = '{
        A_CTRL,
        A_FRAME_WORDS,
        A_DBRU_WORDS,
        A_PLOAMU_WORDS,
        A_OVERHEAD0,
        A_OVERHEAD0 + 4,
        A_OVERHEAD0 + 8,
        A_OVERHEAD0 + 12,
        A_TBL_INDEX,
        A_TBL_DATA0,
        A_TBL_DATA0 + 4,
        A_TBL_DATA0 + 8,
        A_TBL_DATA0 + 12,
        A_IRQ_ENABLE
    };
    rw_width = '{
        A_CTRL: 1,
        A_FRAME_WORDS: 16,
        A_DBRU_WORDS: 8,
        A_PLOAMU_WORDS: 8,
        A_OVERHEAD0: 12,
        A_OVERHEAD0 + 4: 12,
        A_OVERHEAD0 + 8: 12,
        A_OVERHEAD0 + 12: 12,
        A_TBL_INDEX: 13,
        A_TBL_DATA0: 32,
        A_TBL_DATA0 + 4: 32,
        A_TBL_DATA0 + 8: 32,
        A_TBL_DATA0 + 12: 32,
        A_IRQ_ENABLE: 8
    };
    model_rw = '{
        A_CTRL: 0,
        A_FRAME_WORDS: 38_880,
        A_DBRU_WORDS: 2,
        A_PLOAMU_WORDS: 12,
        A_OVERHEAD0: 64,
        A_OVERHEAD0 + 4: 64,
        A_OVERHEAD0 + 8: 64,
        A_OVERHEAD0 + 12: 64,
        A_TBL_INDEX: 0,
        A_TBL_DATA0: 0,
        A_TBL_DATA0 + 4: 0,
        A_TBL_DATA0 + 8: 0,
        A_TBL_DATA0 + 12: 0,
        A_IRQ_ENABLE: 0
    };
    for (int i = 0; i < 300; i++) begin
      int addr;
      logic [31:0] wdata;
      logic [3:0] strb;
      logic [31:0] field_mask;
      addr = rw_addr[$urandom_range(rw_addr.size()-1)];
      wdata = $urandom;
      strb = $urandom_range(15);
      field_mask = rw_width[addr] == 32 ? '1 : (32'd1 << rw_width[addr]) - 1;
      write_ok(addr, wdata, strb);
      model_rw[addr] = strobe_merge(model_rw[addr], wdata, strb) & field_mask;
      addr = rw_addr[$urandom_range(rw_addr.size()-1)];
      read_check(addr, model_rw[addr], $sformatf("register 0x%03h", addr));
    end
    if (enable !== model_rw[A_CTRL][0]) fail("CTRL.ENABLE output");
    if (regs_cfg.frame_words !== 16'(model_rw[A_FRAME_WORDS])
        || regs_cfg.dbru_words !== 8'(model_rw[A_DBRU_WORDS])
        || regs_cfg.ploamu_words !== 8'(model_rw[A_PLOAMU_WORDS])) begin
      fail("build settings after writes");
    end
    for (int p = 0; p < 4; p++) begin
      if (regs_cfg.overhead[p] !== 12'(model_rw[A_OVERHEAD0+4*p])) fail("overhead output");
    end

    // Read-only registers ignore writes; unmapped addresses answer with an error
    write_ok(A_ID, '1, 4'hF);
    read_check(A_ID, 32'h4442_0100, "ID after a write");
    foreach (unmapped[k]) begin
      apb(1'b0, unmapped[k], '0, '0, data, err);
      if (err !== 1'b1 || data !== 0) begin
        fail($sformatf("unmapped read 0x%03h: error %b data 0x%h", unmapped[k], err, data));
      end
      apb(1'b1, unmapped[k], '1, 4'hF, data, err);
      if (err !== 1'b1) fail($sformatf("unmapped write 0x%03h: PSLVERR %b", unmapped[k], err));
    end

    // Status inputs
    init_done = 1'b1;
    build_busy = 1'b1;
    published = 1'b1;
    last_seq = 8'hA5;
    build_last = 17'h1_2345;
    build_worst = 17'h1_ABCD;
    read_check(A_STATUS, 32'h0000_A507, "STATUS");
    read_check(A_BUILD_LAST, 32'h1_2345, "BUILD_LAST");
    read_check(A_BUILD_WORST, 32'h1_ABCD, "BUILD_WORST");
    build_busy = 1'b0;

    // Table read command: busy until done, then the entry in TBL_DATAn
    write_ok(A_DBRU_WORDS, 2, 4'hF);
    write_ok(A_TBL_INDEX, NUM_ALLOC - 1, 4'hF);
    write_ok(A_TBL_CMD, 32'h0000_0010, 4'hF);
    if (sw_valid !== 1'b1 || sw_write !== 1'b0 || sw_table !== TABLE_STATE || sw_index !== SNAP_ADDR_W'(NUM_ALLOC - 1))
      fail("state read command fields");
    read_check(A_TBL_CMD, 32'h8000_0000, "TBL_CMD busy");
    write_expect_error(A_TBL_INDEX, 5);
    write_expect_error(A_TBL_DATA0 + 8, 5);
    write_expect_error(A_TBL_CMD, 0);
    read_check(A_TBL_INDEX, NUM_ALLOC - 1, "TBL_INDEX after a refused write");
    finish_command({32'h4444_4444, 32'h3333_3333, 32'h2222_2222, 32'h1111_1111});
    if (sw_valid !== 1'b0) fail("command still valid after done");
    read_check(A_TBL_CMD, 0, "TBL_CMD after done");
    for (int w = 0; w < 4; w++) read_check(A_TBL_DATA0 + 4 * w, {8{4'(w + 1)}}, "read entry");

    // Config write: the staged data goes out unchanged and TBL_DATAn keeps it
    write_ok(A_TBL_INDEX, 3, 4'hF);
    write_ok(A_TBL_DATA0, 32'hC300_0005 | (32'(NUM_ONU - 1) << 16), 4'hF);
    write_ok(A_TBL_DATA0 + 4, 32'h0000_0000 | (16_381), 4'hF);
    write_ok(A_TBL_CMD, 32'h0000_0001, 4'hF);
    if (sw_valid !== 1'b1 || sw_write !== 1'b1 || sw_table !== TABLE_CONFIG || sw_index !== 3)
      fail("config write fields");
    if (sw_wdata[31:0] !== (32'hC300_0005 | (32'(NUM_ONU - 1) << 16))) fail("config write data");
    finish_command('1);
    read_check(A_TBL_DATA0 + 4, 16_381, "data after a write command");
    read_check(A_TBL_CMD, 0, "TBL_CMD after a write");

    // Refused commands: error, the table error cause, nothing busy
    write_ok(A_IRQ_STATUS, '1, 4'hF);
    begin
      typedef struct {
        int index;
        logic [31:0] word0;
        logic [31:0] word1;
        logic [31:0] cmd;
        string what;
      } refusal_t;
      refusal_t refusals[$];
      refusals.push_back('{0, 0, 0, 32'h11, "write of the state table"});
      refusals.push_back('{0, 0, 0, 32'h21, "write of the report table"});
      refusals.push_back('{0, 0, 0, 32'h31, "write of the snapshot table"});
      refusals.push_back('{NUM_ALLOC, 0, 0, 32'h00, "config read out of range"});
      // TBL_INDEX holds 13 bits, so the maximum build has no snapshot index past its end
      if (NUM_ALLOC * 8 < 8192) begin
        refusals.push_back('{NUM_ALLOC * 8, 0, 0, 32'h30, "snapshot read out of range"});
      end
      refusals.push_back('{0, 0, 16_382, 32'h01, "fixed words over 16,383 less DBRu words"});
      // The ONU field holds 8 bits, so only a build with fewer ONUs can name one past its end
      if (NUM_ONU < 256) refusals.push_back('{0, NUM_ONU << 16, 0, 32'h01, "ONU out of range"});
      refusals.push_back('{0, 6 << 24, 0, 32'h01, "class 6"});
      foreach (refusals[r]) begin
        write_ok(A_TBL_INDEX, refusals[r].index, 4'hF);
        write_ok(A_TBL_DATA0, refusals[r].word0, 4'hF);
        write_ok(A_TBL_DATA0 + 4, refusals[r].word1, 4'hF);
        write_ok(A_TBL_CMD, refusals[r].cmd, 4'hF);
        if (sw_valid !== 1'b0) fail($sformatf("%s: command issued", refusals[r].what));
        @(posedge clk);
        read_check(A_TBL_CMD, 32'h4000_0000, refusals[r].what);
        read_check(A_IRQ_STATUS, 32'h80, refusals[r].what);
        write_ok(A_IRQ_STATUS, 32'h80, 4'hF);
      end
    end

    // The limits themselves are taken
    write_ok(A_TBL_INDEX, NUM_ALLOC * 8 - 1, 4'hF);
    write_ok(A_TBL_CMD, 32'h30, 4'hF);
    if (sw_valid !== 1'b1) fail("last snapshot slot refused");
    finish_command('0);
    write_ok(A_TBL_INDEX, NUM_ALLOC - 1, 4'hF);
    write_ok(A_TBL_DATA0, 32'h8500_0000 | (32'(NUM_ONU - 1) << 16), 4'hF);
    write_ok(A_TBL_DATA0 + 4, 16_381, 4'hF);
    write_ok(A_TBL_CMD, 32'h01, 4'hF);
    if (sw_valid !== 1'b1) fail("config write at every limit refused");
    read_check(A_TBL_CMD, 32'h8000_0000, "error cleared by a taken command");
    finish_command('0);

    // A command written during a build runs at its end, checked against the
    // DBRU_WORDS of that cycle; a refused read leaves the data words
    write_ok(A_IRQ_STATUS, '1, 4'hF);
    for (int k = 0; k < 2; k++) begin
      logic [31:0] fixed;
      fixed = k == 0 ? 16_381 : 16_382;
      write_ok(A_DBRU_WORDS, 2, 4'hF);
      write_ok(A_TBL_INDEX, 1, 4'hF);
      write_ok(A_TBL_DATA0, 0, 4'hF);
      write_ok(A_TBL_DATA0 + 4, fixed, 4'hF);
      build_busy = 1'b1;
      repeat (2) @(posedge clk);
      write_ok(A_TBL_CMD, 32'h01, 4'hF);
      repeat (5) begin
        @(posedge clk);
        #1 if (sw_valid !== 1'b0) fail("command issued during a build");
      end
      write_ok(A_DBRU_WORDS, k == 0 ? 3 : 1, 4'hF);
      #1 build_busy = 1'b0;
      #1
      if (sw_valid !== (k == 1))
        fail($sformatf("fixed words %0d against the new DBRU_WORDS", fixed));
      if (k == 1) finish_command('0);
      @(posedge clk);
      read_check(A_TBL_CMD, k == 0 ? 32'h4000_0000 : 0, "command after the build");
      read_check(A_IRQ_STATUS, k == 0 ? 32'h80 : 0, "table error cause after the build");
      write_ok(A_IRQ_STATUS, '1, 4'hF);
    end
    write_ok(A_TBL_INDEX, NUM_ALLOC, 4'hF);
    write_ok(A_TBL_DATA0 + 12, 32'h1234_5678, 4'hF);
    write_ok(A_TBL_CMD, 32'h00, 4'hF);
    @(posedge clk);
    read_check(A_TBL_CMD, 32'h4000_0000, "read out of range");
    read_check(A_TBL_DATA0 + 12, 32'h1234_5678, "data words after a refused read");

    // A command written in the cycle before a build start runs at once
    write_ok(A_DBRU_WORDS, 2, 4'hF);
    write_ok(A_TBL_INDEX, 0, 4'hF);
    write_ok(A_TBL_CMD, 32'h10, 4'hF);
    build_busy = 1'b1;
    #1 if (sw_valid !== 1'b1) fail("command of the frame start cycle waits for the build");
    finish_command('0);
    build_busy = 1'b0;

    // Interrupt: enable, test, clear, and a cause in the cycle of its clear
    write_ok(A_IRQ_STATUS, '1, 4'hF);
    write_ok(A_IRQ_ENABLE, 0, 4'hF);
    write_ok(A_IRQ_TEST, 32'h24, 4'hF);
    read_check(A_IRQ_STATUS, 32'h24, "IRQ_TEST");
    if (irq !== 1'b0) fail("interrupt without an enable");
    write_ok(A_IRQ_ENABLE, 32'h04, 4'hF);
    @(posedge clk);
    #1 if (irq !== 1'b1) fail("no interrupt with the cause enabled");
    write_ok(A_IRQ_STATUS, 32'h04, 4'hF);
    @(posedge clk);
    #1 if (irq !== 1'b0) fail("interrupt after the clear");
    access_events[CNT_SKIPPED] = 1'b1;
    write_ok(A_IRQ_STATUS, 32'h04, 4'hF);
    read_check(A_IRQ_STATUS, 32'h24, "cause raised in the cycle of its clear");
    write_ok(A_IRQ_STATUS, '1, 4'hF);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (cause_of_counter[i] < 0) continue;
      @(posedge clk);
      #1 events[i] = 1'b1;
      @(posedge clk);
      #1 events[i] = 1'b0;
      read_check(A_IRQ_STATUS, 32'(1) << cause_of_counter[i], $sformatf("cause of counter %0d", i));
      write_ok(A_IRQ_STATUS, '1, 4'hF);
    end

    // Counters: random events, then a write in the cycle of an event
    for (int i = 0; i < NUM_COUNTERS; i++) write_ok(A_COUNTER0 + 4 * i, 0, 4'hF);
    foreach (count_model[i]) count_model[i] = 0;
    for (int n = 0; n < 3000; n++) begin
      @(posedge clk);
      #1 events = NUM_COUNTERS'({$urandom, $urandom});
    end
    @(posedge clk);
    #1 events = '0;
    check_counters("after random events");
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      access_events[i] = 1'b1;
      write_ok(A_COUNTER0 + 4 * i, 32'hFFFF_FFFF, 4'hF);
      count_model[i] = 0;
    end
    check_counters("written in the cycle of an event");

    // A write clears the strobed bytes only
    for (int n = 0; n < 300; n++) begin
      @(posedge clk);
      #1 events[2] = 1'b1;
    end
    @(posedge clk);
    #1 events = '0;
    write_ok(A_COUNTER0 + 8, 32'h0, 4'b0001);
    count_model[2] = count_model[2] & 64'hFFFF_FF00;
    check_counters("after a byte clear");
    // The low byte is 0xFF at the write, so a counted event would carry
    for (int n = 0; n < 255; n++) begin
      @(posedge clk);
      #1 events[2] = 1'b1;
    end
    @(posedge clk);
    #1 events = '0;
    access_events[2] = 1'b1;
    write_ok(A_COUNTER0 + 8, 32'h0, 4'b0001);
    count_model[2] = (count_model[2] - 1) & 64'hFFFF_FF00;
    check_counters("after a byte clear in the cycle of an event");

    // Carries across chunks and saturation, from a preset value
    for (int start = 0; start < 3; start++) begin
      logic [31:0] preset;
      preset = start == 0 ? 32'h0FFF_FFF8 : (start == 1 ? 32'h7FFF_FFFF : 32'hFFFF_FFF0);
      @(posedge clk);
      #1;
      counts = dut.count_r;
      counts[4] = preset;
      force dut.count_r = counts;
      force dut.g_counter[4].full_r = {
        &preset[31:28],
        &preset[27:24],
        &preset[23:20],
        &preset[19:16],
        &preset[15:12],
        &preset[11:8],
        &preset[7:4],
        &preset[3:0]
      };
      @(posedge clk);
      #1;
      release dut.count_r;
      release dut.g_counter[4].full_r;
      count_model[4] = preset;
      for (int n = 0; n < 40; n++) begin
        @(posedge clk);
        #1 events[4] = 1'b1;
      end
      @(posedge clk);
      #1 events = '0;
      check_counters($sformatf("from 0x%08h", preset));
    end

    // A reset in the access cycle drops PREADY at once
    #1;
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = A_ID;
    @(posedge clk);
    #1 penable = 1'b1;
    if (pready !== 1'b1) fail("no PREADY before the reset");
    rst_n = 1'b0;
    #1 if (pready !== 1'b0) fail("PREADY in the first reset cycle");
    @(posedge clk);
    #1 if (pready !== 1'b0) fail("PREADY in reset");
    psel = 1'b0;
    penable = 1'b0;
    rst_n = 1'b1;
    read_check(A_COUNTER0, 0, "counter after reset");

    if (errors != 0) begin
      $display("RESULT FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "register errors");
    end
    $display("RESULT PASS %s", test_name);
    $finish;
  end

  initial begin
    #200ms;
    $display("RESULT FAIL %s: timeout", test_name);
    $fatal(1, "timeout");
  end

endmodule
