// Formal harness: directed requests leave their queue in order, each once
module rbl_dba_formal_directed
  import rbl_dba_pkg::*;
#(
    parameter int MAP_RECORDS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_init_done,
    input logic       i_directed_valid,
    input directed_t  i_directed,
    input logic       i_build_start,
    input build_cfg_t i_build_cfg,

    // Marks the request taken in this cycle as the tracked one
    input logic i_pick
);

  localparam int REC_ADDR_W = $clog2(MAP_RECORDS);
  localparam int HELD_W = 5;
  localparam int COST_W = WORD_W + 2;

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

  // Unit under proof
  logic directed_ready;
  logic done;
  logic placed;
  logic dropped;
  logic [WORD_W-1:0] cursor;
  logic [WORD_W-1:0] free;
  logic [COUNT_W-1:0] records;
  logic rec_wr_en;
  logic [REC_ADDR_W-1:0] rec_wr_addr;
  record_t rec_wr_data;

  rbl_dba_directed #(
      .MAP_RECORDS(MAP_RECORDS)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_init_done     (i_init_done),
      .i_directed_valid(i_directed_valid),
      .o_directed_ready(directed_ready),
      .i_directed      (i_directed),
      .i_build_start   (i_build_start),
      .i_build_cfg     (i_build_cfg),
      .o_done          (done),
      .o_placed        (placed),
      .o_dropped       (dropped),
      .o_cursor        (cursor),
      .o_free          (free),
      .o_records       (records),
      .o_rec_wr_en     (rec_wr_en),
      .o_rec_wr_addr   (rec_wr_addr),
      .o_rec_wr_data   (rec_wr_data)
  );

  // Build environment. The frame unit starts no build while the directed step
  // runs, and holds the build's register values from the build start on.
  logic stepping_r;
  build_cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stepping_r <= 1'b0;
    end else if (i_build_start) begin
      stepping_r <= 1'b1;
    end else if (done) begin
      stepping_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_build_start) begin
      cfg_r <= i_build_cfg;
    end
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      assume (!(i_build_start && stepping_r));
      if (stepping_r) begin
        assume (i_build_cfg == cfg_r);
      end
    end
  end

  // Requests taken less requests that left, placed or dropped
  logic taken;
  logic left;
  logic [HELD_W-1:0] held_r;
  logic [HELD_W-1:0] records_in_step_r;

  assign taken = i_directed_valid && directed_ready;
  assign left  = placed || dropped;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + HELD_W'(taken) - HELD_W'(left);
    end
  end

  // Record writes of this step
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_build_start) begin
      records_in_step_r <= '0;
    end else if (rec_wr_en) begin
      records_in_step_r <= records_in_step_r + 1'b1;
    end
  end

  // Tracked request, with the number of requests that must leave before it. A
  // request taken in the build start cycle or during the step is late: it may
  // not leave in that step.
  logic tracked_r;
  logic late_r;
  logic [HELD_W-1:0] ahead_r;
  directed_t track_r;
  logic track_leaves;

  assign track_leaves = tracked_r && left && ahead_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r <= 1'b0;
      late_r <= 1'b0;
      ahead_r <= '0;
    end else if (!tracked_r || track_leaves) begin
      tracked_r <= taken && i_pick;
      late_r <= i_build_start || (stepping_r && !done);
      ahead_r <= held_r - HELD_W'(left);
    end else begin
      if (left) begin
        ahead_r <= ahead_r - 1'b1;
      end
      if (done) begin
        late_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!tracked_r || track_leaves) begin
      track_r <= i_directed;
    end
  end

  // Outcome the tracked request must get, from the build's register values
  logic track_quiet;
  logic [GRANT_W-1:0] track_size;
  logic [COST_W-1:0] track_cost;
  logic track_never_fits;

  assign track_quiet = track_r.kind == DIRECTED_QUIET;
  assign track_size = track_r.words > WORD_W'(GRANT_MAX) ? GRANT_W'(GRANT_MAX)
      : track_r.words[GRANT_W-1:0];
  assign track_cost = track_quiet ? COST_W'(track_r.words)
      : COST_W'(cfg_r.overhead[track_r.profile]) + COST_W'(track_size)
      + (track_r.ploamu ? COST_W'(cfg_r.ploamu_words) : '0);
  assign track_never_fits = track_cost > COST_W'(cfg_r.frame_words);

  // The step's own head request, as the unit should have formed it
  directed_t head;
  logic [GRANT_W-1:0] head_size;
  logic [COST_W-1:0] head_cost;

  assign head = u_dut.head_req_r;
  assign head_size = head.words > WORD_W'(GRANT_MAX) ? GRANT_W'(GRANT_MAX) : head.words[GRANT_W-1:0];
  assign head_cost = head.kind == DIRECTED_QUIET ? COST_W'(head.words)
      : COST_W'(cfg_r.overhead[head.profile]) + COST_W'(head_size)
      + (head.ploamu ? COST_W'(cfg_r.ploamu_words) : '0);

  // Where the tracked request sits: in the queue, or in the step between its
  // pop and its outcome
  logic [2:0] track_slot;
  logic in_queue;
  logic popped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      popped_r <= 1'b0;
    end else begin
      popped_r <= u_dut.pop;
    end
  end

  assign in_queue   = tracked_r && ahead_r >= HELD_W'(popped_r);
  assign track_slot = 3'(u_dut.head_r + 3'(ahead_r) - 3'(popped_r));

  always_comb begin
    if (!init_r && i_rst_n) begin
      // Count in is count out plus occupancy
      conservation : assert (held_r == HELD_W'(u_dut.count_r) + HELD_W'(popped_r));
      one_outcome : assert (!(placed && dropped));
      outcome_in_step : assert (!left || stepping_r);
      record_per_place : assert (rec_wr_en == (placed && !u_dut.head_req_r.kind));
      record_address : assert (!rec_wr_en || 32'(rec_wr_addr) == 32'(records_in_step_r));
      // The tracked request leaves in its turn, once, and in a step that began
      // after it was queued
      track_in_order : assert (!track_leaves || u_dut.head_req_r == track_r);
      track_not_late : assert (!track_leaves || !late_r);
      track_drop : assert (!track_leaves || dropped == track_never_fits);
      track_record : assert (!(track_leaves && placed) || rec_wr_en == !track_quiet);
      track_fields :
      assert (!(track_leaves && rec_wr_en) || (rec_wr_data.alloc_id
          == track_r.alloc_id && rec_wr_data.size == track_size && rec_wr_data.dbru
          == track_r.dbru && rec_wr_data.ploamu == track_r.ploamu && rec_wr_data.fwi
          == track_r.fwi && rec_wr_data.profile == track_r.profile));
      track_held : assert (!tracked_r || ahead_r < held_r);
      // Helper invariants: queue pointers, the step's registers, where the
      // tracked request is held
      pointers :
      assert (32'(u_dut.count_r) <= DIRECTED_DEPTH && 3'(u_dut.tail_r - u_dut.head_r)
          == 3'(u_dut.count_r) && u_dut.full_r == (32'(u_dut.count_r) == DIRECTED_DEPTH));
      popped_left : assert (popped_r == left && !(popped_r && u_dut.step_r != 3'd1));
      step_range : assert (u_dut.step_r <= 3'd5 && stepping_r == (u_dut.step_r != 3'd0));
      take_left :
      assert (u_dut.take_left_r <= u_dut.count_r
          && (!(u_dut.step_r inside {3'd2, 3'd3, 3'd4}) || u_dut.take_left_r != '0));
      records_kept :
      assert (32'(u_dut.records_r) == 32'(records_in_step_r) + 32'(rec_wr_en)
          && (!rec_wr_en || 32'(u_dut.rec_wr_addr_r) == 32'(records_in_step_r)));
      head_copy :
      assert (!(u_dut.step_r inside {3'd2, 3'd3, 3'd4})
          || u_dut.head_req_r == u_dut.queue_r[u_dut.head_r]);
      head_sized :
      assert (!(u_dut.step_r inside {3'd2, 3'd3, 3'd4})
          || (u_dut.size_r == head_size && u_dut.overhead_r == cfg_r.overhead[u_dut.head_req_r.profile]));
      head_costed : assert (!(u_dut.step_r inside {3'd3, 3'd4}) || u_dut.cost_r == head_cost);
      head_fit :
      assert (!(u_dut.step_r == 3'd4) || u_dut.never_fits_r == (head_cost > COST_W'(cfg_r.frame_words)));
      record_formed :
      assert (!rec_wr_en || (u_dut.rec_wr_data_r.alloc_id == u_dut.head_req_r.alloc_id
          && u_dut.rec_wr_data_r.size == head_size && u_dut.rec_wr_data_r.dbru == u_dut.head_req_r.dbru
          && u_dut.rec_wr_data_r.ploamu == u_dut.head_req_r.ploamu && u_dut.rec_wr_data_r.fwi
          == u_dut.head_req_r.fwi && u_dut.rec_wr_data_r.profile == u_dut.head_req_r.profile));
      late_behind :
      assert (!(tracked_r && late_r) || (stepping_r && in_queue
          && ahead_r - HELD_W'(popped_r) >= HELD_W'(u_dut.take_left_r)));
      placed_popped : assert (!left || (dropped == (u_dut.cost_r > COST_W'(cfg_r.frame_words))));
      track_queued : assert (!in_queue || u_dut.queue_r[track_slot] == track_r);
      track_popped : assert (!(tracked_r && !in_queue) || u_dut.head_req_r == track_r);
    end
  end

  // Reachability
  always_comb begin
    if (!init_r && i_rst_n) begin
      queue_full : cover (!directed_ready && i_init_done);
      track_placed_third :
      cover (track_leaves && placed && !track_quiet && records_in_step_r == 5'd2);
      track_dropped : cover (track_leaves && dropped);
      track_waits : cover (done && tracked_r && !late_r && ahead_r == '0);
    end
  end

endmodule
