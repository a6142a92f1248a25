// Formal harness: the engine never hands negotiation a request of the type
// that is already on the port or in flight
module rbl_psm_formal_handover
  import rbl_psm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration fields both units read, free in every cycle
    input logic                i_ps_enable,
    input logic [         1:0] i_mode,
    input logic [FRAMES_W-1:0] i_t_hold,
    input logic [FRAMES_W-1:0] i_t_aware,
    input logic [FRAMES_W-1:0] i_t_lowpower,
    input logic [FRAMES_W-1:0] i_t_sleep,
    input logic [FRAMES_W-1:0] i_t_listen,
    input logic [FRAMES_W-1:0] i_retry_interval,
    input logic [         3:0] i_retry_limit,

    input logic i_frame_tick,

    // Engine inputs from the rest of the block
    input logic i_traffic,
    input logic i_forced,
    input logic i_sw_wake,
    input logic i_timed_wake,
    input logic i_tb_fault,
    input logic i_burst,
    input logic i_grant_hold,
    input logic i_est_lock,
    input logic i_armed,
    input logic i_arm_busy,

    // OLT and PLOAM ports
    input logic       i_olt_valid,
    input logic [1:0] i_olt_event,
    input logic [2:0] i_olt_mask,
    input logic [1:0] i_olt_ack_type,
    input logic       i_req_ready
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
    cfg.retry_interval = i_retry_interval;
    cfg.retry_limit = i_retry_limit;
  end

  // Engine and negotiation, connected as in the top level
  logic send_valid;
  req_type_e send_type;
  logic [NUM_MODES-1:0] allow_mask;
  logic acked;
  req_type_e acked_type;
  logic req_fail;
  req_type_e fail_type;

  logic arm_req;
  logic [FRAMES_W-1:0] arm_frames;
  psm_state_e state;
  pwr_target_e target;
  logic tx_allowed;
  logic rx_off;
  wake_cause_e cause;
  logic [4:0] ev_wake;
  logic [2:0] ev_entry;

  logic olt_ready;
  logic req_valid;
  req_type_e req_type;
  logic ev_retry;
  logic ev_supersede;
  logic ev_fail;
  logic ev_mismatch;

  rbl_psm_engine u_engine (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_frame_tick(i_frame_tick),
      .i_cfg       (cfg),
      .i_traffic   (i_traffic),
      .i_forced    (i_forced),
      .i_sw_wake   (i_sw_wake),
      .i_timed_wake(i_timed_wake),
      .i_tb_fault  (i_tb_fault),
      .i_allow_mask(allow_mask),
      .i_acked     (acked),
      .i_acked_type(acked_type),
      .i_req_fail  (req_fail),
      .i_fail_type (fail_type),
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

  rbl_psm_negotiation u_negotiation (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_frame_tick  (i_frame_tick),
      .i_cfg         (cfg),
      .i_olt_valid   (i_olt_valid),
      .o_olt_ready   (olt_ready),
      .i_olt_event   (olt_event_e'(i_olt_event)),
      .i_olt_mask    (i_olt_mask),
      .i_olt_ack_type(req_type_e'(i_olt_ack_type)),
      .o_req_valid   (req_valid),
      .i_req_ready   (i_req_ready),
      .o_req_type    (req_type),
      .i_send_valid  (send_valid),
      .i_send_type   (send_type),
      .o_allow_mask  (allow_mask),
      .o_acked       (acked),
      .o_acked_type  (acked_type),
      .o_req_fail    (req_fail),
      .o_fail_type   (fail_type),
      .o_ev_retry    (ev_retry),
      .o_ev_supersede(ev_supersede),
      .o_ev_fail     (ev_fail),
      .o_ev_mismatch (ev_mismatch)
  );

  // Head of the negotiation queue. It is live while it is offered for the
  // first time, in flight, or offered again as a retry, and not while it is
  // an orphan.
  logic head_live;
  logic repeat_type;

  assign head_live   = u_negotiation.in_flight || (u_negotiation.offering && !u_negotiation.orphan);
  assign repeat_type = send_valid && head_live && (send_type == u_negotiation.head_type_r);

  // Type of the engine's last request
  logic sent_r;
  req_type_e sent_type_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r <= 1'b0;
    end else if (send_valid) begin
      sent_r <= 1'b1;
    end
    if (send_valid) begin
      sent_type_r <= send_type;
    end
  end

  // Property
  always_comb begin
    if (!init_r && i_rst_n) begin
      new_type_at_handover : assert (!repeat_type);
    end
  end

  // Reachability: a hand-over meets a first offer, a request in flight and a
  // retry on the port, the same type can follow an orphan, and a mode request
  // can follow one of its own type
  logic first_offer;

  assign first_offer = u_negotiation.offering && !u_negotiation.in_flight && !u_negotiation.orphan;

  always_comb begin
    if (!init_r) begin
      handover_at_offer : cover (send_valid && first_offer);
      handover_at_wait : cover (send_valid && u_negotiation.in_flight && !u_negotiation.offering);
      handover_at_resend : cover (send_valid && u_negotiation.in_flight && u_negotiation.offering);
      handover_at_orphan_same :
      cover (send_valid && u_negotiation.orphan && (send_type == u_negotiation.head_type_r));
      mode_repeated : cover (send_valid && sent_r && (send_type == sent_type_r));
    end
  end

endmodule
