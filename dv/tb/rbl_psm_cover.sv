// Cover points of the test plan, bound into the top and into the estimator
module rbl_psm_cover
  import rbl_psm_pkg::*;
#(
    parameter int NUM_DOMAINS = 6,
    parameter domain_kinds_t DOMAIN_KIND = DOMAIN_KIND_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sleep_rst_n,

    // Top-level ports
    input logic                     i_psel,
    input logic                     i_olt_valid,
    input logic                     o_req_valid,
    input logic                     i_grant_valid,
    input logic                     o_grant_ready,
    input logic                     o_miss_valid,
    input miss_reason_e             o_miss_reason,
    input logic       [TIME_W-1:0]  o_local_time,
    input logic                     i_rx_sync,
    input logic       [ SFC_W-1:0]  o_pred_sfc,
    input logic                     o_pred_valid,
    input logic [NUM_DOMAINS-1:0]   o_pwr_req,
    input psm_state_e               o_state,

    // Unit outputs and engine inputs
    input wake_cause_e              i_cause,
    input logic                     i_frame_tick,
    input logic [NUM_MODES-1:0]     i_allow_mask,
    input logic [FRAMES_W-1:0]      i_t_aware,
    input logic                     i_timed_wake,
    input logic                     i_tb_fault,
    input logic                     i_arm_req,
    input logic [NUM_DOMAINS-1:0]   i_ack_sync,
    input logic [NUM_DOMAINS-1:0]   i_fault,
    input logic                     i_ev_retry,
    input logic                     i_ev_supersede,
    input logic                     i_ev_fail
);

  localparam int NUM_KINDS = 5;

  function automatic logic [NUM_DOMAINS-1:0] kind_mask(input int kind);
    for (int d = 0; d < NUM_DOMAINS; d++) kind_mask[d] = DOMAIN_KIND[d] == kind;
  endfunction

  function automatic logic is_aware(input psm_state_e state);
    return state inside {ST_DOZE_AWARE, ST_SLEEP_AWARE, ST_WATCH_AWARE};
  endfunction

  function automatic int mode_of_aware(input psm_state_e state);
    return state == ST_DOZE_AWARE ? MODE_DOZE : state == ST_SLEEP_AWARE ? MODE_CYCLIC : MODE_WATCH;
  endfunction

  // Values of the cycle before
  psm_state_e state_r;
  wake_cause_e cause_r;
  logic entered_r;
  logic [NUM_DOMAINS-1:0] pwr_req_r;
  logic [NUM_DOMAINS-1:0] ack_sync_r;
  logic [NUM_DOMAINS-1:0] fault_r;
  logic [TIME_W-1:0] local_time_r;
  logic [SFC_W-1:0] pred_sfc_r;
  logic tb_fault_r;
  logic entered;

  assign entered = o_state != state_r;

  // Sampling of the cover points. Each point is sampled only at the main
  // clock edges where at least one of them can hold, which cover_tick marks
  // with a toggle, because every point sampled costs an assertion-control
  // lookup in the open simulator at every edge. The reset is taken with the
  // toggle, as the edge itself saw it.
  logic cover_tick = 1'b0;
  logic cover_rst_n = 1'b0;
  logic cover_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_ACTIVE_HELD;
      cause_r <= CAUSE_NONE;
      entered_r <= 1'b0;
      pwr_req_r <= '0;
      ack_sync_r <= '0;
      fault_r <= '0;
      local_time_r <= '0;
      pred_sfc_r <= '0;
      tb_fault_r <= 1'b0;
    end else begin
      state_r <= o_state;
      cause_r <= i_cause;
      entered_r <= entered;
      pwr_req_r <= o_pwr_req;
      ack_sync_r <= i_ack_sync;
      fault_r <= i_fault;
      local_time_r <= o_local_time;
      pred_sfc_r <= o_pred_sfc;
      tb_fault_r <= i_tb_fault;
    end
  end

  // Engine states

  state_active_held_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) entered && o_state == ST_ACTIVE_HELD);
  state_active_free_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) entered && o_state == ST_ACTIVE_FREE);
  state_doze_aware_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) entered && o_state == ST_DOZE_AWARE);
  state_doze_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) entered && o_state == ST_DOZE);
  state_sleep_aware_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) entered && o_state == ST_SLEEP_AWARE);
  state_asleep_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) entered && o_state == ST_ASLEEP);
  state_listen_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) entered && o_state == ST_LISTEN);
  state_watch_aware_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) entered && o_state == ST_WATCH_AWARE);
  state_watch_off_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) entered && o_state == ST_WATCH_OFF);
  state_watch_on_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) entered && o_state == ST_WATCH_ON);

  // Recorded wake causes
  logic recorded;
  assign recorded = i_cause != cause_r || (entered && o_state == ST_ACTIVE_HELD);

  cause_forced_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) recorded && i_cause == CAUSE_FORCED);
  cause_remote_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) recorded && i_cause == CAUSE_REMOTE);
  cause_traffic_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) recorded && i_cause == CAUSE_TRAFFIC);
  cause_software_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) recorded && i_cause == CAUSE_SOFTWARE);
  cause_timebase_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) recorded && i_cause == CAUSE_TIMEBASE);
  cause_req_fail_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) recorded && i_cause == CAUSE_REQ_FAIL);

  // Aware timer, counted from the engine's frame strobe as the rules state it.
  // A strobe in the cycle of entry does not count, and 0 expires in the next cycle.
  logic [FRAMES_W:0] aware_strobes;
  logic aware_expiry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !is_aware(o_state) || entered) aware_strobes <= '0;
    else if (i_frame_tick) aware_strobes <= aware_strobes + 1'b1;
  end

  assign aware_expiry = is_aware(o_state) && !entered &&
      (i_t_aware == '0 ? aware_strobes == '0 && entered_r :
                         i_frame_tick && aware_strobes + 1'b1 == {1'b0, i_t_aware});

  logic revoke_at_expiry;
  assign revoke_at_expiry = aware_expiry && !i_allow_mask[mode_of_aware(o_state)];

  revoke_at_expiry_c :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) revoke_at_expiry ##1 o_state == ST_ACTIVE_HELD);

  // Power domains: reversals, timeouts and dropped acknowledgments
  logic [NUM_DOMAINS-1:0] ack_seen_high;

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (!i_rst_n || !o_pwr_req[d]) ack_seen_high[d] <= 1'b0;
      else if (i_ack_sync[d]) ack_seen_high[d] <= 1'b1;
    end
  end

  logic [NUM_DOMAINS-1:0] reverse_on_raise;
  logic [NUM_DOMAINS-1:0] reverse_on_lower;
  logic [NUM_DOMAINS-1:0] new_fault;
  logic [NUM_DOMAINS-1:0] timeout;
  logic [NUM_DOMAINS-1:0] drop;

  assign reverse_on_raise = pwr_req_r & ~o_pwr_req & ~i_ack_sync & ~ack_sync_r;
  assign reverse_on_lower = ~pwr_req_r & o_pwr_req & i_ack_sync & ack_sync_r;
  assign new_fault = i_fault & ~fault_r;
  assign drop = new_fault & o_pwr_req & ack_seen_high;
  assign timeout = new_fault & ~drop;

  tx_reversal_power_down_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) |(reverse_on_lower & kind_mask(DK_TX)));
  reversal_raise_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) |reverse_on_raise);
  reversal_lower_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) |reverse_on_lower);

  timeout_pll_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) |(timeout & kind_mask(DK_PLL)));
  timeout_rx_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) |(timeout & kind_mask(DK_RX)));
  timeout_cdr_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) |(timeout & kind_mask(DK_CDR)));
  timeout_serdes_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) |(timeout & kind_mask(DK_SERDES)));
  timeout_tx_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) |(timeout & kind_mask(DK_TX)));
  drop_pll_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) |(drop & kind_mask(DK_PLL)));
  drop_rx_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) |(drop & kind_mask(DK_RX)));
  drop_cdr_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) |(drop & kind_mask(DK_CDR)));
  drop_serdes_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) |(drop & kind_mask(DK_SERDES)));
  drop_tx_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) |(drop & kind_mask(DK_TX)));

  // Negotiation
  retry_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) i_ev_retry);
  retry_limit_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) i_ev_fail);
  supersede_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) i_ev_supersede);

  // Grant misses and the full queue
  miss_order_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) o_miss_valid && o_miss_reason == MISS_ORDER);
  miss_past_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) o_miss_valid && o_miss_reason == MISS_PAST);
  miss_lead_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) o_miss_valid && o_miss_reason == MISS_LEAD);
  miss_state_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) o_miss_valid && o_miss_reason == MISS_STATE);
  miss_late_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) o_miss_valid && o_miss_reason == MISS_LATE);
  miss_sync_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) o_miss_valid && o_miss_reason == MISS_SYNC);

  // Ready is also low in the first cycles after reset, so only count an offer refused later
  logic [3:0] out_of_reset;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_of_reset <= '0;
    else if (out_of_reset != '1) out_of_reset <= out_of_reset + 1'b1;
  end

  grant_queue_full_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n)
      out_of_reset == '1 && i_grant_valid && !o_grant_ready);

  // Time wraps
  local_time_wrap_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) local_time_r == '1 && o_local_time == '0);
  sfc_wrap_in_sleep_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n)
      o_pred_valid && !i_rx_sync && o_pred_sfc < pred_sfc_r &&
      o_state inside {ST_ASLEEP, ST_WATCH_OFF});

  // Oscillator stop and restart, seen as the timebase fault rising and clearing
  osc_stop_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) i_tb_fault && !tb_fault_r);
  osc_restart_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) !i_tb_fault && tb_fault_r);

  // A timed wake before entry to the low-power state, and the arm that replaces it
  logic early_wake_r;
  logic early_wake;
  assign early_wake = i_timed_wake && o_state inside {ST_SLEEP_AWARE, ST_WATCH_AWARE, ST_WATCH_ON};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_state inside {ST_ASLEEP, ST_WATCH_OFF, ST_ACTIVE_HELD}) early_wake_r <= 1'b0;
    else if (early_wake) early_wake_r <= 1'b1;
  end

  timed_wake_before_entry_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) early_wake);
  rearm_after_early_wake_c :
  cover property (@(cover_tick) disable iff (!cover_rst_n) early_wake_r && i_arm_req);

  // Resets under traffic and the release order at power-up. These are sampled
  // on the main clock, which runs through both resets.
  logic main_rst_r = 1'b0;
  logic sleep_rst_r = 1'b0;
  logic traffic;

  always @(posedge i_clk) begin
    main_rst_r <= i_rst_n;
    sleep_rst_r <= i_sleep_rst_n;
  end

  assign traffic = i_psel || i_olt_valid || o_req_valid || i_grant_valid || o_miss_valid;

  main_reset_under_traffic_c :
  cover property (@(cover_tick) main_rst_r && !i_rst_n && traffic);

  // Sleep reset asserted while the main side runs, with traffic in any cycle
  // of it. A sleep reset held from power-up does not count.
  logic sleep_reset_in_run_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n || i_sleep_rst_n) sleep_reset_in_run_r <= 1'b0;
    else if (sleep_rst_r) sleep_reset_in_run_r <= 1'b1;
  end

  sleep_reset_under_traffic_c :
  cover property (@(cover_tick)
      (sleep_reset_in_run_r || sleep_rst_r) && i_rst_n && !i_sleep_rst_n && traffic);

  // Release order, from the main cycles in which each reset is first seen
  // released. Releases up to POWERUP_TOGETHER_CYCLES apart count as together.
  // The together stimulus releases the sleep reset 1 ps after the main edge
  // that releases the main reset, so the two can land in neighbouring cycles
  // depending on how a simulator orders that edge's nonblocking update.
  localparam int POWERUP_TOGETHER_CYCLES = 2;

  logic main_up_r = 1'b0;
  logic sleep_up_r = 1'b0;
  logic [2:0] release_gap_r = '0;
  logic main_up;
  logic sleep_up;
  logic powerup_done;
  logic powerup_apart;

  assign main_up = main_up_r || i_rst_n;
  assign sleep_up = sleep_up_r || i_sleep_rst_n;
  assign powerup_done = main_up && sleep_up && !(main_up_r && sleep_up_r);
  assign powerup_apart = (main_up_r || sleep_up_r) && release_gap_r >= POWERUP_TOGETHER_CYCLES;

  always @(posedge i_clk) begin
    main_up_r <= main_up;
    sleep_up_r <= sleep_up;
    if ((main_up_r || sleep_up_r) && release_gap_r != '1) release_gap_r <= release_gap_r + 1'b1;
  end

  assign cover_any = entered || recorded || (|reverse_on_raise) || (|reverse_on_lower) || (|new_fault) ||
      i_ev_retry || i_ev_fail || i_ev_supersede || o_miss_valid || (i_grant_valid && !o_grant_ready) ||
      (local_time_r == '1 && o_local_time == '0) ||
      (o_pred_valid && !i_rx_sync && o_pred_sfc < pred_sfc_r) || (i_tb_fault != tb_fault_r) || early_wake ||
      (early_wake_r && i_arm_req) || (main_rst_r && !i_rst_n) || (i_rst_n && !i_sleep_rst_n) || powerup_done;

  always @(posedge i_clk) begin
    if (cover_any) begin
      cover_tick  <= !cover_tick;
      cover_rst_n <= i_rst_n;
    end
  end

  powerup_main_first_c :
  cover property (@(cover_tick) powerup_done && powerup_apart && main_up_r);
  powerup_sleep_first_c :
  cover property (@(cover_tick) powerup_done && powerup_apart && sleep_up_r);
  powerup_together_c :
  cover property (@(cover_tick) powerup_done && !powerup_apart);

endmodule

bind rbl_psm rbl_psm_cover #(
    .NUM_DOMAINS(NUM_DOMAINS),
    .DOMAIN_KIND(DOMAIN_KIND)
) u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_sleep_rst_n (i_sleep_rst_n),
    .i_psel        (i_psel),
    .i_olt_valid   (i_olt_valid),
    .o_req_valid   (o_req_valid),
    .i_grant_valid (i_grant_valid),
    .o_grant_ready (o_grant_ready),
    .o_miss_valid  (o_miss_valid),
    .o_miss_reason (o_miss_reason),
    .o_local_time  (o_local_time),
    .i_rx_sync     (i_rx_sync),
    .o_pred_sfc    (o_pred_sfc),
    .o_pred_valid  (o_pred_valid),
    .o_pwr_req     (o_pwr_req),
    .o_state       (o_state),
    .i_cause       (u_engine.o_cause),
    .i_frame_tick  (u_engine.i_frame_tick),
    .i_allow_mask  (u_engine.i_allow_mask),
    .i_t_aware     (u_engine.i_cfg.t_aware),
    .i_timed_wake  (u_engine.i_timed_wake),
    .i_tb_fault    (u_engine.i_tb_fault),
    .i_arm_req     (u_engine.o_arm_req),
    .i_ack_sync    (u_sequencer.o_ack_sync),
    .i_fault       (u_sequencer.o_fault),
    .i_ev_retry    (u_negotiation.o_ev_retry),
    .i_ev_supersede(u_negotiation.o_ev_supersede),
    .i_ev_fail     (u_negotiation.o_ev_fail)
);
