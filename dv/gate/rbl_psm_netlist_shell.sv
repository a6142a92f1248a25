// Gate-level stand-in for rbl_psm, default build
module rbl_psm
  import rbl_psm_pkg::*;
#(
    parameter int GRANT_DEPTH = 16,
    parameter int NUM_CLASSES = 8,
    parameter int NUM_DOMAINS = 6,
    parameter int FRAC_WIDTH = 32,
    parameter domain_kinds_t DOMAIN_KIND = DOMAIN_KIND_DEFAULT,
    parameter logic [TIME_W-1:0] LOCAL_TIME_START = '0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sleep_clk,
    input logic i_sleep_rst_n,

    // APB4
    input  logic              i_psel,
    input  logic              i_penable,
    input  logic              i_pwrite,
    input  logic [ADDR_W-1:0] i_paddr,
    input  logic [      31:0] i_pwdata,
    input  logic [       3:0] i_pstrb,
    input  logic [       2:0] i_pprot,
    output logic [      31:0] o_prdata,
    output logic              o_pready,
    output logic              o_pslverr,
    output logic              o_irq,

    // OLT events
    input  logic                       i_olt_valid,
    output logic                       o_olt_ready,
    input  olt_event_e                 i_olt_event,
    input  logic       [NUM_MODES-1:0] i_olt_mask,
    input  req_type_e                  i_olt_ack_type,

    // Requests to the PLOAM engine
    output logic      o_req_valid,
    input  logic      i_req_ready,
    output req_type_e o_req_type,

    // Upstream grants
    input  logic              i_grant_valid,
    output logic              o_grant_ready,
    input  logic [TIME_W-1:0] i_grant_start,
    input  logic [SIZE_W-1:0] i_grant_size,
    input  logic              i_grant_forced,
    input  logic [ TAG_W-1:0] i_grant_tag,

    // Grant misses
    output logic                     o_miss_valid,
    output logic         [TAG_W-1:0] o_miss_tag,
    output miss_reason_e             o_miss_reason,

    // Framer
    input logic             i_rx_sync,
    input logic             i_frame_sync,
    input logic [SFC_W-1:0] i_sfc,

    // Time
    output logic [TIME_W-1:0] o_local_time,
    output logic              o_pred_frame_start,
    output logic [ SFC_W-1:0] o_pred_sfc,
    output logic              o_pred_valid,

    // UNI queue occupancy
    input logic [NUM_CLASSES-1:0][OCC_W-1:0] i_class_occ,

    // Power domains
    output logic       [NUM_DOMAINS-1:0] o_pwr_req,
    input  logic       [NUM_DOMAINS-1:0] i_pwr_ack,
    output psm_state_e                   o_state
);

  logic [1:0] req_type;
  logic [2:0] miss_reason;
  logic [3:0] state;

  // Default build only
  if (GRANT_DEPTH != 16 || NUM_CLASSES != 8 || NUM_DOMAINS != 6 || FRAC_WIDTH != 32 ||
      DOMAIN_KIND != DOMAIN_KIND_DEFAULT || LOCAL_TIME_START != '0) begin : g_build_check
    $fatal(1, "the netlist holds the default build only");
  end

  // The flat netlist takes no parameters, so its module is renamed
  // rbl_psm_netlist and the testbench meets this shell instead.
  rbl_psm_netlist u_netlist (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_sleep_clk(i_sleep_clk),
      .i_sleep_rst_n(i_sleep_rst_n),
      .i_psel(i_psel),
      .i_penable(i_penable),
      .i_pwrite(i_pwrite),
      .i_paddr(i_paddr),
      .i_pwdata(i_pwdata),
      .i_pstrb(i_pstrb),
      .i_pprot(i_pprot),
      .o_prdata(o_prdata),
      .o_pready(o_pready),
      .o_pslverr(o_pslverr),
      .o_irq(o_irq),
      .i_olt_valid(i_olt_valid),
      .o_olt_ready(o_olt_ready),
      .i_olt_event(i_olt_event),
      .i_olt_mask(i_olt_mask),
      .i_olt_ack_type(i_olt_ack_type),
      .o_req_valid(o_req_valid),
      .i_req_ready(i_req_ready),
      .o_req_type(req_type),
      .i_grant_valid(i_grant_valid),
      .o_grant_ready(o_grant_ready),
      .i_grant_start(i_grant_start),
      .i_grant_size(i_grant_size),
      .i_grant_forced(i_grant_forced),
      .i_grant_tag(i_grant_tag),
      .o_miss_valid(o_miss_valid),
      .o_miss_tag(o_miss_tag),
      .o_miss_reason(miss_reason),
      .i_rx_sync(i_rx_sync),
      .i_frame_sync(i_frame_sync),
      .i_sfc(i_sfc),
      .o_local_time(o_local_time),
      .o_pred_frame_start(o_pred_frame_start),
      .o_pred_sfc(o_pred_sfc),
      .o_pred_valid(o_pred_valid),
      .i_class_occ(i_class_occ),
      .o_pwr_req(o_pwr_req),
      .i_pwr_ack(i_pwr_ack),
      .o_state(state)
  );

  assign o_req_type = req_type_e'(req_type);
  assign o_miss_reason = miss_reason_e'(miss_reason);
  assign o_state = psm_state_e'(state);

endmodule
