// Layout of the map. The directed step runs in its own unit at build start and
// hands over its cursor and record count. The layout walk then visits every
// entry in table order, one every two cycles, through a seven-stage pipeline:
// table reads in slot A, ONU lookup, the burst decision against our own
// per-ONU flags, the snapshot write in slot A, the state write and cursor add
// in slot B, and the record write into the build buffer. The map is published
// in the cycle after the last record write.
module rbl_dba_layout
  import rbl_dba_pkg::*;
#(
    parameter int NUM_ALLOC   = 256,
    parameter int NUM_ONU     = 64,
    parameter int MAP_RECORDS = 256,
    parameter int ALLOC_W     = $clog2(NUM_ALLOC),
    parameter int ONU_IDX_W   = $clog2(NUM_ONU),
    parameter int REC_ADDR_W  = $clog2(MAP_RECORDS),
    parameter int SNAP_ADDR_W = ALLOC_W + SNAP_SLOT_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_slot,
    input logic i_init_done,

    // Directed requests
    input  logic      i_directed_valid,
    output logic      o_directed_ready,
    input  directed_t i_directed,

    // Build
    input  logic                     i_build_start,
    output logic                     o_directed_done,
    output logic       [ WORD_W-1:0] o_free_init,
    output logic       [COUNT_W-1:0] o_records_init,
    input  logic                     i_layout_start,
    output logic                     o_layout_done,
    input  build_cfg_t               i_build_cfg,
    input  logic       [  SEQ_W-1:0] i_map_seq,
    input  logic                     i_build_buffer,

    // Tables, slot A reads
    output logic                  o_cfg_rd_en,
    output logic    [ALLOC_W-1:0] o_cfg_rd_addr,
    input  config_t               i_cfg_rd_data,
    output logic                  o_state_rd_en,
    output logic    [ALLOC_W-1:0] o_state_rd_addr,
    input  state_t                i_state_rd_data,

    // State write in slot B, snapshot write in slot A
    output logic                        o_state_wr_en,
    output logic      [    ALLOC_W-1:0] o_state_wr_addr,
    output state_t                      o_state_wr_data,
    output logic                        o_snap_wr_en,
    output logic      [SNAP_ADDR_W-1:0] o_snap_wr_addr,
    output snapshot_t                   o_snap_wr_data,

    // ONU state
    output logic       [ONU_IDX_W-1:0] o_onu_index,
    input  onu_state_t                 i_onu_state,
    output logic                       o_ploamu_clear,
    output logic       [ONU_IDX_W-1:0] o_ploamu_clear_index,

    // Map buffer
    output logic                     o_buf_wr_en,
    output logic                     o_buf_wr_buffer,
    output logic    [REC_ADDR_W-1:0] o_buf_wr_addr,
    output record_t                  o_buf_wr_data,
    output logic                     o_publish,
    output logic    [   COUNT_W-1:0] o_publish_count,

    // Events
    output logic o_order_error,
    output logic o_directed_placed,
    output logic o_directed_dropped
);

  localparam logic [ALLOC_W-1:0] LAST_ENTRY = ALLOC_W'(NUM_ALLOC - 1);
  localparam int EXTRA_W = OVERHEAD_W + 1;
  localparam int SIZE_W = GRANT_W + 1;

  // ------------------------------------------------------------------------
  // Directed requests

  logic [WORD_W-1:0] directed_cursor;
  logic directed_wr_en;
  logic [REC_ADDR_W-1:0] directed_wr_addr;
  record_t directed_wr_data;

  rbl_dba_directed #(
      .MAP_RECORDS(MAP_RECORDS)
  ) u_directed (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_init_done     (i_init_done),
      .i_directed_valid(i_directed_valid),
      .o_directed_ready(o_directed_ready),
      .i_directed      (i_directed),
      .i_build_start   (i_build_start),
      .i_build_cfg     (i_build_cfg),
      .o_done          (o_directed_done),
      .o_placed        (o_directed_placed),
      .o_dropped       (o_directed_dropped),
      .o_cursor        (directed_cursor),
      .o_free          (o_free_init),
      .o_records       (o_records_init),
      .o_rec_wr_en     (directed_wr_en),
      .o_rec_wr_addr   (directed_wr_addr),
      .o_rec_wr_data   (directed_wr_data)
  );

  // ------------------------------------------------------------------------
  // Walk issue, one entry in each slot A

  logic walking_r;
  logic [ALLOC_W-1:0] issue_entry_r;
  logic issue;

  assign issue = walking_r && i_slot == 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walking_r <= 1'b0;
      issue_entry_r <= '0;
    end else if (i_layout_start) begin
      walking_r <= 1'b1;
      issue_entry_r <= '0;
    end else if (issue) begin
      issue_entry_r <= issue_entry_r + 1'b1;
      if (issue_entry_r == LAST_ENTRY) begin
        walking_r <= 1'b0;
      end
    end
  end

  assign o_cfg_rd_en = issue;
  assign o_cfg_rd_addr = issue ? issue_entry_r : '0;
  assign o_state_rd_en = issue;
  assign o_state_rd_addr = issue ? issue_entry_r : '0;

  // ------------------------------------------------------------------------
  // Stage 1: table data on the RAM outputs

  logic valid1_r;
  logic last1_r;
  logic [ALLOC_W-1:0] entry1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
    end else begin
      valid1_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      entry1_r <= issue_entry_r;
      last1_r  <= issue_entry_r == LAST_ENTRY;
    end
  end

  // ------------------------------------------------------------------------
  // Stage 2: registered config and state, ONU lookup

  logic valid2_r;
  logic last2_r;
  logic [ALLOC_W-1:0] entry2_r;
  logic enable2_r;
  logic [ONU_IDX_W-1:0] onu2_r;
  logic [ALLOC_ID_W-1:0] alloc_id2_r;
  state_t state2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid2_r <= 1'b0;
    end else begin
      valid2_r <= valid1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid1_r) begin
      last2_r <= last1_r;
      entry2_r <= entry1_r;
      enable2_r <= i_cfg_rd_data.enable;
      onu2_r <= i_cfg_rd_data.onu[ONU_IDX_W-1:0];
      alloc_id2_r <= i_cfg_rd_data.alloc_id;
      state2_r <= i_state_rd_data;
    end
  end

  assign o_onu_index = onu2_r;

  // ------------------------------------------------------------------------
  // Stage 3: burst decision

  logic valid3_r;
  logic last3_r;
  logic [ALLOC_W-1:0] entry3_r;
  logic active3_r;
  logic record3_r;
  logic [ONU_IDX_W-1:0] onu3_r;
  onu_state_t onu_state3_r;
  logic [ALLOC_ID_W-1:0] alloc_id3_r;
  logic dbru3_r;
  logic [SIZE_W-1:0] size3_r;
  logic [G_W-1:0] grant_after3_r;
  state_t state3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid3_r <= 1'b0;
    end else begin
      valid3_r <= valid2_r;
    end
  end

  // An inactive entry has no record, whatever its state holds
  always_ff @(posedge i_clk) begin
    if (valid2_r) begin
      last3_r <= last2_r;
      entry3_r <= entry2_r;
      active3_r <= enable2_r && i_onu_state.enabled;
      record3_r <= enable2_r && i_onu_state.enabled && state2_r.has_record;
      onu3_r <= onu2_r;
      onu_state3_r <= i_onu_state;
      alloc_id3_r <= alloc_id2_r;
      dbru3_r <= state2_r.dbru_due;
      size3_r <= SIZE_W'(state2_r.payload)
          + (state2_r.dbru_due ? SIZE_W'(i_build_cfg.dbru_words) : '0);
      grant_after3_r <= state2_r.grant_count + G_W'(state2_r.payload);
      state3_r <= state2_r;
    end
  end

  // Per-ONU flags of this map and the ONU of the last placed record. A flag
  // set here is seen by the next entry, which reaches this stage two cycles
  // later.
  logic [NUM_ONU-1:0] onu_placed_r;
  logic prev_valid_r;
  logic [ONU_IDX_W-1:0] prev_onu_r;
  logic seen;
  logic drop;
  logic place;
  logic first;
  logic [EXTRA_W-1:0] extra;

  assign seen = onu_placed_r[onu3_r];
  assign drop = valid3_r && record3_r && seen && (!prev_valid_r || prev_onu_r != onu3_r);
  assign place = valid3_r && record3_r && !drop;
  assign first = place && !seen;

  assign extra = EXTRA_W'(i_build_cfg.overhead[onu_state3_r.profile])
      + (onu_state3_r.ploamu ? EXTRA_W'(i_build_cfg.ploamu_words) : '0);

  // A dropped record only comes with the ONU's flag already set, so the flag
  // is set for any record. That keeps the 256:1 flag select out of the flag
  // update.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      onu_placed_r <= '0;
    end else if (i_layout_start) begin
      onu_placed_r <= '0;
    end else if (valid3_r && record3_r) begin
      onu_placed_r[onu3_r] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r <= 1'b0;
      prev_onu_r   <= '0;
    end else if (i_layout_start) begin
      prev_valid_r <= 1'b0;
      prev_onu_r   <= '0;
    end else if (place) begin
      prev_valid_r <= 1'b1;
      prev_onu_r   <= onu3_r;
    end
  end

  // ------------------------------------------------------------------------
  // Stage 4: snapshot write, order error, PLOAMu clear, cursor step

  logic valid4_r;
  logic last4_r;
  logic [ALLOC_W-1:0] entry4_r;
  logic active4_r;
  logic place4_r;
  logic drop4_r;
  logic ploamu4_r;
  logic [ONU_IDX_W-1:0] onu4_r;
  onu_state_t onu_state4_r;
  logic [ALLOC_ID_W-1:0] alloc_id4_r;
  logic dbru4_r;
  logic [SIZE_W-1:0] size4_r;
  logic [EXTRA_W-1:0] extra4_r;
  logic [G_W-1:0] grant_after4_r;
  state_t state4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid4_r <= 1'b0;
    end else begin
      valid4_r <= valid3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid3_r) begin
      last4_r <= last3_r;
      entry4_r <= entry3_r;
      active4_r <= active3_r;
      place4_r <= place;
      drop4_r <= drop;
      ploamu4_r <= first && onu_state3_r.ploamu;
      onu4_r <= onu3_r;
      onu_state4_r <= onu_state3_r;
      alloc_id4_r <= alloc_id3_r;
      dbru4_r <= dbru3_r;
      size4_r <= size3_r;
      extra4_r <= first ? extra : '0;
      grant_after4_r <= grant_after3_r;
      state4_r <= state3_r;
    end
  end

  // Every entry's slot is written, so an old tag never matches after the
  // sequence number wraps
  assign o_snap_wr_en = valid4_r;
  assign o_snap_wr_addr = valid4_r ? {entry4_r, i_map_seq[SNAP_SLOT_W-1:0]} : '0;
  assign o_snap_wr_data = valid4_r ?
      '{valid: place4_r && dbru4_r, tag: i_map_seq, grant_count: state4_r.grant_count}
      : '0;

  assign o_order_error = valid4_r && drop4_r;
  assign o_ploamu_clear = valid4_r && ploamu4_r;
  assign o_ploamu_clear_index = o_ploamu_clear ? onu4_r : '0;

  // ------------------------------------------------------------------------
  // Stage 5: state write and cursor

  logic valid5_r;
  logic last5_r;
  logic [ALLOC_W-1:0] entry5_r;
  logic active5_r;
  logic place5_r;
  logic ploamu5_r;
  onu_state_t onu_state5_r;
  logic [ALLOC_ID_W-1:0] alloc_id5_r;
  logic dbru5_r;
  logic [GRANT_W-1:0] size5_r;
  logic [WORD_W-1:0] lead5_r;
  logic [WORD_W-1:0] step5_r;
  logic [G_W-1:0] grant5_r;
  state_t state5_r;
  logic [WORD_W-1:0] cursor_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid5_r <= 1'b0;
    end else begin
      valid5_r <= valid4_r;
    end
  end

  // The cursor moves by the burst lead (overhead and PLOAMu words) plus the
  // size. We add the two here, so the cursor itself takes one add per record.
  always_ff @(posedge i_clk) begin
    if (valid4_r) begin
      last5_r <= last4_r;
      entry5_r <= entry4_r;
      active5_r <= active4_r;
      place5_r <= place4_r;
      ploamu5_r <= ploamu4_r;
      onu_state5_r <= onu_state4_r;
      alloc_id5_r <= alloc_id4_r;
      dbru5_r <= dbru4_r;
      size5_r <= size4_r[GRANT_W-1:0];
      lead5_r <= WORD_W'(extra4_r);
      step5_r <= place4_r ? WORD_W'(extra4_r) + WORD_W'(size4_r) : '0;
      grant5_r <= place4_r ? grant_after4_r : state4_r.grant_count;
      state5_r <= state4_r;
    end
  end

  // An inactive entry keeps its state as it is
  assign o_state_wr_en = valid5_r && active5_r;
  assign o_state_wr_addr = o_state_wr_en ? entry5_r : '0;
  assign o_state_wr_data = o_state_wr_en ?
      '{
          grant_count: grant5_r,
          assured_credit: state5_r.assured_credit,
          max_credit: state5_r.max_credit,
          share_rem: state5_r.share_rem,
          si_phase: state5_r.si_phase,
          dbru_phase: state5_r.dbru_phase,
          demand: '0,
          payload: '0,
          dbru_due: 1'b0,
          has_record: 1'b0
      }
      : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cursor_r <= '0;
    end else if (i_layout_start) begin
      cursor_r <= directed_cursor;
    end else if (valid5_r) begin
      cursor_r <= cursor_r + step5_r;
    end
  end

  // ------------------------------------------------------------------------
  // Stage 6: record write

  logic valid6_r;
  logic last6_r;
  logic place6_r;
  record_t record6_r;
  logic [COUNT_W-1:0] records_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid6_r <= 1'b0;
    end else begin
      valid6_r <= valid5_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid5_r) begin
      last6_r <= last5_r;
      place6_r <= place5_r;
      record6_r <= '{
          alloc_id: alloc_id5_r,
          start: cursor_r + lead5_r,
          size: size5_r,
          dbru: dbru5_r,
          ploamu: ploamu5_r,
          fwi: onu_state5_r.fwi,
          profile: onu_state5_r.profile
      };
    end
  end

  logic walk_wr_en;

  assign walk_wr_en = valid6_r && place6_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      records_r <= '0;
    end else if (i_layout_start) begin
      records_r <= o_records_init;
    end else if (walk_wr_en) begin
      records_r <= records_r + 1'b1;
    end
  end

  // Directed and walk writes never meet, so they merge by OR
  assign o_buf_wr_en = directed_wr_en || walk_wr_en;
  assign o_buf_wr_buffer = o_buf_wr_en ? i_build_buffer : 1'b0;
  assign o_buf_wr_addr = directed_wr_addr | (walk_wr_en ? REC_ADDR_W'(records_r) : '0);
  assign o_buf_wr_data = directed_wr_data | (walk_wr_en ? record6_r : '0);

  // ------------------------------------------------------------------------
  // Publish

  logic publish_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      publish_r <= 1'b0;
    end else begin
      publish_r <= valid6_r && last6_r;
    end
  end

  assign o_publish = publish_r;
  assign o_layout_done = publish_r;
  assign o_publish_count = publish_r ? records_r : '0;

  // Reserved fields of the config word and the per-map state read here are
  // not needed by layout
  logic unused_ok;

  assign unused_ok = ^{i_cfg_rd_data, size4_r[GRANT_W], state5_r.demand, state5_r.payload,
                       state5_r.dbru_due, state5_r.has_record, state5_r.grant_count,
                       onu_state5_r.enabled, onu_state5_r.low_power, onu_state5_r.ploamu,
                       i_build_cfg.frame_words};

`ifndef SYNTHESIS
  // Assertions

  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Slots
  a_reads_slot_a :
  assert property (o_cfg_rd_en || o_state_rd_en || o_snap_wr_en |-> i_slot == 1'b0)
  else $error("layout slot A request in slot B");

  a_writes_slot_b :
  assert property (o_state_wr_en |-> i_slot == 1'b1)
  else $error("layout state write in slot A");

  // Requests are zero when not enabled, because the top merges them by OR
  a_zero_requests :
  assert property ((o_cfg_rd_en || o_cfg_rd_addr == '0) && (o_state_rd_en || o_state_rd_addr == '0)
      && (o_state_wr_en || (o_state_wr_addr == '0 && o_state_wr_data == '0))
      && (o_snap_wr_en || (o_snap_wr_addr == '0 && o_snap_wr_data == '0))
      && (o_buf_wr_en || (o_buf_wr_addr == '0 && o_buf_wr_data == '0)))
  else $error("layout request without enable");

  // The map never runs past the frame and its records never overlap
  a_size_fits :
  assert property (valid4_r && place4_r |-> size4_r <= SIZE_W'(GRANT_MAX))
  else $error("record size past 16,383 words");

  a_cursor_in_frame :
  assert property (valid6_r |-> cursor_r <= i_build_cfg.frame_words)
  else $error("layout cursor past the frame");

  a_record_ends_at_cursor :
  assert property (valid6_r && place6_r |-> 32'(record6_r.start) + 32'(record6_r.size)
      == 32'(cursor_r))
  else $error("record does not end at the cursor");

  a_cursor_no_wrap :
  assert property (valid5_r |-> 32'(cursor_r) + 32'(step5_r) < 65_536)
  else $error("layout cursor wrapped");

  a_records :
  assert property (32'(records_r) <= MAP_RECORDS && !(walk_wr_en && 32'(records_r) >= MAP_RECORDS))
  else $error("map records past MAP_RECORDS");

  a_no_meeting_writes :
  assert property (!(directed_wr_en && walk_wr_en))
  else $error("directed and layout records written together");

  a_start_during_walk :
  assert property (i_layout_start |-> !walking_r && !valid1_r && !valid2_r && !valid3_r
      && !valid4_r && !valid5_r && !valid6_r)
  else $error("layout start during a walk");

  // Map order. Every record written into the build's buffer, directed ones
  // first, starts at or after the end of the one before it and ends within
  // the frame. Zero-size records may share a start with the next one.
  logic [31:0] map_start_r;
  logic [31:0] map_end_r;
  logic [31:0] map_written_r;
  logic [31:0] write_start;
  logic [31:0] write_end;

  assign write_start = 32'(o_buf_wr_data.start);
  assign write_end   = 32'(o_buf_wr_data.start) + 32'(o_buf_wr_data.size);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_build_start) begin
      map_start_r <= '0;
      map_end_r <= '0;
      map_written_r <= '0;
    end else if (o_buf_wr_en) begin
      map_start_r <= write_start;
      map_end_r <= write_end;
      map_written_r <= map_written_r + 1'b1;
    end
  end

  a_map_in_frame :
  assert property (o_buf_wr_en |-> write_end <= 32'(i_build_cfg.frame_words))
  else $error("record ends at word %0d, past the frame", write_end);

  a_map_start_order :
  assert property (o_buf_wr_en |-> write_start >= map_start_r && write_start >= map_end_r)
  else
    $error(
        "record starts at word %0d, before the end of the one before (%0d)", write_start, map_end_r
    );

  a_map_address :
  assert property (o_buf_wr_en |-> 32'(o_buf_wr_addr) == map_written_r)
  else $error("record written out of buffer order");

  a_map_count :
  assert property (o_publish |-> 32'(o_publish_count) == map_written_r)
  else $error("published record count differs from the records written");

  // Output contract of the passes, as the walk reads it. The records cost at
  // most the capacity the directed step left, with one burst lead per ONU,
  // each size fits 14 bits, and there are no more of them than the records
  // left. The map order proof assumes exactly this.
  logic [NUM_ONU-1:0] contract_charged_r;
  logic [31:0] contract_spent_r;
  logic [31:0] contract_made_r;
  logic contract_record;
  logic contract_lead;
  logic [31:0] contract_size;
  logic [31:0] contract_cost;

  assign contract_record = valid2_r && enable2_r && i_onu_state.enabled && state2_r.has_record;
  assign contract_lead = !contract_charged_r[onu2_r];
  assign contract_size = 32'(state2_r.payload)
      + (state2_r.dbru_due ? 32'(i_build_cfg.dbru_words) : '0);
  assign contract_cost = contract_size
      + (contract_lead ? 32'(i_build_cfg.overhead[i_onu_state.profile])
      + (i_onu_state.ploamu ? 32'(i_build_cfg.ploamu_words) : '0) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_layout_start) begin
      contract_charged_r <= '0;
      contract_spent_r <= '0;
      contract_made_r <= '0;
    end else if (contract_record) begin
      contract_charged_r[onu2_r] <= 1'b1;
      contract_spent_r <= contract_spent_r + contract_cost;
      contract_made_r <= contract_made_r + 1'b1;
    end
  end

  a_pass_size :
  assert property (contract_record |-> contract_size <= GRANT_MAX)
  else $error("entry %0d has a record of %0d words", entry2_r, contract_size);

  a_pass_capacity :
  assert property (contract_record |-> contract_spent_r + contract_cost <= 32'(o_free_init))
  else $error("records of the passes cost more than the %0d words left", o_free_init);

  a_pass_records :
  assert property (contract_record |-> contract_made_r + 32'(o_records_init) < MAP_RECORDS)
  else $error("passes made more records than the map holds");
`endif

endmodule
