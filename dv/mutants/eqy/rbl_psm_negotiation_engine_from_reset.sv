// Negotiation unit and power-state engine wired to each other as in the top,
// held in reset in the first cycle, for equivalence from reset. Every output
// of both units except the failure type leaves through one register.
module rbl_psm_negotiation_engine_from_reset
  import rbl_psm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_frame_tick,
    input psm_cfg_t i_cfg,

    // Negotiation
    input  logic                       i_olt_valid,
    output logic                       o_olt_ready,
    input  olt_event_e                 i_olt_event,
    input  logic       [NUM_MODES-1:0] i_olt_mask,
    input  req_type_e                  i_olt_ack_type,
    output logic                       o_req_valid,
    input  logic                       i_req_ready,
    output req_type_e                  o_req_type,
    output logic       [NUM_MODES-1:0] o_allow_mask,
    output logic                       o_acked,
    output req_type_e                  o_acked_type,
    output logic                       o_req_fail,
    output logic                       o_ev_retry,
    output logic                       o_ev_supersede,
    output logic                       o_ev_fail,
    output logic                       o_ev_mismatch,

    // Engine
    input  logic                       i_traffic,
    input  logic                       i_forced,
    input  logic                       i_sw_wake,
    input  logic                       i_timed_wake,
    input  logic                       i_tb_fault,
    input  logic                       i_burst,
    input  logic                       i_grant_hold,
    input  logic                       i_est_lock,
    input  logic                       i_armed,
    input  logic                       i_arm_busy,
    output logic                       o_send_valid,
    output req_type_e                  o_send_type,
    output logic                       o_arm_req,
    output logic        [FRAMES_W-1:0] o_arm_frames,
    output psm_state_e                 o_state,
    output pwr_target_e                o_target,
    output logic                       o_tx_allowed,
    output logic                       o_rx_off,
    output wake_cause_e                o_cause,
    output logic        [         4:0] o_ev_wake,
    output logic        [         2:0] o_ev_entry
);

  // The only initialized flop: it forces reset in the first cycle
  logic started = 1'b0;
  logic reset_n;

  assign reset_n = i_rst_n && started;

  // Between the units
  logic [NUM_MODES-1:0] allow_mask;
  logic send_valid;
  req_type_e send_type;
  logic acked;
  req_type_e acked_type;
  logic req_fail;
  req_type_e fail_type;

  // Unit outputs
  logic olt_ready;
  logic req_valid;
  req_type_e req_type;
  logic ev_retry;
  logic ev_supersede;
  logic ev_fail;
  logic ev_mismatch;
  logic arm_req;
  logic [FRAMES_W-1:0] arm_frames;
  psm_state_e state;
  pwr_target_e target;
  logic tx_allowed;
  logic rx_off;
  wake_cause_e cause;
  logic [4:0] ev_wake;
  logic [2:0] ev_entry;

  // Output register
  // The failure flag and the head type drive unit outputs but must stay
  // unmatched. Registering every output keeps the ports from being other names
  // of those nets.
  always_ff @(posedge i_clk) begin
    started        <= 1'b1;
    o_olt_ready    <= olt_ready;
    o_req_valid    <= req_valid;
    o_req_type     <= req_type;
    o_allow_mask   <= allow_mask;
    o_acked        <= acked;
    o_acked_type   <= acked_type;
    o_req_fail     <= req_fail;
    o_ev_retry     <= ev_retry;
    o_ev_supersede <= ev_supersede;
    o_ev_fail      <= ev_fail;
    o_ev_mismatch  <= ev_mismatch;
    o_send_valid   <= send_valid;
    o_send_type    <= send_type;
    o_arm_req      <= arm_req;
    o_arm_frames   <= arm_frames;
    o_state        <= state;
    o_target       <= target;
    o_tx_allowed   <= tx_allowed;
    o_rx_off       <= rx_off;
    o_cause        <= cause;
    o_ev_wake      <= ev_wake;
    o_ev_entry     <= ev_entry;
  end

  rbl_psm_engine u_engine (
      .i_clk       (i_clk),
      .i_rst_n     (reset_n),
      .i_frame_tick(i_frame_tick),
      .i_cfg       (i_cfg),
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
      .i_burst     (i_burst),
      .i_grant_hold(i_grant_hold),
      .i_est_lock  (i_est_lock),
      .i_armed     (i_armed),
      .i_arm_busy  (i_arm_busy),
      .o_send_valid(send_valid),
      .o_send_type (send_type),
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
      .i_rst_n       (reset_n),
      .i_frame_tick  (i_frame_tick),
      .i_cfg         (i_cfg),
      .i_olt_valid   (i_olt_valid),
      .o_olt_ready   (olt_ready),
      .i_olt_event   (i_olt_event),
      .i_olt_mask    (i_olt_mask),
      .i_olt_ack_type(i_olt_ack_type),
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

endmodule
