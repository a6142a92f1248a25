// Sleep timebase: the always-on core, the main-clock side and the crossings between them
module rbl_psm_timebase
  import rbl_psm_pkg::*;
#(
    parameter int NUM_DOMAINS = 6,
    parameter int FRAC_WIDTH = 32,
    parameter domain_kinds_t DOMAIN_KIND = DOMAIN_KIND_DEFAULT,
    parameter logic [TIME_W-1:0] LOCAL_TIME_START = '0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sleep_clk,
    input logic i_sleep_rst_n,

    // Framer and engine
    input logic                                  i_rx_sync,
    input logic                                  i_frame_sync,
    input logic     [                 SFC_W-1:0] i_sfc,
    input logic                                  i_rx_off,
    input psm_cfg_t                              i_cfg,
    input logic     [RATIO_INT_W+FRAC_WIDTH-1:0] i_ratio,
    input logic                                  i_arm_req,
    input logic     [              FRAMES_W-1:0] i_arm_frames,

    output logic              o_armed,
    output logic              o_arm_busy,
    output logic              o_timed_wake,
    output logic              o_tb_fault,
    output logic [TIME_W-1:0] o_local_time,
    output logic              o_frame_tick,
    output logic              o_pred_frame_start,
    output logic [ SFC_W-1:0] o_pred_sfc,
    output logic              o_pred_valid,
    output logic              o_tick_valid,
    output logic [TIME_W-1:0] o_tick_stamp,
    output logic [ ERR_W-1:0] o_phase_err,
    output logic              o_phase_err_valid,
    output logic              o_ev_osc_fault
);

  localparam int WAKE_W = 33;
  localparam int PHASE_FW = PHASE_W + FRAC_WIDTH;
  localparam int RATIO_W = RATIO_INT_W + FRAC_WIDTH;
  localparam int ARM_W = 1 + WAKE_W + TICK_W + 1 + SFC_W + PHASE_FW + RATIO_W;
  localparam int SNAP_W = TICK_W + SFC_W + PHASE_FW;
  localparam int FLAG_STAGES = 2;

  // Flags
  logic main_up;
  logic main_link;
  logic main_up_sleep;
  logic rx_sync_sleep;
  logic core_up;
  logic core_link;
  logic core_main_seen;
  logic core_up_main;
  logic core_main_seen_main;

  // Ticks and wake
  logic [TICK_W-1:0] tick_gray;
  logic [TICK_W-1:0] tick_gray_main;
  logic [TICK_W-1:0] tick_count_main;
  logic core_wake;
  logic core_wake_main;

  // Arm transfer
  logic arm_src_valid;
  logic arm_src_ready;
  logic arm_wake_en;
  logic [WAKE_W-1:0] arm_wake;
  logic [TICK_W-1:0] arm_tick;
  logic arm_anchor_valid;
  logic [SFC_W-1:0] arm_sfc;
  logic [PHASE_FW-1:0] arm_phase;
  logic [RATIO_W-1:0] arm_ratio;
  logic arm_dst_valid;
  logic [ARM_W-1:0] arm_dst_data;
  logic core_arm_wake_en;
  logic [WAKE_W-1:0] core_arm_wake;
  logic [TICK_W-1:0] core_arm_tick;
  logic core_arm_anchor_valid;
  logic [SFC_W-1:0] core_arm_sfc;
  logic [PHASE_FW-1:0] core_arm_phase;
  logic [RATIO_W-1:0] core_arm_ratio;

  // Snapshot transfer
  logic snap_src_valid;
  logic snap_src_ready;
  logic [TICK_W-1:0] snap_tick;
  logic [SFC_W-1:0] snap_sfc;
  logic [PHASE_FW-1:0] snap_phase;
  logic snap_dst_valid;
  logic [SNAP_W-1:0] snap_dst_data;
  logic [TICK_W-1:0] main_snap_tick;
  logic [SFC_W-1:0] main_snap_sfc;
  logic [PHASE_FW-1:0] main_snap_phase;

  // Always-on core
  rbl_psm_timebase_core #(
      .FRAC_WIDTH(FRAC_WIDTH),
      .WAKE_W    (WAKE_W)
  ) u_core (
      .i_clk             (i_sleep_clk),
      .i_rst_n           (i_sleep_rst_n),
      .o_up              (core_up),
      .i_main_up         (main_up_sleep),
      .o_main_seen       (core_main_seen),
      .i_rx_sync         (rx_sync_sleep),
      .i_arm_valid       (arm_dst_valid),
      .i_arm_wake_en     (core_arm_wake_en),
      .i_arm_wake        (core_arm_wake),
      .i_arm_tick        (core_arm_tick),
      .i_arm_anchor_valid(core_arm_anchor_valid),
      .i_arm_sfc         (core_arm_sfc),
      .i_arm_phase       (core_arm_phase),
      .i_arm_ratio       (core_arm_ratio),
      .o_snap_valid      (snap_src_valid),
      .i_snap_ready      (snap_src_ready),
      .o_snap_tick       (snap_tick),
      .o_snap_sfc        (snap_sfc),
      .o_snap_phase      (snap_phase),
      .o_tick_gray       (tick_gray),
      .o_wake            (core_wake)
  );

  assign core_link = core_up && main_up_sleep;

  // Into the sleep domain
  rbl_psm_sync_bit #(
      .STAGES(FLAG_STAGES)
  ) u_main_up_sync (
      .i_clk  (i_sleep_clk),
      .i_rst_n(i_sleep_rst_n),
      .i_d    (main_up),
      .o_q    (main_up_sleep)
  );

  rbl_psm_sync_bit u_rx_sync_sync (
      .i_clk  (i_sleep_clk),
      .i_rst_n(i_sleep_rst_n),
      .i_d    (i_rx_sync),
      .o_q    (rx_sync_sleep)
  );

  // Into the main domain. The seen flag reads high until its first real
  // sample, so a stale low from before a main reset cannot raise the main flag.
  rbl_psm_sync_bit #(
      .STAGES(FLAG_STAGES)
  ) u_core_up_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (core_up),
      .o_q    (core_up_main)
  );

  rbl_psm_sync_bit #(
      .STAGES   (FLAG_STAGES),
      .RESET_VAL(1'b1)
  ) u_core_seen_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (core_main_seen),
      .o_q    (core_main_seen_main)
  );

  rbl_psm_sync_bit u_wake_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (core_wake),
      .o_q    (core_wake_main)
  );

  rbl_psm_sync_gray #(
      .WIDTH(TICK_W)
  ) u_tick_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_gray (tick_gray),
      .o_gray (tick_gray_main),
      .o_bin  (tick_count_main)
  );

  // Arm, main to core
  rbl_psm_handshake #(
      .WIDTH      (ARM_W),
      .LINK_STAGES(FLAG_STAGES)
  ) u_arm_xfer (
      .i_src_clk(i_clk),
      .i_src_rst_n(i_rst_n),
      .i_src_link(main_link),
      .i_src_valid(arm_src_valid),
      .o_src_ready(arm_src_ready),
      .i_src_data({
        arm_wake_en, arm_wake, arm_tick, arm_anchor_valid, arm_sfc, arm_phase, arm_ratio
      }),
      .i_dst_clk(i_sleep_clk),
      .i_dst_rst_n(i_sleep_rst_n),
      .i_dst_link(core_link),
      .o_dst_valid(arm_dst_valid),
      .o_dst_data(arm_dst_data)
  );

  assign {core_arm_wake_en, core_arm_wake, core_arm_tick, core_arm_anchor_valid, core_arm_sfc,
          core_arm_phase, core_arm_ratio} = arm_dst_data;

  // Snapshot, core to main
  rbl_psm_handshake #(
      .WIDTH      (SNAP_W),
      .LINK_STAGES(FLAG_STAGES)
  ) u_snap_xfer (
      .i_src_clk  (i_sleep_clk),
      .i_src_rst_n(i_sleep_rst_n),
      .i_src_link (core_link),
      .i_src_valid(snap_src_valid),
      .o_src_ready(snap_src_ready),
      .i_src_data ({snap_tick, snap_sfc, snap_phase}),
      .i_dst_clk  (i_clk),
      .i_dst_rst_n(i_rst_n),
      .i_dst_link (main_link),
      .o_dst_valid(snap_dst_valid),
      .o_dst_data (snap_dst_data)
  );

  assign {main_snap_tick, main_snap_sfc, main_snap_phase} = snap_dst_data;

  // Main-clock side
  rbl_psm_timebase_main #(
      .NUM_DOMAINS     (NUM_DOMAINS),
      .FRAC_WIDTH      (FRAC_WIDTH),
      .DOMAIN_KIND     (DOMAIN_KIND),
      .WAKE_W          (WAKE_W),
      .LOCAL_TIME_START(LOCAL_TIME_START)
  ) u_main (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rx_sync         (i_rx_sync),
      .i_frame_sync      (i_frame_sync),
      .i_sfc             (i_sfc),
      .i_rx_off          (i_rx_off),
      .i_cfg             (i_cfg),
      .i_ratio           (i_ratio),
      .i_arm_req         (i_arm_req),
      .i_arm_frames      (i_arm_frames),
      .o_armed           (o_armed),
      .o_arm_busy        (o_arm_busy),
      .o_timed_wake      (o_timed_wake),
      .o_tb_fault        (o_tb_fault),
      .o_local_time      (o_local_time),
      .o_frame_tick      (o_frame_tick),
      .o_pred_frame_start(o_pred_frame_start),
      .o_pred_sfc        (o_pred_sfc),
      .o_pred_valid      (o_pred_valid),
      .o_tick_valid      (o_tick_valid),
      .o_tick_stamp      (o_tick_stamp),
      .o_phase_err       (o_phase_err),
      .o_phase_err_valid (o_phase_err_valid),
      .o_ev_osc_fault    (o_ev_osc_fault),
      .o_up              (main_up),
      .o_link            (main_link),
      .i_core_up         (core_up_main),
      .i_core_main_seen  (core_main_seen_main),
      .i_tick_count      (tick_count_main),
      .i_core_wake       (core_wake_main),
      .o_arm_valid       (arm_src_valid),
      .i_arm_ready       (arm_src_ready),
      .o_arm_wake_en     (arm_wake_en),
      .o_arm_wake        (arm_wake),
      .o_arm_tick        (arm_tick),
      .o_arm_anchor_valid(arm_anchor_valid),
      .o_arm_sfc         (arm_sfc),
      .o_arm_phase       (arm_phase),
      .o_arm_ratio       (arm_ratio),
      .i_snap_valid      (snap_dst_valid),
      .i_snap_tick       (main_snap_tick),
      .i_snap_sfc        (main_snap_sfc),
      .i_snap_phase      (main_snap_phase)
  );

  // Assertions
