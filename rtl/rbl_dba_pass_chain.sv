// Per-class chains of the entries that pass 1 finds eligible for surplus, so
// that the first share round of a class reads only its own entries. Pass 1
// tallies the entries in table order and we link each eligible one behind its
// class's tail in a link RAM, so every chain is in table order. Each class
// keeps two start points across builds, the hold point and the record point.
// When a class begins we pick the record point if fewer records are free than
// the class has linked entries without a record, take the first entry at or
// after the picked point, then follow one link per issue, wrapping from the
// tail to the head. Only the picked point moves: to the first entry that the
// round refuses for want of a free record, or to the entry after the first
// one when none is refused.
module rbl_dba_pass_chain
  import rbl_dba_pkg::*;
#(
    parameter int NUM_ALLOC = 256
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Eligible pass 1 entry from the tally
    input logic                                   i_link,
    input surplus_class_e                         i_link_class,
    input logic           [$clog2(NUM_ALLOC)-1:0] i_link_index,
    input logic                                   i_link_open,

    // Records left in the map
    input logic [COUNT_W-1:0] i_records_free,

    // Class begin and first round issues
    input  logic                           i_load,
    input  logic [$clog2(NUM_CLASSES)-1:0] i_class,
    input  logic                           i_step,
    input  logic                           i_refused,
    input  logic [  $clog2(NUM_ALLOC)-1:0] i_refused_index,
    output logic [  $clog2(NUM_ALLOC)-1:0] o_entry,
    output logic [  $clog2(NUM_ALLOC)-1:0] o_last_count,
    output logic                           o_linked
);

  localparam int ALLOC_W = $clog2(NUM_ALLOC);
  localparam int CLASS_W = $clog2(NUM_CLASSES);
  localparam int TALLY_W = ALLOC_W + 1;
  localparam int NEED_W = (TALLY_W > COUNT_W ? TALLY_W : COUNT_W) + 1;
  localparam int POINT_HOLD = 0;
  localparam int POINT_RECORD = 1;

  // ------------------------------------------------------------------------
  // Tally, registered

  logic                   link_r;
  logic [NUM_CLASSES-1:0] link_class_r;
  logic [    ALLOC_W-1:0] link_index_r;
  logic                   link_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_r <= 1'b0;
    end else begin
      link_r <= i_link;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_link) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        link_class_r[c] <= i_link_class == surplus_class_e'(c + 1);
      end
      link_index_r <= i_link_index;
      link_open_r  <= i_link_open;
    end
  end

  // ------------------------------------------------------------------------
  // Chains, cleared at build start

  // Hold and record points, cleared by reset only
  logic [            1:0][NUM_CLASSES-1:0][ALLOC_W-1:0] point_r;

  logic [NUM_CLASSES-1:0][    ALLOC_W-1:0]              head_r;
  logic [NUM_CLASSES-1:0][    ALLOC_W-1:0]              tail_r;
  logic [NUM_CLASSES-1:0][    TALLY_W-1:0]              count_r;
  logic [NUM_CLASSES-1:0][    TALLY_W-1:0]              open_r;
  logic [            1:0][NUM_CLASSES-1:0][ALLOC_W-1:0] start_entry_r;
  logic [            1:0][NUM_CLASSES-1:0]              found_r;
  logic [    ALLOC_W-1:0]                               link_tail;
  logic                                                 link_behind;

  // One-hot class, so the selects never leave the arrays
  always_comb begin
    link_tail   = '0;
    link_behind = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (link_class_r[c]) begin
        link_tail   = link_tail | tail_r[c];
        link_behind = link_behind | (count_r[c] != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
      open_r <= '0;
      start_entry_r <= '0;
      found_r <= '0;
    end else if (link_r) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (link_class_r[c]) begin
          if (count_r[c] == '0) begin
            head_r[c] <= link_index_r;
          end
          tail_r[c]  <= link_index_r;
          count_r[c] <= count_r[c] + 1'b1;
          if (link_open_r) begin
            open_r[c] <= open_r[c] + 1'b1;
          end
          for (int p = 0; p < 2; p++) begin
            if (!found_r[p][c] && link_index_r >= point_r[p][c]) begin
              start_entry_r[p][c] <= link_index_r;
              found_r[p][c] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Classes with more entries without a record than records left. We
  // register the compare to keep it off the load path. A class begins only
  // once the decisions before it have drained, so the record count has
  // settled a cycle before every load.
  logic [NUM_CLASSES-1:0] record_short_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_short_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        record_short_r[c] <= NEED_W'(i_records_free) < NEED_W'(open_r[c]);
      end
    end
  end

  // ------------------------------------------------------------------------
  // Class select

  logic               use_record;
  logic [ALLOC_W-1:0] first_entry;
  logic [ALLOC_W-1:0] next_point;
  logic [ALLOC_W-1:0] head_sel;
  logic [ALLOC_W-1:0] tail_sel;
  logic [TALLY_W-1:0] count_sel;

  always_comb begin
    use_record  = 1'b0;
    first_entry = '0;
    head_sel    = '0;
    tail_sel    = '0;
    count_sel   = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (i_class == CLASS_W'(c)) begin
        use_record = record_short_r[c];
        head_sel   = head_r[c];
        tail_sel   = tail_r[c];
        count_sel  = count_r[c];
        if (record_short_r[c]) begin
          first_entry = found_r[POINT_RECORD][c] ? start_entry_r[POINT_RECORD][c] : head_r[c];
        end else begin
          first_entry = found_r[POINT_HOLD][c] ? start_entry_r[POINT_HOLD][c] : head_r[c];
        end
      end
    end
  end

  assign o_linked   = count_sel != '0;

  // NUM_ALLOC is a power of two, so the increment wraps to entry 0 by itself
  assign next_point = first_entry + 1'b1;

  // ------------------------------------------------------------------------
  // Start points, kept across builds

  logic used_record_r;
  logic refusal_taken_r;

  // A class with an empty chain takes no round and keeps its points. The
  // first refusal of the round overrides the point set at the load, and later
  // ones leave it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      point_r         <= '0;
      used_record_r   <= 1'b0;
      refusal_taken_r <= 1'b0;
    end else if (i_load) begin
      used_record_r   <= use_record;
      refusal_taken_r <= 1'b0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (i_class == CLASS_W'(c) && o_linked) begin
          point_r[use_record][c] <= next_point;
        end
      end
    end else if (i_refused && !refusal_taken_r) begin
      refusal_taken_r <= 1'b1;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (i_class == CLASS_W'(c)) begin
          point_r[used_record_r][c] <= i_refused_index;
        end
      end
    end
  end

  // ------------------------------------------------------------------------
  // Walk of the loaded class

  logic [ALLOC_W-1:0] entry_r;
  logic [ALLOC_W-1:0] head_sel_r;
  logic [ALLOC_W-1:0] tail_sel_r;
  logic [ALLOC_W-1:0] last_count_r;
  logic               step_r;
  logic               wrap_r;
  logic [ALLOC_W-1:0] next_entry;

  // The link of the issued entry is read in its issue cycle and taken the
  // cycle after, before the next issue, so the RAM output never has to hold
  rbl_dba_ram_1r1w #(
      .DEPTH(NUM_ALLOC),
      .WIDTH(ALLOC_W)
  ) u_links (
      .i_clk    (i_clk),
      .i_wr_en  (link_r && link_behind),
      .i_wr_addr(link_tail),
      .i_wr_data(link_index_r),
      .i_rd_en  (i_step),
      .i_rd_addr(entry_r),
      .o_rd_data(next_entry)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_r      <= '0;
      head_sel_r   <= '0;
      tail_sel_r   <= '0;
      last_count_r <= '0;
      step_r       <= 1'b0;
      wrap_r       <= 1'b0;
    end else begin
      step_r <= i_step;
      if (i_step) begin
        wrap_r <= entry_r == tail_sel_r;
      end
      if (i_load) begin
        entry_r      <= first_entry;
        head_sel_r   <= head_sel;
        tail_sel_r   <= tail_sel;
        last_count_r <= ALLOC_W'(count_sel - 1'b1);
      end else if (step_r) begin
        entry_r <= wrap_r ? head_sel_r : next_entry;
      end
    end
  end

  assign o_entry      = entry_r;
  assign o_last_count = last_count_r;

