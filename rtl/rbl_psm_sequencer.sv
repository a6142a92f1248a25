// Power sequencer.
// Each domain's request walks toward the level the engine's target wants, one
// transition at a time: the highest domain that must fall goes first, then the
// lowest that must rise. A transition stays in flight until a model of the PMU,
// run on the synchronized acknowledgment and the request as the PMU saw it,
// shows the domain idle at the requested level, so reversals, sync drops and
// the state left over from a reset are all tracked by the same rule.
module rbl_psm_sequencer
  import rbl_psm_pkg::*;
#(
    parameter int NUM_DOMAINS = 6,
    parameter domain_kinds_t DOMAIN_KIND = DOMAIN_KIND_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    input pwr_target_e                              i_target,
    input logic                                     i_tx_demand,
    input logic                                     i_rx_sync,
    input logic        [NUM_DOMAINS-1:0][CYC_W-1:0] i_timeout,

    output logic [NUM_DOMAINS-1:0] o_pwr_req,
    input  logic [NUM_DOMAINS-1:0] i_pwr_ack,
    output logic [NUM_DOMAINS-1:0] o_ack_sync,
    output logic                   o_tx_ready,

    output logic [NUM_DOMAINS-1:0] o_fault,
    output logic                   o_ev_timeout,
    output logic                   o_ev_drop
);

  localparam int QUIET_CYCLES = 3;
  localparam int QUIET_W = 2;
  localparam int SYNC_STAGES = 2;
  // The synchronized acknowledgment shows the PMU state of SYNC_STAGES cycles
  // ago, and the PMU model needs the request one cycle older than that.
  localparam int REQ_LAG = SYNC_STAGES + 1;
  localparam int HITS_W = $clog2(NUM_DOMAINS + 1);
  localparam int COUNT_LOW_W = CYC_W / 2;
  localparam int COUNT_HIGH_W = CYC_W - COUNT_LOW_W;
  // Faults found in one cycle are registered, then queue here and leave one
  // per cycle on the event ports, so simultaneous faults are all counted.
  localparam int BACKLOG_W = 6;
  localparam logic [BACKLOG_W:0] BACKLOG_MAX = {1'b0, {BACKLOG_W{1'b1}}};

  // Domain kinds
  logic [NUM_DOMAINS-1:0] tx_domain;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      tx_domain[d] = kind_is_tx(DOMAIN_KIND[d]);
    end
  end

  // Acknowledgment synchronizers
  logic [NUM_DOMAINS-1:0] ack_sync;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_ack
    rbl_psm_sync_bit #(
        .STAGES(SYNC_STAGES)
    ) u_sync (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (i_pwr_ack[d]),
        .o_q    (ack_sync[d])
    );
  end

  // Registers
  logic [NUM_DOMAINS-1:0] req_r;
  logic [NUM_DOMAINS-1:0] req_nxt;
  logic [REQ_LAG:1][NUM_DOMAINS-1:0] req_delay_r;
  logic [NUM_DOMAINS-1:0] ack_prev_r;
  logic [NUM_DOMAINS-1:0] pmu_busy_r;
  logic [NUM_DOMAINS-1:0] open_r;
  logic [NUM_DOMAINS-1:0] open_nxt;
  logic [NUM_DOMAINS-1:0] driven_r;
  logic [NUM_DOMAINS-1:0] driven_nxt;
  logic [NUM_DOMAINS-1:0] faulted_r;
  logic [NUM_DOMAINS-1:0] faulted_nxt;
  logic [NUM_DOMAINS-1:0] load_r;
  logic [NUM_DOMAINS-1:0] load_nxt;
  logic [NUM_DOMAINS-1:0][COUNT_LOW_W-1:0] count_low_r;
  logic [NUM_DOMAINS-1:0][COUNT_HIGH_W-1:0] count_high_r;
  logic [NUM_DOMAINS-1:0] count_borrow_r;
  logic [QUIET_W-1:0] quiet_r;
  logic [NUM_DOMAINS-1:0] timeout_hit_r;
  logic [NUM_DOMAINS-1:0] drop_hit_r;
  logic [BACKLOG_W-1:0] timeout_backlog_r;
  logic [BACKLOG_W-1:0] timeout_backlog_nxt;
  logic [BACKLOG_W-1:0] drop_backlog_r;
  logic [BACKLOG_W-1:0] drop_backlog_nxt;

  logic quiet;

  assign quiet = quiet_r != '0;

  // Wanted level per domain
  logic target_rx_path;
  logic target_tx;
  logic [NUM_DOMAINS-1:0] wanted;

  always_comb begin
    target_rx_path = (i_target == TGT_FULL) || (i_target == TGT_RX);
    target_tx = i_rx_sync && ((i_target == TGT_FULL) || ((i_target == TGT_RX) && i_tx_demand));
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      wanted[d] = tx_domain[d] ? target_tx : target_rx_path;
    end
  end

  // PMU model
  // The model runs REQ_LAG cycles behind the request. A toggle of the
  // acknowledgment ends a transition, even one the model did not see start,
  // and an idle domain starts when the request it sampled differs from its
  // state. A domain has settled when the model is idle at the request and the
  // request has not moved since the PMU last sampled it.
  logic [NUM_DOMAINS-1:0] toggle;
  logic [NUM_DOMAINS-1:0] pmu_busy;
  logic [NUM_DOMAINS-1:0] settled;

  always_comb begin
    toggle   = ack_sync ^ ack_prev_r;
    pmu_busy = ~toggle & (pmu_busy_r | (req_delay_r[REQ_LAG] ^ ack_prev_r));
    settled  = ~pmu_busy & ~(ack_sync ^ req_r);
    for (int lag = 1; lag < REQ_LAG; lag++) begin
      settled = settled & ~(req_delay_r[lag] ^ req_r);
    end
  end

  // Timeout counters
  // A new transition or leg sets a load flag, and the timeout is taken in the
  // next cycle, so the walk's decision never drives the counter inputs. Each
  // counter is two halves with a registered borrow between them, because one
  // 24-bit borrow chain behind the load multiplexer misses the period. The
  // count is (high - borrow) * 2^COUNT_LOW_W + low, and no borrow is pending
  // while the low half is zero, so zero needs both halves zero.
  logic [NUM_DOMAINS-1:0][COUNT_LOW_W-1:0] count_low;
  logic [NUM_DOMAINS-1:0][COUNT_HIGH_W-1:0] count_high;
  logic [NUM_DOMAINS-1:0] count_borrow;
  logic [NUM_DOMAINS-1:0] count_zero;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      count_low[d] = load_r[d] ? i_timeout[d][COUNT_LOW_W-1:0] : count_low_r[d];
      count_high[d] = load_r[d] ? i_timeout[d][CYC_W-1:COUNT_LOW_W] : count_high_r[d];
      count_borrow[d] = !load_r[d] && count_borrow_r[d];
      count_zero[d] = (count_low[d] == '0) && (count_high[d] == '0);
    end
  end

  // Transition status
  logic [NUM_DOMAINS-1:0] expire;
  logic [NUM_DOMAINS-1:0] open_hold;
  logic [NUM_DOMAINS-1:0] reopen;
  logic [NUM_DOMAINS-1:0] must_fall;
  logic [NUM_DOMAINS-1:0] must_rise;
  logic [NUM_DOMAINS-1:0] blocked;
  logic [NUM_DOMAINS-1:0] reverse;
  logic idle;

  // A transition that settles or times out in this cycle no longer holds the
  // walk back, and a reversal is left to the walk then. A domain that is
  // neither settled nor in flight is taken down like one left high by a reset,
  // unless a fault has already finished it. Several domains can be in flight
  // only after a sync drop, and a reversal then keeps the dependency order: a
  // domain turns back up only when nothing below it is in flight or still has
  // to rise, and down likewise with the domains above.
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      expire[d] = open_r[d] && !settled[d] && !toggle[d] && count_zero[d];
    end
    open_hold = open_r & ~settled & ~expire;
    reopen = {NUM_DOMAINS{!quiet}} & ~open_r & ~faulted_r & ~settled & ~req_r;
    must_fall = req_r & ~wanted;
    must_rise = ~req_r & wanted;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      blocked[d] = 1'b0;
      for (int other = 0; other < NUM_DOMAINS; other++) begin
        if ((other < d) && wanted[d] && (open_hold[other] || must_rise[other])) begin
          blocked[d] = 1'b1;
        end
        if ((other > d) && !wanted[d] && (open_hold[other] || must_fall[other])) begin
          blocked[d] = 1'b1;
        end
      end
    end
    reverse = open_hold & driven_r & (wanted ^ req_r) & ~blocked;
    idle = !quiet && (open_hold == '0) && (reopen == '0) && (reverse == '0);
  end

  // Walk
  logic [NUM_DOMAINS-1:0] walk_pick;

  always_comb begin
    walk_pick = '0;
    if (idle) begin
      if (must_fall != '0) begin
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          if (must_fall[d]) begin
            walk_pick = '0;
            walk_pick[d] = 1'b1;
          end
        end
      end else begin
        for (int d = NUM_DOMAINS - 1; d >= 0; d--) begin
          if (must_rise[d]) begin
            walk_pick = '0;
            walk_pick[d] = 1'b1;
          end
        end
      end
    end
  end

  // Request flop input
  // Transmitter requests are gated here as well as in the wanted level, so a
  // sync loss drops them whatever the walk is doing.
  logic [NUM_DOMAINS-1:0] change;

  assign req_nxt = (req_r ^ walk_pick ^ reverse) & (~tx_domain | {NUM_DOMAINS{i_rx_sync}});
  assign change  = req_nxt ^ req_r;

  // In-flight tracking
  // A timeout counts even when the walk picks the same domain again at once.
  logic [NUM_DOMAINS-1:0] timeout_hit;
  logic [NUM_DOMAINS-1:0] drop_hit;

  assign timeout_hit = expire;

  // Dropped acknowledgment of a finished domain
  assign drop_hit = {NUM_DOMAINS{!quiet}} & ~open_r & req_r & ack_prev_r & ~ack_sync;

  always_comb begin
    open_nxt = open_r;
    driven_nxt = driven_r;
    faulted_nxt = (faulted_r & ~settled) | drop_hit;
    load_nxt = '0;

    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (change[d]) begin
        open_nxt[d] = 1'b1;
        driven_nxt[d] = 1'b1;
        faulted_nxt[d] = 1'b0;
        load_nxt[d] = 1'b1;
      end else if (reopen[d]) begin
        open_nxt[d]   = 1'b1;
        driven_nxt[d] = 1'b0;
        load_nxt[d]   = 1'b1;
      end else if (open_r[d]) begin
        // Each leg of a round trip gets the full timeout.
        if (settled[d]) begin
          open_nxt[d] = 1'b0;
        end else if (expire[d]) begin
          open_nxt[d] = 1'b0;
          faulted_nxt[d] = 1'b1;
        end else if (toggle[d]) begin
          load_nxt[d] = 1'b1;
        end
      end
    end
  end

  // Fault backlog
  function automatic logic [BACKLOG_W-1:0] backlog_step(logic [BACKLOG_W-1:0] backlog,
                                                        logic [NUM_DOMAINS-1:0] hits);
    logic [ HITS_W-1:0] found;
    logic [BACKLOG_W:0] total;
    found = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      found = found + HITS_W'(hits[d]);
    end
    total = {1'b0, backlog} + (BACKLOG_W + 1)'(found);
    if (backlog != '0) begin
      total = total - (BACKLOG_W + 1)'(1'b1);
    end
    if (total > BACKLOG_MAX) begin
      total = BACKLOG_MAX;
    end
    return total[BACKLOG_W-1:0];
  endfunction

  assign timeout_backlog_nxt = backlog_step(timeout_backlog_r, timeout_hit_r);
  assign drop_backlog_nxt = backlog_step(drop_backlog_r, drop_hit_r);

  // State registers
  // The PMU model starts from the acknowledgments during the quiet cycles, so a
  // domain still high from before the reset counts as busy going down.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r <= '0;
      req_delay_r <= '0;
      ack_prev_r <= '0;
      pmu_busy_r <= '0;
      open_r <= '0;
      driven_r <= '0;
      faulted_r <= '0;
      load_r <= '0;
      count_low_r <= '0;
      count_high_r <= '0;
      count_borrow_r <= '0;
      quiet_r <= QUIET_W'(QUIET_CYCLES);
      timeout_hit_r <= '0;
      drop_hit_r <= '0;
      timeout_backlog_r <= '0;
      drop_backlog_r <= '0;
    end else begin
      req_r <= req_nxt;
      req_delay_r[1] <= req_r;
      for (int lag = 2; lag <= REQ_LAG; lag++) begin
        req_delay_r[lag] <= req_delay_r[lag-1];
      end
      ack_prev_r <= ack_sync;
      if (quiet) begin
        pmu_busy_r <= ack_sync;
        quiet_r <= quiet_r - QUIET_W'(1'b1);
      end else begin
        pmu_busy_r <= pmu_busy;
      end
      open_r <= open_nxt;
      driven_r <= driven_nxt;
      faulted_r <= faulted_nxt;
      load_r <= load_nxt;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (open_r[d]) begin
          count_low_r[d] <= count_low[d] - COUNT_LOW_W'(1'b1);
          count_high_r[d] <= count_high[d] - COUNT_HIGH_W'(count_borrow[d]);
          count_borrow_r[d] <= count_low[d] == '0;
        end
      end
      timeout_hit_r <= timeout_hit;
      drop_hit_r <= drop_hit;
      timeout_backlog_r <= timeout_backlog_nxt;
      drop_backlog_r <= drop_backlog_nxt;
    end
  end

  // Outputs
  // The transmitter is ready only when the PMU model shows every TX domain idle
  // at a high request. After a reversal the acknowledgment of the abandoned
  // rise is still high while the PMU powers down, and it must not count.
  assign o_pwr_req = req_r;
  assign o_ack_sync = ack_sync;
  assign o_tx_ready = &((req_r & settled) | ~tx_domain);
  assign o_fault = timeout_hit_r | drop_hit_r;
  assign o_ev_timeout = timeout_backlog_r != '0;
  assign o_ev_drop = drop_backlog_r != '0;

`ifndef SYNTHESIS
  // Assertions

  // Cycles since reset, up to the end of the quiet period
  localparam logic [QUIET_W:0] QUIET_END = (QUIET_W + 1)'(QUIET_CYCLES);

  logic [QUIET_W:0] check_since_reset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_since_reset_r <= '0;
    end else if (check_since_reset_r <= QUIET_END) begin
      check_since_reset_r <= check_since_reset_r + (QUIET_W + 1)'(1'b1);
    end
  end

  // Quiet domains
  // A transition is a single leg only if the PMU was idle at the old level when
  // the request changed. The model cannot see a rise that the PMU started
  // before the main reset until its acknowledgment has been high once, and it
  // sees a dropped acknowledgment two cycles late, so we also require the
  // level at the port and in the first synchronizer stage.
  logic [NUM_DOMAINS-1:0] check_ack_stage_r;
  logic [NUM_DOMAINS-1:0] check_ack_seen_r;
  logic [NUM_DOMAINS-1:0] check_quiet;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_ack_stage_r <= '0;
      check_ack_seen_r  <= '0;
    end else begin
      check_ack_stage_r <= i_pwr_ack;
      check_ack_seen_r  <= check_ack_seen_r | ack_sync;
    end
  end

  assign check_quiet = check_ack_seen_r & ~open_r & settled & ~(i_pwr_ack ^ req_r)
      & ~(check_ack_stage_r ^ req_r) & ~(ack_prev_r ^ req_r);

  // Age of each transition since its last request change or reopening, the
  // largest timeout loaded since then, and whether it is a single leg
  localparam int AGE_W = PWR_BOUND_W;

  logic [NUM_DOMAINS-1:0][AGE_W-1:0] check_age_r;
  logic [NUM_DOMAINS-1:0][CYC_W-1:0] check_limit_r;
  logic [NUM_DOMAINS-1:0] check_single_r;
  logic [NUM_DOMAINS-1:0][AGE_W-1:0] check_leg_limit;
  logic [NUM_DOMAINS-1:0][AGE_W-1:0] check_trip_limit;
  logic [NUM_DOMAINS-1:0] walk_start;
  logic [NUM_DOMAINS-1:0] sync_drop;

  assign sync_drop  = tx_domain & req_r & {NUM_DOMAINS{!i_rx_sync}};
  assign walk_start = change & ~open_hold & ~sync_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_age_r <= '0;
      check_limit_r <= '0;
      check_single_r <= '0;
    end else begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (change[d] || reopen[d]) begin
          check_age_r[d] <= AGE_W'(1'b1);
          check_single_r[d] <= change[d] && check_quiet[d];
        end else if (open_r[d]) begin
          check_age_r[d] <= check_age_r[d] + AGE_W'(1'b1);
        end
        if (open_r[d] && load_r[d]) begin
          if ((check_age_r[d] == AGE_W'(1'b1)) || (i_timeout[d] > check_limit_r[d])) begin
            check_limit_r[d] <= i_timeout[d];
          end
        end
      end
    end
  end

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      check_leg_limit[d]  = pwr_leg_bound(check_limit_r[d]);
      check_trip_limit[d] = pwr_round_trip_bound(check_limit_r[d]);
    end
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_check
    if (DOMAIN_KIND[d] == DK_TX) begin : g_tx
      // The transmitter is never enabled without receiver sync.
      tx_needs_sync_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pwr_req[d] |-> $past(i_rx_sync));
    end

    // Every transition is acknowledged or timed out within its bound. After a
    // reversal the PMU may owe two legs, each with a fresh timeout.
    transition_bound_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        open_r[d] && check_single_r[d] |-> check_age_r[d] <= check_leg_limit[d]);

    round_trip_bound_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        open_r[d] |-> check_age_r[d] <= check_trip_limit[d]);

    finished_on_level_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        open_r[d] && !open_nxt[d] && !timeout_hit[d] |-> ack_sync[d] == req_r[d]);

    // A borrow is pending only right after the low half wrapped.
    count_borrow_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        open_r[d] && !load_r[d] && count_borrow_r[d] |-> count_low_r[d] != '0);

    fault_exclusive_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(timeout_hit[d] && drop_hit[d]));
  end

  // One transition in flight, apart from the sync drop and the reversals
  one_walk_start_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_start != '0 |-> $onehot(
      walk_start
  ) && (open_hold == '0) && (reopen == '0));

  // Highest down first, lowest up first
  walk_order_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_start != '0 |->
      ((walk_start & req_r) != '0 ? ((must_fall & ~(walk_start - 1'b1)) == walk_start)
      : ((must_fall == '0) && ((must_rise & (walk_start - 1'b1)) == '0))));

  reversal_next_cycle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (open_hold & driven_r & (wanted ^ req_r) & ~blocked & ~sync_drop)
      == (change & open_hold & driven_r & ~sync_drop));

  quiet_after_reset_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_since_reset_r < QUIET_END |-> o_pwr_req == '0);

  // Acknowledgments still high when the quiet period ends are in flight down
  // before anything is raised.
  reset_takes_down_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_since_reset_r == QUIET_END |=> (open_r & ~driven_r) == $past(
      ack_sync
  ) && ((open_r & driven_r) == '0 || $past(
      ack_sync
  ) == '0));

  // Every fault reaches its counter event: the backlog holds the difference.
  localparam int TALLY_W = 32;

  logic [TALLY_W-1:0] check_timeouts_r;
  logic [TALLY_W-1:0] check_drops_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_timeouts_r <= '0;
      check_drops_r <= '0;
    end else begin
      check_timeouts_r <= check_timeouts_r + $unsigned(
          $countones(timeout_hit_r)
      ) - TALLY_W'(o_ev_timeout);
      check_drops_r <= check_drops_r + $unsigned($countones(drop_hit_r)) - TALLY_W'(o_ev_drop);
    end
  end

  timeout_events_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_timeouts_r == TALLY_W'(timeout_backlog_r));

  drop_events_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_drops_r == TALLY_W'(drop_backlog_r));

  fault_pulse_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fault == $past(
      timeout_hit | drop_hit
  ));

  // Transmitter ready only with every TX domain up and out of flight
  tx_ready_up_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tx_ready |-> (tx_domain & ~(req_r & ack_sync)) == '0);

  tx_ready_not_in_flight_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tx_ready |-> (tx_domain & (open_hold | (faulted_r & ~settled))) == '0);

  // Largest timeout since reset
  logic [CYC_W-1:0] check_timeout_max_r;
  logic [CYC_W-1:0] check_timeout_max;

  always_comb begin
    check_timeout_max = check_timeout_max_r;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (i_timeout[d] > check_timeout_max) begin
        check_timeout_max = i_timeout[d];
      end
    end
  end

  // Cycles since the inputs or a request last moved
  localparam int GAP_W = 32;
  localparam logic [GAP_W-1:0] CHECK_DOMAINS = NUM_DOMAINS;

  pwr_target_e check_target_r;
  logic check_demand_r;
  logic check_sync_r;
  logic check_run_r;
  logic check_still;
  logic [GAP_W-1:0] check_gap_r;
  logic [GAP_W-1:0] check_trip_max;
  logic [GAP_W-1:0] check_gap_limit;

  assign check_still = check_run_r && (i_target == check_target_r)
      && (i_tx_demand == check_demand_r) && (i_rx_sync == check_sync_r);

  // The transition in flight and a take-down of every other domain each fit a
  // round trip, and the walk needs a cycle to start the next one.
  assign check_trip_max = GAP_W'(pwr_round_trip_bound(check_timeout_max));
  assign check_gap_limit = CHECK_DOMAINS * (check_trip_max + 32'd1) + 32'd4;

  always_ff @(posedge i_clk) begin
    check_target_r <= i_target;
    check_demand_r <= i_tx_demand;
    check_sync_r   <= i_rx_sync;
    check_run_r    <= i_rst_n;
    if (!i_rst_n) begin
      check_timeout_max_r <= '0;
      check_gap_r <= '0;
    end else begin
      check_timeout_max_r <= check_timeout_max;
      if (!check_still || (o_pwr_req != req_delay_r[1])) begin
        check_gap_r <= '0;
      end else if (check_gap_r != '1) begin
        check_gap_r <= check_gap_r + 32'd1;
      end
    end
  end

  // A request moves only to the level wanted in the cycle before.
  moves_toward_wanted_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_run_r |-> ((o_pwr_req ^ req_delay_r[1]) & (o_pwr_req ^ $past(
      wanted
  ))) == '0);

  // While the inputs hold still, the requests never stand still for longer
  // than one round trip per domain unless they are all at their wanted levels.
  no_stall_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_still && (check_gap_r >= check_gap_limit) |-> o_pwr_req == wanted);
`endif

endmodule
