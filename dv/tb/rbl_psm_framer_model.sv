`timescale 1ps / 1fs

// Downstream framer model: frames on true time, sync follows the receive path
// as the PMU model powers it
module rbl_psm_framer_model
  import rbl_psm_pkg::*;
#(
    parameter int NUM_DOMAINS = 6,
    parameter domain_kinds_t DOMAIN_KIND = DOMAIN_KIND_DEFAULT
) (
    input  logic                   i_clk,
    input  logic [NUM_DOMAINS-1:0] i_pwr_ack,
    output logic                   o_rx_sync,
    output logic                   o_frame_sync,
    output logic [      SFC_W-1:0] o_sfc
);

  localparam real FRAME_PS = 125.0e6;
  localparam real CLK_PS = 1.0e12 / 622.08e6;

  // Frames start at frame0_ps + n * 125 us of true time, with SFC sfc0 + n
  real frame0_ps = 0.0;
  longint unsigned sfc0 = 0;

  // Sync is declared at the first frame start once the receive path has been
  // up for acquire_cycles; it drops in the cycle after any receive-path
  // domain goes down, or while force_loss is set. A domain counts as up by
  // the PMU model's true state, not by its acknowledgment, which stays high
  // for the whole of a power-down. We read it from the PMU model beside us
  // in the testbench (u_pmu), so i_pwr_ack is no longer used here.
  int unsigned acquire_cycles = 2000;
  bit force_loss = 1'b0;

  longint frame_index = -1;
  longint path_up_since = -1;
  longint cycle = 0;
  longint frames_sent = 0;
  realtime last_frame_ps = 0;
  event frame_start;

  function automatic logic [NUM_DOMAINS-1:0] rx_path_mask();
    logic [NUM_DOMAINS-1:0] mask;
    for (int d = 0; d < NUM_DOMAINS; d++) mask[d] = kind_is_rx_path(DOMAIN_KIND[d]);
    return mask;
  endfunction

  localparam logic [NUM_DOMAINS-1:0] RX_PATH = rx_path_mask();

  function automatic bit rx_path_up();
    for (int d = 0; d < NUM_DOMAINS; d++) if (RX_PATH[d] && u_pmu.powered[d] !== 1'b1) return 1'b0;
    return 1'b1;
  endfunction

  // Index of the frame that contains a true time
  function automatic longint index_at(input real time_ps);
    return longint'($floor((time_ps - frame0_ps) / FRAME_PS));
  endfunction

  function automatic real start_of(input longint index);
    return frame0_ps + FRAME_PS * index;
  endfunction

  // The frame index holds until shortly before the next frame start, so an
  // edge before that time takes the index of the edge before it. The margin
  // of 1 ps is far above the rounding of index_at, and a new frame0_ps
  // always takes the full division.
  real index_frame0_ps = 0.0;
  real index_until_ps = 0.0;

  initial begin
    o_rx_sync = 1'b0;
    o_frame_sync = 1'b0;
    o_sfc = '0;
  end

  always @(posedge i_clk) begin
    longint index;
    bit up;
    cycle <= cycle + 1;
    if (frame0_ps == index_frame0_ps && $realtime < index_until_ps) begin
      index = frame_index;
    end else begin
      index = index_at($realtime);
      index_frame0_ps = frame0_ps;
      index_until_ps = start_of(index + 1) - 1.0;
    end
    up = rx_path_up() && !force_loss;
    if (!up) path_up_since = -1;
    else if (path_up_since < 0) path_up_since = cycle;

    o_frame_sync <= 1'b0;
    if (!up) begin
      o_rx_sync <= 1'b0;
    end else if (index != frame_index) begin
      // a frame starts in this cycle
      if (o_rx_sync || (cycle - path_up_since >= acquire_cycles)) begin
        o_rx_sync <= 1'b1;
        o_frame_sync <= 1'b1;
        o_sfc <= SFC_W'(sfc0 + longint'(index));
        frames_sent++;
        last_frame_ps = $realtime;
        ->frame_start;
      end
    end
    frame_index = index;
  end

endmodule
