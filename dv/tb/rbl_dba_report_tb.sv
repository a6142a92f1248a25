`timescale 1ps / 1fs

// Unit testbench of the report intake. A small frame sequencer drives builds
// (build start, hold until a pass 1 of random length, a layout that rewrites
// snapshot slot m mod 8 of every entry) and a snapshot table answers the
// reads. Each report's outcome is predicted at its acceptance from the
// demand accounting rules, with unbounded map counts, and checked in order.
module rbl_dba_report_tb
  import rbl_dba_pkg::*;
#(
    // Every build sets all three; this bench does not use NUM_ONU
    parameter int NUM_ALLOC   = 64,
    parameter int NUM_ONU     = 16,
    parameter int MAP_RECORDS = 64,
    parameter int CYCLES      = 200_000
);

  localparam int ALLOC_W = $clog2(NUM_ALLOC);
  localparam int SNAP_ADDR_W = ALLOC_W + SNAP_SLOT_W;
  localparam int FIFO_DEPTH = 2 * MAP_RECORDS + 64;

  logic clk = 1'b0;
  logic rst_n;
  logic slot;
  logic init_done;
  logic report_valid;
  logic report_ready;
  logic [ENTRY_W-1:0] report_entry;
  logic [SEQ_W-1:0] report_seq;
  logic [OCC_W-1:0] report_occupancy;
  logic [SEQ_W-1:0] next_map;
  logic [3:0] builds_seen;
  logic build_start;
  logic hold;
  logic drain_done;
  logic snap_rd_en;
  logic [SNAP_ADDR_W-1:0] snap_rd_addr;
  snapshot_t snap_rd_data;
  logic rep_wr_en;
  logic [ALLOC_W-1:0] rep_wr_addr;
  report_t rep_wr_data;
  logic applied;
  logic stale;

  string test_name;
  int seed;
  bit result_done = 1'b0;

  always #804 clk = ~clk;

  rbl_dba_report #(
      .NUM_ALLOC  (NUM_ALLOC),
      .MAP_RECORDS(MAP_RECORDS)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_slot            (slot),
      .i_init_done       (init_done),
      .i_report_valid    (report_valid),
      .o_report_ready    (report_ready),
      .i_report_entry    (report_entry),
      .i_report_seq      (report_seq),
      .i_report_occupancy(report_occupancy),
      .i_next_map        (next_map),
      .i_builds_seen     (builds_seen),
      .i_build_start     (build_start),
      .i_hold            (hold),
      .o_drain_done      (drain_done),
      .o_snap_rd_en      (snap_rd_en),
      .o_snap_rd_addr    (snap_rd_addr),
      .i_snap_rd_data    (snap_rd_data),
      .o_rep_wr_en       (rep_wr_en),
      .o_rep_wr_addr     (rep_wr_addr),
      .o_rep_wr_data     (rep_wr_data),
      .o_applied         (applied),
      .o_stale           (stale)
  );

  function automatic void tb_fail(input string reason);
    if (!result_done) begin
      result_done = 1'b1;
      $display("RESULT FAIL %s: %s", test_name, reason);
      $fatal(1, "%s", reason);
    end
  endfunction

  // Expected outcome of one report
  typedef struct {
    bit apply;
    int entry;
    logic [OCC_W-1:0] occupancy;
    logic [G_W-1:0] grant_ref;
    longint number;
  } outcome_t;

  snapshot_t snap_model[NUM_ALLOC][SNAP_SLOTS];
  outcome_t expected[$];

  longint taken_total;
  longint ended_total;
  longint drain_mark;
  int applied_total;
  int stale_total;
  int tag_misses;
  int full_cycles;
  int builds_total;
  int max_queue;

  function automatic void snap_reset();
    foreach (snap_model[e, s]) snap_model[e][s] = '0;
  endfunction

  // Layout of map m: every entry's slot m mod 8, valid only for a DBRu
  // record; a few valid slots get a wrong tag to reach the tag check
  function automatic void layout_snapshots(input longint map);
    for (int e = 0; e < NUM_ALLOC; e++) begin
      snapshot_t word;
      word = '0;
      if ($urandom_range(9) < 6) begin
        word.valid = 1'b1;
        word.tag   = SEQ_W'(map);
        if ($urandom_range(19) == 0) word.tag = SEQ_W'(map + 1 + $urandom_range(254));
        word.grant_count = G_W'($urandom);
      end
      snap_model[e][map%SNAP_SLOTS] = word;
    end
  endfunction

  // Slots as maps 248 to 255 would leave them. After the reset in the middle
  // they stand in for an old table, so only the d <= n rule stops reports for
  // maps before the reset.
  function automatic void snap_after_wrap();
    for (int e = 0; e < NUM_ALLOC; e++) begin
      for (int map = 248; map < 256; map++) begin
        snap_model[e][map%SNAP_SLOTS] = '{
            valid: 1'b1,
            tag: SEQ_W'(map),
            grant_count: G_W'($urandom)
        };
      end
    end
  endfunction

  function automatic outcome_t predict(input int entry, input int seq, input logic [OCC_W-1:0] occ,
                                       input longint map, input longint number);
    outcome_t result;
    int distance;
    snapshot_t word;

    result.apply = 1'b0;
    result.entry = entry;
    result.occupancy = occ > OCC_W'(OCC_CLAMP) ? OCC_W'(OCC_CLAMP) : occ;
    result.grant_ref = '0;
    result.number = number;
    distance = int'((map - longint'(seq)) % 256);
    if (distance < 0) distance += 256;
    if (entry < NUM_ALLOC && distance >= 2 && distance <= 7 && longint'(distance) <= map) begin
      word = snap_model[entry][seq%SNAP_SLOTS];
      if (word.valid && word.tag == SEQ_W'(seq)) begin
        result.apply = 1'b1;
        result.grant_ref = word.grant_count;
      end else if (word.valid) begin
        tag_misses++;
      end
    end
    return result;
  endfunction

  initial begin
    longint builds;
    int init_left;
    int phase;
    int phase_left;
    int gap_left;
    int burst_left;
    bit frame_start;
    bit snap_pending;
    logic [SNAP_ADDR_W-1:0] snap_pending_addr;
    bit reset_done_once;
    bit report_taken;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unit_report_random";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));

    rst_n = 1'b0;
    slot = 1'b0;
    init_done = 1'b0;
    report_valid = 1'b0;
    report_entry = '0;
    report_seq = '0;
    report_occupancy = '0;
    next_map = '0;
    builds_seen = '0;
    build_start = 1'b0;
    hold = 1'b0;
    snap_rd_data = '0;
    snap_reset();
    builds = 0;
    init_left = 2 * 8 * NUM_ALLOC;
    phase = 0;
    phase_left = 0;
    gap_left = 50;
    burst_left = 0;
    frame_start = 1'b0;
    snap_pending = 1'b0;
    snap_pending_addr = '0;
    reset_done_once = 1'b0;
    report_taken = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Reset in the first cycles and once in the middle
      if (cycle == CYCLES / 2 && !reset_done_once) begin
        reset_done_once = 1'b1;
        rst_n = 1'b0;
      end else if (cycle > 3) begin
        rst_n = 1'b1;
      end

      if (!rst_n) begin
        slot = 1'b0;
        init_done = 1'b0;
        init_left = 2 * 8 * NUM_ALLOC;
        builds = 0;
        phase = 0;
        gap_left = 50;
        hold = 1'b0;
        build_start = 1'b0;
        frame_start = 1'b0;
        expected.delete();
        taken_total = 0;
        ended_total = 0;
        if (reset_done_once) snap_after_wrap();
        else snap_reset();
        snap_pending = 1'b0;
      end else begin
        slot = !slot;
        if (!init_done) begin
          if (init_left == 0) init_done = 1'b1;
          else init_left--;
        end
      end

      // Snapshot read data of the last cycle's request
      snap_rd_data = snap_pending ? snap_model[snap_rd_addr_of(snap_pending_addr)][
          snap_pending_addr[SNAP_SLOT_W-1:0]] : snapshot_t'($urandom);

      // Build sequence: 0 idle, 1 drain, 2 pass 1, 3 surplus and layout
      build_start = 1'b0;
      if (rst_n && init_done) begin
        if (frame_start) begin
          frame_start = 1'b0;
          build_start = 1'b1;
          builds++;
          builds_total++;
          hold  = 1'b1;
          phase = 1;
        end else begin
          case (phase)
            0: begin
              if (gap_left > 0) gap_left--;
              else begin
                frame_start = 1'b1;
                gap_left = $urandom_range(3) == 0 ? $urandom_range(1000, 200) :
                    $urandom_range(120, 5);
              end
            end
            2: begin
              if (phase_left > 0) phase_left--;
              else begin
                hold = 1'b0;
                phase = 3;
                phase_left = $urandom_range(60, 4);
              end
            end
            3: begin
              if (phase_left > 0) phase_left--;
              else begin
                layout_snapshots(builds - 1);
                phase = 0;
              end
            end
            default: ;
          endcase
        end
      end

      next_map = SEQ_W'(builds);
      builds_seen = builds >= 8 ? 4'd8 : 4'(builds);

      // Report source: bursts at line rate, otherwise sparse
      if (report_taken) begin
        report_taken = 1'b0;
        report_valid = 1'b0;
      end
      if (!report_valid && rst_n) begin
        bit offer;
        if (burst_left > 0) begin
          burst_left--;
          offer = 1'b1;
        end else begin
          offer = $urandom_range(7) == 0;
          if ($urandom_range(400) == 0) burst_left = $urandom_range(500, 50);
        end
        if (offer) begin
          int distance;
          report_valid = 1'b1;
          distance = $urandom_range(9) == 0 ? $urandom_range(255) : $urandom_range(9);
          report_seq = SEQ_W'(builds - distance);
          report_entry = $urandom_range(15) == 0 ? ENTRY_W'($urandom_range(1023)) :
              ENTRY_W'($urandom_range(NUM_ALLOC - 1));
          case ($urandom_range(
              3
          ))
            0: report_occupancy = OCC_W'($urandom);
            1: report_occupancy = OCC_W'(OCC_CLAMP) + OCC_W'($urandom_range(2)) - 1'b1;
            default: report_occupancy = OCC_W'($urandom_range(100_000));
          endcase
        end
      end

      // Outputs of this cycle
      #1;
      if (!rst_n && report_ready) tb_fail("ready in reset");
      if (rst_n && !init_done && report_ready) tb_fail("ready during the init walk");
      if (rst_n && init_done && !report_ready) full_cycles++;

      if (rst_n && (applied || stale)) begin
        outcome_t head;
        if (applied && stale) tb_fail("applied and stale together");
        if (expected.size() == 0)
          tb_fail($sformatf("cycle %0d: outcome with nothing expected", cycle));
        head = expected.pop_front();
        ended_total++;
        if (head.apply != applied) begin
          tb_fail($sformatf(
                  "cycle %0d report %0d entry %0d: applied %0b, expected %0b",
                  cycle,
                  head.number,
                  head.entry,
                  applied,
                  head.apply
                  ));
        end
        if (applied) begin
          applied_total++;
          if (!rep_wr_en || int'(rep_wr_addr) != head.entry || !rep_wr_data.valid
              || rep_wr_data.occupancy != head.occupancy
              || rep_wr_data.grant_ref != head.grant_ref) begin
            tb_fail($sformatf(
                    "cycle %0d report %0d: write %0b entry %0d %p, expected entry %0d occ %0d gref %0d",
                    cycle,
                    head.number,
                    rep_wr_en,
                    rep_wr_addr,
                    rep_wr_data,
                    head.entry,
                    head.occupancy,
                    head.grant_ref
                    ));
          end
        end else begin
          stale_total++;
        end
        if (!slot) tb_fail("outcome in slot A");
        if (hold && phase != 1) tb_fail("report applied in the hold after the drain");
      end
      if (rst_n && rep_wr_en && !applied) tb_fail("report table written without an applied report");

      if (rst_n && drain_done) begin
        if (phase != 1) tb_fail("drain done outside a drain");
        if (ended_total != drain_mark) begin
          tb_fail($sformatf("drain done after %0d reports, expected %0d", ended_total, drain_mark));
        end
        phase = 2;
        phase_left = $urandom_range(3) == 0 ? $urandom_range(800, 100) : $urandom_range(40);
      end

      snap_pending = rst_n && snap_rd_en;
      snap_pending_addr = snap_rd_addr;
      if (rst_n && snap_rd_en && !slot) tb_fail("snapshot read in slot A");

      // The coming edge
      if (report_valid && report_ready) begin
        expected.push_back(
            predict(int'(report_entry), int'(report_seq), report_occupancy, builds, taken_total));
        taken_total++;
        report_taken = 1'b1;
      end
      if (frame_start) drain_mark = taken_total;
      if (expected.size() > max_queue) max_queue = expected.size();
    end

    if (applied_total < 1000 || stale_total < 1000 || tag_misses == 0 || full_cycles == 0
        || builds_total < 100) begin
      tb_fail($sformatf(
              "stimulus too thin: %0d applied, %0d stale, %0d tag misses, %0d full cycles, %0d builds",
              applied_total,
              stale_total,
              tag_misses,
              full_cycles,
              builds_total
              ));
    end
    $display("METRIC %s applied %0d", test_name, applied_total);
    $display("METRIC %s stale %0d", test_name, stale_total);
    $display("METRIC %s full_cycles %0d", test_name, full_cycles);
    $display("METRIC %s builds %0d", test_name, builds_total);
    $display("METRIC %s max_held %0d", test_name, max_queue);
    result_done = 1'b1;
    $display("RESULT PASS %s", test_name);
    $finish;
  end

  function automatic int snap_rd_addr_of(input logic [SNAP_ADDR_W-1:0] address);
    return int'(address[SNAP_ADDR_W-1:SNAP_SLOT_W]);
  endfunction

endmodule
