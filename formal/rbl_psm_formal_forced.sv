// Formal harness: a forced-wake flag at the grant port puts the engine in
// active-held and moves a power request within the latency of the
// specification. The grant scheduler, engine and sequencer are connected as in
// the top level; the other engine inputs and the configuration are free.
module rbl_psm_formal_forced
  import rbl_psm_pkg::*;
#(
    parameter int GRANT_DEPTH = 4,
    parameter int NUM_DOMAINS = 4,
    parameter domain_kinds_t DOMAIN_KIND = DOMAIN_KIND_MIN,
    parameter int TIMEOUT_MAX = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Grant port
    input logic              i_grant_valid,
    input logic [TIME_W-1:0] i_grant_start,
    input logic [SIZE_W-1:0] i_grant_size,
    input logic              i_grant_forced,
    input logic [ TAG_W-1:0] i_grant_tag,
    input logic [TIME_W-1:0] i_local_time,

    // Configuration read by the three units
    input logic                i_ps_enable,
    input logic [         1:0] i_mode,
    input logic [FRAMES_W-1:0] i_t_hold,
    input logic [FRAMES_W-1:0] i_t_aware,
    input logic [FRAMES_W-1:0] i_t_lowpower,
    input logic [FRAMES_W-1:0] i_t_sleep,
    input logic [FRAMES_W-1:0] i_t_listen,
    input logic [        15:0] i_guard,
    input logic [   CYC_W-1:0] i_warmup,
    input logic [   CYC_W-1:0] i_gap,

    // Other engine inputs
    input logic i_frame_tick,
    input logic i_traffic,
    input logic i_sw_wake,
    input logic i_timed_wake,
    input logic i_tb_fault,
    input logic [NUM_MODES-1:0] i_allow_mask,
    input logic i_acked,
    input logic [1:0] i_acked_type,
    input logic i_req_fail,
    input logic [1:0] i_fail_type,
    input logic i_est_lock,
    input logic i_armed,
    input logic i_arm_busy,

    // Receiver sync and PMU choices
    input logic i_rx_sync,
    input logic [NUM_DOMAINS-1:0] i_finish,
    input logic [NUM_DOMAINS-1:0] i_drop
);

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

  // Small constant timeouts, free at the start and then held
  logic [NUM_DOMAINS-1:0][CYC_W-1:0] timeout;

  always_ff @(posedge i_clk) begin
    timeout <= timeout;
  end

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      assume (timeout[d] <= CYC_W'(TIMEOUT_MAX));
    end
  end

  // Configuration
  psm_cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.ps_enable = i_ps_enable;
    cfg.mode = psm_mode_e'(i_mode);
    cfg.t_hold = i_t_hold;
    cfg.t_aware = i_t_aware;
    cfg.t_lowpower = i_t_lowpower;
    cfg.t_sleep = i_t_sleep;
    cfg.t_listen = i_t_listen;
    cfg.guard = i_guard;
    cfg.warmup = i_warmup;
    cfg.gap = i_gap;
    cfg.timeout[NUM_DOMAINS-1:0] = timeout;
  end

  // Grant source: a record offered and not taken is held unchanged
  logic   grant_ready;
  grant_t grant;
  grant_t grant_prev_r;
  logic   held_r;

  assign grant = '{
          start: i_grant_start,
          size: i_grant_size,
          forced: i_grant_forced,
          tag: i_grant_tag
      };

  always_ff @(posedge i_clk) begin
    grant_prev_r <= grant;
    held_r <= i_rst_n && i_grant_valid && !grant_ready;
  end

  always_comb begin
    if (held_r) begin
      assume (i_grant_valid && (grant == grant_prev_r));
    end
  end

  // Units connected as in the top level
  logic miss_valid;
  logic [TAG_W-1:0] miss_tag;
  miss_reason_e miss_reason;
  logic forced;
  logic tx_demand;
  logic burst;
  logic grant_hold;
  logic ev_served;
  logic ev_miss;
  logic tx_ready;
  logic tx_allowed;

  rbl_psm_grant_sched #(
      .GRANT_DEPTH(GRANT_DEPTH)
  ) u_grant_sched (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg),
      .i_grant_valid(i_grant_valid),
      .o_grant_ready(grant_ready),
      .i_grant      (grant),
      .o_miss_valid (miss_valid),
      .o_miss_tag   (miss_tag),
      .o_miss_reason(miss_reason),
      .i_local_time (i_local_time),
      .i_tx_allowed (tx_allowed),
      .i_tx_ready   (tx_ready),
      .i_rx_sync    (i_rx_sync),
      .o_forced     (forced),
      .o_tx_demand  (tx_demand),
      .o_burst      (burst),
      .o_hold       (grant_hold),
      .o_ev_served  (ev_served),
      .o_ev_miss    (ev_miss)
  );

  logic send_valid;
  req_type_e send_type;
  logic arm_req;
  logic [FRAMES_W-1:0] arm_frames;
  psm_state_e state;
  pwr_target_e target;
  logic rx_off;
  wake_cause_e cause;
  logic [4:0] ev_wake;
  logic [2:0] ev_entry;

  rbl_psm_engine u_engine (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_frame_tick(i_frame_tick),
      .i_cfg       (cfg),
      .i_traffic   (i_traffic),
      .i_forced    (forced),
      .i_sw_wake   (i_sw_wake),
      .i_timed_wake(i_timed_wake),
      .i_tb_fault  (i_tb_fault),
      .i_allow_mask(i_allow_mask),
      .i_acked     (i_acked),
      .i_acked_type(req_type_e'(i_acked_type)),
      .i_req_fail  (i_req_fail),
      .i_fail_type (req_type_e'(i_fail_type)),
      .o_send_valid(send_valid),
      .o_send_type (send_type),
      .i_burst     (burst),
      .i_grant_hold(grant_hold),
      .i_est_lock  (i_est_lock),
      .i_armed     (i_armed),
      .i_arm_busy  (i_arm_busy),
      .o_arm_req   (arm_req),
      .o_arm_frames(arm_frames),
      .o_state     (state),
      .o_target    (target),
      .o_tx_allowed(tx_allowed),
      .o_rx_off    (rx_off),
      .o_cause     (cause),
      .o_ev_wake   (ev_wake),
      .o_ev_entry  (ev_entry)
  );

  logic [NUM_DOMAINS-1:0] pwr_req;
  logic [NUM_DOMAINS-1:0] pwr_ack;
  logic [NUM_DOMAINS-1:0] pmu_busy;
  logic [NUM_DOMAINS-1:0] ack_sync;
  logic [NUM_DOMAINS-1:0] fault;
  logic ev_timeout;
  logic ev_drop;

  rbl_psm_sequencer #(
      .NUM_DOMAINS(NUM_DOMAINS),
      .DOMAIN_KIND(DOMAIN_KIND)
  ) u_sequencer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_target    (target),
      .i_tx_demand (tx_demand),
      .i_rx_sync   (i_rx_sync),
      .i_timeout   (timeout),
      .o_pwr_req   (pwr_req),
      .i_pwr_ack   (pwr_ack),
      .o_ack_sync  (ack_sync),
      .o_tx_ready  (tx_ready),
      .o_fault     (fault),
      .o_ev_timeout(ev_timeout),
      .o_ev_drop   (ev_drop)
  );

  rbl_psm_formal_pmu #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_pmu (
      .i_clk   (i_clk),
      .i_req   (pwr_req),
      .i_finish(i_finish),
      .i_drop  (i_drop),
      .o_ack   (pwr_ack),
      .o_busy  (pmu_busy)
  );

  // A record's forced-wake flag counts in the first cycle it is offered
  logic offer_held_r;
  logic first_forced;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_held_r <= 1'b0;
    end else begin
      offer_held_r <= i_grant_valid && !grant_ready;
    end
  end

  assign first_forced = i_rst_n && i_grant_valid && i_grant_forced && !offer_held_r;

  // Flag pipeline, cleared by a reset on the way
  logic [3:1] flag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flag_r <= '0;
    end else begin
      flag_r <= {flag_r[2:1], first_forced};
    end
  end

  // Wanted levels under the full target, from the table in the Power sequencer
  // section of the Rubellite-PSM specification
  logic [NUM_DOMAINS-1:0] wanted_full;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      wanted_full[d] = kind_is_tx(DOMAIN_KIND[d]) ? i_rx_sync : 1'b1;
    end
  end

  // In the cycle the wake reaches the sequencer, a request is allowed to move
  // when the quiet cycles after reset are over, nothing is being taken down,
  // and either no transition is in flight and some request differs from the
  // full target, or the one in flight was started by the walk and its wanted
  // level now differs from its request. Raising keeps the dependency order, so
  // a reversal upward also needs every lower domain up or not wanted.
  logic [2:0] since_reset_r;
  logic [NUM_DOMAINS-1:0] req_prev_r;
  logic [NUM_DOMAINS-1:0] in_flight;
  logic [NUM_DOMAINS-1:0] need;
  logic [NUM_DOMAINS-1:0] lower_rising;
  logic moved;
  logic may_move;
  logic may_move_r;
  logic [2:1] moved_r;

  always_ff @(posedge i_clk) begin
    req_prev_r <= pwr_req;
    if (!i_rst_n) begin
      since_reset_r <= '0;
    end else if (since_reset_r != '1) begin
      since_reset_r <= since_reset_r + 3'd1;
    end
  end

  assign in_flight = u_sequencer.open_r;
  assign need = pwr_req ^ wanted_full;
  assign moved = pwr_req != req_prev_r;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      lower_rising[d] = 1'b0;
      for (int lower = 0; lower < d; lower++) begin
        if (!pwr_req[lower] && wanted_full[lower]) begin
          lower_rising[d] = 1'b1;
        end
      end
    end
  end

  assign may_move = (since_reset_r >= 3'd4) && (u_sequencer.reopen == '0)
      && ((in_flight & ~u_sequencer.driven_r) == '0) && ($countones(
      in_flight
  ) <= 1) && (((in_flight == '0) && (need != '0)) ||
              ((in_flight & need & ~(lower_rising & wanted_full)) != '0));

  // Receiver off when the flag reaches the engine, and a transition in flight
  // when the wake reaches the sequencer
  logic off_r;
  logic off_at_flag_r;
  logic reversal_r;

  always_ff @(posedge i_clk) begin
    may_move_r <= may_move;
    moved_r <= {moved_r[1], moved};
    off_r <= rx_off && flag_r[1];
    off_at_flag_r <= off_r;
    reversal_r <= (in_flight != '0);
  end

  // Properties
  always_comb begin
    if (!init_r) begin
      // The flag acts exactly once per record, in the cycle after its first offer
      forced_once : assert (forced == flag_r[1]);

      // Active-held two cycles after the offer
      forced_held : assert (!flag_r[2] || (state == ST_ACTIVE_HELD));

      // A request moves within three cycles of the offer when one may move
      forced_request : assert (!(flag_r[3] && may_move_r) || moved || moved_r[1] || moved_r[2]);

      // Reachability: wakes from a receiver-off state by a new request and by a
      // reversal
      forced_from_off : cover (flag_r[3] && off_at_flag_r && may_move_r && moved && !moved_r[1]);
      forced_reversal : cover (flag_r[3] && off_at_flag_r && reversal_r && moved && !moved_r[1]);
    end
  end

endmodule