`ifndef SYNTHESIS
  // An arm lands four to six sleep edges after its reference tick. The tick
  // after the reference may already be counted when the main side starts the
  // arm, and the request toggle takes three or four edges to cross. The core's
  // comparator relies on this bound to cover every step it still owes.
  logic [TICK_W-1:0] core_count;
  logic [TICK_W-1:0] arm_lag;

  always_comb begin
    for (int i = 0; i < TICK_W; i++) begin
      core_count[i] = ^(tick_gray >> i);
    end
  end

  assign arm_lag = core_count + 1'b1 - core_arm_tick;

  a_arm_lands_near :
  assert property (@(posedge i_sleep_clk) disable iff (!i_sleep_rst_n)
      arm_dst_valid |-> arm_lag inside {[4 : 6]});

  // The synchronized Gray count moves one bit at a time while both sides are
  // up. A step is checked once the link has stayed up for the cycle after it,
  // because a core flag that resolves a cycle late keeps the link up while the
  // jump of a core reset arrives, and the count's jump detection handles that.
  a_gray_one_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) main_link && $past(
      main_link
  ) && $past(
      main_link, 2
  ) |-> $countones(
      $past(tick_gray_main) ^ $past(tick_gray_main, 2)
  ) <= 1);
`endif

endmodule
