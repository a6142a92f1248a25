`timescale 1ps / 1fs

// Unit testbench of layout and the directed step. The bench plays the frame
// unit, the tables (one-cycle reads, slot checks), the ONU state and a pass
// that leaves random but consistent per-map fields. After every build the
// map, the state and snapshot tables, the ONU PLOAMu flags and the event
// counts are compared with a reference of the directed and layout rules
// written here.
module rbl_dba_layout_tb
  import rbl_dba_pkg::*;
#(
    parameter int NUM_ALLOC   = 64,
    parameter int NUM_ONU     = 16,
    parameter int MAP_RECORDS = 64,
    parameter int BUILDS      = 300
);

  localparam int ALLOC_W = $clog2(NUM_ALLOC);
  localparam int ONU_IDX_W = $clog2(NUM_ONU);
  localparam int REC_ADDR_W = $clog2(MAP_RECORDS);
  localparam int SNAP_ADDR_W = ALLOC_W + SNAP_SLOT_W;
  localparam int TIMEOUT = 8 * NUM_ALLOC + 200;

  logic clk = 1'b0;
  logic rst_n;
  logic slot;
  logic init_done;
  logic directed_valid;
  logic directed_ready;
  directed_t directed_in;
  logic build_start;
  logic directed_done;
  logic [WORD_W-1:0] free_init;
  logic [COUNT_W-1:0] records_init;
  logic layout_start;
  logic layout_done;
  build_cfg_t build_cfg;
  logic [SEQ_W-1:0] map_seq;
  logic build_buffer;
  logic cfg_rd_en;
  logic [ALLOC_W-1:0] cfg_rd_addr;
  config_t cfg_rd_data;
  logic state_rd_en;
  logic [ALLOC_W-1:0] state_rd_addr;
  state_t state_rd_data;
  logic state_wr_en;
  logic [ALLOC_W-1:0] state_wr_addr;
  state_t state_wr_data;
  logic snap_wr_en;
  logic [SNAP_ADDR_W-1:0] snap_wr_addr;
  snapshot_t snap_wr_data;
  logic [ONU_IDX_W-1:0] onu_index;
  onu_state_t onu_state;
  logic ploamu_clear;
  logic [ONU_IDX_W-1:0] ploamu_clear_index;
  logic buf_wr_en;
  logic buf_wr_buffer;
  logic [REC_ADDR_W-1:0] buf_wr_addr;
  record_t buf_wr_data;
  logic publish;
  logic [COUNT_W-1:0] publish_count;
  logic order_error;
  logic directed_placed;
  logic directed_dropped;

  string test_name;
  int seed;
  bit result_done = 1'b0;

  always #804 clk = ~clk;

  rbl_dba_layout #(
      .NUM_ALLOC  (NUM_ALLOC),
      .NUM_ONU    (NUM_ONU),
      .MAP_RECORDS(MAP_RECORDS)
  ) dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_slot              (slot),
      .i_init_done         (init_done),
      .i_directed_valid    (directed_valid),
      .o_directed_ready    (directed_ready),
      .i_directed          (directed_in),
      .i_build_start       (build_start),
      .o_directed_done     (directed_done),
      .o_free_init         (free_init),
      .o_records_init      (records_init),
      .i_layout_start      (layout_start),
      .o_layout_done       (layout_done),
      .i_build_cfg         (build_cfg),
      .i_map_seq           (map_seq),
      .i_build_buffer      (build_buffer),
      .o_cfg_rd_en         (cfg_rd_en),
      .o_cfg_rd_addr       (cfg_rd_addr),
      .i_cfg_rd_data       (cfg_rd_data),
      .o_state_rd_en       (state_rd_en),
      .o_state_rd_addr     (state_rd_addr),
      .i_state_rd_data     (state_rd_data),
      .o_state_wr_en       (state_wr_en),
      .o_state_wr_addr     (state_wr_addr),
      .o_state_wr_data     (state_wr_data),
      .o_snap_wr_en        (snap_wr_en),
      .o_snap_wr_addr      (snap_wr_addr),
      .o_snap_wr_data      (snap_wr_data),
      .o_onu_index         (onu_index),
      .i_onu_state         (onu_state),
      .o_ploamu_clear      (ploamu_clear),
      .o_ploamu_clear_index(ploamu_clear_index),
      .o_buf_wr_en         (buf_wr_en),
      .o_buf_wr_buffer     (buf_wr_buffer),
      .o_buf_wr_addr       (buf_wr_addr),
      .o_buf_wr_data       (buf_wr_data),
      .o_publish           (publish),
      .o_publish_count     (publish_count),
      .o_order_error       (order_error),
      .o_directed_placed   (directed_placed),
      .o_directed_dropped  (directed_dropped)
  );

  function automatic void tb_fail(input string reason);
    if (!result_done) begin
      result_done = 1'b1;
      $display("RESULT FAIL %s: %s", test_name, reason);
      $fatal(1, "%s", reason);
    end
  endfunction

  // ------------------------------------------------------------------------
  // Tables and ONU state as the other units would hold them

  config_t cfg_mem[NUM_ALLOC];
  state_t state_mem[NUM_ALLOC];
  snapshot_t snap_mem[NUM_ALLOC][SNAP_SLOTS];
  onu_state_t onu_mem[NUM_ONU];

  // Map buffer writes of the running build, by address
  record_t written[int];
  int written_buffer;
  int write_errors;
  int order_pulses;
  int placed_pulses;
  int dropped_pulses;
  int done_pulses;

  assign onu_state = onu_mem[onu_index];

  always @(posedge clk) begin
    if (rst_n) begin
      if ((cfg_rd_en || state_rd_en || snap_wr_en) && slot) tb_fail("slot A request in slot B");
      if (state_wr_en && !slot) tb_fail("state write in slot A");
      if (cfg_rd_en != state_rd_en || cfg_rd_addr != state_rd_addr) begin
        tb_fail("config and state reads apart");
      end

      // One-cycle reads; junk when no read, so a late capture shows
      cfg_rd_data <= cfg_rd_en ? cfg_mem[cfg_rd_addr] : config_t'({$urandom, $urandom, $urandom,
                                                                   $urandom});
      state_rd_data <= state_rd_en ? state_mem[state_rd_addr] : state_t'({$urandom, $urandom,
                                                                           $urandom, $urandom});
      if (state_wr_en) state_mem[state_wr_addr] <= state_wr_data;
      if (snap_wr_en)
        snap_mem[snap_wr_addr[SNAP_ADDR_W-1:SNAP_SLOT_W]][snap_wr_addr[SNAP_SLOT_W-1:0]] <=
          snap_wr_data;
      if (ploamu_clear) onu_mem[ploamu_clear_index].ploamu <= 1'b0;

      if (buf_wr_en) begin
        if (int'(buf_wr_buffer) != written_buffer) write_errors++;
        if (written.exists(int'(buf_wr_addr))) write_errors++;
        written[int'(buf_wr_addr)] = buf_wr_data;
      end
      if (order_error) order_pulses++;
      if (directed_placed) placed_pulses++;
      if (directed_dropped) dropped_pulses++;
      if (directed_placed && directed_dropped) tb_fail("directed request placed and dropped");
      if (directed_done) done_pulses++;
    end
  end

  // ------------------------------------------------------------------------
  // Directed request source and the reference queue

  directed_t ref_queue[$];
  bit directed_enable;
  bit directed_burst;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_queue.delete();
    end else if (directed_valid && directed_ready) begin
      ref_queue.push_back(directed_in);
    end
  end

  initial begin
    directed_valid = 1'b0;
    directed_in = '0;
    forever begin
      @(posedge clk);
      #1;
      if (!rst_n) begin
        directed_valid = 1'b0;
      end else if (directed_valid && !directed_ready) begin
        // Hold the offer
      end else if (directed_enable && $urandom_range(directed_burst ? 1 : 15) == 0) begin
        directed_valid = 1'b1;
        directed_in.kind = directed_kind_e'($urandom_range(3) == 0);
        directed_in.alloc_id = ALLOC_ID_W'($urandom);
        case ($urandom_range(
            3
        ))
          0: directed_in.words = WORD_W'($urandom);
          1: directed_in.words = WORD_W'($urandom_range(16_400, 16_370));
          2: directed_in.words = '0;
          default: directed_in.words = WORD_W'($urandom_range(3000));
        endcase
        directed_in.dbru = 1'($urandom);
        directed_in.ploamu = 1'($urandom);
        directed_in.fwi = 1'($urandom);
        directed_in.profile = PROFILE_W'($urandom);
      end else begin
        directed_valid = 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------------
  // Reference

  record_t expected_records[$];
  int expected_taken;
  int expected_dropped;
  int expected_cursor;
  int expected_drops;

  function automatic record_t make_record(input logic [ALLOC_ID_W-1:0] alloc_id, input int start,
                                          input int size, input bit dbru, input bit ploamu,
                                          input bit fwi, input int profile);
    record_t r;
    r.alloc_id = alloc_id;
    r.start = WORD_W'(start);
    r.size = GRANT_W'(size);
    r.dbru = dbru;
    r.ploamu = ploamu;
    r.fwi = fwi;
    r.profile = PROFILE_W'(profile);
    return r;
  endfunction

  // Directed requests: taken in order while they fit, among those queued by
  // the frame start, and dropped when they would not fit an empty frame
  function automatic void reference_directed(input int queued_before);
    int cursor = 0;
    expected_records.delete();
    expected_taken   = 0;
    expected_dropped = 0;
    for (int i = 0; i < queued_before; i++) begin
      directed_t d = ref_queue[0];
      int size = d.words > 16_383 ? 16_383 : int'(d.words);
      int lead = int'(build_cfg.overhead[d.profile]) + (d.ploamu ? int'(build_cfg.ploamu_words) : 0);
      int cost = d.kind == DIRECTED_QUIET ? int'(d.words) : lead + size;
      if (cost > int'(build_cfg.frame_words)) begin
        void'(ref_queue.pop_front());
        expected_dropped++;
        continue;
      end
      if (cursor + cost > int'(build_cfg.frame_words)) break;
      if (d.kind == DIRECTED_ALLOC && expected_records.size() >= MAP_RECORDS) break;
      if (d.kind == DIRECTED_ALLOC) begin
        expected_records.push_back(
            make_record(d.alloc_id, cursor + lead, size, d.dbru, d.ploamu, d.fwi, int'(d.profile)));
      end
      cursor += cost;
      void'(ref_queue.pop_front());
      expected_taken++;
    end
    expected_cursor = cursor;
  endfunction

  function automatic bit entry_active(input int e);
    return cfg_mem[e].enable && onu_mem[cfg_mem[e].onu[ONU_IDX_W-1:0]].enabled;
  endfunction

  // Stand-in for the passes: per-map fields of every active entry, charged as
  // pass 1 charges them, so the map always fits the frame
  function automatic void fake_pass(input bit dense);
    int free = int'(build_cfg.frame_words) - expected_cursor;
    int records = expected_records.size();
    bit onu_has[NUM_ONU];
    foreach (onu_has[u]) onu_has[u] = 1'b0;
    for (int e = 0; e < NUM_ALLOC; e++) begin
      int u = int'(cfg_mem[e].onu[ONU_IDX_W-1:0]);
      bit dbru;
      int fixed;
      int room;
      int payload;
      if (!entry_active(e)) continue;
      state_mem[e].demand = OCC_W'($urandom);
      if (!dense && $urandom_range(9) < 4) continue;
      dbru  = 1'($urandom);
      fixed = dbru ? int'(build_cfg.dbru_words) : 0;
      if (!onu_has[u]) begin
        fixed += int'(build_cfg.overhead[onu_mem[u].profile]);
        if (onu_mem[u].ploamu) fixed += int'(build_cfg.ploamu_words);
      end
      if (fixed > free || records >= MAP_RECORDS) continue;
      room = free - fixed;
      if (room > 16_383 - (dbru ? int'(build_cfg.dbru_words) : 0)) begin
        room = 16_383 - (dbru ? int'(build_cfg.dbru_words) : 0);
      end
      case (dense ? 0 : $urandom_range(
          3
      ))
        0: payload = $urandom_range(room < 40 ? room : 40);
        1: payload = room;
        default: payload = $urandom_range(room < 2000 ? room : 2000);
      endcase
      free -= fixed + payload;
      records++;
      onu_has[u] = 1'b1;
      state_mem[e].has_record = 1'b1;
      state_mem[e].dbru_due = dbru;
      state_mem[e].payload = GRANT_W'(payload);
    end
  endfunction

  // Layout from the rules, applied to copies of the tables
  state_t expected_state[NUM_ALLOC];
  snapshot_t expected_snap[NUM_ALLOC];
  bit expected_ploamu_cleared[NUM_ONU];

  function automatic void reference_layout(input int map);
    int cursor = expected_cursor;
    int previous_onu = -1;
    bit placed_onu[NUM_ONU];
    foreach (placed_onu[u]) begin
      placed_onu[u] = 1'b0;
      expected_ploamu_cleared[u] = 1'b0;
    end
    expected_drops = 0;
    for (int e = 0; e < NUM_ALLOC; e++) begin
      state_t s = state_mem[e];
      int u = int'(cfg_mem[e].onu[ONU_IDX_W-1:0]);
      onu_state_t o = onu_mem[u];
      bit placed = 1'b0;
      expected_state[e] = s;
      if (entry_active(e) && s.has_record) begin
        if (u != previous_onu && placed_onu[u]) begin
          expected_drops++;
        end else begin
          bit ploamu_flag = 1'b0;
          int size = int'(s.payload) + (s.dbru_due ? int'(build_cfg.dbru_words) : 0);
          if (!placed_onu[u]) begin
            cursor += int'(build_cfg.overhead[o.profile]);
            if (o.ploamu) begin
              cursor += int'(build_cfg.ploamu_words);
              ploamu_flag = 1'b1;
              expected_ploamu_cleared[u] = 1'b1;
            end
            placed_onu[u] = 1'b1;
          end
          expected_records.push_back(
              make_record(
              cfg_mem[e].alloc_id, cursor, size, s.dbru_due, ploamu_flag, o.fwi, int'(o.profile)));
          cursor += size;
          expected_state[e].grant_count = s.grant_count + G_W'(s.payload);
          previous_onu = u;
          placed = 1'b1;
        end
      end
      expected_snap[e] = '{
          valid: placed && s.dbru_due,
          tag: SEQ_W'(map),
          grant_count: s.grant_count
      };
      if (entry_active(e)) begin
        expected_state[e].demand = '0;
        expected_state[e].payload = '0;
        expected_state[e].dbru_due = 1'b0;
        expected_state[e].has_record = 1'b0;
      end
    end
    if (cursor > int'(build_cfg.frame_words)) tb_fail("reference map past the frame");
  endfunction

  // ------------------------------------------------------------------------
  // Random configuration: ONUs in runs, sometimes interleaved

  function automatic void new_config(input bit dense);
    int onu = $urandom_range(NUM_ONU - 1);
    bit interleave = $urandom_range(3) == 0;
    for (int e = 0; e < NUM_ALLOC; e++) begin
      config_t c = config_t'({$urandom, $urandom, $urandom, $urandom});
      if ($urandom_range(3) == 0) onu = $urandom_range(NUM_ONU - 1);
      if (dense) c.onu = ONU_W'(e * NUM_ONU / NUM_ALLOC);
      else if (interleave && $urandom_range(4) == 0) c.onu = ONU_W'($urandom_range(NUM_ONU - 1));
      else c.onu = ONU_W'(onu);
      c.enable   = dense || $urandom_range(9) < 8;
      cfg_mem[e] = c;
    end
    for (int u = 0; u < NUM_ONU; u++) begin
      onu_mem[u] = onu_state_t'($urandom);
      onu_mem[u].enabled = dense || $urandom_range(9) < 8;
    end
  endfunction

  function automatic void new_build_cfg(input bit dense);
    build_cfg.frame_words = dense || $urandom_range(3) == 0 ?
        WORD_W'($urandom_range(65_535, 60_000)) : WORD_W'($urandom_range(40_000, 2000));
    build_cfg.dbru_words = DBRU_W'($urandom_range(3) == 0 ? $urandom_range(255) : 2);
    build_cfg.ploamu_words = PLOAMU_W'($urandom_range(3) == 0 ? $urandom_range(255) : 12);
    for (int p = 0; p < NUM_PROFILES; p++) begin
      build_cfg.overhead[p] = OVERHEAD_W
          '(!dense && $urandom_range(3) == 0 ? $urandom_range(4095) : $urandom_range(128));
    end
  endfunction

  // ------------------------------------------------------------------------
  // Build sequence

  always @(posedge clk) slot <= rst_n ? !slot : 1'b0;

  // Wait for the directed step (which = 0) or the publish (which = 1)
  task automatic wait_pulse(input bit which);
    int cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
      if (cycles > TIMEOUT) tb_fail(which ? "no publish" : "no directed done");
    end while (!(which ? publish : directed_done));
  endtask

  initial begin
    int total_records;
    int total_drops;
    int total_directed;
    int total_dropped;
    int total_ploamu;
    int full_records;
    int queued_before;
    bit dense;
    state_t before_state[NUM_ALLOC];
    snapshot_t before_snap[NUM_ALLOC][SNAP_SLOTS];
    onu_state_t before_onu[NUM_ONU];

    total_records = 0;
    total_drops = 0;
    total_directed = 0;
    total_dropped = 0;
    total_ploamu = 0;
    full_records = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unit_layout_random";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));

    rst_n = 1'b0;
    init_done = 1'b0;
    build_start = 1'b0;
    layout_start = 1'b0;
    map_seq = '0;
    build_buffer = 1'b0;
    directed_enable = 1'b0;
    directed_burst = 1'b0;
    new_build_cfg(1'b0);
    foreach (state_mem[e]) state_mem[e] = '0;
    foreach (snap_mem[e, s]) snap_mem[e][s] = '0;
    new_config(1'b0);
    for (int e = 0; e < NUM_ALLOC; e++) state_mem[e].grant_count = G_W'($urandom);

    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (20) @(posedge clk);
    #1;
    if (directed_ready) tb_fail("directed port ready during the init walk");
    init_done = 1'b1;
    directed_enable = 1'b1;

    for (int map = 0; map < BUILDS; map++) begin
      // Between builds: new tables now and then, and a wait for requests.
      // A dense build has every entry active and a record in each, to reach
      // the record limit.
      dense = $urandom_range(5) == 0;
      repeat ($urandom_range(60, 1)) @(posedge clk);
      if (dense || $urandom_range(4) == 0) new_config(dense);

      // Frame start cycle, then build start; requests taken by the edge
      // ending the frame start cycle count. Offers are frequent around
      // them, to reach both sides of that edge.
      directed_burst = 1'b1;
      @(posedge clk);
      #1;
      @(posedge clk);
      #1;
      queued_before = ref_queue.size();
      new_build_cfg(dense);
      build_start = 1'b1;
      map_seq = SEQ_W'(map);
      build_buffer = 1'($urandom);
      written_buffer = int'(build_buffer);
      written.delete();
      write_errors = 0;
      order_pulses = 0;
      placed_pulses = 0;
      dropped_pulses = 0;
      done_pulses = 0;
      reference_directed(queued_before);
      @(posedge clk);
      #1 build_start = 1'b0;
      directed_burst = 1'b0;

      wait_pulse(1'b0);
      #1;
      if (done_pulses != 1) tb_fail("directed done not a single pulse");
      if (int'(free_init) != int'(build_cfg.frame_words) - expected_cursor
          || int'(records_init) != expected_records.size()) begin
        tb_fail($sformatf(
                "map %0d directed: free %0d records %0d, expected %0d and %0d",
                map,
                free_init,
                records_init,
                int'(build_cfg.frame_words) - expected_cursor,
                expected_records.size()
                ));
      end
      if (placed_pulses != expected_taken || dropped_pulses != expected_dropped) begin
        tb_fail($sformatf(
                "map %0d: %0d directed placed and %0d dropped, expected %0d and %0d",
                map,
                placed_pulses,
                dropped_pulses,
                expected_taken,
                expected_dropped
                ));
      end

      // Passes, then layout
      fake_pass(dense);
      before_state = state_mem;
      before_snap  = snap_mem;
      before_onu   = onu_mem;
      reference_layout(map);
      repeat ($urandom_range(10)) @(posedge clk);
      #1 layout_start = 1'b1;
      @(posedge clk);
      #1 layout_start = 1'b0;
      wait_pulse(1'b1);
      if (!layout_done) tb_fail("publish without layout done");
      if (int'(publish_count) != expected_records.size()) begin
        tb_fail($sformatf(
                "map %0d: %0d records published, expected %0d",
                map,
                publish_count,
                expected_records.size()
                ));
      end
      @(posedge clk);
      #1;

      // Map
      if (write_errors != 0)
        tb_fail($sformatf("map %0d: %0d bad buffer writes", map, write_errors));
      if (written.size() != expected_records.size()) begin
        tb_fail($sformatf(
                "map %0d: %0d records written, expected %0d",
                map,
                written.size(),
                expected_records.size()
                ));
      end
      foreach (expected_records[i]) begin
        if (!written.exists(i) || written[i] != expected_records[i]) begin
          tb_fail($sformatf(
                  "map %0d record %0d: %p, expected %p",
                  map,
                  i,
                  written.exists(
                      i
                  ) ? written[i] : '0,
                  expected_records[i]
                  ));
        end
      end
      if (order_pulses != expected_drops) begin
        tb_fail($sformatf(
                "map %0d: %0d order errors, expected %0d", map, order_pulses, expected_drops));
      end

      // Tables and ONU state
      for (int e = 0; e < NUM_ALLOC; e++) begin
        if (state_mem[e] != expected_state[e]) begin
          tb_fail($sformatf(
                  "map %0d entry %0d state %p, expected %p", map, e, state_mem[e], expected_state[e]
                  ));
        end
        for (int s = 0; s < SNAP_SLOTS; s++) begin
          snapshot_t want;
          want = s == map % SNAP_SLOTS ? expected_snap[e] : before_snap[e][s];
          if (snap_mem[e][s] != want) begin
            tb_fail($sformatf(
                    "map %0d entry %0d snapshot slot %0d %p, expected %p",
                    map,
                    e,
                    s,
                    snap_mem[e][s],
                    want
                    ));
          end
        end
      end
      for (int u = 0; u < NUM_ONU; u++) begin
        onu_state_t want;
        want = before_onu[u];
        if (expected_ploamu_cleared[u]) want.ploamu = 1'b0;
        if (onu_mem[u] != want) begin
          tb_fail($sformatf("map %0d ONU %0d state %p, expected %p", map, u, onu_mem[u], want));
        end
        total_ploamu += int'(expected_ploamu_cleared[u]);
      end

      total_records += expected_records.size();
      total_drops += expected_drops;
      total_directed += expected_taken;
      total_dropped += expected_dropped;
      if (expected_records.size() == MAP_RECORDS) full_records++;
      if (dense) new_config(1'b0);
    end

    if (total_drops == 0 || total_directed == 0 || total_dropped == 0 || total_ploamu == 0
        || full_records == 0) begin
      tb_fail($sformatf(
              "stimulus too thin: %0d order errors, %0d directed, %0d dropped, %0d PLOAMu, %0d full maps",
              total_drops,
              total_directed,
              total_dropped,
              total_ploamu,
              full_records
              ));
    end
    $display("METRIC %s maps %0d", test_name, BUILDS);
    $display("METRIC %s records %0d", test_name, total_records);
    $display("METRIC %s order_errors %0d", test_name, total_drops);
    $display("METRIC %s directed %0d", test_name, total_directed);
    $display("METRIC %s directed_dropped %0d", test_name, total_dropped);
    $display("METRIC %s full_maps %0d", test_name, full_records);
    result_done = 1'b1;
    $display("RESULT PASS %s", test_name);
    $finish;
  end

endmodule
