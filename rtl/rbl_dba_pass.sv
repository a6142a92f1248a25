// Pass 1 and the surplus passes of a build. One entry is read every two
// cycles in slot A and flows through the prep stages to a two-cycle decision,
// where the running capacity, record count and per-ONU flags are read and
// updated, so each entry sees every earlier entry's grant in visit order, and
// the state is written back in slot B. For each surplus class a serial divider
// forms the share, the first round follows the chain of eligible entries that
// pass 1 linked under a hold of the class's live burst reserve and a word for
// each entry still to come, and later rounds and the fill pass visit the list
// of entries that could still take words. A round after the third runs only
// when the one before it capped an entry, and at most four such rounds run in
// a build.
module rbl_dba_pass
  import rbl_dba_pkg::*;
#(
    parameter int NUM_ALLOC   = 256,
    parameter int NUM_ONU     = 64,
    parameter int MAP_RECORDS = 256
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_slot,

    // Build sequence
    input  logic i_build_start,
    input  logic i_pass1_start,
    output logic o_pass1_done,
    input  logic i_surplus_start,
    output logic o_surplus_done,

    // Build values
    input build_cfg_t               i_build_cfg,
    input logic       [ WORD_W-1:0] i_free_init,
    input logic       [COUNT_W-1:0] i_records_init,

    // Config table
    output logic                            o_cfg_rd_en,
    output logic    [$clog2(NUM_ALLOC)-1:0] o_cfg_rd_addr,
    input  config_t                         i_cfg_rd_data,

    // State table
    output logic                           o_state_rd_en,
    output logic   [$clog2(NUM_ALLOC)-1:0] o_state_rd_addr,
    input  state_t                         i_state_rd_data,
    input  logic                           i_state_rd_new,
    output logic                           o_state_wr_en,
    output logic   [$clog2(NUM_ALLOC)-1:0] o_state_wr_addr,
    output state_t                         o_state_wr_data,
    output logic                           o_state_wr_clear_new,

    // Report table
    output logic                            o_rep_rd_en,
    output logic    [$clog2(NUM_ALLOC)-1:0] o_rep_rd_addr,
    input  report_t                         i_rep_rd_data,
    output logic                            o_rep_wr_en,
    output logic    [$clog2(NUM_ALLOC)-1:0] o_rep_wr_addr,
    output report_t                         o_rep_wr_data,

    // ONU state
    output logic       [$clog2(NUM_ONU)-1:0] o_onu_index,
    input  onu_state_t                       i_onu_state,

    // Events
    output logic o_shortfall,
    output logic o_record_cut
);

  localparam int ALLOC_W = $clog2(NUM_ALLOC);
  localparam int ONU_IDX_W = $clog2(NUM_ONU);
  localparam int COST_W = OVERHEAD_W + 2;
  localparam int RESERVE_W = ONU_IDX_W + COST_W;
  localparam int HOLD_W = RESERVE_W + 1;
  localparam int FREE_W = WORD_W;
  localparam int CLASS_W = $clog2(NUM_CLASSES);
  localparam logic [CLASS_W-1:0] LAST_CLASS = CLASS_W'(NUM_CLASSES - 1);
  localparam logic [ALLOC_W-1:0] LAST_ENTRY = ALLOC_W'(NUM_ALLOC - 1);
  localparam logic [COUNT_W-1:0] RECORD_LIMIT = COUNT_W'(MAP_RECORDS);
  localparam logic [2:0] THIRD_ROUND = 3'd2;
  localparam logic [2:0] LAST_ROUND = 3'd6;
  localparam logic [2:0] LATE_ROUNDS = 3'd4;

  typedef enum logic [3:0] {
    PHASE_IDLE,
    PHASE_PASS1,
    PHASE_PASS1_DRAIN,
    PHASE_SURPLUS_WAIT,
    PHASE_CLASS,
    PHASE_DIVIDE,
    PHASE_SHARE,
    PHASE_SHARE_DRAIN,
    PHASE_FILL,
    PHASE_FILL_DRAIN,
    PHASE_SURPLUS_DRAIN
  } phase_e;

  phase_e                       phase_r;
  logic           [CLASS_W-1:0] class_r;
  surplus_class_e               class_code;
  logic           [ALLOC_W-1:0] issue_count_r;
  logic           [SHARE_W-1:0] share_r;
  logic           [ FREE_W-1:0] free_r;
  logic           [COUNT_W-1:0] records_r;
  logic           [        2:0] round_r;
  logic                         round_capped_r;
  logic           [        2:0] late_rounds_r;
  logic                         list_pass_r;
  logic                         chain_pass_r;
  logic           [  ALLOC_W:0] list_count_r;
  logic           [ WSUM_W-1:0] list_weight_r;
  logic           [ALLOC_W-1:0] list_last_r;
  logic                         pass1_done_r;
  logic                         surplus_done_r;

  assign class_code = surplus_class_e'(class_r + 3'd1);

  // ------------------------------------------------------------------------
  // Issue, one entry in every slot A of a running pass

  logic               running;
  logic               issue;
  logic               issue_last;
  logic [ALLOC_W-1:0] issue_entry;
  logic               pass_begin;
  logic [ALLOC_W-1:0] list_rd_addr;
  logic [ALLOC_W-1:0] list_entry;
  logic [ALLOC_W-1:0] chain_entry;
  logic [ALLOC_W-1:0] chain_last;

  // Pass 1 issues the table in order, the first share round the class's chain
  assign running = phase_r == PHASE_PASS1 || phase_r == PHASE_SHARE || phase_r == PHASE_FILL;
  assign issue = running && !i_slot;
  assign issue_last = issue_count_r == (list_pass_r ? list_last_r :
      chain_pass_r ? chain_last : LAST_ENTRY);
  assign issue_entry = list_pass_r ? list_entry : chain_pass_r ? chain_entry : issue_count_r;

  // The list is read one cycle ahead of the issue, at the count the issue
  // will use, so a pass can start in either slot.
  assign list_rd_addr = pass_begin ? '0 : issue ? issue_count_r + 1'b1 : issue_count_r;

  assign o_cfg_rd_en = issue;
  assign o_cfg_rd_addr = issue ? issue_entry : '0;
  assign o_state_rd_en = issue;
  assign o_state_rd_addr = issue ? issue_entry : '0;
  assign o_rep_rd_en = issue && phase_r == PHASE_PASS1;
  assign o_rep_rd_addr = o_rep_rd_en ? issue_entry : '0;

  logic               read_valid_r;
  logic               read_pass1_r;
  logic               read_fill_r;
  logic               read_first_r;
  logic [ALLOC_W-1:0] read_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      read_pass1_r <= phase_r == PHASE_PASS1;
      read_fill_r  <= phase_r == PHASE_FILL;
      read_first_r <= chain_pass_r;
      read_index_r <= issue_entry;
    end
  end

  // ------------------------------------------------------------------------
  // Prep stages

  logic           [ONU_IDX_W-1:0] lookup_onu;
  logic                           prep_busy;
  logic                           p6_valid;
  logic                           p6_pass1;
  logic                           p6_fill;
  logic                           p6_first;
  logic           [  ALLOC_W-1:0] p6_index;
  logic           [ONU_IDX_W-1:0] p6_onu;
  state_t                         p6_state;
  logic           [  GRANT_W-1:0] p6_target;
  logic           [  GRANT_W-1:0] p6_fixed_limit;
  logic           [   COST_W-1:0] p6_cost_first;
  logic           [   COST_W-1:0] p6_cost_next;
  logic           [   COST_W-1:0] p6_onu_cost;
  logic                           p6_entry_has_record;
  logic                           p6_active;
  logic                           p6_low_power;
  logic                           p6_dbru_due;
  logic                           p6_first_wants;
  logic                           p6_eligible;
  logic                           p6_takes_more;
  logic                           p6_capped;
  logic           [    REM_W-1:0] p6_new_rem;
  logic                           p6_whole;
  surplus_class_e                 p6_class;
  logic           [ WEIGHT_W-1:0] p6_weight;

  rbl_dba_pass_prep #(
      .NUM_ALLOC(NUM_ALLOC),
      .NUM_ONU  (NUM_ONU)
  ) u_prep (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_build_cfg       (i_build_cfg),
      .i_class           (class_code),
      .i_share           (share_r),
      .i_valid           (read_valid_r),
      .i_pass1           (read_pass1_r),
      .i_fill            (read_fill_r),
      .i_first           (read_first_r),
      .i_index           (read_index_r),
      .i_cfg             (i_cfg_rd_data),
      .i_state           (i_state_rd_data),
      .i_state_new       (i_state_rd_new),
      .i_report          (i_rep_rd_data),
      .o_onu_index       (o_onu_index),
      .i_onu_state       (i_onu_state),
      .o_rep_wr_en       (o_rep_wr_en),
      .o_rep_wr_addr     (o_rep_wr_addr),
      .o_rep_wr_data     (o_rep_wr_data),
      .o_lookup_onu      (lookup_onu),
      .o_busy            (prep_busy),
      .o_valid           (p6_valid),
      .o_pass1           (p6_pass1),
      .o_fill            (p6_fill),
      .o_first           (p6_first),
      .o_index           (p6_index),
      .o_onu             (p6_onu),
      .o_state           (p6_state),
      .o_target          (p6_target),
      .o_fixed_limit     (p6_fixed_limit),
      .o_cost_first      (p6_cost_first),
      .o_cost_next       (p6_cost_next),
      .o_onu_cost        (p6_onu_cost),
      .o_entry_has_record(p6_entry_has_record),
      .o_active          (p6_active),
      .o_low_power       (p6_low_power),
      .o_dbru_due        (p6_dbru_due),
      .o_first_wants     (p6_first_wants),
      .o_eligible        (p6_eligible),
      .o_takes_more      (p6_takes_more),
      .o_capped          (p6_capped),
      .o_new_rem         (p6_new_rem),
      .o_whole           (p6_whole),
      .o_class           (p6_class),
      .o_weight          (p6_weight)
  );

  // ------------------------------------------------------------------------
  // Per-ONU flags of this build: an active entry seen in pass 1, a record made

  logic [NUM_ONU-1:0] onu_seen_r;
  logic [NUM_ONU-1:0] onu_record_r;
  logic               lookup_seen_r;
  logic               lookup_record_r;

  // The flags are read one cycle before the decision, when the previous
  // entry's update has not landed yet, so that entry is forwarded below.
  always_ff @(posedge i_clk) begin
    lookup_seen_r   <= onu_seen_r[lookup_onu];
    lookup_record_r <= onu_record_r[lookup_onu];
  end

  logic                 prev_valid_r;
  logic [ONU_IDX_W-1:0] prev_onu_r;
  logic                 prev_active_r;
  logic                 prev_made_r;

  // ------------------------------------------------------------------------
  // Decision, cycle 1: fixed cost and capacity left after it

  logic                 same_onu;
  logic                 onu_has_record;
  logic                 onu_seen;
  logic [     FREE_W:0] free_after_first;
  logic [     FREE_W:0] free_after_next;
  logic [     FREE_W:0] free_after_cost;
  logic                 fits;

  assign same_onu = prev_valid_r && prev_onu_r == p6_onu;
  assign onu_has_record = lookup_record_r || (same_onu && prev_made_r);
  assign onu_seen = lookup_seen_r || (same_onu && prev_active_r);
  assign free_after_first = (FREE_W + 1)'(free_r) - (FREE_W + 1)'(p6_cost_first);
  assign free_after_next = (FREE_W + 1)'(free_r) - (FREE_W + 1)'(p6_cost_next);
  assign free_after_cost = onu_has_record ? free_after_next : free_after_first;
  assign fits = !free_after_cost[FREE_W];

  // First share round: capacity above the hold
  logic [HOLD_W-1:0] hold_r;
  logic [  HOLD_W:0] hold_gap;
  logic              clear_of_hold;
  logic [FREE_W-1:0] hold_less_cost;
  logic [HOLD_W-1:0] hold_spent;
  logic [HOLD_W-1:0] hold_kept;
  logic [FREE_W-1:0] avail;

  assign hold_gap = (HOLD_W + 1)'(free_r) - (HOLD_W + 1)'(hold_r);
  assign clear_of_hold = !hold_gap[HOLD_W];

  // A surplus entry's fixed cost is its ONU's burst cost or nothing. The
  // next hold, with and without a record made, is formed here so that the
  // second cycle only picks one.
  assign hold_less_cost = onu_has_record ? hold_r[FREE_W-1:0] :
      hold_r[FREE_W-1:0] - FREE_W'(p6_cost_first);
  assign hold_kept = hold_r - 1'b1;
  assign hold_spent = onu_has_record ? hold_kept : hold_r - HOLD_W'(p6_cost_first) - 1'b1;

  // An entry whose ONU has no record carries its burst cost inside the hold,
  // so a grant under the hold always leaves room for the fixed cost
  always_comb begin
    if (p6_first) begin
      avail = clear_of_hold ? hold_gap[FREE_W-1:0] : '0;
    end else begin
      avail = fits ? free_after_cost[FREE_W-1:0] : '0;
    end
  end

  logic                           d1_valid;
  logic                           d1_pass1;
  logic                           d1_fill;
  logic                           d1_first;
  logic           [  ALLOC_W-1:0] d1_index;
  logic           [ONU_IDX_W-1:0] d1_onu;
  state_t                         d1_state;
  logic           [  GRANT_W-1:0] d1_target;
  logic           [  GRANT_W-1:0] d1_fixed_limit;
  logic           [   FREE_W-1:0] d1_avail;
  logic           [   FREE_W-1:0] d1_free_base;
  logic           [   FREE_W-1:0] d1_hold_left;
  logic           [   HOLD_W-1:0] d1_hold_spent;
  logic           [   HOLD_W-1:0] d1_hold_kept;
  logic                           d1_fits;
  logic           [   COST_W-1:0] d1_fixed_cost;
  logic           [   COST_W-1:0] d1_onu_cost;
  logic                           d1_onu_had_record;
  logic                           d1_wanted;
  logic                           d1_full;
  logic                           d1_entry_has_record;
  logic                           d1_active;
  logic                           d1_low_power;
  logic                           d1_eligible;
  logic                           d1_takes_more;
  logic                           d1_capped;
  logic           [    REM_W-1:0] d1_new_rem;
  logic                           d1_whole;
  surplus_class_e                 d1_class;
  logic           [ WEIGHT_W-1:0] d1_weight;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid <= 1'b0;
    end else begin
      d1_valid <= p6_valid;
    end
  end

  // Classes that count the deciding entry's ONU in their reserve, read by
  // the class sums at the same lookup. Pass 1 leaves them fixed, so no
  // surplus entry needs them forwarded.
  logic [NUM_CLASSES-1:0] lookup_held;
  logic [NUM_CLASSES-1:0] d1_held;

  // A record is wanted for a due DBRu, or at the ONU's first active entry
  // for PLOAMu or FWI
  always_ff @(posedge i_clk) begin
    if (p6_valid) begin
      d1_pass1 <= p6_pass1;
      d1_fill <= p6_fill;
      d1_first <= p6_first;
      d1_index <= p6_index;
      d1_onu <= p6_onu;
      d1_state <= p6_state;
      d1_target <= p6_target;
      d1_fixed_limit <= p6_fixed_limit;
      d1_avail <= avail;
      d1_free_base <= free_after_cost[FREE_W-1:0];
      d1_hold_left <= hold_less_cost;
      d1_hold_spent <= hold_spent;
      d1_hold_kept <= hold_kept;
      d1_held <= lookup_held;
      d1_fits <= fits;
      d1_fixed_cost <= onu_has_record ? p6_cost_next : p6_cost_first;
      d1_onu_cost <= p6_onu_cost;
      d1_onu_had_record <= onu_has_record;
      d1_wanted <= p6_pass1 && p6_active && (p6_dbru_due || (!onu_seen && p6_first_wants));
      d1_full <= records_r >= RECORD_LIMIT;
      d1_entry_has_record <= p6_entry_has_record;
      d1_active <= p6_active;
      d1_low_power <= p6_low_power;
      d1_eligible <= p6_eligible;
      d1_takes_more <= p6_takes_more;
      d1_capped <= p6_capped;
      d1_new_rem <= p6_new_rem;
      d1_whole <= p6_whole;
      d1_class <= p6_class;
      d1_weight <= p6_weight;
    end
  end

  // ------------------------------------------------------------------------
  // Decision, cycle 2: grant = min(target, avail), record, running values

  logic [   FREE_W:0] spare;
  logic [ FREE_W-1:0] rest;
  logic               short;
  logic [GRANT_W-1:0] grant;
  logic [ FREE_W-1:0] free_left;
  logic               needs_record;
  logic               new_record;
  logic               no_record;
  logic               cut;
  logic               made;
  logic               caps_entry;
  logic [GRANT_W-1:0] fixed_grant;

  assign spare = (FREE_W + 1)'(d1_avail) - (FREE_W + 1)'(d1_target);
  assign short = spare[FREE_W];
  assign grant = short ? d1_avail[GRANT_W-1:0] : d1_target;

  // Free after a full grant, and after a short one: all of it went, or in
  // the first round everything down to the hold, less the fixed cost
  assign rest = d1_free_base - FREE_W'(d1_target);
  assign free_left = !short ? rest : d1_first ? d1_hold_left : '0;
  assign needs_record = d1_wanted || (d1_target != '0 && d1_avail != '0);
  assign new_record = !d1_entry_has_record;
  assign no_record = new_record && d1_full;
  assign cut = needs_record && no_record;
  assign made = needs_record && d1_fits && !no_record;
  assign fixed_grant = (FREE_W'(d1_fixed_limit) < d1_avail) ? d1_fixed_limit :
      d1_avail[GRANT_W-1:0];

  // A share round caps an entry when demand, credit or the record room holds
  // its grant below its want; a grant held by capacity is not capped
  assign caps_entry = d1_valid && !d1_pass1 && !d1_fill && d1_capped && made && !short;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_shortfall  <= 1'b0;
      o_record_cut <= 1'b0;
    end else begin
      o_shortfall  <= d1_valid && d1_pass1 && d1_active && !d1_low_power && short;
      o_record_cut <= d1_valid && cut;
    end
  end

  // Running values; free and the record count load at pass 1 start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r        <= '0;
      records_r     <= '0;
      onu_seen_r    <= '0;
      onu_record_r  <= '0;
      prev_valid_r  <= 1'b0;
      prev_onu_r    <= '0;
      prev_active_r <= 1'b0;
      prev_made_r   <= 1'b0;
    end else if (i_build_start) begin
      onu_seen_r   <= '0;
      onu_record_r <= '0;
      prev_valid_r <= 1'b0;
    end else begin
      if (phase_r == PHASE_IDLE && i_pass1_start) begin
        free_r    <= i_free_init;
        records_r <= i_records_init;
      end
      if (d1_valid) begin
        if (made) begin
          free_r               <= free_left;
          onu_record_r[d1_onu] <= 1'b1;
        end
        if (made && new_record) begin
          records_r <= records_r + 1'b1;
        end
        if (d1_pass1 && d1_active) begin
          onu_seen_r[d1_onu] <= 1'b1;
        end
        prev_valid_r  <= 1'b1;
        prev_onu_r    <= d1_onu;
        prev_active_r <= d1_pass1 && d1_active;
        prev_made_r   <= made;
      end
    end
  end

  // ------------------------------------------------------------------------
  // Write-back stages

  logic                           d2_valid;
  logic                           d2_pass1;
  logic                           d2_fill;
  logic           [  ALLOC_W-1:0] d2_index;
  state_t                         d2_state;
  logic           [  GRANT_W-1:0] d2_grant;
  logic           [  GRANT_W-1:0] d2_fixed_grant;
  logic                           d2_made;
  logic                           d2_active;
  logic                           d2_low_power;
  logic                           d2_eligible;
  logic           [    REM_W-1:0] d2_new_rem;
  surplus_class_e                 d2_class;
  logic           [ WEIGHT_W-1:0] d2_weight;
  logic           [ONU_IDX_W-1:0] d2_onu;
  logic           [   COST_W-1:0] d2_onu_cost;
  logic                           d2_onu_had_record;
  logic                           d2_append;
  logic                           refused;
  logic                           can_take;

  // A share round refuses an entry that needs a new record when none is free,
  // whatever its grant would have been, and one whose fixed cost is above
  // free. Neither refusal can lift later in the map, so a refused entry leaves
  // the list and its weight leaves W'.
  assign refused = no_record || !d1_fits;

  // After a share round grant the entry can still take words when it got
  // less than its capped want, or when the full want leaves demand, credit
  // and room
  assign can_take = d1_eligible && !refused
      && (((!made || short) && d1_target != '0) || d1_takes_more);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d2_valid <= 1'b0;
    end else begin
      d2_valid <= d1_valid;
    end
  end

  logic [NUM_CLASSES-1:0] d2_held;

  // An entry that the capacity cut carries a full remainder into its next
  // visit, unless its share came to less than a word and it wanted one only
  // because of the first round's minimum. The update writes it in share
  // rounds only.
  always_ff @(posedge i_clk) begin
    if (d1_valid) begin
      d2_pass1          <= d1_pass1;
      d2_fill           <= d1_fill;
      d2_index          <= d1_index;
      d2_state          <= d1_state;
      d2_grant          <= made ? grant : '0;
      d2_fixed_grant    <= made ? fixed_grant : '0;
      d2_made           <= made;
      d2_active         <= d1_active;
      d2_low_power      <= d1_low_power;
      d2_eligible       <= d1_eligible;
      d2_new_rem        <= short && d1_whole ? '1 : d1_new_rem;
      d2_class          <= d1_class;
      d2_weight         <= d1_weight;
      d2_onu            <= d1_onu;
      d2_onu_cost       <= d1_onu_cost;
      d2_onu_had_record <= d1_onu_had_record;
      d2_held           <= d1_held;
      d2_append         <= !d1_pass1 && !d1_fill && can_take;
    end
  end

  logic                                            update_busy;
  logic           [  ONU_IDX_W-1:0]                tally_lookup_onu;
  logic                                            tally_valid;
  logic                                            tally_eligible;
  logic           [    ALLOC_W-1:0]                tally_index;
  surplus_class_e                                  tally_class;
  logic           [   WEIGHT_W-1:0]                tally_weight;
  logic           [  ONU_IDX_W-1:0]                tally_onu;
  logic           [     COST_W-1:0]                tally_onu_cost;
  logic                                            tally_first_record;
  logic                                            tally_onu_record;
  logic           [NUM_CLASSES-1:0][   WSUM_W-1:0] weight_sum;
  logic           [NUM_CLASSES-1:0][RESERVE_W-1:0] reserve;

  rbl_dba_pass_update #(
      .NUM_ALLOC(NUM_ALLOC),
      .NUM_ONU  (NUM_ONU)
  ) u_update (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_dbru_words        (i_build_cfg.dbru_words),
      .i_valid             (d2_valid),
      .i_pass1             (d2_pass1),
      .i_fill              (d2_fill),
      .i_index             (d2_index),
      .i_state             (d2_state),
      .i_grant             (d2_grant),
      .i_fixed_grant       (d2_fixed_grant),
      .i_made              (d2_made),
      .i_active            (d2_active),
      .i_low_power         (d2_low_power),
      .i_eligible          (d2_eligible),
      .i_new_rem           (d2_new_rem),
      .i_class             (d2_class),
      .i_weight            (d2_weight),
      .i_onu               (d2_onu),
      .i_onu_cost          (d2_onu_cost),
      .i_onu_had_record    (d2_onu_had_record),
      .o_state_wr_en       (o_state_wr_en),
      .o_state_wr_addr     (o_state_wr_addr),
      .o_state_wr_data     (o_state_wr_data),
      .o_state_wr_clear_new(o_state_wr_clear_new),
      .o_tally_lookup_onu  (tally_lookup_onu),
      .o_tally_valid       (tally_valid),
      .o_tally_eligible    (tally_eligible),
      .o_tally_index       (tally_index),
      .o_tally_class       (tally_class),
      .o_tally_weight      (tally_weight),
      .o_tally_onu         (tally_onu),
      .o_tally_onu_cost    (tally_onu_cost),
      .o_tally_first_record(tally_first_record),
      .o_tally_onu_record  (tally_onu_record),
      .o_busy              (update_busy)
  );

  // Class weight sums and burst reserves, cleared at build start. The held
  // rows are looked up for the tally in pass 1 and for the decision after
  // it, which never overlap because pass 1 drains before surplus starts.
  logic [ONU_IDX_W-1:0] held_lookup_onu;
  logic                 surplus_record;

  assign held_lookup_onu = (phase_r == PHASE_PASS1 || phase_r == PHASE_PASS1_DRAIN) ?
      tally_lookup_onu : lookup_onu;
  assign surplus_record = d2_valid && !d2_pass1 && d2_made && !d2_onu_had_record;

  rbl_dba_pass_sums #(
      .NUM_ONU(NUM_ONU)
  ) u_sums (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (i_build_start),
      .i_lookup_onu    (held_lookup_onu),
      .o_lookup_held   (lookup_held),
      .i_valid         (tally_valid),
      .i_eligible      (tally_eligible),
      .i_class         (tally_class),
      .i_weight        (tally_weight),
      .i_onu           (tally_onu),
      .i_onu_cost      (tally_onu_cost),
      .i_first_record  (tally_first_record),
      .i_onu_record    (tally_onu_record),
      .i_surplus_record(surplus_record),
      .i_surplus_held  (d2_held),
      .i_surplus_cost  (d2_onu_cost),
      .o_weight_sum    (weight_sum),
      .o_reserve       (reserve)
  );

  // ------------------------------------------------------------------------
  // Eligible entries of each class in table order, for the first share round

  logic               chain_linked;
  logic               first_refused_r;
  logic               link_open;
  logic [COUNT_W-1:0] records_free;

  // A linked entry is written back in the same cycle, so the written state
  // tells whether pass 1 gave it a record
  assign link_open = !o_state_wr_data.has_record;
  assign records_free = RECORD_LIMIT - records_r;

  // A refusal of the first round for want of a free record goes to the start
  // point a cycle later, with the entry in d2_index
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_refused_r <= 1'b0;
    end else begin
      first_refused_r <= d1_valid && d1_first && no_record;
    end
  end

  rbl_dba_pass_chain #(
      .NUM_ALLOC(NUM_ALLOC)
  ) u_chain (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_build_start),
      .i_link         (tally_valid && tally_eligible),
      .i_link_class   (tally_class),
      .i_link_index   (tally_index),
      .i_link_open    (link_open),
      .i_records_free (records_free),
      .i_load         (phase_r == PHASE_CLASS),
      .i_class        (class_r),
      .i_step         (issue && chain_pass_r),
      .i_refused      (first_refused_r),
      .i_refused_index(d2_index),
      .o_entry        (chain_entry),
      .o_last_count   (chain_last),
      .o_linked       (chain_linked)
  );

  // ------------------------------------------------------------------------
  // Entries that can still take words, in visit order

  logic list_append;

  assign list_append = d2_valid && d2_append;

  rbl_dba_ram_1r1w #(
      .DEPTH(NUM_ALLOC),
      .WIDTH(ALLOC_W)
  ) u_list (
      .i_clk    (i_clk),
      .i_wr_en  (list_append),
      .i_wr_addr(list_count_r[ALLOC_W-1:0]),
      .i_wr_data(d2_index),
      .i_rd_en  (pass_begin || list_pass_r),
      .i_rd_addr(list_rd_addr),
      .o_rd_data(list_entry)
  );

  // ------------------------------------------------------------------------
  // Pass sequence

  logic front_busy;
  logic round_busy;
  logic pipe_busy;
  logic divide_start;
  logic divide_class;
  logic divide_round;
  logic divide_busy;
  logic divide_done;
  logic [SHARE_W-1:0] quotient;
  logic class_taken;
  logic more_words;
  logic fill_start;
  logic round_again;
  logic [RESERVE_W:0] spare_words;
  logic [FREE_W-1:0] share_words;
  logic [FREE_W-1:0] divide_words;
  logic [WSUM_W-1:0] divide_weight;

  // The running values are final once no entry is left before the write-back,
  // and the list once the last append is done
  assign front_busy = read_valid_r || prep_busy || d1_valid;
  assign round_busy = front_busy || d2_valid;
  assign pipe_busy  = front_busy || d2_valid || update_busy;
  // Class select kept inside the five classes
  logic [   WSUM_W-1:0] class_weight;
  logic [RESERVE_W-1:0] class_reserve;

  always_comb begin
    class_weight  = '0;
    class_reserve = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (class_r == CLASS_W'(c)) begin
        class_weight  = weight_sum[c];
        class_reserve = reserve[c];
      end
    end
  end

  assign class_taken = class_weight != '0;
  assign more_words = free_r != '0 && list_count_r != '0;

  // Capacity shared by the class: free less its reserve, at least 0
  assign spare_words = (RESERVE_W + 1)'(free_r) - (RESERVE_W + 1)'(class_reserve);
  assign share_words = spare_words[RESERVE_W] ? '0 : spare_words[FREE_W-1:0];

  // The first round shares free less the reserve by the class weight, a later
  // one all of free by the weight of the listed entries. Past the third round
  // only a capped entry brings another, and the build has four such rounds.
  assign round_again = round_r < THIRD_ROUND || (round_capped_r && late_rounds_r != LATE_ROUNDS);
  assign divide_class = phase_r == PHASE_CLASS && class_taken;
  assign divide_round = phase_r == PHASE_SHARE_DRAIN && !round_busy && more_words && round_again;
  assign divide_start = divide_class || divide_round;
  assign divide_words = divide_class ? share_words : free_r;
  assign divide_weight = divide_class ? class_weight : list_weight_r;

  // The fill pass reads the entries the last round wrote, so it waits for
  // their write-back
  assign fill_start = phase_r == PHASE_SHARE_DRAIN && !pipe_busy && more_words && !round_again;
  assign pass_begin = (phase_r == PHASE_IDLE && i_pass1_start)
      || (phase_r == PHASE_DIVIDE && divide_done) || fill_start;

  rbl_dba_divider #(
      .DIVIDEND_W(SHARE_W),
      .DIVISOR_W (WSUM_W)
  ) u_divider (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (divide_start),
      .i_dividend({divide_words, REM_W'(0)}),
      .i_divisor (divide_weight),
      .o_busy    (divide_busy),
      .o_done    (divide_done),
      .o_quotient(quotient)
  );

  always_ff @(posedge i_clk) begin
    if (divide_done) begin
      share_r <= quotient;
    end
  end

  // The hold loads when the first round begins, with the class's reserve and
  // a word for every entry after the first. Each decision of the round then
  // takes off its word, and on the ONU's first record its burst cost, which
  // the reserve of this class always counts.
  logic hold_load;

  assign hold_load = phase_r == PHASE_DIVIDE && divide_done && round_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
    end else if (hold_load) begin
      hold_r <= HOLD_W'(class_reserve) + HOLD_W'(chain_last);
    end else if (d1_valid && d1_first) begin
      hold_r <= made ? d1_hold_spent : d1_hold_kept;
    end
  end

  // List length and weight of the round in progress; a new round restarts
  // them once its divide has taken the weight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_count_r  <= '0;
      list_weight_r <= '0;
      list_last_r   <= '0;
    end else begin
      if (pass_begin) begin
        list_last_r <= ALLOC_W'(list_count_r - 1'b1);
      end
      if (phase_r == PHASE_DIVIDE && divide_done) begin
        list_count_r  <= '0;
        list_weight_r <= '0;
      end else if (list_append) begin
        list_count_r  <= list_count_r + 1'b1;
        list_weight_r <= list_weight_r + WSUM_W'(d2_weight);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r        <= PHASE_IDLE;
      class_r        <= '0;
      round_r        <= '0;
      round_capped_r <= 1'b0;
      late_rounds_r  <= '0;
      list_pass_r    <= 1'b0;
      chain_pass_r   <= 1'b0;
      issue_count_r  <= '0;
      pass1_done_r   <= 1'b0;
      surplus_done_r <= 1'b0;
    end else begin
      pass1_done_r   <= 1'b0;
      surplus_done_r <= 1'b0;
      if (issue) begin
        issue_count_r <= issue_count_r + 1'b1;
      end
      if (pass_begin) begin
        issue_count_r <= '0;
      end
      if (pass_begin) begin
        round_capped_r <= 1'b0;
      end else if (caps_entry) begin
        round_capped_r <= 1'b1;
      end
      if (i_build_start) begin
        late_rounds_r <= '0;
      end else if (divide_round && round_r >= THIRD_ROUND) begin
        late_rounds_r <= late_rounds_r + 1'b1;
      end
      case (phase_r)
        PHASE_IDLE: begin
          if (i_pass1_start) begin
            phase_r     <= PHASE_PASS1;
            list_pass_r <= 1'b0;
          end
        end
        PHASE_PASS1: begin
          if (issue && issue_last) begin
            phase_r <= PHASE_PASS1_DRAIN;
          end
        end
        PHASE_PASS1_DRAIN: begin
          if (!pipe_busy) begin
            phase_r      <= PHASE_SURPLUS_WAIT;
            pass1_done_r <= 1'b1;
          end
        end
        PHASE_SURPLUS_WAIT: begin
          if (i_surplus_start) begin
            phase_r <= PHASE_CLASS;
            class_r <= '0;
          end
        end
        PHASE_CLASS: begin
          round_r <= '0;
          if (class_taken) begin
            phase_r <= PHASE_DIVIDE;
          end else if (class_r == LAST_CLASS) begin
            phase_r <= PHASE_SURPLUS_DRAIN;
          end else begin
            class_r <= class_r + 1'b1;
          end
        end
        PHASE_DIVIDE: begin
          if (divide_done) begin
            phase_r      <= PHASE_SHARE;
            list_pass_r  <= round_r != '0;
            chain_pass_r <= round_r == '0;
          end
        end
        PHASE_SHARE: begin
          if (issue && issue_last) begin
            phase_r      <= PHASE_SHARE_DRAIN;
            chain_pass_r <= 1'b0;
          end
        end
        PHASE_SHARE_DRAIN: begin
          if (divide_round) begin
            phase_r <= PHASE_DIVIDE;
            round_r <= round_r + 1'b1;
          end else if (fill_start) begin
            phase_r     <= PHASE_FILL;
            list_pass_r <= 1'b1;
          end else if (!round_busy && !more_words) begin
            list_pass_r <= 1'b0;
            if (class_r == LAST_CLASS) begin
              phase_r <= PHASE_SURPLUS_DRAIN;
            end else begin
              phase_r <= PHASE_CLASS;
              class_r <= class_r + 1'b1;
            end
          end
        end
        PHASE_FILL: begin
          if (issue && issue_last) begin
            phase_r <= PHASE_FILL_DRAIN;
          end
        end
        PHASE_FILL_DRAIN: begin
          if (!front_busy) begin
            list_pass_r <= 1'b0;
            if (class_r == LAST_CLASS) begin
              phase_r <= PHASE_SURPLUS_DRAIN;
            end else begin
              phase_r <= PHASE_CLASS;
              class_r <= class_r + 1'b1;
            end
          end
        end
        PHASE_SURPLUS_DRAIN: begin
          if (!pipe_busy) begin
            phase_r        <= PHASE_IDLE;
            surplus_done_r <= 1'b1;
          end
        end
        default: phase_r <= PHASE_IDLE;
      endcase
    end
  end

  assign o_pass1_done   = pass1_done_r;
  assign o_surplus_done = surplus_done_r;

`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Starts come only when the sequence expects them
  a_build_start_idle :
  assert property (i_build_start |-> phase_r == PHASE_IDLE);

  a_pass1_start_idle :
  assert property (i_pass1_start |-> phase_r == PHASE_IDLE);

  a_surplus_after_pass1 :
  assert property (i_surplus_start |-> phase_r == PHASE_SURPLUS_WAIT);

  // Done pulses last one cycle and come with nothing left in flight
  a_pass1_done_pulse :
  assert property (o_pass1_done |=> !o_pass1_done);

  a_surplus_done_pulse :
  assert property (o_surplus_done |=> !o_surplus_done);

  a_done_drained :
  assert property (o_pass1_done || o_surplus_done |-> !pipe_busy);

  a_pass1_done_then_surplus :
  assert property (o_pass1_done |-> phase_r == PHASE_SURPLUS_WAIT);

  // Passes in order: pass 1 only before the surplus classes, classes rising
  a_pass_order :
  assert property (d1_valid && !d1_pass1 |-> phase_r != PHASE_PASS1
      && phase_r != PHASE_PASS1_DRAIN);

  a_class_order :
  assert property (phase_r == PHASE_CLASS && $past(
      phase_r
  ) != PHASE_SURPLUS_WAIT |-> class_r == $past(
      class_r
  ) || class_r == $past(
      class_r
  ) + 1'b1);

  // Reads in slot A, writes in slot B
  a_read_slot :
  assert property (o_cfg_rd_en || o_state_rd_en || o_rep_rd_en |-> !i_slot);

  a_write_slot :
  assert property (o_state_wr_en || o_rep_wr_en |-> i_slot);

  // Idle request outputs are zero, since the top merges them by OR
  a_requests_zero :
  assert property (!o_cfg_rd_en && !o_state_rd_en |-> o_cfg_rd_addr == '0 && o_state_rd_addr == '0);

  a_writes_zero :
  assert property (!o_state_wr_en |-> o_state_wr_addr == '0 && o_state_wr_data == '0
      && !o_state_wr_clear_new);

  // Free never underflows
  a_free_no_underflow :
  assert property (d1_valid && made |-> (FREE_W + 2)'(d1_fixed_cost) + (FREE_W + 2)'(grant)
      <= (FREE_W + 2)'(free_r) && free_left == free_r - FREE_W'(d1_fixed_cost) - FREE_W'(grant));

  a_free_falls :
  assert property (running || front_busy |=> free_r <= $past(free_r));

  // A record is counted only below the limit
  a_record_limit :
  assert property (d1_valid && made && new_record |-> records_r < RECORD_LIMIT);

  // Pass 1 visits the table in order, every pass one entry per two cycles
  a_table_order :
  assert property (d1_valid && d1_pass1 && $past(
      d1_valid, 2
  ) && $past(
      d1_pass1, 2
  ) |-> d1_index == $past(
      d1_index, 2
  ) + 1'b1);

  a_two_cycles :
  assert property (d1_valid |=> !d1_valid);

  // A grant never passes its target, the capacity or the record size
  a_grant_bounds :
  assert property (d1_valid && made |-> grant <= d1_target && FREE_W'(grant) <= d1_avail);

  // The divider starts only when the capacity is final
  a_divide_alone :
  assert property (divide_start |-> !front_busy && !divide_busy);

  // The list is built only in share rounds and read only by later rounds and
  // the fill pass; a round lists at most the entries it visits and never
  // overwrites a listed entry it has not read yet
  a_list_append_share :
  assert property (list_append |-> phase_r == PHASE_SHARE || phase_r == PHASE_SHARE_DRAIN);

  a_list_fits :
  assert property (list_count_r <= (ALLOC_W + 1)'(NUM_ALLOC));

  a_list_shrinks :
  assert property (list_append && list_pass_r |-> list_count_r <= (ALLOC_W + 1)'(list_last_r));

  a_list_behind_reads :
  assert property (list_append && list_pass_r && phase_r == PHASE_SHARE
      |-> list_count_r < (ALLOC_W + 1)'(issue_count_r));

  // An entry refused a record, or its fixed cost, leaves the list
  a_refused_unlisted :
  assert property (d1_valid && !d1_pass1 && (no_record || !d1_fits) |=> !d2_append);

  a_fill_on_list :
  assert property (phase_r == PHASE_FILL |-> list_pass_r && round_r >= THIRD_ROUND);

  a_list_pass_nonempty :
  assert property (pass_begin && phase_r != PHASE_IDLE && !(phase_r == PHASE_DIVIDE
      && round_r == '0) |-> list_count_r != '0);

  a_round_bound :
  assert property (round_r <= LAST_ROUND);

  a_late_round_bound :
  assert property (late_rounds_r <= LATE_ROUNDS);

  // The chains hold exactly the entries that the class sums weigh, and every
  // entry a surplus pass visits is eligible
  a_chain_weight :
  assert property (phase_r == PHASE_CLASS |-> chain_linked == class_taken);

  a_link_written :
  assert property (tally_valid && tally_eligible |-> o_state_wr_en
      && o_state_wr_addr == tally_index);

  // Only a refusal of the first round reaches the start point
  a_refused_first_round :
  assert property (first_refused_r |-> round_r == '0
      && (phase_r == PHASE_SHARE || phase_r == PHASE_SHARE_DRAIN));

  a_surplus_eligible :
  assert property (d1_valid && !d1_pass1 |-> d1_eligible);

  // The reserves are final when a class begins
  a_reserve_settled :
  assert property (phase_r == PHASE_CLASS |-> !d2_valid && !surplus_record);

  // Only the first round holds, and a surplus entry's fixed cost is its
  // ONU's burst cost or nothing
  a_first_in_chain :
  assert property (p6_valid && p6_first |-> !p6_pass1 && !p6_fill && round_r == '0);

  a_surplus_cost :
  assert property (p6_valid && !p6_pass1 |-> p6_cost_next == '0);

  // In the first round an ONU without a record is held by the class, so its
  // cost is inside the hold and a grant under the hold pays for it
  logic d1_class_held;

  always_comb begin
    d1_class_held = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (class_r == CLASS_W'(c)) begin
        d1_class_held = d1_held[c];
      end
    end
  end

  a_first_held :
  assert property (d1_valid && d1_first && !d1_onu_had_record |-> d1_class_held);

  a_hold_covers_cost :
  assert property (p6_valid && p6_first && !onu_has_record |-> hold_r >= HOLD_W'(p6_cost_first));

  a_hold_fits :
  assert property (p6_valid && p6_first && clear_of_hold |-> fits);

  // The hold is the live reserve of the class plus a word for each entry
  // that the round visits after this one
  logic [ALLOC_W:0] first_visits_r;
  logic             first_room_r;

  always_ff @(posedge i_clk) begin
    if (hold_load) begin
      first_visits_r <= '0;
      first_room_r   <= (HOLD_W + 1)'(free_r) > (HOLD_W + 1)'(class_reserve)
          + (HOLD_W + 1)'(chain_last);
    end else if (d1_valid && d1_first) begin
      first_visits_r <= first_visits_r + 1'b1;
    end
  end

  a_hold_live :
  assert property (d1_valid && d1_first |-> first_visits_r <= (ALLOC_W + 1)'(chain_last)
      && hold_r == HOLD_W'(class_reserve) + HOLD_W'(chain_last)
      - HOLD_W'(first_visits_r));

  // A grant never spends the hold
  a_hold_kept :
  assert property (d1_valid && d1_first && made |->
      (HOLD_W + 1)'(grant) + (HOLD_W + 1)'(hold_r) <= (HOLD_W + 1)'(free_r));

  // With free - reserve >= N at the start, every entry of the first round with
  // room in its record and a free record gets a word at least
  a_first_word :
  assert property (d1_valid && d1_first && first_room_r && d1_target != '0
      && !(new_record && d1_full) |-> made && grant != '0);
`endif

endmodule
