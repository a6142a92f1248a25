// Back of the allocation pipeline: applies a decided grant to the entry's
// state and writes it in slot B, three cycles after the decision. Pass 1
// splits the grant into its fixed and assured parts for the credits and the
// demand; a surplus grant adds to the payload. In the write cycle a pass 1
// entry is also handed to the class sums, reserves and chains.
module rbl_dba_pass_update
  import rbl_dba_pkg::*;
#(
    parameter int NUM_ALLOC = 256,
    parameter int NUM_ONU   = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // For the record size check only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [DBRU_W-1:0] i_dbru_words,
    /* verilator lint_on UNUSEDSIGNAL */

    // Decided entry
    input logic                                   i_valid,
    input logic                                   i_pass1,
    input logic                                   i_fill,
    input logic           [$clog2(NUM_ALLOC)-1:0] i_index,
    input state_t                                 i_state,
    input logic           [          GRANT_W-1:0] i_grant,
    input logic           [          GRANT_W-1:0] i_fixed_grant,
    input logic                                   i_made,
    input logic                                   i_active,
    input logic                                   i_low_power,
    input logic                                   i_eligible,
    input logic           [            REM_W-1:0] i_new_rem,
    input surplus_class_e                         i_class,
    input logic           [         WEIGHT_W-1:0] i_weight,
    input logic           [  $clog2(NUM_ONU)-1:0] i_onu,
    input logic           [       OVERHEAD_W+1:0] i_onu_cost,
    input logic                                   i_onu_had_record,

    // State write
    output logic                           o_state_wr_en,
    output logic   [$clog2(NUM_ALLOC)-1:0] o_state_wr_addr,
    output state_t                         o_state_wr_data,
    output logic                           o_state_wr_clear_new,

    // Pass 1 entry for the class sums and chains, its ONU one cycle ahead
    output logic           [  $clog2(NUM_ONU)-1:0] o_tally_lookup_onu,
    output logic                                   o_tally_valid,
    output logic                                   o_tally_eligible,
    output logic           [$clog2(NUM_ALLOC)-1:0] o_tally_index,
    output surplus_class_e                         o_tally_class,
    output logic           [         WEIGHT_W-1:0] o_tally_weight,
    output logic           [  $clog2(NUM_ONU)-1:0] o_tally_onu,
    output logic           [       OVERHEAD_W+1:0] o_tally_onu_cost,
    output logic                                   o_tally_first_record,
    output logic                                   o_tally_onu_record,

    output logic o_busy
);

  localparam int ALLOC_W = $clog2(NUM_ALLOC);
  localparam int ONU_IDX_W = $clog2(NUM_ONU);
  localparam int COST_W = OVERHEAD_W + 2;

  // ------------------------------------------------------------------------
  // Stage 1: assured part, demand after the fixed part, credit left

  logic   [ GRANT_W-1:0] assured_grant;
  logic   [   OCC_W-1:0] demand_after_fixed;
  logic   [CREDIT_W-1:0] max_left;
  state_t                step_state;

  assign assured_grant = i_grant - i_fixed_grant;
  assign demand_after_fixed = (i_state.demand > OCC_W'(i_fixed_grant)) ?
      i_state.demand - OCC_W'(i_fixed_grant) : '0;
  assign max_left = (i_state.max_credit > CREDIT_W'(i_grant)) ?
      i_state.max_credit - CREDIT_W'(i_grant) : '0;

  always_comb begin
    step_state = i_state;
    step_state.max_credit = max_left;
    if (i_pass1) begin
      step_state.demand     = demand_after_fixed;
      step_state.payload    = i_grant;
      step_state.dbru_due   = i_state.dbru_due && i_made;
      step_state.has_record = i_made;
    end else begin
      step_state.demand     = i_state.demand - OCC_W'(i_grant);
      step_state.payload    = i_state.payload + i_grant;
      step_state.has_record = i_state.has_record || i_made;
      if (!i_fill && i_eligible) begin
        step_state.share_rem = i_new_rem;
      end
    end
  end

  logic                           u1_valid;
  logic                           u1_pass1;
  logic                           u1_write;
  logic           [  ALLOC_W-1:0] u1_index;
  state_t                         u1_state;
  logic           [  GRANT_W-1:0] u1_assured_grant;
  logic                           u1_active;
  logic                           u1_low_power;
  surplus_class_e                 u1_class;
  logic           [ WEIGHT_W-1:0] u1_weight;
  logic           [ONU_IDX_W-1:0] u1_onu;
  logic           [   COST_W-1:0] u1_onu_cost;
  logic                           u1_first_record;
  logic                           u1_onu_record;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u1_valid <= 1'b0;
    end else begin
      u1_valid <= i_valid;
    end
  end

  // Pass 1 writes every active entry, a surplus pass its eligible entries
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      u1_pass1         <= i_pass1;
      u1_write         <= i_pass1 ? i_active : i_eligible;
      u1_index         <= i_index;
      u1_state         <= step_state;
      u1_assured_grant <= i_pass1 ? assured_grant : '0;
      u1_active        <= i_active;
      u1_low_power     <= i_low_power;
      u1_class         <= i_class;
      u1_weight        <= i_weight;
      u1_onu           <= i_onu;
      u1_onu_cost      <= i_onu_cost;
      u1_first_record  <= i_made && !i_onu_had_record;
      u1_onu_record    <= i_made || i_onu_had_record;
    end
  end

  // ------------------------------------------------------------------------
  // Stage 2: assured credit and demand after the assured part

  state_t final_state;

  always_comb begin
    final_state = u1_state;
    final_state.assured_credit = u1_state.assured_credit - CREDIT_W'(u1_assured_grant);
    final_state.demand = u1_state.demand - OCC_W'(u1_assured_grant);
  end

  logic                           u2_valid;
  logic                           u2_pass1;
  logic                           u2_write;
  logic           [  ALLOC_W-1:0] u2_index;
  state_t                         u2_state;
  logic                           u2_sum_candidate;
  surplus_class_e                 u2_class;
  logic           [ WEIGHT_W-1:0] u2_weight;
  logic           [ONU_IDX_W-1:0] u2_onu;
  logic           [   COST_W-1:0] u2_onu_cost;
  logic                           u2_first_record;
  logic                           u2_onu_record;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u2_valid <= 1'b0;
    end else begin
      u2_valid <= u1_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (u1_valid) begin
      u2_pass1 <= u1_pass1;
      u2_write <= u1_write;
      u2_index <= u1_index;
      u2_state <= final_state;
      u2_sum_candidate <= u1_pass1 && u1_active && !u1_low_power && u1_class != CLASS_NONE
          && u1_weight != '0;
      u2_class <= u1_class;
      u2_weight <= u1_weight;
      u2_onu <= u1_onu;
      u2_onu_cost <= u1_onu_cost;
      u2_first_record <= u1_first_record;
      u2_onu_record <= u1_onu_record;
    end
  end

  // ------------------------------------------------------------------------
  // Stage 3: write in slot B

  // Power-up values of the valid flops write nothing in the first reset cycle
  assign o_state_wr_en = i_rst_n && u2_valid && u2_write;
  assign o_state_wr_addr = o_state_wr_en ? u2_index : '0;
  assign o_state_wr_data = o_state_wr_en ? u2_state : '0;
  assign o_state_wr_clear_new = o_state_wr_en && u2_pass1;

  // Eligible for surplus after pass 1
  assign o_tally_lookup_onu = u1_onu;
  assign o_tally_valid = u2_valid && u2_pass1;
  assign o_tally_eligible = u2_sum_candidate && u2_state.demand != '0 && u2_state.max_credit != '0;
  assign o_tally_index = u2_index;
  assign o_tally_class = u2_class;
  assign o_tally_weight = u2_weight;
  assign o_tally_onu = u2_onu;
  assign o_tally_onu_cost = u2_onu_cost;
  assign o_tally_first_record = u2_first_record;
  assign o_tally_onu_record = u2_onu_record;

  assign o_busy = u1_valid || u2_valid;

`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // A record never grows past 16,383 words, its DBRu words included
  localparam int SIZE_W = GRANT_W + 2;
  logic [SIZE_W-1:0] record_size;
  assign record_size = SIZE_W'(u2_state.payload) + (u2_state.dbru_due ? SIZE_W'(i_dbru_words) : '0);

  a_record_size :
  assert property (o_state_wr_en && u2_state.has_record |-> record_size <= SIZE_W'(GRANT_MAX));

  a_payload_sum :
  assert property (i_valid && !i_pass1 |->
      SIZE_W'(i_state.payload) + SIZE_W'(i_grant) <= SIZE_W'(GRANT_MAX));

  // The parts of a grant never exceed what they come from
  a_assured_credit :
  assert property (i_valid && i_pass1 |-> i_fixed_grant <= i_grant
      && CREDIT_W'(assured_grant) <= i_state.assured_credit
      && OCC_W'(assured_grant) <= demand_after_fixed);

  a_surplus_grant :
  assert property (i_valid && !i_pass1 |-> OCC_W'(i_grant) <= i_state.demand
      && CREDIT_W'(i_grant) <= i_state.max_credit);

  // No record, no payload
  a_payload_record :
  assert property (o_state_wr_en && !u2_state.has_record |-> u2_state.payload == '0
      && !u2_state.dbru_due);
`endif

endmodule
