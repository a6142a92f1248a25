// Main-clock side of the sleep timebase.
// We stamp every synchronized tick with the local time, watch the oscillator,
// and run the frame timer that follows the framer in sync and the core's
// snapshots out of sync. Arms are worked out here with one adder over about
// twenty cycles and sent to the core, and the link flag protocol keeps every
// crossing idle until both sides agree that the other is up. Ticks, stamps and
// the watchdog wait for our own flag, because after a power-up the core may
// not have clocked its reset yet.
module rbl_psm_timebase_main
  import rbl_psm_pkg::*;
#(
    parameter int NUM_DOMAINS = 6,
    parameter int FRAC_WIDTH = 32,
    parameter domain_kinds_t DOMAIN_KIND = DOMAIN_KIND_DEFAULT,
    parameter int WAKE_W = 33,
    parameter logic [TIME_W-1:0] LOCAL_TIME_START = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Framer, engine and estimator
    input  logic                                  i_rx_sync,
    input  logic                                  i_frame_sync,
    input  logic     [                 SFC_W-1:0] i_sfc,
    input  logic                                  i_rx_off,
    // The timebase reads the watchdog, drift guard and lock-time fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input  psm_cfg_t                              i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [RATIO_INT_W+FRAC_WIDTH-1:0] i_ratio,
    input  logic                                  i_arm_req,
    input  logic     [              FRAMES_W-1:0] i_arm_frames,
    output logic                                  o_armed,
    output logic                                  o_arm_busy,
    output logic                                  o_timed_wake,
    output logic                                  o_tb_fault,
    output logic     [                TIME_W-1:0] o_local_time,
    output logic                                  o_frame_tick,
    output logic                                  o_pred_frame_start,
    output logic     [                 SFC_W-1:0] o_pred_sfc,
    output logic                                  o_pred_valid,
    output logic                                  o_tick_valid,
    output logic     [                TIME_W-1:0] o_tick_stamp,
    output logic     [                 ERR_W-1:0] o_phase_err,
    output logic                                  o_phase_err_valid,
    output logic                                  o_ev_osc_fault,

    // Out-of-reset flags
    output logic o_up,  // main flag, registered
    output logic o_link,  // both sides up as seen here, for the crossing endpoints
    input logic i_core_up,  // core flag, synchronized
    input logic i_core_main_seen,  // main flag as the core sees it, synchronized

    // From the core
    input logic [TICK_W-1:0] i_tick_count,  // synchronized tick count, binary
    input logic i_core_wake,  // synchronized early-wake level

    // Arm transfer
    output logic o_arm_valid,
    input logic i_arm_ready,
    output logic o_arm_wake_en,
    output logic [WAKE_W-1:0] o_arm_wake,
    output logic [TICK_W-1:0] o_arm_tick,
    output logic o_arm_anchor_valid,
    output logic [SFC_W-1:0] o_arm_sfc,
    output logic [PHASE_W+FRAC_WIDTH-1:0] o_arm_phase,
    output logic [RATIO_INT_W+FRAC_WIDTH-1:0] o_arm_ratio,

    // Snapshot transfer
    input logic i_snap_valid,
    input logic [TICK_W-1:0] i_snap_tick,
    input logic [SFC_W-1:0] i_snap_sfc,
    // Snapshots load whole cycles, so the fraction is dropped
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [PHASE_W+FRAC_WIDTH-1:0] i_snap_phase
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int RATIO_W = RATIO_INT_W + FRAC_WIDTH;
  localparam int ACC_W = WAKE_W + 1;
  localparam int PROD_W = 2 * FRAMES_W;
  localparam int STEP_W = 5;
  localparam logic [2:0] LINK_TICKS = 3'd4;
  localparam int DIFF_W = PHASE_W + 1;
  localparam int SFC_CHUNK = 17;
  localparam int SFC_CHUNKS = SFC_W / SFC_CHUNK;
  localparam int SFC_LOW_W = 32;
  localparam logic [SFC_LOW_W-1:0] SFC_LOW_BEFORE_FULL = {{(SFC_LOW_W - 1) {1'b1}}, 1'b0};

  localparam logic [PHASE_W-1:0] FRAME_LAST = PHASE_W'(FRAME_CYCLES - 1);
  localparam logic [PHASE_W-1:0] FRAME_LEN = PHASE_W'(FRAME_CYCLES);
  localparam logic [PHASE_W-1:0] FRAME_HALF_U = PHASE_W'(FRAME_CYCLES / 2);
  localparam logic signed [DIFF_W-1:0] FRAME_HALF = $signed({1'b0, FRAME_HALF_U});
  localparam logic signed [DIFF_W-1:0] FRAME_LEN_S = $signed({1'b0, FRAME_LEN});

  // A tick edge lies 2 to 3 cycles before the cycle that sees it, 2.5 on
  // average. Anchors take the half cycle as fraction; snapshots round it up.
  localparam int SYNC_WHOLE = 3;

  // Cycles from the snapshot's stamp subtraction to the cycle the frame timer
  // counts from the loaded value, plus the synchronizer delay
  localparam int SNAP_LEAD = 4 + SYNC_WHOLE;

  // Arm calculator steps
  localparam logic [STEP_W-1:0] STEP_BASE = 5'd0;
  localparam logic [STEP_W-1:0] STEP_F13 = 5'd1;
  localparam logic [STEP_W-1:0] STEP_F12 = 5'd2;
  localparam logic [STEP_W-1:0] STEP_F6 = 5'd3;
  localparam logic [STEP_W-1:0] STEP_OFFSET = 5'd4;
  localparam logic [STEP_W-1:0] STEP_SYNC = 5'd5;
  localparam logic [STEP_W-1:0] STEP_TICK = 5'd6;
  localparam logic [STEP_W-1:0] STEP_LOCK = 5'd7;
  localparam logic [STEP_W-1:0] STEP_GUARD = 5'd16;
  localparam logic [STEP_W-1:0] STEP_DONE = 5'd18;

  typedef enum logic [1:0] {
    ARM_IDLE,
    ARM_CALC,
    ARM_SEND,
    ARM_WAIT
  } arm_state_e;

  // Local time
  // LOCAL_TIME_START is 0 in every shipped build. Only the test build moves it,
  // to bring the 2^32 wrap within a simulation run.
  logic [TIME_W-1:0] time_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r <= LOCAL_TIME_START;
    end else begin
      time_r <= time_r + 1'b1;
    end
  end

  // Tick tracking
  logic [TICK_W-1:0] count_seen_r;
  logic core_seen_r;
  logic tick_inc;
  logic tick_jump;
  logic tick_step;
  logic tick_any;
  logic core_down;
  logic up_r;
  logic [2:0] fresh_r;

  assign tick_inc  = (i_tick_count == count_seen_r + 1'b1);
  assign tick_jump = (i_tick_count != count_seen_r) && !tick_inc;

  // Until our flag is up, the core may not have clocked its reset yet and its
  // count and flags can hold any value, so nothing below takes them before
  // then. A core reset shows as its flag dropping or as a jump of the count.
  assign tick_step = up_r && tick_inc;
  assign tick_any  = up_r && (tick_inc || tick_jump);
  assign core_down = up_r && ((core_seen_r && !i_core_up) || tick_jump);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_seen_r <= '0;
      core_seen_r  <= 1'b0;
    end else begin
      count_seen_r <= i_tick_count;
      core_seen_r  <= i_core_up;
    end
  end

  // Link flags. After our own reset we raise the flag once we have seen
  // LINK_TICKS increments in a row with the core's flag high and its echo of
  // ours low. The echo keeps a stale answer from before our reset out. The
  // core's flag and the run of single steps keep out a core that has not run
  // since power-up: its first edge in reset drops the flag for a whole tick
  // and moves the count to zero, and any steps the synchronizer shows on the
  // way there are forgotten.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_r <= 1'b0;
      fresh_r <= '0;
    end else if (!up_r) begin
      if (i_core_main_seen || !i_core_up || tick_jump) begin
        fresh_r <= '0;
      end else if (tick_inc && fresh_r != LINK_TICKS) begin
        fresh_r <= fresh_r + 1'b1;
      end
      up_r <= (fresh_r == LINK_TICKS) && !i_core_main_seen && i_core_up && !tick_jump;
    end
  end

  assign o_link = up_r && i_core_up;

  // Stamps of the last two ticks, with the frame timer position at each
  logic [PHASE_W-1:0] ft_count_r;
  logic [SFC_W-1:0] ft_sfc_r;
  logic ft_locked_r;

  logic stamp_valid_r;
  logic [TICK_W-1:0] stamp_tick_r;
  logic [TIME_W-1:0] stamp_time_r;
  logic [PHASE_W-1:0] stamp_count_r;
  logic [SFC_W-1:0] stamp_sfc_r;
  logic stamp_locked_r;
  logic prev_valid_r;
  logic [TICK_W-1:0] prev_tick_r;
  logic [TIME_W-1:0] prev_time_r;
  logic tick_valid_r;
  logic [TIME_W-1:0] tick_stamp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_valid_r <= 1'b0;
      prev_valid_r  <= 1'b0;
      tick_valid_r  <= 1'b0;
      tick_stamp_r  <= '0;
    end else begin
      tick_valid_r <= tick_step;
      if (!up_r || core_down) begin
        stamp_valid_r <= 1'b0;
        prev_valid_r  <= 1'b0;
      end else if (tick_step) begin
        stamp_valid_r <= 1'b1;
        prev_valid_r  <= stamp_valid_r;
      end
      if (tick_step) begin
        tick_stamp_r <= time_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (tick_step) begin
      stamp_tick_r <= i_tick_count;
      stamp_time_r <= time_r;
      stamp_count_r <= ft_count_r;
      stamp_sfc_r <= ft_sfc_r;
      stamp_locked_r <= ft_locked_r && i_rx_sync;
      prev_tick_r <= stamp_tick_r;
      prev_time_r <= stamp_time_r;
    end
  end

  // Oscillator watchdog
  logic [CYC_W-1:0] since_r;
  logic osc_stop_r;
  logic [7:0] good_run_r;
  logic wdog_expired;
  logic good_tick;
  logic [7:0] good_run_inc;

  assign wdog_expired = up_r && (since_r >= i_cfg.wdog_thresh);
  assign good_tick = tick_any && (since_r < i_cfg.wdog_thresh);
  assign good_run_inc = good_run_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r <= '0;
      osc_stop_r <= 1'b0;
      good_run_r <= '0;
    end else begin
      if (!up_r || tick_any) begin
        since_r <= '0;
      end else if (since_r != '1) begin
        since_r <= since_r + 1'b1;
      end

      if (!osc_stop_r) begin
        good_run_r <= '0;
        if (wdog_expired) begin
          osc_stop_r <= 1'b1;
        end
      end else if (good_tick) begin
        good_run_r <= good_run_inc;
        if (good_run_inc >= i_cfg.wdog_run) begin
          osc_stop_r <= 1'b0;
        end
      end else if (tick_any) begin
        good_run_r <= '0;
      end
    end
  end

  // Arm state
  arm_state_e arm_state_r;
  logic pend_r;
  logic [FRAMES_W-1:0] pend_frames_r;
  logic [TIME_W-1:0] pend_time_r;
  logic anchor_only_r;
  logic [FRAMES_W-1:0] job_frames_r;
  logic [TIME_W-1:0] job_time_r;
  logic busy_r;
  logic armed_r;
  logic anchored_r;
  logic rst_fault_r;
  logic wake_seen_r;
  logic timed_wake_r;

  // Arm calculator
  logic [STEP_W-1:0] step_r;
  logic [ACC_W-1:0] acc_r;
  logic [ACC_W-1:0] acc_base;
  logic [ACC_W-1:0] acc_nxt;
  logic [ACC_W-1:0] operand;
  logic [ACC_W-1:0] op_r;
  logic op_carry_r;
  logic op_first_r;
  logic invert;
  logic carry;
  logic [PROD_W-1:0] prod_r;
  logic [PROD_W-1:0] prod_nxt;
  logic [PROD_W-1:0] mcand_r;
  logic [FRAMES_W-1:0] mplier_r;
  logic [TIME_W-1:0] offset_r;
  logic [TICK_W-1:0] ref_tick_r;
  logic [TIME_W-1:0] ref_time_r;
  logic anc_valid_r;
  logic [PHASE_W-1:0] anc_count_r;
  logic signed [DIFF_W-1:0] anc_diff_r;
  logic [SFC_W-1:0] anc_sfc_r;
  logic anc_borrow_r;
  logic [RATIO_W-1:0] ratio_r;
  logic [WAKE_W-1:0] wake_r;

  logic anchor_want;
  logic start;
  logic take;
  logic done;
  logic wake_rise;
  logic [CYC_W-1:0] lock_time;

  assign anchor_want = rst_fault_r && stamp_locked_r && i_rx_sync;
  assign start = (arm_state_r == ARM_IDLE) && o_link && stamp_valid_r && (pend_r || anchor_want);
  assign take = (arm_state_r == ARM_SEND) && i_arm_ready;
  assign done = (arm_state_r == ARM_WAIT) && i_arm_ready;
  assign wake_rise = i_core_wake && !wake_seen_r;

  // Receive-path lock time of the domain this step covers
  always_comb begin
    lock_time = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (step_r == STEP_LOCK + STEP_W'(unsigned'(d)) && kind_is_rx_path(DOMAIN_KIND[d])) begin
        lock_time = i_cfg.lock_time[d];
      end
    end
  end

  // Early-wake point in cycles after the reference tick edge:
  // frames * 77,760 + (arm time - tick edge) - one tick - lock times - guard.
  // The constant multiply is four shifted adds (77,760 = 2^16 + 2^13 + 2^12 - 2^6).
  // A step subtracts by adding the inverse with a carry in. Without the carry
  // it takes off one cycle more, which rounds the tick and the guard up.
  always_comb begin
    operand = '0;
    invert  = 1'b0;
    carry   = 1'b0;
    case (step_r)
      STEP_BASE: operand = ACC_W'({job_frames_r, 16'd0});
      STEP_F13: operand = ACC_W'({job_frames_r, 13'd0});
      STEP_F12: operand = ACC_W'({job_frames_r, 12'd0});
      STEP_F6: begin
        operand = ACC_W'({job_frames_r, 6'd0});
        invert  = 1'b1;
        carry   = 1'b1;
      end
      STEP_OFFSET: operand = unsigned'(ACC_W'($signed(offset_r)));
      STEP_SYNC: operand = ACC_W'(unsigned'(SYNC_WHOLE));
      STEP_TICK: begin
        operand = ACC_W'(ratio_r[RATIO_W-1:FRAC_WIDTH]);
        invert  = 1'b1;
      end
      STEP_GUARD: begin
        operand = ACC_W'(prod_r[PROD_W-1:8]);
        invert  = 1'b1;
      end
      default: begin
        operand = ACC_W'(lock_time);
        invert  = 1'b1;
        carry   = 1'b1;
      end
    endcase
  end

  // The operand is registered, so the adder works one step behind the selection
  assign acc_base = op_first_r ? '0 : acc_r;
  assign acc_nxt  = acc_base + op_r + ACC_W'(op_carry_r);

  // Drift guard product, frames * guard in 8.8, one bit of frames per step
  assign prod_nxt = prod_r + (mplier_r[0] ? mcand_r : '0);

  always_ff @(posedge i_clk) begin
    if (start) begin
      job_frames_r <= pend_r ? pend_frames_r : '0;
      job_time_r <= pend_r ? pend_time_r : time_r;
      mplier_r <= pend_r ? pend_frames_r : '0;
      mcand_r <= PROD_W'(i_cfg.drift_guard);
      prod_r <= '0;
      ref_tick_r <= stamp_tick_r;
      ref_time_r <= stamp_time_r;
      anc_valid_r <= stamp_locked_r && i_rx_sync;
      anc_count_r <= stamp_count_r;
      anc_sfc_r <= stamp_sfc_r;
      ratio_r <= i_ratio;
    end

    if (arm_state_r == ARM_CALC) begin
      op_r <= invert ? ~operand : operand;
      op_carry_r <= carry;
      op_first_r <= (step_r == STEP_BASE);
      if (step_r != STEP_BASE) begin
        acc_r <= acc_nxt;
      end
      prod_r   <= prod_nxt;
      mcand_r  <= mcand_r << 1;
      mplier_r <= mplier_r >> 1;

      // Offset of the arm from the reference tick edge
      if (step_r == STEP_BASE) begin
        offset_r <= job_time_r - ref_time_r;
      end

      // Anchor phase: frame timer count at the stamp less 2.5 cycles
      if (step_r == STEP_BASE) begin
        anc_diff_r <= $signed({1'b0, anc_count_r}) - DIFF_W'(SYNC_WHOLE);
      end

      // The SFC borrow ripples through one chunk per step to keep each
      // decrement short
      if (step_r == STEP_F13) begin
        anc_borrow_r <= (anc_diff_r < 0);
        if (anc_diff_r < 0) begin
          anc_diff_r <= anc_diff_r + $signed({1'b0, FRAME_LEN});
        end
      end
      for (int k = 0; k < SFC_CHUNKS; k++) begin
        if (step_r == STEP_F12 + STEP_W'(unsigned'(k)) && anc_borrow_r) begin
          anc_sfc_r[k*SFC_CHUNK+:SFC_CHUNK] <= anc_sfc_r[k*SFC_CHUNK+:SFC_CHUNK] - 1'b1;
          anc_borrow_r <= (anc_sfc_r[k*SFC_CHUNK+:SFC_CHUNK] == '0);
        end
      end

      if (step_r == STEP_DONE) begin
        wake_r <= acc_r[ACC_W-1] ? '0 : acc_r[WAKE_W-1:0];
      end
    end
  end

  // Arm sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_state_r <= ARM_IDLE;
      step_r <= '0;
      pend_r <= 1'b0;
      anchor_only_r <= 1'b0;
      busy_r <= 1'b0;
      armed_r <= 1'b0;
      anchored_r <= 1'b0;
      rst_fault_r <= 1'b0;
      wake_seen_r <= 1'b0;
      timed_wake_r <= 1'b0;
    end else begin
      wake_seen_r  <= i_core_wake;
      timed_wake_r <= 1'b0;

      case (arm_state_r)
        ARM_IDLE: begin
          if (start) begin
            arm_state_r <= ARM_CALC;
            step_r <= STEP_BASE;
            anchor_only_r <= !pend_r;
            pend_r <= 1'b0;
          end
        end
        ARM_CALC: begin
          if (pend_r) begin
            arm_state_r <= ARM_IDLE;
          end else if (step_r == STEP_DONE) begin
            arm_state_r <= ARM_SEND;
          end else begin
            step_r <= step_r + 1'b1;
          end
        end
        ARM_SEND: begin
          if (take) begin
            arm_state_r <= ARM_WAIT;
          end else if (pend_r) begin
            arm_state_r <= ARM_IDLE;
          end
        end
        ARM_WAIT: begin
          if (done) begin
            arm_state_r <= ARM_IDLE;
            if (anc_valid_r) begin
              anchored_r  <= 1'b1;
              rst_fault_r <= 1'b0;
            end
            if (!anchor_only_r && !pend_r) begin
              armed_r <= 1'b1;
              busy_r  <= 1'b0;
            end
          end
        end
        default: arm_state_r <= ARM_IDLE;
      endcase

      // Timed wake, once per arm
      if (armed_r && wake_rise && o_link) begin
        timed_wake_r <= 1'b1;
        armed_r <= 1'b0;
      end

      // Core reset or count jump. A job in progress refers to the old count, so
      // it is dropped as well, and only a later anchor can clear the fault.
      if (core_down) begin
        arm_state_r <= ARM_IDLE;
        pend_r <= 1'b0;
        busy_r <= 1'b0;
        armed_r <= 1'b0;
        anchored_r <= 1'b0;
        rst_fault_r <= 1'b1;
      end

      // Lost link: the transfer in flight and any earlier request are dropped
      if (!o_link) begin
        arm_state_r <= ARM_IDLE;
        pend_r <= 1'b0;
        busy_r <= 1'b0;
        armed_r <= 1'b0;
      end

      // A new request supersedes whatever is in progress
      if (i_arm_req) begin
        pend_r  <= 1'b1;
        busy_r  <= 1'b1;
        armed_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_arm_req) begin
      pend_frames_r <= i_arm_frames;
      pend_time_r   <= time_r;
    end
  end

  // Arm payload
  assign o_arm_valid = (arm_state_r == ARM_SEND);
  assign o_arm_wake_en = !anchor_only_r;
  assign o_arm_wake = wake_r;
  assign o_arm_tick = ref_tick_r;
  assign o_arm_anchor_valid = anc_valid_r;
  assign o_arm_sfc = anc_sfc_r;
  assign o_arm_phase = {anc_diff_r[PHASE_W-1:0], 1'b1, {(FRAC_WIDTH - 1) {1'b0}}};
  assign o_arm_ratio = ratio_r;

  // Faults
  logic fault;
  logic fault_nxt;
  logic ev_fault_r;

  assign fault = osc_stop_r || rst_fault_r;
  assign fault_nxt = core_down || rst_fault_r || osc_stop_r || (!osc_stop_r && wdog_expired);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_fault_r <= 1'b0;
    end else begin
      ev_fault_r <= fault_nxt && !fault;
    end
  end

  // Snapshot alignment. The stamp of the snapshot's tick is either the last
  // one, the one before, or still on its way. We take the stamp first and
  // subtract it a cycle later, so the compare and the subtraction never share
  // a cycle.
  logic snap_hold_r;
  logic [TICK_W-1:0] snap_tick_r;
  logic [SFC_W-1:0] snap_sfc_r;
  logic [SFC_W-1:0] snap_sfc_inc_r;
  logic [SFC_LOW_W-1:0] snap_sfc_low_inc_r;
  logic snap_sfc_carry_r;
  logic [PHASE_W-1:0] snap_phase_r;
  logic snap_diff_valid_r;
  logic [TIME_W-1:0] snap_stamp_r;
  logic snap_sum_r;
  logic [TIME_W-1:0] snap_diff_r;
  logic [DIFF_W-1:0] snap_base_r;
  logic snap_wrap_r;
  logic [DIFF_W-1:0] snap_pos_r;
  logic load_r;
  logic [PHASE_W-1:0] load_count_r;
  logic [SFC_W-1:0] load_sfc_r;

  logic match_last;
  logic match_prev;
  logic match_next;

  assign match_last = stamp_valid_r && (stamp_tick_r == snap_tick_r);
  assign match_prev = prev_valid_r && (prev_tick_r == snap_tick_r);
  assign match_next = stamp_valid_r && (stamp_tick_r + 1'b1 == snap_tick_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_hold_r <= 1'b0;
      snap_diff_valid_r <= 1'b0;
      snap_sum_r <= 1'b0;
      snap_wrap_r <= 1'b0;
      load_r <= 1'b0;
    end else begin
      if (i_snap_valid) begin
        snap_hold_r <= 1'b1;
      end else if (!o_link || match_last || match_prev || !match_next) begin
        snap_hold_r <= 1'b0;
      end
      snap_diff_valid_r <= snap_hold_r && o_link && (match_last || match_prev);
      snap_sum_r <= snap_diff_valid_r;
      snap_wrap_r <= snap_sum_r && (snap_diff_r[TIME_W-1:PHASE_W-1] == '0);
      load_r <= snap_wrap_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_snap_valid) begin
      snap_tick_r  <= i_snap_tick;
      snap_sfc_r   <= i_snap_sfc;
      snap_phase_r <= i_snap_phase[PHASE_W+FRAC_WIDTH-1:FRAC_WIDTH];
    end

    // Match
    if (snap_hold_r) begin
      snap_stamp_r <= match_last ? stamp_time_r : prev_time_r;
    end

    // The SFC plus one in two steps, low 32 bits first. It is read at the
    // wrap, at least three cycles after snap_sfc_r loads.
    snap_sfc_low_inc_r <= snap_sfc_r[SFC_LOW_W-1:0] + 1'b1;
    snap_sfc_carry_r <= &snap_sfc_r[SFC_LOW_W-1:0];
    snap_sfc_inc_r <= {
      snap_sfc_r[SFC_W-1:SFC_LOW_W] + (SFC_W - SFC_LOW_W)'(snap_sfc_carry_r), snap_sfc_low_inc_r
    };

    // Cycles since the tick, and the phase plus the fixed lead
    snap_diff_r <= time_r - snap_stamp_r;
    snap_base_r <= DIFF_W'(snap_phase_r) + DIFF_W'(unsigned'(SNAP_LEAD));

    // Phase at the load cycle, below two frames
    snap_pos_r <= snap_base_r + DIFF_W'(snap_diff_r[PHASE_W-2:0]);

    // Wrap into the frame
    if (snap_pos_r >= DIFF_W'(FRAME_CYCLES)) begin
      load_count_r <= PHASE_W'(snap_pos_r - DIFF_W'(FRAME_CYCLES));
      load_sfc_r   <= snap_sfc_inc_r;
    end else begin
      load_count_r <= PHASE_W'(snap_pos_r);
      load_sfc_r   <= snap_sfc_r;
    end
  end

  // Frame timer. A load that moves the count across a frame start either
  // strobes at once or skips the next natural strobe, so every frame gets
  // exactly one strobe. The count leaves reset at 0 with no strobe given, so
  // until the first strobe a frame sync always gives one.
  logic ft_last_r;
  logic ft_fresh_r;
  logic ft_low_full_r;
  logic skip_r;
  logic track_r;
  logic frame_tick_r;
  logic pred_start_r;
  logic rx_off_seen_r;
  logic phase_err_valid_r;
  logic [ERR_W-1:0] phase_err_r;

  logic [PHASE_W-1:0] ft_next;
  logic [SFC_W-1:0] ft_sfc_next;
  logic sync_load;
  logic snap_load;
  logic ft_load;
  logic [PHASE_W-1:0] load_count;
  logic [SFC_W-1:0] load_sfc;
  logic signed [DIFF_W-1:0] ft_raw;
  logic ft_fwd;
  logic ft_bwd;
  logic ft_nat;
  logic ft_first;
  logic strobe;
  logic record;

  assign ft_next = ft_last_r ? '0 : ft_count_r + 1'b1;

  // The SFC steps in two parts. The upper bits take their carry from a
  // registered flag of the low 32 bits, so no stage carries through 51 bits.
  assign ft_sfc_next = ft_last_r ? {
    ft_sfc_r[SFC_W-1:SFC_LOW_W] + (SFC_W - SFC_LOW_W)'(ft_low_full_r),
    ft_sfc_r[SFC_LOW_W-1:0] + 1'b1
  } : ft_sfc_r;

  assign sync_load = i_frame_sync && i_rx_sync;
  assign snap_load = load_r && !ft_locked_r && anchored_r && !sync_load;
  assign ft_load = sync_load || snap_load;
  assign load_count = sync_load ? '0 : load_count_r;
  assign load_sfc = sync_load ? i_sfc : load_sfc_r;

  // Load value minus the free-running next count, with the increment folded
  // into the subtraction
  assign ft_raw = ft_last_r ? $signed(
      {1'b0, load_count}
  ) : $signed(
      {1'b0, load_count}
  ) + $signed(
      ~{1'b0, ft_count_r}
  );
  assign ft_fwd = ft_raw < -FRAME_HALF;
  assign ft_bwd = ft_raw > FRAME_HALF;
  assign ft_nat = ft_last_r;
  assign ft_first = sync_load && ft_fresh_r;
  assign strobe = !skip_r && (ft_nat || (ft_load && ft_fwd) || ft_first);
  assign record = sync_load && rx_off_seen_r && !i_rx_off;

  // Actual minus nearest predicted frame start, one cycle after the frame sync
  logic record_r;
  logic [PHASE_W-1:0] record_count_r;
  logic signed [DIFF_W-1:0] record_signed;
  logic signed [DIFF_W-1:0] phase_err_short;

  assign record_signed = $signed({1'b0, record_count_r});
  assign phase_err_short = (record_count_r <= FRAME_HALF_U) ? record_signed
      : record_signed - FRAME_LEN_S;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ft_count_r <= '0;
      ft_sfc_r <= '0;
      ft_low_full_r <= 1'b0;
      ft_last_r <= 1'b0;
      ft_fresh_r <= 1'b1;
      ft_locked_r <= 1'b0;
      skip_r <= 1'b0;
      track_r <= 1'b0;
      frame_tick_r <= 1'b0;
      pred_start_r <= 1'b0;
      rx_off_seen_r <= 1'b0;
      record_r <= 1'b0;
      phase_err_valid_r <= 1'b0;
      phase_err_r <= '0;
    end else begin
      ft_count_r <= ft_load ? load_count : ft_next;
      ft_sfc_r   <= ft_load ? load_sfc : ft_sfc_next;
      if (ft_load) begin
        ft_low_full_r <= &load_sfc[SFC_LOW_W-1:0];
      end else if (ft_last_r) begin
        ft_low_full_r <= ft_sfc_r[SFC_LOW_W-1:0] == SFC_LOW_BEFORE_FULL;
      end
      ft_last_r <= (ft_load ? load_count : ft_next) == FRAME_LAST;
      skip_r <= (skip_r && !ft_nat && !(ft_load && ft_fwd)) || (ft_load && ft_bwd);
      if (strobe) begin
        ft_fresh_r <= 1'b0;
      end
      frame_tick_r <= strobe;
      pred_start_r <= strobe && track_r && !fault && !i_rx_sync;

      if (!i_rx_sync) begin
        ft_locked_r <= 1'b0;
      end else if (sync_load) begin
        ft_locked_r <= 1'b1;
      end

      if (fault_nxt) begin
        track_r <= 1'b0;
      end else if (ft_load) begin
        track_r <= 1'b1;
      end

      // Phase error at the first frame sync after a receiver-off interval
      record_r <= record && track_r && !fault;
      phase_err_valid_r <= record_r;
      if (record_r) begin
        phase_err_r <= unsigned'(ERR_W'(phase_err_short));
      end
      if (i_rx_off) begin
        rx_off_seen_r <= 1'b1;
      end else if (sync_load) begin
        rx_off_seen_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (record) begin
      record_count_r <= ft_next;
    end
  end

  // Outputs
  assign o_up = up_r;
  assign o_armed = armed_r;
  assign o_arm_busy = busy_r;
  assign o_timed_wake = timed_wake_r;
  assign o_tb_fault = fault;
  assign o_ev_osc_fault = ev_fault_r;
  assign o_local_time = time_r;
  assign o_frame_tick = frame_tick_r;
  assign o_pred_frame_start = pred_start_r;
  assign o_pred_sfc = ft_sfc_r;
  assign o_pred_valid = track_r && !fault;
  assign o_tick_valid = tick_valid_r;
  assign o_tick_stamp = tick_stamp_r;
  assign o_phase_err = phase_err_r;
  assign o_phase_err_valid = phase_err_valid_r;

  // Assertions
`ifndef SYNTHESIS
  a_armed_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(armed_r && busy_r));

  a_wake_after_arm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) timed_wake_r |-> $past(armed_r));

  a_wake_drops_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) timed_wake_r |-> !armed_r);

  a_arm_drops_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arm_req |=> !armed_r && busy_r);

  a_arm_needs_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_arm_valid |-> o_link);

  // Gray count seen one step at a time while the core is up
  a_count_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_link && $past(
      o_link
  ) |-> i_tick_count == count_seen_r || tick_inc);

  a_flag_after_confirm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      up_r
  ) |-> $past(
      !i_core_main_seen
  ));

  // Only a frame sync can load the timer before its first strobe, and a sync
  // load never skips
  a_fresh_sync_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ft_fresh_r |-> !snap_load && !skip_r);

  a_first_sync_strobes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ft_first |-> strobe);

  a_frame_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ft_count_r < FRAME_LEN);

  a_snap_sfc_inc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      snap_wrap_r |-> snap_sfc_inc_r == snap_sfc_r + 1'b1);

  a_sfc_low_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ft_low_full_r == &ft_sfc_r[SFC_LOW_W-1:0]);

  // Nothing from the core acts before our flag is up
  a_tick_after_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tick_valid_r |-> $past(up_r));

  a_quiet_before_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !up_r |-> !fault && !ev_fault_r
      && !o_arm_valid && !i_snap_valid);

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        o_armed,
        o_arm_busy,
        o_timed_wake,
        o_tb_fault,
        o_local_time,
        o_frame_tick,
        o_pred_frame_start,
        o_pred_sfc,
        o_pred_valid,
        o_tick_valid,
        o_tick_stamp,
        o_phase_err,
        o_phase_err_valid,
        o_ev_osc_fault,
        o_up,
        o_link,
        o_arm_valid
      }
  ));

  // The engine asks for an arm only while none is in progress here, and only
  // once our flag is up
  a_arm_req_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arm_req |-> (arm_state_r == ARM_IDLE) && !pend_r && !busy_r);

  a_arm_req_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arm_req |-> up_r);
`endif

endmodule
