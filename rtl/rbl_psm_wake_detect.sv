// Wake-on-traffic detector. Occupancies are registered at the port, compared
// with their thresholds, and the OR over all classes is registered, so the
// traffic level follows the port by exactly two cycles. The urgent class wakes
// on any occupancy.
module rbl_psm_wake_detect
  import rbl_psm_pkg::*;
#(
    parameter int NUM_CLASSES = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Only the class thresholds and the urgent class are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input psm_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic [NUM_CLASSES-1:0][OCC_W-1:0] i_class_occ,
    output logic                              o_traffic
);

  // Port stage
  logic [NUM_CLASSES-1:0][OCC_W-1:0] occ_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r <= '0;
    end else begin
      occ_r <= i_class_occ;
    end
  end

  // Compare stage
  logic [NUM_CLASSES-1:0] over;
  logic [NUM_CLASSES-1:0] urgent;
  logic traffic_r;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    assign over[c]   = occ_r[c] > i_cfg.class_thresh[c];
    assign urgent[c] = i_cfg.urgent_en && (32'(i_cfg.urgent_class) == c) && (occ_r[c] != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      traffic_r <= 1'b0;
    end else begin
      traffic_r <= |(over | urgent);
    end
  end

  assign o_traffic = traffic_r;

`ifndef SYNTHESIS
  // Assertions

  initial begin
    assert (NUM_CLASSES >= 1 && NUM_CLASSES <= MAX_CLASSES)
    else $error("NUM_CLASSES out of range");
  end

  // Reference pipeline built from the port, written as a loop over classes
  function automatic logic class_wakes(logic [NUM_CLASSES-1:0][OCC_W-1:0] occ,
                                       logic [NUM_CLASSES-1:0][OCC_W-1:0] thresh, logic urgent_en,
                                       logic [CLASS_IDX_W-1:0] urgent_class);
    logic hit;
    hit = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (occ[c] > thresh[c]) begin
        hit = 1'b1;
      end
      if (urgent_en && (int'(urgent_class) == c) && (occ[c] != 0)) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  logic [NUM_CLASSES-1:0][OCC_W-1:0] check_occ_r;
  logic check_valid_r;
  logic check_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_occ_r   <= '0;
      check_valid_r <= 1'b0;
      check_ready_r <= 1'b0;
    end else begin
      check_occ_r   <= i_class_occ;
      check_valid_r <= 1'b1;
      check_ready_r <= check_valid_r;
    end
  end

  logic check_hit;

  assign check_hit = class_wakes(
      check_occ_r, i_cfg.class_thresh[NUM_CLASSES-1:0], i_cfg.urgent_en, i_cfg.urgent_class
  );

  traffic_latency_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_ready_r |-> o_traffic == $past(
      check_hit
  ));

  traffic_reset_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !check_ready_r |-> !o_traffic);
`endif

endmodule
