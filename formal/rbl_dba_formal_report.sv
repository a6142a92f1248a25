// Formal harness: the report FIFO loses, duplicates and reorders nothing
module rbl_dba_formal_report
  import rbl_dba_pkg::*;
#(
    parameter int NUM_ALLOC   = 4,
    parameter int MAP_RECORDS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_init_done,
    input logic                    i_report_valid,
    input logic      [ENTRY_W-1:0] i_report_entry,
    input logic      [  SEQ_W-1:0] i_report_seq,
    input logic      [  OCC_W-1:0] i_report_occupancy,
    input logic      [  SEQ_W-1:0] i_next_map,
    input logic      [        3:0] i_builds_seen,
    input logic                    i_build_start,
    input logic                    i_hold,
    input snapshot_t               i_snap_rd_data,

    // Marks the report taken in this cycle as the tracked one
    input logic i_pick
);

  localparam int ALLOC_W = $clog2(NUM_ALLOC);
  localparam int SNAP_ADDR_W = ALLOC_W + SNAP_SLOT_W;
  localparam int FIFO_DEPTH = 2 * MAP_RECORDS + 64;
  localparam int FIFO_ADDR_W = $clog2(FIFO_DEPTH);
  localparam int HELD_W = $clog2(FIFO_DEPTH + 8);
  localparam int SLOT_W = FIFO_ADDR_W + HELD_W + 1;
  localparam logic [OCC_W-1:0] OCC_LIMIT = OCC_W'(OCC_CLAMP);

  // First cycle in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // Slot phase as the frame unit runs it
  logic slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= 1'b0;
    end else begin
      slot_r <= !slot_r;
    end
  end

  // Unit under proof
  logic report_ready;
  logic drain_done;
  logic snap_rd_en;
  logic [SNAP_ADDR_W-1:0] snap_rd_addr;
  logic rep_wr_en;
  logic [ALLOC_W-1:0] rep_wr_addr;
  report_t rep_wr_data;
  logic applied;
  logic stale;

  rbl_dba_report #(
      .NUM_ALLOC  (NUM_ALLOC),
      .MAP_RECORDS(MAP_RECORDS)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_slot            (slot_r),
      .i_init_done       (i_init_done),
      .i_report_valid    (i_report_valid),
      .o_report_ready    (report_ready),
      .i_report_entry    (i_report_entry),
      .i_report_seq      (i_report_seq),
      .i_report_occupancy(i_report_occupancy),
      .i_next_map        (i_next_map),
      .i_builds_seen     (i_builds_seen),
      .i_build_start     (i_build_start),
      .i_hold            (i_hold),
      .o_drain_done      (drain_done),
      .o_snap_rd_en      (snap_rd_en),
      .o_snap_rd_addr    (snap_rd_addr),
      .i_snap_rd_data    (i_snap_rd_data),
      .o_rep_wr_en       (rep_wr_en),
      .o_rep_wr_addr     (rep_wr_addr),
      .o_rep_wr_data     (rep_wr_data),
      .o_applied         (applied),
      .o_stale           (stale)
  );

  // Reports taken less reports ended
  logic taken;
  logic ended;
  logic [HELD_W-1:0] held_r;
  logic [HELD_W-1:0] occupancy;

  assign taken = i_report_valid && report_ready;
  assign ended = applied || stale;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + HELD_W'(taken) - HELD_W'(ended);
    end
  end

  assign occupancy = HELD_W'(u_dut.count_r) + HELD_W'(u_dut.fifo_data_valid_r)
      + HELD_W'(u_dut.lookup_valid_r) + HELD_W'(u_dut.snap_wait_r) + HELD_W'(u_dut.write_valid_r);

  // Tracked report, with the number of reports that must end before it
  logic tracked_r;
  logic [HELD_W-1:0] ahead_r;
  logic [ENTRY_W-1:0] track_entry_r;
  logic [SEQ_W-1:0] track_seq_r;
  logic [OCC_W-1:0] track_occupancy_r;
  logic track_ends;

  assign track_ends = tracked_r && ended && ahead_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r <= 1'b0;
      ahead_r   <= '0;
    end else if (!tracked_r || track_ends) begin
      tracked_r <= taken && i_pick;
      ahead_r   <= held_r - HELD_W'(ended);
    end else if (ended) begin
      ahead_r <= ahead_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!tracked_r || track_ends) begin
      track_entry_r <= i_report_entry;
      track_seq_r <= i_report_seq;
      track_occupancy_r <= i_report_occupancy > OCC_LIMIT ? OCC_LIMIT : i_report_occupancy;
    end
  end

  // Where the tracked report sits: in the FIFO RAM, or in a pipeline stage
  logic [2:0] stages;
  logic [FIFO_ADDR_W-1:0] track_slot;
  logic in_fifo;
  logic [SLOT_W-1:0] slot_sum;

  assign stages = 3'(u_dut.fifo_data_valid_r) + 3'(u_dut.lookup_valid_r)
      + 3'(u_dut.snap_wait_r) + 3'(u_dut.write_valid_r);
  assign in_fifo = tracked_r && ahead_r >= HELD_W'(stages);
  assign slot_sum = SLOT_W'(u_dut.rd_ptr_r) + SLOT_W'(ahead_r) - SLOT_W'(stages);
  assign track_slot = slot_sum >= SLOT_W'(FIFO_DEPTH) ?
      FIFO_ADDR_W'(slot_sum - SLOT_W'(FIFO_DEPTH)) : FIFO_ADDR_W'(slot_sum);

  typedef struct packed {
    logic               in_window;
    logic [ALLOC_W-1:0] entry;
    logic [SEQ_W-1:0]   seq;
    logic [OCC_W-1:0]   occupancy;
  } queued_t;

  queued_t stored;
  queued_t in_read;
  queued_t in_lookup;
  queued_t in_write;

  assign stored = u_dut.u_fifo_ram.g_flops.mem_r[track_slot];
  assign in_read = u_dut.fifo_rd_data;
  assign in_lookup = u_dut.lookup_r;
  assign in_write = u_dut.write_r;

  function automatic logic same(queued_t item);
    return item.entry == track_entry_r[ALLOC_W-1:0] && item.seq == track_seq_r
        && item.occupancy == track_occupancy_r
        && (!item.in_window || track_entry_r[ENTRY_W-1:ALLOC_W] == '0);
  endfunction

  // Stages oldest first: table write, snapshot wait, lookup, FIFO read data
  logic [3:0] stage_valid;
  queued_t [3:0] stage_item;
  logic in_stage;
  logic stage_matches;

  assign stage_valid = {
    u_dut.fifo_data_valid_r, u_dut.lookup_valid_r, u_dut.snap_wait_r, u_dut.write_valid_r
  };
  assign stage_item = {in_read, in_lookup, in_lookup, in_write};
  assign in_stage = tracked_r && ahead_r < HELD_W'(stages);

  always_comb begin
    logic [2:0] rank;
    rank = '0;
    stage_matches = 1'b0;
    for (int k = 0; k < 4; k++) begin
      if (stage_valid[k]) begin
        if (HELD_W'(rank) == ahead_r) begin
          stage_matches = same(stage_item[k]);
        end
        rank = rank + 1'b1;
      end
    end
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      // Count in is count out plus occupancy
      conservation : assert (held_r == occupancy);
      no_overflow : assert (32'(u_dut.count_r) <= FIFO_DEPTH);
      one_outcome : assert (!(applied && stale));
      // The tracked report ends in its turn, once, with its own fields
      track_order : assert (!track_ends || same(in_write));
      track_applied :
      assert (!(track_ends && applied) || (rep_wr_addr
          == track_entry_r[ALLOC_W-1:0] && rep_wr_data.occupancy == track_occupancy_r));
      track_range : assert (!(track_ends && applied) || track_entry_r[ENTRY_W-1:ALLOC_W] == '0);
      track_held : assert (!tracked_r || ahead_r < held_r);
      // Helper invariants: pointers, one report a stage pair, where the
      // tracked report is held
      pointers :
      assert ((32'(u_dut.wr_ptr_r) + FIFO_DEPTH - 32'(u_dut.rd_ptr_r)) % FIFO_DEPTH
          == 32'(u_dut.count_r) % FIFO_DEPTH);
      pointer_range : assert (32'(u_dut.wr_ptr_r) < FIFO_DEPTH && 32'(u_dut.rd_ptr_r) < FIFO_DEPTH);
      full_flag : assert (u_dut.fifo_full_r == (32'(u_dut.count_r) == FIFO_DEPTH));
      stage_spacing :
      assert (!(u_dut.fifo_data_valid_r && u_dut.lookup_valid_r)
          && !(u_dut.lookup_valid_r && u_dut.snap_wait_r)
          && !(u_dut.snap_wait_r && u_dut.write_valid_r));
      stage_slot :
      assert ((!u_dut.fifo_data_valid_r || !slot_r) && (!u_dut.lookup_valid_r || slot_r)
          && (!u_dut.snap_wait_r || !slot_r) && (!u_dut.write_valid_r || slot_r));
      track_stored : assert (!in_fifo || same(stored));
      track_staged : assert (!in_stage || stage_matches);
    end
  end

  // Reachability
  always_comb begin
    if (!init_r && i_rst_n) begin
      track_behind_three : cover (tracked_r && ahead_r == 3 && in_fifo);
      track_applied_late : cover (track_ends && applied && ahead_r == '0 && u_dut.count_r > 2);
      track_stale : cover (track_ends && stale);
      drained : cover (drain_done && u_dut.count_r != '0);
    end
  end

endmodule
