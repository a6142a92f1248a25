// Per-class weight sums and burst reserves. The reserve of a class counts,
// once, the burst cost (overhead and PLOAMu words) of every ONU that has an
// eligible entry of the class and no record yet. Pass 1 adds an ONU's cost
// when an eligible entry finds it without a record and marks the ONU held by
// that class. Whenever an ONU makes its first record, in pass 1 or in a
// surplus pass, we take its cost out of every class that holds it, so the
// reserves stay live for the whole build without a second walk.
module rbl_dba_pass_sums
  import rbl_dba_pkg::*;
#(
    parameter int NUM_ONU = 64
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Held row of an ONU, one cycle after its lookup: the next tally's ONU
    // in pass 1, the next decision's ONU in a surplus pass
    input  logic [$clog2(NUM_ONU)-1:0] i_lookup_onu,
    output logic [    NUM_CLASSES-1:0] o_lookup_held,

    // Pass 1 entry after its grant
    input logic                                 i_valid,
    input logic                                 i_eligible,
    input surplus_class_e                       i_class,
    input logic           [       WEIGHT_W-1:0] i_weight,
    input logic           [$clog2(NUM_ONU)-1:0] i_onu,
    input logic           [     OVERHEAD_W+1:0] i_onu_cost,
    input logic                                 i_first_record,
    input logic                                 i_onu_record,

    // First record of an ONU in a surplus pass, with its held row
    input logic                   i_surplus_record,
    input logic [NUM_CLASSES-1:0] i_surplus_held,
    input logic [ OVERHEAD_W+1:0] i_surplus_cost,

    output logic [NUM_CLASSES-1:0][WSUM_W-1:0] o_weight_sum,
    output logic [NUM_CLASSES-1:0][$clog2(NUM_ONU)+OVERHEAD_W+1:0] o_reserve
);

  localparam int ONU_IDX_W = $clog2(NUM_ONU);
  localparam int COST_W = OVERHEAD_W + 2;
  localparam int RESERVE_W = ONU_IDX_W + COST_W;

  logic [NUM_CLASSES-1:0][     WSUM_W-1:0] weight_sum_r;
  logic [NUM_CLASSES-1:0][  RESERVE_W-1:0] reserve_r;
  logic [    NUM_ONU-1:0][NUM_CLASSES-1:0] held_r;
  logic [NUM_CLASSES-1:0]                  held_lookup_r;
  logic [NUM_CLASSES-1:0]                  class_hit;
  logic [NUM_CLASSES-1:0]                  add;
  logic [NUM_CLASSES-1:0]                  take;
  logic [     COST_W-1:0]                  take_cost;

  // The previous entry's tally has landed when the lookup is made
  always_ff @(posedge i_clk) begin
    held_lookup_r <= held_r[i_lookup_onu];
  end

  // One-hot class, so no select can leave the arrays
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_hit[c] = i_class == surplus_class_e'(c + 1);
      add[c] = i_valid && class_hit[c] && i_eligible && !i_onu_record && !held_lookup_r[c];
      take[c] = (i_valid && i_first_record && held_lookup_r[c]) || (i_surplus_record && i_surplus_held[c]);
    end
  end

  // Tallies and surplus records never come together, so one subtract serves both
  assign take_cost = i_surplus_record ? i_surplus_cost : i_onu_cost;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      weight_sum_r <= '0;
      reserve_r    <= '0;
      held_r       <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (take[c]) begin
          reserve_r[c] <= reserve_r[c] - RESERVE_W'(take_cost);
        end else if (add[c]) begin
          reserve_r[c] <= reserve_r[c] + RESERVE_W'(i_onu_cost);
        end
        if (i_valid && class_hit[c] && i_eligible) begin
          weight_sum_r[c] <= weight_sum_r[c] + WSUM_W'(i_weight);
        end
        if (add[c]) begin
          held_r[i_onu][c] <= 1'b1;
        end
      end
    end
  end

  assign o_lookup_held = held_lookup_r;
  assign o_weight_sum = weight_sum_r;
  assign o_reserve = reserve_r;

`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Only real classes are tallied
  a_class_range :
  assert property (i_valid && i_eligible |-> i_class != CLASS_NONE && int'(i_class) <= NUM_CLASSES);

  // A first record comes with the ONU's record flag, and an ONU that holds
  // a reserve entry has no record yet
  a_first_record :
  assert property (i_valid && i_first_record |-> i_onu_record);

  a_no_add_and_drop :
  assert property (i_valid |-> !(add != '0 && i_first_record));

  a_surplus_record_alone :
  assert property (i_surplus_record |-> !i_valid);

  // A reserve only loses a cost that it holds
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_reserve_check
    a_reserve_no_underflow :
    assert property (take[c] |-> reserve_r[c] >= RESERVE_W'(take_cost));
  end
`endif

endmodule