`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  logic                                pick_record;
  logic                                pick_record_r;
  logic                                load_found;
  logic [ALLOC_W-1:0]                  load_point;
  logic [TALLY_W-1:0]                  open_sel;
  logic [        1:0][NUM_CLASSES-1:0] point_load;
  logic [        1:0][NUM_CLASSES-1:0] point_refused;
  logic                                refusal_seen_r;

  always_comb begin
    open_sel = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (i_class == CLASS_W'(c)) begin
        open_sel = open_r[c];
      end
    end
  end

  // The point picked from the live record count, against the registered pick
  assign pick_record = NEED_W'(i_records_free) < NEED_W'(open_sel);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_record_r  <= 1'b0;
      refusal_seen_r <= 1'b0;
    end else if (i_load) begin
      pick_record_r  <= pick_record;
      refusal_seen_r <= 1'b0;
    end else if (i_refused) begin
      refusal_seen_r <= 1'b1;
    end
  end

  always_comb begin
    load_found = 1'b0;
    load_point = '0;
    point_load = '0;
    point_refused = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (i_class == CLASS_W'(c)) begin
        load_found = found_r[pick_record][c];
        load_point = point_r[pick_record][c];
        point_load[pick_record][c] = i_load && o_linked;
        point_refused[pick_record_r][c] = i_refused && !refusal_seen_r;
      end
    end
  end

  a_pick_settled :
  assert property (i_load |-> $stable(i_records_free) && use_record == pick_record);

  // Pass 1 tallies in table order, so a chain only grows upward
  a_chain_order :
  assert property (link_r && link_behind |-> link_index_r > link_tail);

  a_link_class :
  assert property (link_r |-> $onehot(link_class_r));

  // The round starts at the picked point, or wraps to the head when every
  // linked entry lies below it
  a_start_at_point :
  assert property (i_load && load_found |-> first_entry >= load_point);

  a_start_wrapped :
  assert property (i_load && o_linked && !load_found |-> tail_sel < load_point
      && first_entry == head_sel);

  // The load of a linked class moves the picked point to the entry after the
  // one the round issues first, the first refusal after the load moves it to
  // the refused entry, and nothing else moves either point
  for (genvar p = 0; p < 2; p++) begin : g_kind
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_point
      a_point_moves :
      assert property (point_load[p][c] |=> point_r[p][c] == entry_r + 1'b1);

      a_point_refused :
      assert property (point_refused[p][c] |=> point_r[p][c] == $past(i_refused_index));

      a_point_holds :
      assert property (!point_load[p][c] && !point_refused[p][c] |=> $stable(point_r[p][c]));
    end
  end

  // Entries without a record are a part of the chain
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_open
    a_open_within :
    assert property (open_r[c] <= count_r[c]);
  end

  // A class begins only between passes, never while a link or a refusal is
  // taken
  a_load_idle :
  assert property (i_load |-> !step_r && !i_step && !link_r && !i_refused);

  // A refusal comes from the round of the selected class, which has a chain
  a_refused_in_class :
  assert property (i_refused |-> $stable(i_class) && o_linked && !link_r);
`endif

endmodule
