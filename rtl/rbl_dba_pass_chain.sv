// Per-class chains of the entries that pass 1 finds eligible for surplus, so
// that the first share round of a class reads only its own entries. Pass 1
// tallies the entries in table order and we link each eligible one behind its
// class's tail in a link RAM, so every chain is in table order. When a class
// begins we take its first entry at or after the class's start point, then
// follow one link per issue, wrapping from the tail to the head. The start
// point is kept across builds. It moves to the first entry that the round
// refuses for want of a free record, so the next map begins with the entries
// left without one, and to the entry after the first one when none is refused.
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

  // ------------------------------------------------------------------------
  // Tally, registered

  logic                   link_r;
  logic [NUM_CLASSES-1:0] link_class_r;
  logic [    ALLOC_W-1:0] link_index_r;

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
    end
  end

  // ------------------------------------------------------------------------
  // Chains, cleared at build start

  // Start points, cleared by reset only
  logic [NUM_CLASSES-1:0][ALLOC_W-1:0] start_point_r;

  logic [NUM_CLASSES-1:0][ALLOC_W-1:0] head_r;
  logic [NUM_CLASSES-1:0][ALLOC_W-1:0] tail_r;
  logic [NUM_CLASSES-1:0][  ALLOC_W:0] count_r;
  logic [NUM_CLASSES-1:0][ALLOC_W-1:0] start_entry_r;
  logic [NUM_CLASSES-1:0]              found_r;
  logic [    ALLOC_W-1:0]              link_tail;
  logic                                link_behind;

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
          if (!found_r[c] && link_index_r >= start_point_r[c]) begin
            start_entry_r[c] <= link_index_r;
            found_r[c] <= 1'b1;
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------------
  // Class select

  logic [ALLOC_W-1:0] first_entry;
  logic [ALLOC_W-1:0] next_point;
  logic [ALLOC_W-1:0] head_sel;
  logic [ALLOC_W-1:0] tail_sel;
  logic [  ALLOC_W:0] count_sel;

  always_comb begin
    first_entry = '0;
    head_sel    = '0;
    tail_sel    = '0;
    count_sel   = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (i_class == CLASS_W'(c)) begin
        first_entry = found_r[c] ? start_entry_r[c] : head_r[c];
        head_sel    = head_r[c];
        tail_sel    = tail_r[c];
        count_sel   = count_r[c];
      end
    end
  end

  assign o_linked   = count_sel != '0;

  // NUM_ALLOC is a power of two, so the increment wraps to entry 0 by itself
  assign next_point = first_entry + 1'b1;

  // ------------------------------------------------------------------------
  // Start points, kept across builds

  logic refusal_taken_r;

  // A class with an empty chain takes no round and keeps its point. The
  // first refusal of the round overrides the point set at the load, and later
  // ones leave it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_point_r   <= '0;
      refusal_taken_r <= 1'b0;
    end else if (i_load) begin
      refusal_taken_r <= 1'b0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (i_class == CLASS_W'(c) && o_linked) begin
          start_point_r[c] <= next_point;
        end
      end
    end else if (i_refused && !refusal_taken_r) begin
      refusal_taken_r <= 1'b1;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (i_class == CLASS_W'(c)) begin
          start_point_r[c] <= i_refused_index;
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

  logic                   load_found;
  logic [    ALLOC_W-1:0] load_point;
  logic [NUM_CLASSES-1:0] point_load;
  logic [NUM_CLASSES-1:0] point_refused;
  logic                   refusal_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_load) begin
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
        load_found    = found_r[c];
        load_point    = start_point_r[c];
        point_load[c] = i_load && o_linked;
        point_refused[c] = i_refused && !refusal_seen_r;
      end
    end
  end

  // Pass 1 tallies in table order, so a chain only grows upward
  a_chain_order :
  assert property (link_r && link_behind |-> link_index_r > link_tail);

  a_link_class :
  assert property (link_r |-> $onehot(link_class_r));

  // The round starts at the class's start point, or wraps to the head when
  // every linked entry lies below it
  a_start_at_point :
  assert property (i_load && load_found |-> first_entry >= load_point);

  a_start_wrapped :
  assert property (i_load && o_linked && !load_found |-> tail_sel < load_point
      && first_entry == head_sel);

  // The load of a linked class moves its start point to the entry after the
  // one the round issues first, the first refusal after the load moves it to
  // the refused entry, and nothing else moves it
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_point
    a_point_moves :
    assert property (point_load[c] |=> start_point_r[c] == entry_r + 1'b1);

    a_point_refused :
    assert property (point_refused[c] |=> start_point_r[c] == $past(i_refused_index));

    a_point_holds :
    assert property (!point_load[c] && !point_refused[c] |=> $stable(start_point_r[c]));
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
