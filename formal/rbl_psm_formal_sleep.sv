// Formal harness: the engine never sleeps while sleep is disallowed or a wake
// cause is pending
module rbl_psm_formal_sleep
  import rbl_psm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration fields the engine reads, free in every cycle
    input logic                i_ps_enable,
    input logic [         1:0] i_mode,
    input logic [FRAMES_W-1:0] i_t_hold,
    input logic [FRAMES_W-1:0] i_t_aware,
    input logic [FRAMES_W-1:0] i_t_lowpower,
    input logic [FRAMES_W-1:0] i_t_sleep,
    input logic [FRAMES_W-1:0] i_t_listen,

    input logic i_frame_tick,
    input logic i_traffic,
    input logic i_forced,
    input logic i_sw_wake,
    input logic i_timed_wake,
    input logic i_tb_fault,
    input logic [NUM_MODES-1:0] i_allow_mask,
    input logic i_acked,
    input logic [1:0] i_acked_type,
    input logic i_req_fail,
    input logic [1:0] i_fail_type,
    input logic i_burst,
    input logic i_grant_hold,
    input logic i_est_lock,
    input logic i_armed,
    input logic i_arm_busy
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
  end

  // Unit under proof
  logic send_valid;
  req_type_e send_type;
  logic arm_req;
  logic [FRAMES_W-1:0] arm_frames;
  psm_state_e state;
  pwr_target_e target;
  logic tx_allowed;
  logic rx_off;
  wake_cause_e cause;
  logic [4:0] ev_wake;
  logic [2:0] ev_entry;

  rbl_psm_engine u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_frame_tick(i_frame_tick),
      .i_cfg       (cfg),
      .i_traffic   (i_traffic),
      .i_forced    (i_forced),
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
      .i_burst     (i_burst),
      .i_grant_hold(i_grant_hold),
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

  // Conditions of the previous cycle
  logic no_cause_prev_r;
  logic tb_fault_prev_r;
  logic grants_clear_prev_r;
  logic burst_prev_r;
  logic [NUM_MODES-1:0] allow_prev_r;
  logic armed_prev_r;
  logic arm_req_prev_r;
  psm_state_e state_prev_r;

  always_ff @(posedge i_clk) begin
    no_cause_prev_r <= i_ps_enable && !i_sw_wake && !i_forced && !i_traffic;
    tb_fault_prev_r <= i_tb_fault;
    grants_clear_prev_r <= !i_burst && !i_grant_hold;
    burst_prev_r <= i_burst;
    allow_prev_r <= i_allow_mask;
    armed_prev_r <= i_armed;
    arm_req_prev_r <= arm_req;
    state_prev_r <= state;
  end

  // Timebase contract: armed is low in the cycle after an arm request
  always_comb begin
    if (!init_r && arm_req_prev_r) begin
      assume (!i_armed);
    end
  end

  // Arm requests made in the current visit of a state, before this cycle
  logic arm_seen;
  logic arm_seen_raw_r;
  logic arm_seen_prev_r;

  assign arm_seen = (state == state_prev_r) && arm_seen_raw_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_seen_raw_r  <= 1'b0;
      arm_seen_prev_r <= 1'b0;
    end else begin
      arm_seen_raw_r  <= arm_seen || arm_req;
      arm_seen_prev_r <= arm_seen;
    end
  end

  // Receiver-off states and their mode
  logic off_now;
  logic off_prev;
  logic enters_off;
  logic off_allowed_prev;
  logic enters_doze;

  assign off_now = (state == ST_ASLEEP) || (state == ST_WATCH_OFF);
  assign off_prev = (state_prev_r == ST_ASLEEP) || (state_prev_r == ST_WATCH_OFF);
  assign enters_off = off_now && !off_prev;
  assign off_allowed_prev = (state == ST_ASLEEP) ? allow_prev_r[MODE_CYCLIC]
      : allow_prev_r[MODE_WATCH];
  assign enters_doze = (state == ST_DOZE) && (state_prev_r != ST_DOZE);

  // Properties, from the second cycle after the first reset on
  logic check_r = 1'b0;

  always_ff @(posedge i_clk) begin
    check_r <= !init_r;
  end

  always_comb begin
    if (check_r) begin
      state_valid : assert (state <= ST_WATCH_ON);

      // Entry to asleep or watch-off: allowed, no cause, no burst, no queued grant
      off_entry_safe :
      assert (!enters_off || (off_allowed_prev && no_cause_prev_r && !tb_fault_prev_r
          && grants_clear_prev_r));

      // A stay in asleep or watch-off ends at the first cause
      off_stay_safe :
      assert (!off_now || (off_allowed_prev && no_cause_prev_r && !tb_fault_prev_r));

      // Entry only on an armed interval that this visit asked for
      off_entry_armed :
      assert (!enters_off || (armed_prev_r && !arm_req_prev_r && arm_seen_prev_r));

      // Doze only while allowed and no cause is pending, entered outside a burst
      doze_safe : assert ((state != ST_DOZE) || (allow_prev_r[MODE_DOZE] && no_cause_prev_r));
      doze_entry_safe : assert (!enters_doze || !burst_prev_r);
    end
  end

  // Reachability of both receiver-off states
  always_comb begin
    if (check_r) begin
      asleep_reached : cover (state == ST_ASLEEP);
      watch_off_reached : cover (state == ST_WATCH_OFF);
      watch_off_again : cover ((state == ST_WATCH_OFF) && (state_prev_r == ST_WATCH_ON));
    end
  end

endmodule
