// Drift estimator.
// We predict the stamp of every sleep tick by adding the ratio to the last
// prediction, and at each in-sync frame strobe we feed the error of the latest
// tick into a PI loop (Kp into the prediction, Ki into the ratio) with outlier
// rejection and a lock flag. After a receiver-off interval or a sync loss the
// prediction is reloaded from the latest stamp. After a receiver-off interval
// of at least 32 ticks the ratio also takes the interval's error divided by its
// ticks, with the main clock's drift while the receiver was off folded out
// against the frame grid.
module rbl_psm_estimator
  import rbl_psm_pkg::*;
#(
    parameter int FRAC_WIDTH = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [TIME_W-1:0] i_local_time,  // local time, one count per main cycle

    // Only the gain, outlier and lock fields are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input psm_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic              i_tick_valid,
    input logic [TIME_W-1:0] i_tick_stamp,
    input logic              i_frame_sync,
    input logic              i_rx_sync,
    input logic              i_rx_off,
    input logic              i_freeze,

    input logic i_ratio_load,
    // A build with fewer fraction bits drops the low bits of a loaded ratio.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [RATIO_SW_W-1:0] i_ratio_load_value,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [RATIO_INT_W+FRAC_WIDTH-1:0] o_ratio,
    output logic [            RATIO_SW_W-1:0] o_ratio_sw,
    output logic                              o_lock,
    output logic [                 ERR_W-1:0] o_err,
    output logic                              o_ev_outlier,
    output logic                              o_ev_reinit
);

  // Widths
  localparam int RATIO_W = RATIO_INT_W + FRAC_WIDTH;
  localparam int RATIO_HIGH_W = RATIO_INT_W + 2;
  localparam int HALF_TIME_W = TIME_W / 2;
  localparam int ALIGN = FRAC_WIDTH - GAIN_W;
  localparam int MUL_ERR_W = 17;
  localparam int PROD_W = MUL_ERR_W + GAIN_W;
  localparam int PROD_INT_W = PROD_W - GAIN_W;
  localparam int RUN_W = 8;
  localparam int TICKS_W = 24;
  localparam int GRID_W = TIME_W + 2;
  localparam int FOLD_W = 16;
  localparam int DIV_W = FOLD_W + FRAC_WIDTH;

  // Constants
  localparam logic [RATIO_W-1:0] RATIO_RESET = RATIO_NOMINAL_SW[RATIO_SW_W-1-:RATIO_W];
  localparam longint FRAME_LONG = longint'(FRAME_CYCLES);
  localparam longint WRAP_LONG = 64'd1 << TIME_W;
  localparam longint GRID_MIN = WRAP_LONG + (64'd1 << (ERR_W - 1));
  localparam logic [TICKS_W-1:0] DIV_FRAME = TICKS_W'(FRAME_CYCLES);
  localparam logic [TICKS_W-1:0] HALF_FRAME = TICKS_W'(FRAME_CYCLES / 2);
  localparam logic [TICKS_W-1:0] TICKS_MAX = '1;
  localparam logic [RUN_W-1:0] RUN_MAX = '1;

  // The interval error is off by a cycle or two even with an exact ratio
  // (stamp offsets and the rounding of e), and over N ticks one cycle moves
  // the ratio by 52.7/N ppm. Below 32 ticks we keep the ratio rather than take
  // that step, as repeated short wakes would otherwise walk it away.
  localparam logic [TICKS_W-1:0] CORRECT_MIN_TICKS = TICKS_W'(32);

  // One local-time wrap moves the frame grid back by 2^32 mod 77,760 cycles.
  // The grid offset is a whole number of frames that keeps the interval sum
  // positive for any stamp error and local-time difference.
  localparam logic [PHASE_W-1:0] WRAP_BACK = PHASE_W'(WRAP_LONG % FRAME_LONG);
  localparam logic [PHASE_W-1:0] WRAP_FORWARD = PHASE_W'(FRAME_CYCLES) - WRAP_BACK;
  localparam logic [GRID_W-1:0] GRID_OFFSET = GRID_W'((GRID_MIN + FRAME_LONG - 1) / FRAME_LONG
      * FRAME_LONG);

  typedef enum logic [3:0] {
    SEQ_IDLE,
    SEQ_ROUND,
    SEQ_MAGNITUDE,
    SEQ_CLASSIFY,
    SEQ_MUL_KP,
    SEQ_MUL_KI,
    SEQ_RELOAD,
    SEQ_GRID_SUM,
    SEQ_GRID_START,
    SEQ_GRID_DIV,
    SEQ_RATE_DIV,
    SEQ_DRAIN
  } seq_state_e;

  // Ratio and prediction of the latest tick (32.FRAC, wraps with local time)
  logic [RATIO_W-1:0] ratio_r;
  logic [TIME_W-1:0] pred_int_r;
  logic [FRAC_WIDTH-1:0] pred_frac_r;
  logic pred_zero_r;
  logic pred_round_r;
  logic [TIME_W-1:0] stamp_r;
  logic stamp_valid_r;

  // Restart and interval bookkeeping
  logic need_reload_r;
  logic was_off_r;
  logic ref_valid_r;
  logic [TICKS_W-1:0] ticks_since_r;
  logic ticks_full_r;
  logic ticks_enough_r;
  logic [TIME_W-1:0] take_time_r;
  logic time_high_r;
  logic [PHASE_W-1:0] wrap_shift_r;

  // Update sequencer
  seq_state_e state_r;
  logic reload_mode_r;
  logic correct_mode_r;
  logic [TIME_W-1:0] exact_int_r;
  logic [FRAC_WIDTH-1:0] exact_frac_inv_r;
  logic exact_carry_r;
  logic [HALF_TIME_W:0] exact_low_r;
  logic [HALF_TIME_W:0] rounded_low_r;
  logic [HALF_TIME_W-1:0] stamp_high_r;
  logic [HALF_TIME_W-1:0] pred_high_inv_r;
  logic [ERR_W-1:0] err_r;
  logic over_thresh_r;
  logic in_bound_r;
  logic [TICKS_W-1:0] corr_ticks_r;
  logic [PHASE_W-1:0] corr_shift_r;
  logic [GRID_W-1:0] grid_r;
  logic [GRID_W-1:0] grid_addend_r;
  logic fold_neg_r;
  logic [RUN_W-1:0] outlier_run_r;
  logic [RUN_W-1:0] lock_run_r;
  logic lock_r;
  logic ev_outlier_r;
  logic ev_reinit_r;

  // Prediction adder requests and pipeline
  logic seq_op_valid_r;
  logic [FRAC_WIDTH-1:0] seq_op_low_r;
  logic seq_op_carry_r;
  logic [TIME_W-1:0] seq_op_high_r;
  logic tick_pending_r;
  logic [TIME_W-1:0] tick_hold_r;
  logic pipe_busy_r;
  logic pipe_tick_r;
  logic [TIME_W-1:0] pipe_stamp_r;
  logic [FRAC_WIDTH-1:0] pipe_low_r;
  logic pipe_carry_r;
  logic [TIME_W-1:0] pipe_high_op_r;

  // Ratio adder pipeline
  logic ratio_busy_r;
  logic [FRAC_WIDTH-1:0] ratio_low_r;
  logic ratio_carry_r;
  logic [RATIO_HIGH_W-1:0] ratio_high_sum_r;
  logic [RATIO_HIGH_W-1:0] ratio_high_up_r;

  // Serial units
  logic mul_start;
  logic [GAIN_W-1:0] mul_gain;
  logic mul_busy;
  logic mul_done;
  logic [PROD_W-1:0] mul_product;
  logic div_start;
  logic [DIV_W-1:0] div_dividend;
  logic [TICKS_W-1:0] div_divisor;
  logic div_busy;
  logic div_done;
  logic [DIV_W-1:0] div_quotient;
  logic [TICKS_W-1:0] div_remainder;

  // Cycle decisions
  logic abort;
  logic take;
  logic tick_now;
  logic [TIME_W-1:0] tick_stamp_now;
  logic first_tick;
  logic issue_tick;
  logic issue_seq;
  logic tick_commit;
  logic seq_commit;
  logic pipe_seq;
  logic [FRAC_WIDTH:0] tick_sum;
  logic [FRAC_WIDTH:0] seq_sum;
  logic [ERR_W-1:0] err_folded;
  logic err_high;
  logic accept;
  logic [RUN_W-1:0] outlier_run_next;
  logic [RUN_W-1:0] lock_run_next;
  logic [PROD_INT_W-1:0] product_int;
  logic [FRAC_WIDTH-1:0] product_frac;
  logic time_wrap;
  logic [PHASE_W-1:0] wrap_shift_next;
  logic [TIME_W:0] take_delta;
  logic fold_big;
  logic [TICKS_W-1:0] fold_magnitude;
  logic [FOLD_W-1:0] rate_int;
  logic [FRAC_WIDTH-1:0] rate_frac;
  logic rate_ok;
  logic ratio_issue;
  logic [FRAC_WIDTH:0] product_low_sum;
  logic [FRAC_WIDTH:0] rate_low_sum;
  logic [RATIO_HIGH_W-1:0] ratio_issue_high;
  logic [RATIO_HIGH_W-1:0] ratio_issue_sum;
  logic [RATIO_HIGH_W-1:0] ratio_issue_up;
  logic [RATIO_HIGH_W-1:0] ratio_high_sum;

  // Freeze and load both end an update in progress
  assign abort = i_freeze || i_ratio_load;

  // Strobes taken while idle, others are dropped
  assign take = i_frame_sync && i_rx_sync && !i_rx_off && !abort && stamp_valid_r
      && state_r == SEQ_IDLE;

  // Product alignment to FRAC fraction bits
  assign product_int = mul_product[PROD_W-1:GAIN_W];
  assign product_frac = {mul_product[GAIN_W-1:0], {ALIGN{1'b0}}};

  // Prediction adder issue, ticks first
  assign tick_now = i_tick_valid || tick_pending_r;
  assign tick_stamp_now = tick_pending_r ? tick_hold_r : i_tick_stamp;
  assign issue_tick = tick_now && !pipe_busy_r;
  assign issue_seq = seq_op_valid_r && !tick_now && !pipe_busy_r && !abort;

  // Both first-half sums are formed, and the late tick only picks one
  assign tick_sum = {1'b0, pred_frac_r} + {1'b0, ratio_r[FRAC_WIDTH-1:0]};
  assign seq_sum = {1'b0, pred_frac_r} + {1'b0, seq_op_low_r} + (FRAC_WIDTH + 1)'(seq_op_carry_r);

  // The first tick after reset starts the prediction at its own stamp rather
  // than one ratio past the reset value. The prediction is still zero then, so
  // the stamp goes in as the upper addend.
  assign first_tick = !stamp_valid_r;

  // A correction in flight is dropped by an abort, a tick never is
  assign pipe_seq = pipe_busy_r && !pipe_tick_r;
  assign tick_commit = pipe_busy_r && pipe_tick_r;
  assign seq_commit = pipe_seq && !abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_pending_r <= 1'b0;
      pipe_busy_r <= 1'b0;
      pipe_tick_r <= 1'b0;
      pred_int_r <= '0;
      pred_frac_r <= '0;
      pred_zero_r <= 1'b1;
      pred_round_r <= 1'b1;
      stamp_r <= '0;
      stamp_valid_r <= 1'b0;
    end else begin
      tick_pending_r <= tick_now && pipe_busy_r;
      pipe_busy_r <= issue_tick || issue_seq;
      if (issue_tick || issue_seq) begin
        pipe_tick_r <= issue_tick;
      end

      // Second half, whole prediction written at once
      if (tick_commit || seq_commit) begin
        pred_int_r   <= pred_int_r + pipe_high_op_r + TIME_W'(pipe_carry_r);
        pred_frac_r  <= pipe_low_r;

        // Flags of the fraction, so that the error at a strobe needs no
        // compare ahead of its adders
        pred_zero_r  <= pipe_low_r == '0;
        pred_round_r <= !pipe_low_r[FRAC_WIDTH-1] || pipe_low_r[FRAC_WIDTH-2:0] == '0;
      end
      if (tick_commit) begin
        stamp_r <= pipe_stamp_r;
        stamp_valid_r <= 1'b1;
      end
    end
  end

  // First half of the prediction adder
  always_ff @(posedge i_clk) begin
    if (tick_now) begin
      tick_hold_r <= tick_stamp_now;
    end
    if (issue_tick || issue_seq) begin
      if (!tick_now) begin
        {pipe_carry_r, pipe_low_r} <= seq_sum;
        pipe_high_op_r <= seq_op_high_r;
      end else if (first_tick) begin
        {pipe_carry_r, pipe_low_r} <= '0;
        pipe_high_op_r <= tick_stamp_now;
      end else begin
        {pipe_carry_r, pipe_low_r} <= tick_sum;
        pipe_high_op_r <= TIME_W'(ratio_r[RATIO_W-1:FRAC_WIDTH]);
      end
      pipe_stamp_r <= tick_stamp_now;
    end
  end

  // Ratio adder. The first half forms the low sum and both upper sums, and
  // the second half picks one by the carry and saturates to the 15-bit
  // integer range. Only a load changes the ratio in between, and a load
  // discards the update anyway.
  assign ratio_high_sum = ratio_carry_r ? ratio_high_up_r : ratio_high_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ratio_r <= RATIO_RESET;
      ratio_busy_r <= 1'b0;
    end else begin
      ratio_busy_r <= ratio_issue;
      if (i_ratio_load) begin
        ratio_r <= i_ratio_load_value[RATIO_SW_W-1-:RATIO_W];
      end else if (ratio_busy_r && !i_freeze) begin
        if (ratio_high_sum[RATIO_HIGH_W-1]) begin
          ratio_r <= '0;
        end else if (ratio_high_sum[RATIO_INT_W]) begin
          ratio_r <= '1;
        end else begin
          ratio_r <= {ratio_high_sum[RATIO_INT_W-1:0], ratio_low_r};
        end
      end
    end
  end

  assign ratio_issue_sum = {2'b00, ratio_r[RATIO_W-1:FRAC_WIDTH]} + ratio_issue_high;
  assign ratio_issue_up = {2'b00, ratio_r[RATIO_W-1:FRAC_WIDTH]} + ratio_issue_high
      + RATIO_HIGH_W'(1);

  always_ff @(posedge i_clk) begin
    if (ratio_issue) begin
      {ratio_carry_r, ratio_low_r} <= state_r == SEQ_RATE_DIV ? rate_low_sum : product_low_sum;
      ratio_high_sum_r <= ratio_issue_sum;
      ratio_high_up_r <= ratio_issue_up;
    end
  end

  // Local-time wraps since the last strobe taken, kept as the frame grid
  // shift they cause. We see a wrap as the top bit falling, so local time must
  // advance by less than 2^31 per cycle.
  assign time_wrap = time_high_r && !i_local_time[TIME_W-1];

  always_comb begin
    wrap_shift_next = wrap_shift_r;
    if (time_wrap) begin
      wrap_shift_next = wrap_shift_r >= WRAP_BACK ? wrap_shift_r - WRAP_BACK
          : wrap_shift_r + WRAP_FORWARD;
    end
  end

  // Restart flags, ticks and wraps since the last strobe taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      need_reload_r <= 1'b1;
      was_off_r <= 1'b0;
      ref_valid_r <= 1'b0;
      ticks_since_r <= '0;
      ticks_full_r <= 1'b0;
      ticks_enough_r <= 1'b0;
      time_high_r <= 1'b0;
      wrap_shift_r <= '0;
    end else begin
      if (!i_rx_sync || i_rx_off || abort) begin
        need_reload_r <= 1'b1;
      end else if (take) begin
        need_reload_r <= 1'b0;
      end

      if (i_rx_off) begin
        was_off_r <= 1'b1;
      end else if (take && need_reload_r) begin
        was_off_r <= 1'b0;
      end

      if (abort) begin
        ref_valid_r <= 1'b0;
      end else if (take) begin
        ref_valid_r <= 1'b1;
      end

      if (take) begin
        ticks_since_r  <= TICKS_W'(tick_commit);
        ticks_full_r   <= 1'b0;
        ticks_enough_r <= 1'b0;
      end else if (tick_commit && !ticks_full_r) begin
        ticks_since_r <= ticks_since_r + 1'b1;
        ticks_full_r  <= ticks_since_r == TICKS_MAX - 1'b1;
        if (ticks_since_r == CORRECT_MIN_TICKS - 1'b1) begin
          ticks_enough_r <= 1'b1;
        end
      end

      time_high_r <= i_local_time[TIME_W-1];
      if (take) begin
        wrap_shift_r <= '0;
      end else begin
        wrap_shift_r <= wrap_shift_next;
      end
    end
  end

  // Error classification. A negative error folds to its magnitude less one,
  // which spares the negation: |e| > T is ~e >= T, and |e| <= B is ~e < B.
  assign err_folded = err_r[ERR_W-1] ? ~err_r : err_r;
  assign err_high = err_folded[ERR_W-1:16] != '0;
  assign outlier_run_next = outlier_run_r + 1'b1;
  assign lock_run_next = lock_run_r == RUN_MAX ? RUN_MAX : lock_run_r + 1'b1;

  // Interval error folded onto the frame grid, so main-clock drift while the
  // receiver was off drops out and only the ratio error is left. The sum is
  // never negative, so a remainder from half a frame up is a negative error.
  assign fold_big = div_remainder >= HALF_FRAME;
  assign fold_magnitude = fold_big ? DIV_FRAME - div_remainder : div_remainder;

  // Rate correction, skipped above the outlier threshold per tick
  assign rate_int = div_quotient[DIV_W-1:FRAC_WIDTH];
  assign rate_frac = div_quotient[FRAC_WIDTH-1:0];
  assign rate_ok = rate_int < i_cfg.outlier_thresh
      || (rate_int == i_cfg.outlier_thresh && rate_frac == '0);

  // Serial unit and ratio adder requests
  assign accept = state_r == SEQ_CLASSIFY && !reload_mode_r && !over_thresh_r;
  assign mul_start = !abort && (accept || (state_r == SEQ_MUL_KP && mul_done));
  assign mul_gain = state_r == SEQ_MUL_KP ? i_cfg.ki : i_cfg.kp;

  assign div_start = !abort && (state_r == SEQ_GRID_START || (state_r == SEQ_GRID_DIV && div_done));
  assign div_dividend = state_r == SEQ_GRID_DIV ? {FOLD_W'(fold_magnitude), {FRAC_WIDTH{1'b0}}}
      : DIV_W'(grid_r);
  assign div_divisor = state_r == SEQ_GRID_DIV ? corr_ticks_r : DIV_FRAME;

  assign ratio_issue = !abort && ((state_r == SEQ_MUL_KI && mul_done)
      || (state_r == SEQ_RATE_DIV && div_done && rate_ok));

  assign product_low_sum = {1'b0, ratio_r[FRAC_WIDTH-1:0]} + {1'b0, product_frac};
  assign rate_low_sum = {1'b0, ratio_r[FRAC_WIDTH-1:0]}
      + {1'b0, fold_neg_r ? ~rate_frac : rate_frac} + (FRAC_WIDTH + 1)'(fold_neg_r);

  always_comb begin
    if (state_r == SEQ_RATE_DIV) begin
      ratio_issue_high = fold_neg_r ? ~RATIO_HIGH_W'(rate_int) : RATIO_HIGH_W'(rate_int);
    end else begin
      ratio_issue_high = product_int;
    end
  end

  // Update sequencer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SEQ_IDLE;
      seq_op_valid_r <= 1'b0;
      err_r <= '0;
      outlier_run_r <= '0;
      lock_run_r <= '0;
      lock_r <= 1'b0;
      ev_outlier_r <= 1'b0;
      ev_reinit_r <= 1'b0;
    end else begin
      ev_outlier_r <= 1'b0;
      ev_reinit_r  <= 1'b0;
      if (issue_seq) begin
        seq_op_valid_r <= 1'b0;
      end

      if (abort) begin
        state_r <= SEQ_IDLE;
        seq_op_valid_r <= 1'b0;
        outlier_run_r <= '0;
        lock_run_r <= '0;
        lock_r <= 1'b0;
      end else begin
        case (state_r)
          SEQ_IDLE: begin
            if (take) begin
              state_r <= SEQ_ROUND;
            end
          end

          // Round half up from the exact error
          SEQ_ROUND: begin
            err_r <= {
              stamp_high_r + pred_high_inv_r + HALF_TIME_W'(rounded_low_r[HALF_TIME_W]),
              rounded_low_r[HALF_TIME_W-1:0]
            };
            state_r <= SEQ_MAGNITUDE;
          end

          SEQ_MAGNITUDE: begin
            state_r <= SEQ_CLASSIFY;
          end

          SEQ_CLASSIFY: begin
            if (reload_mode_r) begin
              outlier_run_r <= '0;
              lock_run_r <= '0;
              state_r <= SEQ_RELOAD;
            end else if (over_thresh_r) begin
              ev_outlier_r <= 1'b1;
              lock_run_r   <= '0;
              if (outlier_run_next >= i_cfg.outlier_run) begin
                ev_reinit_r <= 1'b1;
                outlier_run_r <= '0;
                lock_r <= 1'b0;
                state_r <= SEQ_RELOAD;
              end else begin
                outlier_run_r <= outlier_run_next;
                state_r <= SEQ_IDLE;
              end
            end else begin
              outlier_run_r <= '0;
              if (in_bound_r) begin
                lock_run_r <= lock_run_next;
                if (lock_run_next >= i_cfg.lock_run) begin
                  lock_r <= 1'b1;
                end
              end else begin
                lock_run_r <= '0;
              end
              state_r <= SEQ_MUL_KP;
            end
          end

          // Kp into the prediction, then Ki into the ratio
          SEQ_MUL_KP: begin
            if (mul_done) begin
              seq_op_valid_r <= 1'b1;
              seq_op_low_r <= product_frac;
              seq_op_carry_r <= 1'b0;
              seq_op_high_r <= {{(TIME_W - PROD_INT_W) {product_int[PROD_INT_W-1]}}, product_int};
              state_r <= SEQ_MUL_KI;
            end
          end

          SEQ_MUL_KI: begin
            if (mul_done) begin
              state_r <= SEQ_DRAIN;
            end
          end

          // Reload from the latest stamp by adding the exact error
          SEQ_RELOAD: begin
            seq_op_valid_r <= 1'b1;
            seq_op_low_r <= exact_frac_inv_r;
            seq_op_carry_r <= exact_carry_r;
            seq_op_high_r <= exact_int_r;
            state_r <= correct_mode_r ? SEQ_GRID_SUM : SEQ_DRAIN;
          end

          SEQ_GRID_SUM: begin
            state_r <= SEQ_GRID_START;
          end

          SEQ_GRID_START: begin
            state_r <= SEQ_GRID_DIV;
          end

          SEQ_GRID_DIV: begin
            if (div_done) begin
              state_r <= SEQ_RATE_DIV;
            end
          end

          SEQ_RATE_DIV: begin
            if (div_done) begin
              state_r <= SEQ_DRAIN;
            end
          end

          // Leave once both adders have written back
          SEQ_DRAIN: begin
            if (!seq_op_valid_r && !pipe_seq && !ratio_busy_r) begin
              state_r <= SEQ_IDLE;
            end
          end

          default: state_r <= SEQ_IDLE;
        endcase
      end
    end
  end

  // Mode of the update, and the signs along the correction path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reload_mode_r <= 1'b0;
      correct_mode_r <= 1'b0;
      fold_neg_r <= 1'b0;
    end else begin
      if (take) begin
        reload_mode_r <= need_reload_r;
        correct_mode_r <= need_reload_r && was_off_r && ref_valid_r && ticks_enough_r
            && !ticks_full_r;
      end
      if (state_r == SEQ_GRID_DIV && div_done) begin
        fold_neg_r <= fold_big;
      end
    end
  end

  // Exact error of the latest tick, as the stamp minus the prediction. The
  // fraction is kept as the complement of the prediction's, with a carry that
  // the prediction adder adds back on a reload. The integer part is added in
  // halves, the low one at the strobe and the high one in the next cycle, and
  // the rounded error is the same sum with the round-up flag as its carry.
  always_ff @(posedge i_clk) begin
    if (take) begin
      exact_low_r <= {1'b0, stamp_r[HALF_TIME_W-1:0]} + {1'b0, ~pred_int_r[HALF_TIME_W-1:0]}
          + (HALF_TIME_W + 1)'(pred_zero_r);
      rounded_low_r <= {1'b0, stamp_r[HALF_TIME_W-1:0]} + {1'b0, ~pred_int_r[HALF_TIME_W-1:0]}
          + (HALF_TIME_W + 1)'(pred_round_r);
      stamp_high_r <= stamp_r[TIME_W-1:HALF_TIME_W];
      pred_high_inv_r <= ~pred_int_r[TIME_W-1:HALF_TIME_W];
      exact_frac_inv_r <= pred_zero_r ? '0 : ~pred_frac_r;
      exact_carry_r <= !pred_zero_r;
      corr_ticks_r <= ticks_since_r;
      corr_shift_r <= wrap_shift_next;
      take_time_r <= i_local_time;
    end
    if (state_r == SEQ_ROUND) begin
      exact_int_r <= {
        stamp_high_r + pred_high_inv_r + HALF_TIME_W'(exact_low_r[HALF_TIME_W]),
        exact_low_r[HALF_TIME_W-1:0]
      };
    end
    if (state_r == SEQ_MAGNITUDE) begin
      over_thresh_r <= err_high || (err_r[ERR_W-1] ? err_folded[15:0] >= i_cfg.outlier_thresh
          : err_folded[15:0] > i_cfg.outlier_thresh);
      in_bound_r <= !err_high && (err_r[ERR_W-1] ? err_folded[15:0] < i_cfg.lock_bound
          : err_folded[15:0] <= i_cfg.lock_bound);
    end
  end

  // Interval sum on the frame grid, one add per cycle: the local time from
  // the last strobe taken to this one goes in negated, then the offset, the
  // wrap shift and the error. Only a wake correction reads it.
  assign take_delta = {1'b0, take_time_r} - {1'b0, i_local_time};

  // The addend is registered one state ahead of its add
  always_ff @(posedge i_clk) begin
    case (state_r)
      SEQ_IDLE:  grid_addend_r <= GRID_OFFSET;
      SEQ_ROUND: grid_addend_r <= GRID_W'(corr_shift_r);
      default:   grid_addend_r <= {{(GRID_W - ERR_W) {err_r[ERR_W-1]}}, err_r};
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      grid_r <= {take_delta[TIME_W], take_delta};
    end else if (state_r == SEQ_ROUND || state_r == SEQ_MAGNITUDE || state_r == SEQ_GRID_SUM) begin
      grid_r <= grid_r + grid_addend_r;
    end
  end

  rbl_psm_serial_mult #(
      .A_W(MUL_ERR_W),
      .B_W(GAIN_W)
  ) u_mult (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (mul_start),
      .i_abort  (abort),
      .i_a      (err_r[MUL_ERR_W-1:0]),
      .i_b      (mul_gain),
      .o_busy   (mul_busy),
      .o_done   (mul_done),
      .o_product(mul_product)
  );

  rbl_psm_serial_div #(
      .DIVIDEND_W(DIV_W),
      .DIVISOR_W (TICKS_W)
  ) u_div (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (div_start),
      .i_abort    (abort),
      .i_dividend (div_dividend),
      .i_divisor  (div_divisor),
      .o_busy     (div_busy),
      .o_done     (div_done),
      .o_quotient (div_quotient),
      .o_remainder(div_remainder)
  );

  // Outputs
  assign o_ratio = ratio_r;
  assign o_ratio_sw = {ratio_r, {(RATIO_SW_FRAC_W - FRAC_WIDTH) {1'b0}}};
  assign o_lock = lock_r;
  assign o_err = err_r;
  assign o_ev_outlier = ev_outlier_r;
  assign o_ev_reinit = ev_reinit_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  initial begin
    assert (FRAC_WIDTH >= 24 && FRAC_WIDTH <= RATIO_SW_FRAC_W)
    else $error("FRAC_WIDTH out of range");
    assert (PROD_INT_W == RATIO_HIGH_W)
    else $error("product integer part and ratio adder differ in width");
    assert (GRID_W <= DIV_W)
    else $error("interval sum wider than the divider");
  end

  // Lock clears on freeze and on ratio load
  a_lock_freeze :
  assert property (i_freeze |=> !o_lock);

  a_lock_load :
  assert property (i_ratio_load |=> !o_lock);

  // Lock rises only on an accepted update
  a_lock_rise :
  assert property ($rose(o_lock) |-> $past(accept));

  // Frozen: no ratio or error update, no events, the prediction moves only by ticks
  a_freeze_ratio :
  assert property (i_freeze && !i_ratio_load |=> $stable(o_ratio));

  a_freeze_err :
  assert property (i_freeze |=> $stable(o_err));

  a_freeze_events :
  assert property (i_freeze |=> !o_ev_outlier && !o_ev_reinit);

  a_freeze_prediction :
  assert property (i_freeze && !tick_commit |=> $stable({pred_int_r, pred_frac_r}));

  // The ratio changes only by a load or the ratio adder
  a_ratio_source :
  assert property (!i_ratio_load && !ratio_busy_r |=> $stable(o_ratio));

  // A load wins over an update in flight
  a_load_wins :
  assert property (i_ratio_load |=> o_ratio == i_ratio_load_value[RATIO_SW_W-1-:RATIO_W]);

  // A re-initialization is also a rejected sample
  a_reinit_outlier :
  assert property (o_ev_reinit |-> o_ev_outlier);

  // The first tick after reset sets the prediction to its stamp
  a_first_tick_stamp :
  assert property (tick_commit && !stamp_valid_r |=> pred_int_r == stamp_r && pred_frac_r == '0);

  // Every tick reaches the prediction within three cycles
  a_tick_applied :
  assert property (i_tick_valid |-> ##[1:3] tick_commit);

  // The fraction flags follow the prediction
  localparam logic [FRAC_WIDTH-1:0] FRAC_HALF = {1'b1, {(FRAC_WIDTH - 1) {1'b0}}};

  a_pred_flags :
  assert property (pred_zero_r == (pred_frac_r == '0) && pred_round_r == (pred_frac_r <= FRAC_HALF));

  // Ticks come a sleep period apart, so at most one ever waits
  a_tick_single :
  assert property (i_tick_valid |-> !tick_pending_r);

  // Serial units start only when idle
  a_mul_idle :
  assert property (mul_start |-> !mul_busy);

  a_div_idle :
  assert property (div_start |-> !div_busy);

  // An accepted error fits the multiplier
  a_mul_range :
  assert property (mul_start |-> err_r[ERR_W-1:MUL_ERR_W-1] == '0 || err_r[ERR_W-1:MUL_ERR_W-1] == '1);

  // The wrap shift is a frame phase
  a_wrap_shift_range :
  assert property (wrap_shift_r < PHASE_W'(FRAME_CYCLES));

  // A folded interval error stays within half a frame
  a_fold_range :
  assert property (state_r == SEQ_GRID_DIV && div_done |-> fold_magnitude <= HALF_FRAME);

  // The threshold flag follows the tick count
  a_ticks_enough :
  assert property (ticks_enough_r == (ticks_since_r >= CORRECT_MIN_TICKS));

  // The rate divide runs only over an interval long enough to correct from
  a_correct_min_ticks :
  assert property (div_start && state_r == SEQ_GRID_DIV |-> div_divisor >= CORRECT_MIN_TICKS);

  // A reload without a correction leaves the ratio as it was
  logic plain_reload;
  assign plain_reload = reload_mode_r && !correct_mode_r && state_r != SEQ_IDLE;

  a_plain_reload_ratio :
  assert property (plain_reload && !i_ratio_load |=> $stable(o_ratio));

  // No strobe is taken before the last update has written back
  a_take_quiet :
  assert property (take |-> !seq_op_valid_r && !pipe_seq && !ratio_busy_r);
`endif

endmodule
