// Sleep timebase core, the only logic on the always-on sleep clock.
// Every tick we advance the tick counter, move the predicted frame position
// (SFC and 17.FRAC phase) on by the ratio, and count the armed early-wake
// point down by the same amount. An arm refers to a tick the main side has
// already stamped, so we owe a few steps on arrival and catch up at two steps a
// tick. The comparator adds the steps still owed, so the wake is never late
// for the catch-up. From each arm until the receiver regains sync we offer a
// snapshot of the position about every four ticks.
module rbl_psm_timebase_core
  import rbl_psm_pkg::*;
#(
    parameter int FRAC_WIDTH = 32,
    parameter int WAKE_W = 33
) (
    input logic i_clk,   // sleep clock
    input logic i_rst_n, // sleep reset, synchronous, active low

    // Out-of-reset flags
    output logic o_up,  // core out of reset, registered
    input logic i_main_up,  // main out-of-reset flag, synchronized
    output logic o_main_seen,  // main flag as seen here, low once disarmed for a main reset
    input logic i_rx_sync,  // receiver sync, synchronized

    // Arm transfer from the crossing
    input logic i_arm_valid,  // one cycle per transfer, payload valid with it
    input logic i_arm_wake_en,  // arm the comparator, low for an anchor alone
    input logic [WAKE_W-1:0] i_arm_wake,  // early-wake point, cycles after the reference tick
    input logic [TICK_W-1:0] i_arm_tick,  // reference tick, binary
    input logic i_arm_anchor_valid,  // load SFC, phase and ratio below
    input logic [SFC_W-1:0] i_arm_sfc,  // SFC at the reference tick
    input logic [PHASE_W+FRAC_WIDTH-1:0] i_arm_phase,  // phase at the reference tick, 17.FRAC
    input logic [RATIO_INT_W+FRAC_WIDTH-1:0] i_arm_ratio,  // cycles per tick, 15.FRAC

    // Snapshot to the crossing
    output logic o_snap_valid,  // offered, taken at an edge with ready
    input logic i_snap_ready,  // crossing free
    output logic [TICK_W-1:0] o_snap_tick,  // tick count, binary
    output logic [SFC_W-1:0] o_snap_sfc,  // SFC at that tick
    output logic [PHASE_W+FRAC_WIDTH-1:0] o_snap_phase,  // phase at that tick, 17.FRAC

    // Tick count and timed wake
    output logic [TICK_W-1:0] o_tick_gray,  // tick count, Gray, registered
    output logic o_wake  // early-wake point reached, held until the next arm
);

  localparam int PHASE_FW = PHASE_W + FRAC_WIDTH;
  localparam int RATIO_W = RATIO_INT_W + FRAC_WIDTH;
  localparam int REM_W = WAKE_W + FRAC_WIDTH + 1;
  localparam int SNAP_GAP = 4;
  localparam int SNAP_CNT_W = $clog2(SNAP_GAP);
  localparam int OWED_W = 3;
  localparam int OWED_CYC_W = RATIO_W + OWED_W;
  localparam logic [TICK_W-1:0] OWED_REACH = TICK_W'((1 << OWED_W) - 1);

  localparam logic [PHASE_FW-1:0] FRAME_FX = PHASE_FW'(FRAME_CYCLES) << FRAC_WIDTH;
  localparam logic [RATIO_SW_W-1:0] RATIO_RESET_SW = RATIO_NOMINAL_SW >> (RATIO_SW_FRAC_W - FRAC_WIDTH);
  localparam logic [RATIO_W-1:0] RATIO_RESET = RATIO_RESET_SW[RATIO_W-1:0];

  typedef struct packed {
    logic [SFC_W-1:0]    sfc;
    logic [PHASE_FW-1:0] phase;
  } position_t;

  // One tick of the predicted frame position. The ratio is below one frame,
  // so the phase wraps at most once and 17 integer bits hold the sum.
  function automatic position_t advance(position_t p, logic [RATIO_W-1:0] ratio);
    position_t q;
    logic [PHASE_FW-1:0] sum;
    sum = p.phase + PHASE_FW'(ratio);
    q   = p;
    if (sum >= FRAME_FX) begin
      q.phase = sum - FRAME_FX;
      q.sfc   = p.sfc + 1'b1;
    end else begin
      q.phase = sum;
    end
    return q;
  endfunction

  // Steps owed at this edge, at most two are taken
  function automatic logic [1:0] steps_of(logic [TICK_W-1:0] owed);
    if (owed == '0) return 2'd0;
    if (owed == TICK_W'(1'b1)) return 2'd1;
    return 2'd2;
  endfunction

  // State
  logic up_r;
  logic main_seen_r;
  logic [TICK_W-1:0] count_r;
  logic [TICK_W-1:0] gray_r;
  position_t pos_r;
  logic [RATIO_W-1:0] ratio_r;
  logic [TICK_W-1:0] pos_owe_r;
  logic signed [REM_W-1:0] rem_r;
  logic [TICK_W-1:0] rem_owe_r;
  logic armed_r;
  logic wake_r;
  logic snap_active_r;
  logic rx_low_seen_r;
  logic [SNAP_CNT_W-1:0] snap_wait_r;

  logic [TICK_W-1:0] count_nxt;
  logic [TICK_W-1:0] lag;
  logic [RATIO_W-1:0] ratio_use;
  logic pos_load;
  position_t pos_base;
  position_t pos_one;
  position_t pos_two;
  position_t pos_nxt;
  logic [TICK_W-1:0] pos_owed;
  logic [1:0] pos_steps;
  logic rem_load;
  logic signed [REM_W-1:0] rem_base;
  logic signed [REM_W-1:0] rem_one;
  logic signed [REM_W-1:0] rem_two;
  logic signed [REM_W-1:0] rem_nxt;
  logic [TICK_W-1:0] rem_owed;
  logic [1:0] rem_steps;
  logic [TICK_W-1:0] rem_left;
  logic [OWED_W-1:0] rem_left_near;
  logic [OWED_CYC_W-1:0] ratio_wide;
  logic [OWED_CYC_W-1:0] rem_left_cycles;
  logic fire;
  logic snap_take;

  // Tick counter
  assign count_nxt = count_r + 1'b1;

  // Arm arrival: the reference tick lies behind the tick this edge starts
  assign lag = count_nxt - i_arm_tick;
  assign ratio_use = (i_arm_valid && i_arm_anchor_valid) ? i_arm_ratio : ratio_r;

  // Predicted position
  assign pos_load = i_arm_valid && i_arm_anchor_valid;
  assign pos_base = pos_load ? position_t'({i_arm_sfc, i_arm_phase}) : pos_r;
  assign pos_owed = pos_load ? lag : pos_owe_r + 1'b1;
  assign pos_steps = steps_of(pos_owed);
  assign pos_one = advance(pos_base, ratio_use);
  assign pos_two = advance(pos_one, ratio_use);

  always_comb begin
    case (pos_steps)
      2'd0: pos_nxt = pos_base;
      2'd1: pos_nxt = pos_one;
      default: pos_nxt = pos_two;
    endcase
  end

  // Cycles left to the early-wake point
  assign rem_load  = i_arm_valid && i_arm_wake_en;
  assign rem_base  = rem_load ? $signed(REM_W'({i_arm_wake, {FRAC_WIDTH{1'b0}}})) : rem_r;
  assign rem_owed  = rem_load ? lag : (armed_r ? rem_owe_r + 1'b1 : '0);
  assign rem_steps = steps_of(rem_owed);
  assign rem_one   = rem_base - $signed(REM_W'(ratio_use));
  assign rem_two   = rem_one - $signed(REM_W'(ratio_use));

  always_comb begin
    case (rem_steps)
      2'd0: rem_nxt = rem_base;
      2'd1: rem_nxt = rem_one;
      default: rem_nxt = rem_two;
    endcase
  end

  // Steps still owed after this edge, in cycles
  assign rem_left = rem_owed - TICK_W'(rem_steps);
  assign rem_left_near = (rem_left > OWED_REACH) ? OWED_REACH[OWED_W-1:0] : rem_left[OWED_W-1:0];
  assign ratio_wide = OWED_CYC_W'(ratio_use);
  assign rem_left_cycles = (rem_left_near[0] ? ratio_wide : '0)
      + (rem_left_near[1] ? ratio_wide << 1 : '0) + (rem_left_near[2] ? ratio_wide << 2 : '0);

  // One-shot comparator on the cycles left once every owed step is taken. It
  // looks only from the edge after the arm lands, so the main side always sees
  // the arm acknowledged before its wake. An arm lands at most six ticks after
  // its reference, so at most three steps are owed when it first looks. Past
  // seven owed steps the product is held at seven, which can make the wake
  // late but never early.
  assign fire = armed_r && (rem_nxt <= $signed(REM_W'(rem_left_cycles)));

  // Snapshot offer
  assign o_snap_valid = snap_active_r && main_seen_r && (pos_owe_r == '0) && (snap_wait_r == '0);
  assign snap_take = o_snap_valid && i_snap_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_r <= 1'b0;
      main_seen_r <= 1'b0;
      count_r <= '0;
      gray_r <= '0;
      pos_r <= '0;
      ratio_r <= RATIO_RESET;
      pos_owe_r <= '0;
      rem_r <= '0;
      rem_owe_r <= '0;
      armed_r <= 1'b0;
      wake_r <= 1'b0;
      snap_active_r <= 1'b0;
      rx_low_seen_r <= 1'b0;
      snap_wait_r <= '0;
    end else begin
      up_r <= 1'b1;
      main_seen_r <= i_main_up;

      // Ticks
      count_r <= count_nxt;
      gray_r <= count_nxt ^ (count_nxt >> 1);

      // Prediction and catch-up
      ratio_r <= ratio_use;
      pos_r <= pos_nxt;
      pos_owe_r <= pos_owed - TICK_W'(pos_steps);
      rem_r <= rem_nxt;
      rem_owe_r <= rem_left;

      // Comparator
      if (!i_main_up) begin
        armed_r <= 1'b0;
        wake_r  <= 1'b0;
      end else if (i_arm_valid) begin
        armed_r <= i_arm_wake_en;
        wake_r  <= 1'b0;
      end else if (fire) begin
        armed_r <= 1'b0;
        wake_r  <= 1'b1;
      end

      // Snapshots until the receiver regains sync
      if (!i_main_up) begin
        snap_active_r <= 1'b0;
      end else if (i_arm_valid && i_arm_wake_en) begin
        snap_active_r <= 1'b1;
        rx_low_seen_r <= 1'b0;
        snap_wait_r   <= '0;
      end else begin
        if (!i_rx_sync) begin
          rx_low_seen_r <= 1'b1;
        end else if (rx_low_seen_r) begin
          snap_active_r <= 1'b0;
        end
        if (snap_take) begin
          snap_wait_r <= SNAP_CNT_W'(SNAP_GAP - 1);
        end else if (snap_wait_r != '0) begin
          snap_wait_r <= snap_wait_r - 1'b1;
        end
      end
    end
  end

  assign o_up = up_r;
  assign o_main_seen = main_seen_r;
  assign o_tick_gray = gray_r;
  assign o_wake = wake_r;
  assign o_snap_tick = count_r;
  assign o_snap_sfc = pos_r.sfc;
  assign o_snap_phase = pos_r.phase;

  // Assertions
`ifndef SYNTHESIS
  property p_gray_one_bit;
    @(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> $countones(
        gray_r ^ $past(gray_r)
    ) <= 1;
  endproperty
  a_gray_one_bit :
  assert property (p_gray_one_bit);

  a_arm_needs_main :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arm_valid |-> i_main_up);

  a_wake_after_arm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(wake_r) |-> $past(armed_r));

  a_wake_one_shot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wake_r |-> !armed_r);

  a_phase_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pos_r.phase < FRAME_FX);

  a_owed_in_reach :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      armed_r && !i_arm_valid |-> rem_left <= OWED_REACH);

  a_snap_caught_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_snap_valid |-> pos_owe_r == '0);
`endif

endmodule
