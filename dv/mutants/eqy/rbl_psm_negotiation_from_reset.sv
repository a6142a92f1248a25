// Negotiation unit held in reset in the first cycle, for equivalence from reset.
// The outputs leave through one register, so that no output of the unit is a
// match point of the proof. The failure type is shown only with the failure
// strobe, because the engine reads it only then.
module rbl_psm_negotiation_from_reset
  import rbl_psm_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_frame_tick,
    input  psm_cfg_t             i_cfg,
    input  logic                 i_olt_valid,
    input  olt_event_e           i_olt_event,
    input  logic [NUM_MODES-1:0] i_olt_mask,
    input  req_type_e            i_olt_ack_type,
    input  logic                 i_req_ready,
    input  logic                 i_send_valid,
    input  req_type_e            i_send_type,
    output logic [31:0]          o_all
);

  // The only initialized flop: it forces reset in the first cycle
  logic started = 1'b0;
  logic olt_ready;
  logic req_valid;
  req_type_e req_type;
  logic [NUM_MODES-1:0] allow_mask;
  logic acked;
  req_type_e acked_type;
  logic req_fail;
  req_type_e fail_type;
  logic ev_retry;
  logic ev_supersede;
  logic ev_fail;
  logic ev_mismatch;
  req_type_e fail_type_seen;

  assign fail_type_seen = req_fail ? fail_type : REQ_AWAKE;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
    o_all <= 32'({olt_ready, req_valid, req_type, allow_mask, acked, acked_type, req_fail,
                  fail_type_seen, ev_retry, ev_supersede, ev_fail, ev_mismatch});
  end

  rbl_psm_negotiation u_unit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n && started),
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
      .i_send_valid  (i_send_valid),
      .i_send_type   (i_send_type),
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
