// Unit bench of the tables: init walk, software commands against a build, the
// build's slot accesses and the new-configuration flags
module rbl_dba_tables_tb
  import rbl_dba_pkg::*;
#(
    parameter int NUM_ALLOC = 64,
    parameter int G_START   = 0
);

  localparam int ALLOC_W = $clog2(NUM_ALLOC);
  localparam int SNAP_ADDR_W = ALLOC_W + SNAP_SLOT_W;
  localparam logic [G_W-1:0] G_INIT = G_W'((1 << G_W) - G_START);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #804 clk = ~clk;

  logic slot = 1'b0;
  logic build_busy = 1'b0;
  logic cfg_rd_en = 1'b0;
  logic [ALLOC_W-1:0] cfg_rd_addr = '0;
  logic state_rd_en = 1'b0;
  logic [ALLOC_W-1:0] state_rd_addr = '0;
  logic state_wr_en = 1'b0;
  logic [ALLOC_W-1:0] state_wr_addr = '0;
  state_t state_wr_data = '0;
  logic state_wr_clear_new = 1'b0;
  logic rep_rd_en = 1'b0;
  logic [ALLOC_W-1:0] rep_rd_addr = '0;
  logic rep_wr_en = 1'b0;
  logic [ALLOC_W-1:0] rep_wr_addr = '0;
  report_t rep_wr_data = '0;
  logic snap_wr_en = 1'b0;
  logic [SNAP_ADDR_W-1:0] snap_wr_addr = '0;
  snapshot_t snap_wr_data = '0;
  logic snap_rd_en = 1'b0;
  logic [SNAP_ADDR_W-1:0] snap_rd_addr = '0;
  config_t cfg_rd_data;
  state_t state_rd_data;
  logic state_rd_new;
  report_t rep_rd_data;
  snapshot_t snap_rd_data;
  logic sw_valid = 1'b0;
  logic sw_write = 1'b0;
  table_e sw_table = TABLE_CONFIG;
  logic [SNAP_ADDR_W-1:0] sw_index = '0;
  logic [CONFIG_W-1:0] sw_wdata = '0;
  logic sw_done;
  logic [CONFIG_W-1:0] sw_rdata;
  logic sw_idle;
  logic init_done;

  rbl_dba_tables #(
      .NUM_ALLOC(NUM_ALLOC),
      .G_START  (G_START)
  ) dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_slot              (slot),
      .i_build_busy        (build_busy),
      .i_cfg_rd_en         (cfg_rd_en),
      .i_cfg_rd_addr       (cfg_rd_addr),
      .i_state_rd_en       (state_rd_en),
      .i_state_rd_addr     (state_rd_addr),
      .i_state_wr_en       (state_wr_en),
      .i_state_wr_addr     (state_wr_addr),
      .i_state_wr_data     (state_wr_data),
      .i_state_wr_clear_new(state_wr_clear_new),
      .i_rep_rd_en         (rep_rd_en),
      .i_rep_rd_addr       (rep_rd_addr),
      .i_rep_wr_en         (rep_wr_en),
      .i_rep_wr_addr       (rep_wr_addr),
      .i_rep_wr_data       (rep_wr_data),
      .i_snap_wr_en        (snap_wr_en),
      .i_snap_wr_addr      (snap_wr_addr),
      .i_snap_wr_data      (snap_wr_data),
      .i_snap_rd_en        (snap_rd_en),
      .i_snap_rd_addr      (snap_rd_addr),
      .o_cfg_rd_data       (cfg_rd_data),
      .o_state_rd_data     (state_rd_data),
      .o_state_rd_new      (state_rd_new),
      .o_rep_rd_data       (rep_rd_data),
      .o_snap_rd_data      (snap_rd_data),
      .i_sw_valid          (sw_valid),
      .i_sw_write          (sw_write),
      .i_sw_table          (sw_table),
      .i_sw_index          (sw_index),
      .i_sw_wdata          (sw_wdata),
      .o_sw_done           (sw_done),
      .o_sw_rdata          (sw_rdata),
      .o_sw_idle           (sw_idle),
      .o_init_done         (init_done)
  );

  string test_name;
  int seed;
  int errors = 0;
  int cycle = 0;

  function automatic void fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  // A done pulse comes only while a command is raised
  always @(posedge clk) begin
    if (rst_n && sw_done && !sw_valid) fail("done pulse without a command");
  end

  always @(posedge clk) begin
    cycle++;
    slot <= rst_n ? !slot : 1'b0;
  end

  function automatic logic [CONFIG_W-1:0] random_wide();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // Software command: raise valid, hold it to the done pulse, return the data
  task automatic sw_command(input logic write, input table_e table_sel, input int index,
                            input logic [CONFIG_W-1:0] wdata, output logic [CONFIG_W-1:0] rdata);
    #1;
    sw_valid = 1'b1;
    sw_write = write;
    sw_table = table_sel;
    sw_index = SNAP_ADDR_W'(index);
    sw_wdata = wdata;
    do begin
      @(posedge clk);
      #1;
    end while (!sw_done);
    rdata = sw_rdata;
    // The register block drops valid at the end of the done cycle
    @(posedge clk);
    #1;
    sw_valid = 1'b0;
  endtask

  // Build side: wait for slot A or B at the next edge
  task automatic to_slot(input logic want);
    @(posedge clk);
    #1;
    if (slot != want) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic build_read(input table_e table_sel, input int index, output logic [127:0] data,
                            output logic is_new);
    to_slot(1'b0);
    case (table_sel)
      TABLE_CONFIG: begin
        cfg_rd_en   = 1'b1;
        cfg_rd_addr = ALLOC_W'(index);
      end
      TABLE_STATE: begin
        state_rd_en   = 1'b1;
        state_rd_addr = ALLOC_W'(index);
      end
      default: begin
        rep_rd_en   = 1'b1;
        rep_rd_addr = ALLOC_W'(index);
      end
    endcase
    @(posedge clk);
    #1;
    cfg_rd_en = 1'b0;
    state_rd_en = 1'b0;
    rep_rd_en = 1'b0;
    cfg_rd_addr = '0;
    state_rd_addr = '0;
    rep_rd_addr = '0;
    case (table_sel)
      TABLE_CONFIG: data = cfg_rd_data;
      TABLE_STATE: data = 128'(state_rd_data);
      default: data = 128'(rep_rd_data);
    endcase
    is_new = state_rd_new;
  endtask

  task automatic build_state_write(input int index, input state_t data, input logic clear_new);
    to_slot(1'b1);
    state_wr_en = 1'b1;
    state_wr_addr = ALLOC_W'(index);
    state_wr_data = data;
    state_wr_clear_new = clear_new;
    @(posedge clk);
    #1;
    state_wr_en = 1'b0;
    state_wr_addr = '0;
    state_wr_data = '0;
    state_wr_clear_new = 1'b0;
  endtask

  task automatic build_report_write(input int index, input report_t data);
    to_slot(1'b1);
    rep_wr_en   = 1'b1;
    rep_wr_addr = ALLOC_W'(index);
    rep_wr_data = data;
    @(posedge clk);
    #1;
    rep_wr_en   = 1'b0;
    rep_wr_addr = '0;
    rep_wr_data = '0;
  endtask

  task automatic snapshot_write(input int index, input snapshot_t data);
    to_slot(1'b0);
    snap_wr_en   = 1'b1;
    snap_wr_addr = SNAP_ADDR_W'(index);
    snap_wr_data = data;
    @(posedge clk);
    #1;
    snap_wr_en   = 1'b0;
    snap_wr_addr = '0;
    snap_wr_data = '0;
  endtask

  task automatic snapshot_read(input int index, output snapshot_t data);
    to_slot(1'b1);
    snap_rd_en   = 1'b1;
    snap_rd_addr = SNAP_ADDR_W'(index);
    @(posedge clk);
    #1;
    snap_rd_en = 1'b0;
    snap_rd_addr = '0;
    data = snap_rd_data;
  endtask

  // Reference contents
  localparam logic [CONFIG_W-1:0] CONFIG_RESERVED = (128'h3 << 46) | (128'h7 << 27) | (128'h3 << 14);
  logic [CONFIG_W-1:0] cfg_model[NUM_ALLOC];
  state_t state_model[NUM_ALLOC];
  report_t rep_model[NUM_ALLOC];
  snapshot_t snap_model[NUM_ALLOC*SNAP_SLOTS];
  bit new_model[NUM_ALLOC];

  task automatic check_all_by_software(input string when);
    logic [CONFIG_W-1:0] data;
    for (int e = 0; e < NUM_ALLOC; e++) begin
      sw_command(1'b0, TABLE_CONFIG, e, '0, data);
      if (data !== cfg_model[e]) fail($sformatf("%s: config %0d reads %h", when, e, data));
      sw_command(1'b0, TABLE_STATE, e, '0, data);
      if (data !== 128'(state_model[e])) fail($sformatf("%s: state %0d reads %h", when, e, data));
      sw_command(1'b0, TABLE_REPORT, e, '0, data);
      if (data !== 128'(rep_model[e])) fail($sformatf("%s: report %0d reads %h", when, e, data));
    end
    for (int s = 0; s < NUM_ALLOC * SNAP_SLOTS; s += 1 + $urandom_range(3)) begin
      sw_command(1'b0, TABLE_SNAPSHOT, s, '0, data);
      if (data !== 128'(snap_model[s])) fail($sformatf("%s: snapshot %0d reads %h", when, s, data));
    end
  endtask

  initial begin
    logic [CONFIG_W-1:0] data;
    logic [127:0] wide;
    logic is_new;
    int init_cycles;
    int wait_cycles;
    snapshot_t snap;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unit_tables_random";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));

    // Init walk, with a command waiting from the first cycle
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    sw_valid = 1'b1;
    sw_write = 1'b0;
    sw_table = TABLE_STATE;
    sw_index = '0;
    init_cycles = 0;
    while (!init_done) begin
      @(posedge clk);
      #1;
      init_cycles++;
      if (sw_done) fail("command done during the init walk");
      if (init_cycles > 2 * SNAP_SLOTS * NUM_ALLOC) begin
        fail("init walk over its bound");
        break;
      end
    end
    $display("METRIC init_cycles %0d", init_cycles);
    while (!sw_done) begin
      @(posedge clk);
      #1;
    end
    @(posedge clk);
    #1 sw_valid = 1'b0;
    for (int e = 0; e < NUM_ALLOC; e++) begin
      cfg_model[e] = '0;
      state_model[e] = '0;
      state_model[e].grant_count = G_INIT;
      rep_model[e] = '0;
      new_model[e] = 1'b0;
    end
    foreach (snap_model[s]) snap_model[s] = '0;
    check_all_by_software("after init");

    // Config writes by software, read back by the build with their flags
    for (int i = 0; i < 3 * NUM_ALLOC; i++) begin
      int e;
      e = $urandom_range(NUM_ALLOC - 1);
      wide = random_wide();
      sw_command(1'b1, TABLE_CONFIG, e, wide, data);
      // Reserved bits of data words 0 and 1 are not stored
      cfg_model[e] = wide & ~CONFIG_RESERVED;
      new_model[e] = 1'b1;
    end
    for (int e = 0; e < NUM_ALLOC; e++) begin
      build_read(TABLE_CONFIG, e, wide, is_new);
      if (wide !== cfg_model[e]) fail($sformatf("build reads config %0d as %h", e, wide));
      build_read(TABLE_STATE, e, wide, is_new);
      if (is_new !== new_model[e]) fail($sformatf("entry %0d new flag %b", e, is_new));
    end

    // State and report writes of the build; a cleared flag stays clear
    for (int i = 0; i < 2 * NUM_ALLOC; i++) begin
      int   e;
      logic clear_new;
      e = $urandom_range(NUM_ALLOC - 1);
      clear_new = $urandom_range(1);
      state_model[e] = state_t'(random_wide());
      if (clear_new) new_model[e] = 1'b0;
      build_state_write(e, state_model[e], clear_new);
      build_read(TABLE_STATE, e, wide, is_new);
      if (wide !== 128'(state_model[e])) fail($sformatf("state %0d reads %h", e, wide));
      if (is_new !== new_model[e]) fail($sformatf("entry %0d new flag %b after write", e, is_new));
      e = $urandom_range(NUM_ALLOC - 1);
      rep_model[e] = report_t'(random_wide());
      build_report_write(e, rep_model[e]);
      build_read(TABLE_REPORT, e, wide, is_new);
      if (wide !== 128'(rep_model[e])) fail($sformatf("report %0d reads %h", e, wide));
    end

    // Snapshots: layout writes in slot A, the report unit reads in slot B
    for (int i = 0; i < 4 * NUM_ALLOC; i++) begin
      int s;
      s = $urandom_range(NUM_ALLOC * SNAP_SLOTS - 1);
      snap_model[s] = snapshot_t'(random_wide());
      snapshot_write(s, snap_model[s]);
      s = $urandom_range(NUM_ALLOC * SNAP_SLOTS - 1);
      snapshot_read(s, snap);
      if (snap !== snap_model[s]) fail($sformatf("snapshot %0d reads %h", s, snap));
    end
    check_all_by_software("after build writes");

    // A config write that moves an entry to another Alloc-ID or ONU clears its
    // report and snapshots; one that keeps both leaves them
    for (int i = 0; i < 2 * NUM_ALLOC; i++) begin
      int e;
      logic [CONFIG_W-1:0] written;
      e = $urandom_range(NUM_ALLOC - 1);
      written = random_wide();
      if ($urandom_range(1)) begin
        written[13:0]  = cfg_model[e][13:0];
        written[23:16] = cfg_model[e][23:16];
      end else if ($urandom_range(1)) begin
        written[13:0] = cfg_model[e][13:0];
      end else if ($urandom_range(1)) begin
        written[23:16] = cfg_model[e][23:16];
      end
      if (written[13:0] != cfg_model[e][13:0] || written[23:16] != cfg_model[e][23:16]) begin
        rep_model[e] = '0;
        for (int k = 0; k < SNAP_SLOTS; k++) snap_model[e*SNAP_SLOTS+k] = '0;
      end
      sw_command(1'b1, TABLE_CONFIG, e, written, data);
      cfg_model[e] = written & ~CONFIG_RESERVED;
      // Refill some entries so that later clears have something to remove
      e = $urandom_range(NUM_ALLOC - 1);
      rep_model[e] = report_t'(random_wide());
      build_report_write(e, rep_model[e]);
      for (int k = 0; k < SNAP_SLOTS; k++) begin
        snap_model[e*SNAP_SLOTS+k] = snapshot_t'(random_wide());
        snapshot_write(e * SNAP_SLOTS + k, snap_model[e*SNAP_SLOTS+k]);
      end
    end
    check_all_by_software("after moving config writes");

    // A command raised during a build waits for its end
    @(posedge clk);
    #1 build_busy = 1'b1;
    repeat (5) @(posedge clk);
    fork
      sw_command(1'b0, TABLE_CONFIG, 1, '0, data);
      begin
        wait_cycles = 0;
        repeat (20) begin
          @(posedge clk);
          #1;
          if (sw_done) fail("command ran during a build");
          wait_cycles++;
        end
        #1 build_busy = 1'b0;
      end
    join
    if (data !== cfg_model[1]) fail("config 1 after the build");

    // A command raised in the first cycle of a build runs before pass 1, and
    // the tables report it in flight
    @(posedge clk);
    #1;
    build_busy = 1'b1;
    sw_valid   = 1'b1;
    sw_write   = 1'b0;
    sw_table   = TABLE_CONFIG;
    sw_index   = SNAP_ADDR_W'(2);
    #1 if (sw_idle) fail("command of the build start cycle not in flight");
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
      #1 if (!sw_done && sw_idle) fail("idle while a command is in flight");
    end while (!sw_done && wait_cycles < 10);
    if (!sw_done) fail("command of the build start cycle did not run");
    if (sw_rdata !== cfg_model[2]) fail("config 2 read at build start");
    @(posedge clk);
    #1 sw_valid = 1'b0;
    #1 if (!sw_idle) fail("not idle after the command");
    build_busy = 1'b0;

    // Reset runs the walk again
    @(posedge clk);
    #1 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    if (init_done) fail("init done right after reset");
    while (!init_done) @(posedge clk);
    for (int e = 0; e < NUM_ALLOC; e++) begin
      cfg_model[e] = '0;
      state_model[e] = '0;
      state_model[e].grant_count = G_INIT;
      rep_model[e] = '0;
    end
    foreach (snap_model[s]) snap_model[s] = '0;
    check_all_by_software("after a second reset");
    for (int e = 0; e < NUM_ALLOC; e++) begin
      build_read(TABLE_STATE, e, wide, is_new);
      if (is_new) fail($sformatf("entry %0d new after reset", e));
    end

    if (errors != 0) begin
      $display("RESULT FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "table errors");
    end
    $display("RESULT PASS %s", test_name);
    $finish;
  end

  initial begin
    #2000ms;
    $display("RESULT FAIL %s: timeout", test_name);
    $fatal(1, "timeout");
  end

endmodule
