`timescale 1ps / 1fs

// Netlist from unknown state: every control output must be known out of reset
module rbl_psm_reset_x_tb
  import rbl_psm_pkg::*;
#(
    parameter int CHECK_CYCLES = 160_000
);

  localparam int NUM_CLASSES = 8;
  localparam int NUM_DOMAINS = 6;
  localparam real MAIN_HALF_PS = 1.0e12 / 622.08e6 / 2.0;
  localparam real SLEEP_HALF_PS = 1.0e12 / 32_768.0 / 2.0;

  logic clk = 1'b0;
  logic sleep_clk = 1'b0;
  logic rst_n = 1'b0;
  logic sleep_rst_n = 1'b0;

  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic olt_ready;
  logic req_valid;
  req_type_e req_type;
  logic grant_ready;
  logic miss_valid;
  logic [TAG_W-1:0] miss_tag;
  miss_reason_e miss_reason;
  logic [TIME_W-1:0] local_time;
  logic pred_frame_start;
  logic [SFC_W-1:0] pred_sfc;
  logic pred_valid;
  logic [NUM_DOMAINS-1:0] pwr_req;
  logic [NUM_DOMAINS-1:0] pwr_ack = '1;
  psm_state_e state;

  always #(MAIN_HALF_PS) clk = ~clk;
  always #(SLEEP_HALF_PS) sleep_clk = ~sleep_clk;

  // Domains follow their requests a cycle later and are on in reset
  always_ff @(posedge clk) pwr_ack <= rst_n ? pwr_req : '1;

  rbl_psm u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_sleep_clk       (sleep_clk),
      .i_sleep_rst_n     (sleep_rst_n),
      .i_psel            (1'b0),
      .i_penable         (1'b0),
      .i_pwrite          (1'b0),
      .i_paddr           ('0),
      .i_pwdata          ('0),
      .i_pstrb           ('0),
      .i_pprot           ('0),
      .o_prdata          (prdata),
      .o_pready          (pready),
      .o_pslverr         (pslverr),
      .o_irq             (irq),
      .i_olt_valid       (1'b0),
      .o_olt_ready       (olt_ready),
      .i_olt_event       (OLT_ALLOW_ON),
      .i_olt_mask        ('0),
      .i_olt_ack_type    (REQ_AWAKE),
      .o_req_valid       (req_valid),
      .i_req_ready       (1'b0),
      .o_req_type        (req_type),
      .i_grant_valid     (1'b0),
      .o_grant_ready     (grant_ready),
      .i_grant_start     ('0),
      .i_grant_size      ('0),
      .i_grant_forced    (1'b0),
      .i_grant_tag       ('0),
      .o_miss_valid      (miss_valid),
      .o_miss_tag        (miss_tag),
      .o_miss_reason     (miss_reason),
      .i_rx_sync         (1'b0),
      .i_frame_sync      (1'b0),
      .i_sfc             ('0),
      .o_local_time      (local_time),
      .o_pred_frame_start(pred_frame_start),
      .o_pred_sfc        (pred_sfc),
      .o_pred_valid      (pred_valid),
      .i_class_occ       ('0),
      .o_pwr_req         (pwr_req),
      .i_pwr_ack         (pwr_ack),
      .o_state           (state)
  );

  // Control outputs as one word, for the X check
  logic [23:0] controls;
  assign controls = {
    pready,
    pslverr,
    irq,
    olt_ready,
    req_valid,
    req_type,
    grant_ready,
    miss_valid,
    miss_reason,
    pred_frame_start,
    pred_valid,
    pwr_req,
    state
  };

  int errors = 0;

  initial begin
    // Both resets seen on a clock edge before either is released
    repeat (2) @(posedge sleep_clk);
    #1 sleep_rst_n = 1'b1;
    repeat (16) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // About 8 sleep cycles, past the link-up after the sleep reset
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(controls)) begin
        errors++;
        if (errors <= 10) begin
          $error(
              "cycle %0d after reset: control outputs unknown: pready %b pslverr %b irq %b olt_ready %b req_valid %b req_type %b grant_ready %b miss_valid %b miss_reason %b pred_frame_start %b pred_valid %b pwr_req %b state %b",
              cycle, pready, pslverr, irq, olt_ready, req_valid, req_type, grant_ready, miss_valid,
              miss_reason, pred_frame_start, pred_valid, pwr_req, state);
        end
      end
    end

    if (errors == 0) begin
      $display("RESULT PASS reset_x %0d cycles with every control output known", CHECK_CYCLES);
    end else begin
      $display("RESULT FAIL reset_x %0d cycles with an unknown control output", errors);
    end
    $finish;
  end

endmodule
