// Formal harness: a map fits the frame and its records follow in start order
module rbl_dba_formal_layout
  import rbl_dba_pkg::*;
#(
    parameter int NUM_ALLOC   = 4,
    parameter int NUM_ONU     = 2,
    parameter int MAP_RECORDS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_init_done,
    input logic                   i_directed_valid,
    input directed_t              i_directed,
    input logic                   i_build_start,
    input logic                   i_layout_start,
    input build_cfg_t             i_build_cfg,
    input logic       [SEQ_W-1:0] i_map_seq,
    input logic                   i_build_buffer,
    input config_t                i_cfg_rd_data,
    input state_t                 i_state_rd_data,

    // ONU events
    input logic                       i_onu_valid,
    input logic       [    ONU_W-1:0] i_onu_index,
    input onu_event_e                 i_onu_event,
    input logic       [PROFILE_W-1:0] i_onu_profile
);

  localparam int ALLOC_W = $clog2(NUM_ALLOC);
  localparam int ONU_IDX_W = $clog2(NUM_ONU);
  localparam int REC_ADDR_W = $clog2(MAP_RECORDS);
  localparam int SNAP_ADDR_W = ALLOC_W + SNAP_SLOT_W;
  localparam int SUM_W = 20;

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

  // Build sequence as the frame unit runs it: the build start, the directed
  // step, then the passes for any number of cycles, then the layout walk up to
  // its publish. The register values hold from the build start on.
  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_DIRECTED,
    PHASE_PASSES,
    PHASE_WALK
  } phase_e;

  phase_e phase_r;
  build_cfg_t cfg_r;
  logic directed_done;
  logic layout_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PHASE_IDLE;
    end else begin
      unique case (phase_r)
        PHASE_IDLE:     if (i_build_start) phase_r <= PHASE_DIRECTED;
        PHASE_DIRECTED: if (directed_done) phase_r <= PHASE_PASSES;
        PHASE_PASSES:   if (i_layout_start) phase_r <= PHASE_WALK;
        PHASE_WALK:     if (layout_done) phase_r <= PHASE_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_build_start) begin
      cfg_r <= i_build_cfg;
    end
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      assume (!i_build_start || phase_r == PHASE_IDLE);
      assume (!i_layout_start || phase_r == PHASE_PASSES);
      if (phase_r != PHASE_IDLE) begin
        assume (i_build_cfg == cfg_r);
      end
    end
  end

  // ONU state unit, closed during a build
  logic [ONU_IDX_W-1:0] onu_index;
  onu_state_t onu_state;
  onu_state_t pass_state;
  logic onu_ready;
  logic ploamu_clear;
  logic [ONU_IDX_W-1:0] ploamu_clear_index;

  rbl_dba_onu #(
      .NUM_ONU(NUM_ONU)
  ) u_onu (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_init_done         (i_init_done),
      .i_build_busy        (phase_r != PHASE_IDLE || i_build_start),
      .i_onu_valid         (i_onu_valid),
      .o_onu_ready         (onu_ready),
      .i_onu_index         (i_onu_index),
      .i_onu_event         (i_onu_event),
      .i_onu_profile       (i_onu_profile),
      .i_pass_index        ('0),
      .o_pass_state        (pass_state),
      .i_layout_index      (onu_index),
      .o_layout_state      (onu_state),
      .i_ploamu_clear      (ploamu_clear),
      .i_ploamu_clear_index(ploamu_clear_index)
  );

  // Unit under proof
  logic directed_ready;
  logic [WORD_W-1:0] free_init;
  logic [COUNT_W-1:0] records_init;
  logic cfg_rd_en;
  logic [ALLOC_W-1:0] cfg_rd_addr;
  logic state_rd_en;
  logic [ALLOC_W-1:0] state_rd_addr;
  logic state_wr_en;
  logic [ALLOC_W-1:0] state_wr_addr;
  state_t state_wr_data;
  logic snap_wr_en;
  logic [SNAP_ADDR_W-1:0] snap_wr_addr;
  snapshot_t snap_wr_data;
  logic buf_wr_en;
  logic buf_wr_buffer;
  logic [REC_ADDR_W-1:0] buf_wr_addr;
  record_t buf_wr_data;
  logic publish;
  logic [COUNT_W-1:0] publish_count;
  logic order_error;
  logic directed_placed;
  logic directed_dropped;

  rbl_dba_layout #(
      .NUM_ALLOC  (NUM_ALLOC),
      .NUM_ONU    (NUM_ONU),
      .MAP_RECORDS(MAP_RECORDS)
  ) u_dut (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_slot              (slot_r),
      .i_init_done         (i_init_done),
      .i_directed_valid    (i_directed_valid),
      .o_directed_ready    (directed_ready),
      .i_directed          (i_directed),
      .i_build_start       (i_build_start),
      .o_directed_done     (directed_done),
      .o_free_init         (free_init),
      .o_records_init      (records_init),
      .i_layout_start      (i_layout_start),
      .o_layout_done       (layout_done),
      .i_build_cfg         (i_build_cfg),
      .i_map_seq           (i_map_seq),
      .i_build_buffer      (i_build_buffer),
      .o_cfg_rd_en         (cfg_rd_en),
      .o_cfg_rd_addr       (cfg_rd_addr),
      .i_cfg_rd_data       (i_cfg_rd_data),
      .o_state_rd_en       (state_rd_en),
      .o_state_rd_addr     (state_rd_addr),
      .i_state_rd_data     (i_state_rd_data),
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

  // ------------------------------------------------------------------------
  // Output contract of the passes, assumed on the table reads of the walk.
  // The records they leave cost at most the capacity left by the directed
  // step, with one burst lead (overhead and PLOAMu words) per ONU, every
  // record's payload and DBRu words fit the 14-bit size, and they number at
  // most the records the directed step left.

  onu_state_t [NUM_ONU-1:0] onu_snap_r;
  logic [NUM_ONU-1:0] charged_r;
  logic [SUM_W-1:0] spent_r;
  logic [COUNT_W:0] made_r;
  logic read_r;
  logic [ONU_IDX_W-1:0] read_onu;
  onu_state_t read_onu_state;
  logic read_record;
  logic read_lead;
  logic [SUM_W-1:0] read_size;
  logic [SUM_W-1:0] read_cost;

  function automatic logic [SUM_W-1:0] lead_of(onu_state_t state);
    return SUM_W'(cfg_r.overhead[state.profile]) + (state.ploamu ? SUM_W'(cfg_r.ploamu_words) : '0);
  endfunction

  function automatic logic [SUM_W-1:0] size_of(state_t state);
    return SUM_W'(state.payload) + (state.dbru_due ? SUM_W'(cfg_r.dbru_words) : '0);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= state_rd_en;
    end
  end

  assign read_onu = i_cfg_rd_data.onu[ONU_IDX_W-1:0];
  assign read_onu_state = onu_snap_r[read_onu];
  assign read_record = read_r && i_cfg_rd_data.enable && read_onu_state.enabled
      && i_state_rd_data.has_record;
  assign read_lead = read_record && !charged_r[read_onu];
  assign read_size = size_of(i_state_rd_data);
  assign read_cost = read_record ? read_size + (read_lead ? lead_of(read_onu_state) : '0) : '0;

  always_ff @(posedge i_clk) begin
    if (i_layout_start) begin
      onu_snap_r <= u_onu.state_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_layout_start) begin
      charged_r <= '0;
      spent_r <= '0;
      made_r <= '0;
    end else if (read_record) begin
      charged_r[read_onu] <= 1'b1;
      spent_r <= spent_r + read_cost;
      made_r <= made_r + 1'b1;
    end
  end

  always_comb begin
    if (!init_r && i_rst_n && read_record) begin
      assume (read_size <= SUM_W'(GRANT_MAX));
      assume (32'(spent_r) + 32'(read_cost) <= 32'(free_init));
      assume (32'(made_r) + 32'(records_init) < MAP_RECORDS);
    end
  end

  // ------------------------------------------------------------------------
  // Property: every record of the map starts at or after the end of the one
  // before it, in buffer order, and ends within the frame

  logic [SUM_W-1:0] last_end_r;
  logic [SUM_W-1:0] last_start_r;
  logic [COUNT_W:0] written_r;
  logic [SUM_W-1:0] write_start;
  logic [SUM_W-1:0] write_end;

  assign write_start = SUM_W'(buf_wr_data.start);
  assign write_end   = SUM_W'(buf_wr_data.start) + SUM_W'(buf_wr_data.size);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_build_start) begin
      last_end_r <= '0;
      last_start_r <= '0;
      written_r <= '0;
    end else if (buf_wr_en) begin
      last_end_r <= write_end;
      last_start_r <= write_start;
      written_r <= written_r + 1'b1;
    end
  end

  // ------------------------------------------------------------------------
  // Helper logic for the invariants: the contract's cost of each entry in the
  // walk pipeline, and what the cursor has taken

  logic [SUM_W-1:0] cost2_r;
  logic [SUM_W-1:0] cost3_r;
  logic [SUM_W-1:0] cost4_r;
  logic [SUM_W-1:0] cost5_r;
  logic record2_r;
  logic lead2_r;
  logic lead3_r;
  logic [SUM_W-1:0] taken_r;
  logic [SUM_W-1:0] base_r;

  always_ff @(posedge i_clk) begin
    if (u_dut.valid1_r) begin
      cost2_r   <= read_cost;
      record2_r <= read_record;
      lead2_r   <= read_lead;
    end
    if (u_dut.valid2_r) begin
      cost3_r <= cost2_r;
      lead3_r <= lead2_r;
    end
    if (u_dut.valid3_r) begin
      cost4_r <= cost3_r;
    end
    if (u_dut.valid4_r) begin
      cost5_r <= cost4_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_layout_start) begin
      taken_r <= '0;
    end else if (u_dut.valid5_r) begin
      taken_r <= taken_r + cost5_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_layout_start) begin
      base_r <= SUM_W'(u_dut.directed_cursor);
    end
  end

  logic [31:0] in_pipe;
  logic [SUM_W-1:0] extra3;
  logic [SUM_W-1:0] step4;
  logic walk;
  logic directed;
  logic [WORD_W-1:0] dir_cursor;
  logic [WORD_W-1:0] dir_free;
  logic [2:0] dir_step;

  assign in_pipe = (u_dut.valid2_r ? 32'(cost2_r) : '0) + (u_dut.valid3_r ? 32'(cost3_r) : '0)
      + (u_dut.valid4_r ? 32'(cost4_r) : '0) + (u_dut.valid5_r ? 32'(cost5_r) : '0);
  assign extra3 = SUM_W'(u_dut.size3_r) + (!u_dut.seen ? SUM_W'(u_dut.extra) : '0);
  assign step4 = u_dut.place4_r ? SUM_W'(u_dut.extra4_r) + SUM_W'(u_dut.size4_r) : '0;
  assign walk = phase_r == PHASE_WALK;

  // Entries in the walk pipeline: younger stages hold later entries, only the
  // last entry carries its flag, and nothing follows the publish
  logic [5:0] stage_valid;
  logic [5:0] stage_last;
  logic [4:0][ALLOC_W-1:0] stage_entry;
  logic walk_ordered;

  assign stage_valid = {
    u_dut.valid6_r, u_dut.valid5_r, u_dut.valid4_r, u_dut.valid3_r, u_dut.valid2_r, u_dut.valid1_r
  };
  assign stage_last = {
    u_dut.last6_r, u_dut.last5_r, u_dut.last4_r, u_dut.last3_r, u_dut.last2_r, u_dut.last1_r
  };
  assign stage_entry = {
    u_dut.entry5_r, u_dut.entry4_r, u_dut.entry3_r, u_dut.entry2_r, u_dut.entry1_r
  };

  always_comb begin
    walk_ordered = 1'b1;
    if (u_dut.publish_r && (u_dut.walking_r || stage_valid != '0)) begin
      walk_ordered = 1'b0;
    end
    if (stage_valid[5] && stage_last[5] && (u_dut.walking_r || stage_valid[4:0] != '0)) begin
      walk_ordered = 1'b0;
    end
    for (int k = 0; k < 5; k++) begin
      if (stage_valid[k]) begin
        if (stage_last[k] != (stage_entry[k] == ALLOC_W'(NUM_ALLOC - 1))) begin
          walk_ordered = 1'b0;
        end
        if (u_dut.walking_r && stage_entry[k] >= u_dut.issue_entry_r) begin
          walk_ordered = 1'b0;
        end
        for (int j = 0; j < k; j++) begin
          if (stage_valid[j] && stage_entry[j] <= stage_entry[k]) begin
            walk_ordered = 1'b0;
          end
        end
      end
    end
  end

  // ONU state during the walk: as at its start, but for PLOAMu cleared
  logic onu_kept;
  logic [2:0] in_pipe_records;

  always_comb begin
    onu_kept = 1'b1;
    for (int u = 0; u < NUM_ONU; u++) begin
      if (u_onu.state_r[u].profile != onu_snap_r[u].profile
          || u_onu.state_r[u].enabled != onu_snap_r[u].enabled
          || (u_onu.state_r[u].ploamu && !onu_snap_r[u].ploamu)) begin
        onu_kept = 1'b0;
      end
    end
  end

  assign in_pipe_records = 3'(u_dut.valid2_r && record2_r) + 3'(u_dut.valid3_r && u_dut.record3_r)
      + 3'(u_dut.valid4_r && u_dut.place4_r) + 3'(u_dut.valid5_r && u_dut.place5_r)
      + 3'(u_dut.valid6_r && u_dut.place6_r);
  assign directed = phase_r == PHASE_DIRECTED;
  assign dir_cursor = u_dut.u_directed.cursor_r;
  assign dir_free = u_dut.u_directed.free_r;
  assign dir_step = u_dut.u_directed.step_r;

  always_comb begin
    if (!init_r && i_rst_n) begin
      // A map never runs past the frame, and its records follow in order
      record_in_frame : assert (!buf_wr_en || 32'(write_end) <= 32'(cfg_r.frame_words));
      record_after_last : assert (!buf_wr_en || write_start >= last_end_r);
      start_order : assert (!buf_wr_en || write_start >= last_start_r);
      record_address : assert (!buf_wr_en || 32'(buf_wr_addr) == 32'(written_r));
      record_count : assert (!publish || 32'(publish_count) == 32'(written_r));
      records_fit : assert (32'(written_r) <= MAP_RECORDS && last_start_r <= last_end_r);
      write_in_build : assert (!buf_wr_en || directed || walk);

      // Helper invariants of the directed step
      dir_capacity :
      assert (phase_r == PHASE_IDLE || 32'(dir_cursor) + 32'(dir_free) == 32'(cfg_r.frame_words));
      dir_idle : assert ((dir_step == 3'd0) == !directed && dir_step <= 3'd5);
      dir_records :
      assert (!directed || 32'(u_dut.u_directed.records_r)
          == 32'(written_r) + 32'(u_dut.u_directed.rec_wr_en_r) && (!u_dut.u_directed.rec_wr_en_r
          || 32'(u_dut.u_directed.rec_wr_addr_r) == 32'(written_r)));
      dir_cost :
      assert (!(dir_step inside {3'd3, 3'd4}) || u_dut.u_directed.quiet
          || 32'(u_dut.u_directed.cost_r) == 32'(u_dut.u_directed.lead_r)
          + 32'(u_dut.u_directed.size_r));
      dir_fit :
      assert (!(dir_step == 3'd4 && u_dut.u_directed.fits_r)
          || 32'(u_dut.u_directed.cost_r) <= 32'(dir_free));
      dir_last_end :
      assert (!directed || u_dut.u_directed.rec_wr_en_r || last_end_r <= SUM_W'(dir_cursor));
      dir_pending :
      assert (!(directed && u_dut.u_directed.rec_wr_en_r)
          || (SUM_W'(u_dut.u_directed.rec_wr_data_r.start) >= last_end_r
          && SUM_W'(u_dut.u_directed.rec_wr_data_r.start)
          + SUM_W'(u_dut.u_directed.rec_wr_data_r.size) <= SUM_W'(dir_cursor)));
      passes_last_end : assert (phase_r != PHASE_PASSES || last_end_r <= SUM_W'(dir_cursor));
      passes_records : assert (phase_r != PHASE_PASSES || 32'(records_init) == 32'(written_r));

      // Helper invariants of the walk
      walk_quiet :
      assert (walk || !(u_dut.walking_r || u_dut.valid1_r || u_dut.valid2_r
          || u_dut.valid3_r || u_dut.valid4_r || u_dut.valid5_r || u_dut.valid6_r
          || u_dut.publish_r));
      dir_quiet : assert (directed || !u_dut.u_directed.rec_wr_en_r);
      walk_order : assert (!walk || walk_ordered);
      walk_read : assert (read_r == u_dut.valid1_r);
      walk_onu : assert (!walk || onu_kept);
      walk_onu3 :
      assert (!(walk && u_dut.valid3_r)
          || (u_dut.onu_state3_r.profile == onu_snap_r[u_dut.onu3_r].profile
          && (!u_dut.onu_state3_r.ploamu || onu_snap_r[u_dut.onu3_r].ploamu)));
      walk_base : assert (!walk || 32'(base_r) + 32'(free_init) == 32'(cfg_r.frame_words));
      walk_spent :
      assert (!walk || (32'(taken_r) + in_pipe == 32'(spent_r) && 32'(spent_r) <= 32'(free_init)));
      walk_cursor : assert (!walk || 32'(u_dut.cursor_r) <= 32'(base_r) + 32'(taken_r));
      walk_charged :
      assert (!walk || (charged_r == (u_dut.onu_placed_r
          | (u_dut.valid2_r && record2_r ? NUM_ONU'(1) << u_dut.onu2_r : '0)
          | (u_dut.valid3_r && u_dut.record3_r ? NUM_ONU'(1) << u_dut.onu3_r : '0))));
      walk_stage2 :
      assert (!(walk && u_dut.valid2_r) || (record2_r
          == (u_dut.enable2_r && onu_snap_r[u_dut.onu2_r].enabled && u_dut.state2_r.has_record)
          && lead2_r == (record2_r && !u_dut.onu_placed_r[u_dut.onu2_r])
          && cost2_r == (record2_r ? size_of(
          u_dut.state2_r
      ) + (lead2_r ? lead_of(
          onu_snap_r[u_dut.onu2_r]
      ) : '0) : '0) && (!record2_r || size_of(
          u_dut.state2_r
      ) <= SUM_W'(GRANT_MAX))));
      walk_stage3_cost :
      assert (!(walk && u_dut.valid3_r) || (lead3_r
          == (u_dut.record3_r && !u_dut.seen) && cost3_r == (u_dut.record3_r
          ? SUM_W'(u_dut.size3_r) + (lead3_r ? lead_of(
          onu_snap_r[u_dut.onu3_r]
      ) : '0) : '0)));
      walk_stage3 :
      assert (!(walk && u_dut.valid3_r) || ((!u_dut.place
          || extra3 <= cost3_r) && (!u_dut.record3_r || SUM_W'(u_dut.size3_r) <= SUM_W'(GRANT_MAX))));
      walk_stage4 : assert (!(walk && u_dut.valid4_r) || step4 <= cost4_r);
      walk_stage5 :
      assert (!(walk && u_dut.valid5_r) || (SUM_W'(u_dut.step5_r) <= cost5_r
          && u_dut.lead5_r <= u_dut.step5_r));
      walk_last_end :
      assert (!walk || (u_dut.valid6_r && u_dut.place6_r) || last_end_r <= SUM_W'(u_dut.cursor_r));
      walk_pending :
      assert (!(walk && u_dut.valid6_r && u_dut.place6_r)
          || (SUM_W'(u_dut.record6_r.start) >= last_end_r
          && SUM_W'(u_dut.record6_r.start) + SUM_W'(u_dut.record6_r.size)
          <= SUM_W'(u_dut.cursor_r)));
      walk_records : assert (!walk || 32'(u_dut.records_r) == 32'(written_r));
      walk_made :
      assert (!walk || 32'(u_dut.records_r) + 32'(in_pipe_records)
          <= 32'(records_init) + 32'(made_r) && records_init <= u_dut.records_r
          && 32'(records_init) + 32'(made_r) <= MAP_RECORDS);
    end
  end

  // Reachability
  always_comb begin
    if (!init_r && i_rst_n) begin
      full_frame :
      cover (buf_wr_en && walk && 32'(write_end) == 32'(cfg_r.frame_words) && written_r == 2);
      zero_size_shared :
      cover (buf_wr_en && walk && write_start == last_end_r
          && buf_wr_data.size == '0 && written_r != 0);
      directed_then_walk : cover (publish && written_r == 3 && records_init == 1);
    end
  end

endmodule
