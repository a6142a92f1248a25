// Negotiation unit held in reset in the first cycle, beside a copy of the
// failure type register as row d1m11 writes it
module rbl_psm_negotiation_fail_type
  import rbl_psm_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_frame_tick,
    input psm_cfg_t                   i_cfg,
    input logic                       i_olt_valid,
    input olt_event_e                 i_olt_event,
    input logic       [NUM_MODES-1:0] i_olt_mask,
    input req_type_e                  i_olt_ack_type,
    input logic                       i_req_ready,
    input logic                       i_send_valid,
    input req_type_e                  i_send_type
);

  // The only initialized flop: it forces reset in the first cycle
  logic started = 1'b0;
  logic reset_n;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
  end

  assign reset_n = i_rst_n && started;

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

  rbl_psm_negotiation u_unit (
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

  // The mutant's register: reset like the unit's, then loaded with the head
  // type in every cycle without a failure and held through a failure
  req_type_e mutant_type_r;

  always_ff @(posedge i_clk) begin
    if (!reset_n) begin
      mutant_type_r <= REQ_AWAKE;
    end else if (!u_unit.fail_nxt) begin
      mutant_type_r <= u_unit.head_type_r;
    end
  end

  // At every failure the mutant holds the type the unit takes, so both show
  // the same type with the failure strobe
  always_comb begin
    if (started && reset_n && u_unit.fail_nxt) begin
      fail_type_held : assert (mutant_type_r == u_unit.head_type_r);
    end
  end

endmodule
