// Front of the allocation pipeline: from the table read of an entry to the
// inputs of the grant decision. In pass 1 it resets a new configuration, adds
// the credits, steps the phases and turns the report into demand, then folds
// the fixed and assured rules into one target (the grant the entry would get
// with unlimited capacity). In a surplus pass it forms the share want (at
// least one word in a class's first round), caps it by demand, credit and the
// record size, and tells whether that cap holds the grant below the want and
// whether a full grant would leave the entry able to take more. Six stages,
// one entry every two cycles; nothing here depends on an earlier entry.
module rbl_dba_pass_prep
  import rbl_dba_pkg::*;
#(
    parameter int NUM_ALLOC = 256,
    parameter int NUM_ONU   = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // Build values; the frame size is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input build_cfg_t                   i_build_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input surplus_class_e               i_class,
    input logic           [SHARE_W-1:0] i_share,

    // Issued entry, in the cycle its read data arrives
    input logic                         i_valid,
    input logic                         i_pass1,
    input logic                         i_fill,
    input logic                         i_first,
    input logic [$clog2(NUM_ALLOC)-1:0] i_index,

    // Read data; Alloc-ID and reserved bits are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input config_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input state_t  i_state,
    input logic    i_state_new,
    input report_t i_report,

    // ONU state
    output logic       [$clog2(NUM_ONU)-1:0] o_onu_index,
    input  onu_state_t                       i_onu_state,

    // Report write when a report is used up
    output logic                            o_rep_wr_en,
    output logic    [$clog2(NUM_ALLOC)-1:0] o_rep_wr_addr,
    output report_t                         o_rep_wr_data,

    // ONU of the entry one stage before the decision inputs
    output logic [$clog2(NUM_ONU)-1:0] o_lookup_onu,
    output logic                       o_busy,

    // Decision inputs
    output logic                                   o_valid,
    output logic                                   o_pass1,
    output logic                                   o_fill,
    output logic                                   o_first,
    output logic           [$clog2(NUM_ALLOC)-1:0] o_index,
    output logic           [  $clog2(NUM_ONU)-1:0] o_onu,
    output state_t                                 o_state,
    output logic           [          GRANT_W-1:0] o_target,
    output logic           [          GRANT_W-1:0] o_fixed_limit,
    output logic           [       OVERHEAD_W+1:0] o_cost_first,
    output logic           [       OVERHEAD_W+1:0] o_cost_next,
    output logic           [       OVERHEAD_W+1:0] o_onu_cost,
    output logic                                   o_entry_has_record,
    output logic                                   o_active,
    output logic                                   o_low_power,
    output logic                                   o_dbru_due,
    output logic                                   o_first_wants,
    output logic                                   o_eligible,
    output logic                                   o_takes_more,
    output logic                                   o_capped,
    output logic           [            REM_W-1:0] o_new_rem,
    output logic                                   o_whole,
    output surplus_class_e                         o_class,
    output logic           [         WEIGHT_W-1:0] o_weight
);

  localparam int ALLOC_W = $clog2(NUM_ALLOC);
  localparam int ONU_IDX_W = $clog2(NUM_ONU);
  localparam int COST_W = OVERHEAD_W + 2;
  localparam int HALF_W = SHARE_W / 2;
  localparam int PRODUCT_W = WEIGHT_W + HALF_W;
  localparam int LOW_SUM_W = PRODUCT_W + 1;
  localparam int SUM_W = CREDIT_W + 1;
  localparam logic [GRANT_W-1:0] LIMIT_MAX = GRANT_W'(GRANT_MAX);

  // ------------------------------------------------------------------------
  // Stage 1: read data

  logic                  p1_valid;
  logic                  p1_pass1;
  logic                  p1_fill;
  logic                  p1_first;
  logic    [ALLOC_W-1:0] p1_index;
  /* verilator lint_off UNUSEDSIGNAL */
  config_t               p1_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  state_t                p1_state;
  logic                  p1_new;
  report_t               p1_report;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid <= 1'b0;
    end else begin
      p1_valid <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      p1_pass1  <= i_pass1;
      p1_fill   <= i_fill;
      p1_first  <= i_first;
      p1_index  <= i_index;
      p1_cfg    <= i_cfg;
      p1_state  <= i_state;
      p1_new    <= i_state_new;
      p1_report <= i_report;
    end
  end

  assign o_onu_index = p1_cfg.onu[ONU_IDX_W-1:0];

  // ------------------------------------------------------------------------
  // Stage 2: new configuration, credit sums, phases, report age, products

  state_t                 base_state;
  logic   [    SUM_W-1:0] assured_sum;
  logic   [    SUM_W-1:0] max_sum;
  logic                   fixed_due;
  logic                   dbru_due;
  logic   [  PHASE_W-1:0] service_next;
  logic   [    PHASE_W:0] dbru_step;
  logic   [  PHASE_W-1:0] dbru_next;
  logic   [      G_W-1:0] used;
  logic   [PRODUCT_W-1:0] product_low;
  logic   [PRODUCT_W-1:0] product_high;
  logic   [  GRANT_W-1:0] record_dbru;
  logic   [  GRANT_W-1:0] surplus_limit;

  always_comb begin
    base_state = p1_state;
    if (p1_pass1 && p1_new) begin
      base_state.assured_credit = '0;
      base_state.max_credit     = '0;
      base_state.share_rem      = '0;
      base_state.si_phase       = '0;
      base_state.dbru_phase     = '0;
    end
  end

  assign assured_sum = SUM_W'(base_state.assured_credit) + SUM_W'(p1_cfg.assured_rate);
  assign max_sum = SUM_W'(base_state.max_credit) + SUM_W'(p1_cfg.max_rate);

  // Phases
  assign fixed_due = base_state.si_phase == '0;
  assign service_next = (base_state.si_phase >= p1_cfg.service_interval) ? '0 :
      base_state.si_phase + 1'b1;
  assign dbru_due = p1_cfg.dbru_period != '0 && base_state.dbru_phase == '0;
  assign dbru_step = (PHASE_W + 1)'(base_state.dbru_phase) + 1'b1;
  assign dbru_next = (dbru_step >= (PHASE_W + 1)'(p1_cfg.dbru_period)) ? '0 :
      dbru_step[PHASE_W-1:0];

  assign used = p1_state.grant_count - p1_report.grant_ref;

  // Share products, the 8x32 multiply split in halves
  assign product_low = PRODUCT_W'(p1_cfg.weight) * PRODUCT_W'(i_share[HALF_W-1:0]);
  assign product_high = PRODUCT_W'(p1_cfg.weight) * PRODUCT_W'(i_share[SHARE_W-1:HALF_W]);

  // Record size left for surplus
  assign record_dbru = p1_state.dbru_due ? GRANT_W'(i_build_cfg.dbru_words) : '0;
  assign surplus_limit = LIMIT_MAX - record_dbru - p1_state.payload;

  logic                           p2_valid;
  logic                           p2_pass1;
  logic                           p2_fill;
  logic                           p2_first;
  logic           [  ALLOC_W-1:0] p2_index;
  logic           [ONU_IDX_W-1:0] p2_onu;
  onu_state_t                     p2_onu_state;
  logic                           p2_enable;
  logic                           p2_reporting;
  surplus_class_e                 p2_class;
  logic           [ WEIGHT_W-1:0] p2_weight;
  logic           [  GRANT_W-1:0] p2_fixed_words;
  logic           [ CREDIT_W-1:0] p2_assured_bucket;
  logic           [ CREDIT_W-1:0] p2_max_bucket;
  state_t                         p2_state;
  logic           [    SUM_W-1:0] p2_assured_sum;
  logic           [    SUM_W-1:0] p2_max_sum;
  logic                           p2_fixed_due;
  logic                           p2_dbru_due;
  logic           [      G_W-1:0] p2_used;
  report_t                        p2_report;
  logic           [PRODUCT_W-1:0] p2_product_low;
  logic           [PRODUCT_W-1:0] p2_product_high;
  logic           [  GRANT_W-1:0] p2_surplus_limit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid <= 1'b0;
    end else begin
      p2_valid <= p1_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_valid) begin
      p2_pass1          <= p1_pass1;
      p2_fill           <= p1_fill;
      p2_first          <= p1_first;
      p2_index          <= p1_index;
      p2_onu            <= p1_cfg.onu[ONU_IDX_W-1:0];
      p2_onu_state      <= i_onu_state;
      p2_enable         <= p1_cfg.enable;
      p2_reporting      <= p1_cfg.reporting;
      p2_class          <= p1_cfg.surplus_class;
      p2_weight         <= p1_cfg.weight;
      p2_fixed_words    <= p1_cfg.fixed_words;
      p2_assured_bucket <= p1_cfg.assured_bucket;
      p2_max_bucket     <= p1_cfg.max_bucket;
      p2_state          <= base_state;
      if (p1_pass1) begin
        p2_state.si_phase   <= service_next;
        p2_state.dbru_phase <= dbru_next;
      end
      p2_assured_sum   <= assured_sum;
      p2_max_sum       <= max_sum;
      p2_fixed_due     <= fixed_due;
      p2_dbru_due      <= dbru_due;
      p2_used          <= used;
      p2_report        <= p1_report;
      p2_product_low   <= product_low;
      p2_product_high  <= product_high;
      p2_surplus_limit <= surplus_limit;
    end
  end

  // ------------------------------------------------------------------------
  // Stage 3: credits, demand, costs, share remainder, eligibility

  logic                   active;
  logic   [ CREDIT_W-1:0] assured_credit;
  logic   [ CREDIT_W-1:0] max_credit;
  logic   [      OCC_W:0] occupancy_left;
  logic                   used_up;
  logic   [    OCC_W-1:0] demand;
  logic                   report_clear;
  logic   [  GRANT_W-1:0] fixed_words_due;
  logic   [  GRANT_W-1:0] pass_limit;
  logic   [   COST_W-1:0] onu_cost;
  logic   [   COST_W-1:0] entry_cost;
  logic   [LOW_SUM_W-1:0] low_sum;
  logic   [ CREDIT_W-1:0] credit_limit;
  logic                   eligible;
  state_t                 pass_state;

  assign active = p2_enable && p2_onu_state.enabled;

  assign assured_credit = (p2_assured_sum > SUM_W'(p2_assured_bucket)) ? p2_assured_bucket :
      p2_assured_sum[CREDIT_W-1:0];
  assign max_credit = (p2_max_sum > SUM_W'(p2_max_bucket)) ? p2_max_bucket :
      p2_max_sum[CREDIT_W-1:0];

  // Demand from the report, used up once G - Gref reaches the occupancy
  assign occupancy_left = (OCC_W + 1)'(p2_report.occupancy) - (OCC_W + 1)'(p2_used);
  assign used_up = occupancy_left[OCC_W] || occupancy_left == '0;

  always_comb begin
    if (!p2_reporting) begin
      demand = '1;
    end else if (p2_report.valid && !used_up) begin
      demand = occupancy_left[OCC_W-1:0];
    end else begin
      demand = '0;
    end
  end

  assign report_clear = p2_pass1 && active && p2_reporting && p2_report.valid && used_up;

  assign fixed_words_due = p2_fixed_due ? p2_fixed_words : '0;
  assign pass_limit = p2_dbru_due ? LIMIT_MAX - GRANT_W'(i_build_cfg.dbru_words) : LIMIT_MAX;

  // Fixed cost parts: the ONU's burst opening and the entry's own DBRu
  assign onu_cost = COST_W'(i_build_cfg.overhead[p2_onu_state.profile])
      + (p2_onu_state.ploamu ? COST_W'(i_build_cfg.ploamu_words) : '0);
  assign entry_cost = (p2_pass1 && p2_dbru_due) ? COST_W'(i_build_cfg.dbru_words) : '0;

  // Surplus
  assign low_sum = LOW_SUM_W'(p2_product_low) + LOW_SUM_W'(p2_state.share_rem);
  assign credit_limit = (p2_state.max_credit > CREDIT_W'(p2_surplus_limit)) ?
      CREDIT_W'(p2_surplus_limit) : p2_state.max_credit;
  assign eligible = !p2_pass1 && active && !p2_onu_state.low_power && p2_class == i_class
      && p2_weight != '0 && p2_state.demand != '0 && p2_state.max_credit != '0;

  always_comb begin
    pass_state = p2_state;
    if (p2_pass1) begin
      pass_state.assured_credit = assured_credit;
      pass_state.max_credit     = max_credit;
      pass_state.demand         = demand;
      pass_state.payload        = '0;
      pass_state.dbru_due       = p2_dbru_due;
      pass_state.has_record     = 1'b0;
    end
  end

  logic                           p3_valid;
  logic                           p3_pass1;
  logic                           p3_fill;
  logic                           p3_first;
  logic           [  ALLOC_W-1:0] p3_index;
  logic           [ONU_IDX_W-1:0] p3_onu;
  logic                           p3_active;
  logic                           p3_low_power;
  logic                           p3_first_wants;
  surplus_class_e                 p3_class;
  logic           [ WEIGHT_W-1:0] p3_weight;
  state_t                         p3_state;
  logic           [  GRANT_W-1:0] p3_fixed_words_due;
  logic           [  GRANT_W-1:0] p3_pass_limit;
  logic           [   COST_W-1:0] p3_onu_cost;
  logic           [   COST_W-1:0] p3_entry_cost;
  logic                           p3_dbru_due;
  logic           [    OCC_W-1:0] p3_occupancy;
  logic           [      G_W-1:0] p3_grant_ref;
  logic                           p3_report_clear;
  logic           [LOW_SUM_W-1:0] p3_low_sum;
  logic           [PRODUCT_W-1:0] p3_product_high;
  logic           [ CREDIT_W-1:0] p3_credit_limit;
  logic           [  GRANT_W-1:0] p3_surplus_limit;
  logic                           p3_eligible;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p3_valid <= 1'b0;
    end else begin
      p3_valid <= p2_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p2_valid) begin
      p3_pass1           <= p2_pass1;
      p3_fill            <= p2_fill;
      p3_first           <= p2_first;
      p3_index           <= p2_index;
      p3_onu             <= p2_onu;
      p3_active          <= active;
      p3_low_power       <= p2_onu_state.low_power;
      p3_first_wants     <= p2_onu_state.ploamu || p2_onu_state.fwi;
      p3_class           <= p2_class;
      p3_weight          <= p2_weight;
      p3_state           <= pass_state;
      p3_fixed_words_due <= fixed_words_due;
      p3_pass_limit      <= pass_limit;
      p3_onu_cost        <= onu_cost;
      p3_entry_cost      <= entry_cost;
      p3_dbru_due        <= p2_pass1 && p2_dbru_due;
      p3_occupancy       <= p2_report.occupancy;
      p3_grant_ref       <= p2_report.grant_ref;
      p3_report_clear    <= report_clear;
      p3_low_sum         <= low_sum;
      p3_product_high    <= p2_product_high;
      p3_credit_limit    <= credit_limit;
      p3_surplus_limit   <= p2_surplus_limit;
      p3_eligible        <= eligible;
    end
  end

  // ------------------------------------------------------------------------
  // Stage 4: fixed grant limit, fixed costs, share want

  logic [   GRANT_W:0] limit_left;
  logic [ GRANT_W-1:0] fixed_limit;
  logic                entry_has_record;
  logic [  COST_W-1:0] cost_first;
  logic [  COST_W-1:0] cost_next;
  logic [   OCC_W-1:0] share_want;
  logic                share_none;
  logic [   OCC_W-1:0] want;
  logic [CREDIT_W-1:0] demand_limit;

  // The fixed grant is capped by the record size first
  assign limit_left = (GRANT_W + 1)'(p3_pass_limit) - (GRANT_W + 1)'(p3_fixed_words_due);
  assign fixed_limit = !(p3_pass1 && p3_active && !p3_low_power) ? '0 :
      limit_left[GRANT_W] ? p3_pass_limit : p3_fixed_words_due;

  // An entry that already has a record costs nothing more
  assign entry_has_record = !p3_pass1 && p3_state.has_record;
  assign cost_first = entry_has_record ? '0 : p3_entry_cost + p3_onu_cost;
  assign cost_next = entry_has_record ? '0 : p3_entry_cost;

  // The quotient of q = weight * share + rem never passes 24 bits. The first
  // round raises a zero quotient to one word; the zero test looks at the two
  // addends, so it runs beside the adder rather than after it.
  assign share_want = p3_product_high + OCC_W'(p3_low_sum[LOW_SUM_W-1:REM_W]);
  assign share_none = p3_product_high == '0 && p3_low_sum[LOW_SUM_W-1:REM_W] == '0;
  assign want = p3_fill ? p3_state.demand : share_want | OCC_W'(p3_first && share_none);
  assign demand_limit = (p3_state.demand > OCC_W'(p3_credit_limit)) ? p3_credit_limit :
      p3_state.demand[CREDIT_W-1:0];

  logic                           p4_valid;
  logic                           p4_pass1;
  logic                           p4_fill;
  logic                           p4_first;
  logic           [  ALLOC_W-1:0] p4_index;
  logic           [ONU_IDX_W-1:0] p4_onu;
  logic                           p4_active;
  logic                           p4_low_power;
  logic                           p4_first_wants;
  surplus_class_e                 p4_class;
  logic           [ WEIGHT_W-1:0] p4_weight;
  state_t                         p4_state;
  logic           [  GRANT_W-1:0] p4_fixed_limit;
  logic           [  GRANT_W-1:0] p4_pass_limit;
  logic           [   COST_W-1:0] p4_cost_first;
  logic           [   COST_W-1:0] p4_cost_next;
  logic           [   COST_W-1:0] p4_onu_cost;
  logic                           p4_entry_has_record;
  logic                           p4_dbru_due;
  logic           [    OCC_W-1:0] p4_occupancy;
  logic           [      G_W-1:0] p4_grant_ref;
  logic                           p4_report_clear;
  logic           [    OCC_W-1:0] p4_want;
  logic           [    REM_W-1:0] p4_new_rem;
  logic                           p4_whole;
  logic           [ CREDIT_W-1:0] p4_demand_limit;
  logic           [  GRANT_W-1:0] p4_surplus_limit;
  logic                           p4_eligible;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p4_valid <= 1'b0;
    end else begin
      p4_valid <= p3_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p3_valid) begin
      p4_pass1            <= p3_pass1;
      p4_fill             <= p3_fill;
      p4_first            <= p3_first;
      p4_index            <= p3_index;
      p4_onu              <= p3_onu;
      p4_active           <= p3_active;
      p4_low_power        <= p3_low_power;
      p4_first_wants      <= p3_first_wants;
      p4_class            <= p3_class;
      p4_weight           <= p3_weight;
      p4_state            <= p3_state;
      p4_fixed_limit      <= fixed_limit;
      p4_pass_limit       <= p3_pass_limit;
      p4_cost_first       <= cost_first;
      p4_cost_next        <= cost_next;
      p4_onu_cost         <= p3_onu_cost;
      p4_entry_has_record <= entry_has_record;
      p4_dbru_due         <= p3_dbru_due;
      p4_occupancy        <= p3_occupancy;
      p4_grant_ref        <= p3_grant_ref;
      p4_report_clear     <= p3_report_clear;
      p4_want             <= want;
      p4_new_rem          <= p3_low_sum[REM_W-1:0];
      p4_whole            <= !share_none;
      p4_demand_limit     <= demand_limit;
      p4_surplus_limit    <= p3_surplus_limit;
      p4_eligible         <= p3_eligible;
    end
  end

  // Used-up report, written in slot B with its valid bit clear
  assign o_rep_wr_en = i_rst_n && p4_valid && p4_report_clear;
  assign o_rep_wr_addr = o_rep_wr_en ? p4_index : '0;
  assign o_rep_wr_data = o_rep_wr_en ?
      '{valid: 1'b0, occupancy: p4_occupancy, grant_ref: p4_grant_ref}
      : '0;

  // ------------------------------------------------------------------------
  // Stage 5: target terms

  // Pass 1 target T = min(max(demand, gf), gf + AC, lim), which is the fixed
  // plus the assured grant with unlimited capacity. With capacity avail the
  // two grants then sum to min(T, avail).
  logic [OCC_W-1:0] demand_floor;
  logic [SUM_W-1:0] assured_top;
  logic [CREDIT_W-1:0] grant_top;
  logic capped;

  assign demand_floor = (p4_state.demand > OCC_W'(p4_fixed_limit)) ? p4_state.demand :
      OCC_W'(p4_fixed_limit);
  assign assured_top = SUM_W'(p4_fixed_limit) + SUM_W'(p4_state.assured_credit);
  assign capped = p4_want > OCC_W'(p4_demand_limit);
  assign grant_top = capped ? p4_demand_limit : p4_want[CREDIT_W-1:0];

  logic                           p5_valid;
  logic                           p5_pass1;
  logic                           p5_fill;
  logic                           p5_first;
  logic           [  ALLOC_W-1:0] p5_index;
  logic           [ONU_IDX_W-1:0] p5_onu;
  logic                           p5_active;
  logic                           p5_low_power;
  logic                           p5_first_wants;
  surplus_class_e                 p5_class;
  logic           [ WEIGHT_W-1:0] p5_weight;
  state_t                         p5_state;
  logic           [  GRANT_W-1:0] p5_fixed_limit;
  logic           [  GRANT_W-1:0] p5_pass_limit;
  logic           [   COST_W-1:0] p5_cost_first;
  logic           [   COST_W-1:0] p5_cost_next;
  logic           [   COST_W-1:0] p5_onu_cost;
  logic                           p5_entry_has_record;
  logic                           p5_dbru_due;
  logic           [    OCC_W-1:0] p5_demand_floor;
  logic           [    SUM_W-1:0] p5_assured_top;
  logic           [ CREDIT_W-1:0] p5_grant_top;
  logic                           p5_capped;
  logic           [  GRANT_W-1:0] p5_surplus_limit;
  logic           [    REM_W-1:0] p5_new_rem;
  logic                           p5_whole;
  logic                           p5_eligible;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p5_valid <= 1'b0;
    end else begin
      p5_valid <= p4_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p4_valid) begin
      p5_pass1            <= p4_pass1;
      p5_fill             <= p4_fill;
      p5_first            <= p4_first;
      p5_index            <= p4_index;
      p5_onu              <= p4_onu;
      p5_active           <= p4_active;
      p5_low_power        <= p4_low_power;
      p5_first_wants      <= p4_first_wants;
      p5_class            <= p4_class;
      p5_weight           <= p4_weight;
      p5_state            <= p4_state;
      p5_fixed_limit      <= p4_fixed_limit;
      p5_pass_limit       <= p4_pass_limit;
      p5_cost_first       <= p4_cost_first;
      p5_cost_next        <= p4_cost_next;
      p5_onu_cost         <= p4_onu_cost;
      p5_entry_has_record <= p4_entry_has_record;
      p5_dbru_due         <= p4_dbru_due;
      p5_demand_floor     <= demand_floor;
      p5_assured_top      <= assured_top;
      p5_grant_top        <= grant_top;
      p5_capped           <= capped;
      p5_surplus_limit    <= p4_surplus_limit;
      p5_new_rem          <= p4_new_rem;
      p5_whole            <= p4_whole;
      p5_eligible         <= p4_eligible;
    end
  end

  assign o_lookup_onu = p5_onu;

  // ------------------------------------------------------------------------
  // Stage 6: target

  logic               floor_below_top;
  logic               floor_below_limit;
  logic               top_below_limit;
  logic [GRANT_W-1:0] pass_target;
  logic [GRANT_W-1:0] target;
  logic               keeps_eligible;
  logic               takes_more;

  assign floor_below_top   = p5_demand_floor < OCC_W'(p5_assured_top);
  assign floor_below_limit = p5_demand_floor < OCC_W'(p5_pass_limit);
  assign top_below_limit   = p5_assured_top < SUM_W'(p5_pass_limit);

  always_comb begin
    if (floor_below_top && floor_below_limit) begin
      pass_target = p5_demand_floor[GRANT_W-1:0];
    end else if (!floor_below_top && top_below_limit) begin
      pass_target = p5_assured_top[GRANT_W-1:0];
    end else begin
      pass_target = p5_pass_limit;
    end
  end

  // The surplus cap is at most the record size left, so it fits 14 bits
  always_comb begin
    if (p5_pass1) begin
      target = (p5_active && !p5_low_power) ? pass_target : '0;
    end else begin
      target = p5_eligible ? p5_grant_top[GRANT_W-1:0] : '0;
    end
  end

  // A full grant still leaves demand, credit and room in the record
  assign keeps_eligible = OCC_W'(p5_grant_top) < p5_state.demand
      && p5_grant_top < p5_state.max_credit;
  assign takes_more = keeps_eligible && p5_grant_top < CREDIT_W'(p5_surplus_limit);

  logic p6_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p6_valid <= 1'b0;
    end else begin
      p6_valid <= p5_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p5_valid) begin
      o_pass1            <= p5_pass1;
      o_fill             <= p5_fill;
      o_first            <= p5_first;
      o_index            <= p5_index;
      o_onu              <= p5_onu;
      o_state            <= p5_state;
      o_target           <= target;
      o_fixed_limit      <= p5_fixed_limit;
      o_cost_first       <= p5_cost_first;
      o_cost_next        <= p5_cost_next;
      o_onu_cost         <= p5_onu_cost;
      o_entry_has_record <= p5_entry_has_record;
      o_active           <= p5_active;
      o_low_power        <= p5_low_power;
      o_dbru_due         <= p5_dbru_due;
      o_first_wants      <= p5_first_wants;
      o_eligible         <= p5_eligible;
      o_takes_more       <= takes_more;
      o_capped           <= p5_capped;
      o_new_rem          <= p5_new_rem;
      o_whole            <= p5_whole;
      o_class            <= p5_class;
      o_weight           <= p5_weight;
    end
  end

  assign o_valid = p6_valid;
  assign o_busy  = p1_valid || p2_valid || p3_valid || p4_valid || p5_valid || p6_valid;

`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // The share quotient and the targets stay inside their fields
  localparam int Q_W = PRODUCT_W + HALF_W + 1;
  logic [Q_W-1:0] q_check;
  assign q_check = (Q_W'(p3_product_high) << HALF_W) + Q_W'(p3_low_sum);

  a_want_fits :
  assert property (p3_valid && !p3_pass1 && !p3_fill |-> q_check >> REM_W < (Q_W'(1) << OCC_W));

  a_surplus_target_fits :
  assert property (p5_valid && !p5_pass1 |-> p5_grant_top <= CREDIT_W'(GRANT_MAX));

  // The first round wants a word at least, so an entry there with room in
  // its record always has a target
  a_first_want :
  assert property (p4_valid && p4_first |-> p4_want != '0 && !p4_fill && !p4_pass1);

  a_first_target :
  assert property (p5_valid && p5_first && p5_eligible && p5_surplus_limit != '0
      |-> p5_grant_top != '0);

  a_pass_target_limit :
  assert property (p5_valid && p5_pass1 |-> pass_target <= p5_pass_limit
      && p5_fixed_limit <= pass_target);
`endif

endmodule
