// Power-state engine. One state register walks the ten power states, with one
// timer for hold, aware and listen and another for the low-power period. Inputs
// act in the cycle they arrive, so a wake cause moves the state at the next edge
// and the target decoded from it reaches the sequencer's request flop one edge
// later. A receiver-off state is entered only on an arm that the current visit
// of the arming state asked for itself.
module rbl_psm_engine
  import rbl_psm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_frame_tick,
    // Only the enable, mode and timer fields of the configuration are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input psm_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Wake sources
    input logic i_traffic,
    input logic i_forced,
    input logic i_sw_wake,
    input logic i_timed_wake,
    input logic i_tb_fault,

    // Negotiation
    input  logic      [NUM_MODES-1:0] i_allow_mask,
    input  logic                      i_acked,
    input  req_type_e                 i_acked_type,
    input  logic                      i_req_fail,
    input  req_type_e                 i_fail_type,
    output logic                      o_send_valid,
    output req_type_e                 o_send_type,

    // Grants and estimator
    input logic i_burst,
    input logic i_grant_hold,
    input logic i_est_lock,

    // Timebase arming
    input  logic                i_armed,
    input  logic                i_arm_busy,
    output logic                o_arm_req,
    output logic [FRAMES_W-1:0] o_arm_frames,

    // State and events
    output psm_state_e        o_state,
    output pwr_target_e       o_target,
    output logic              o_tx_allowed,
    output logic              o_rx_off,
    output wake_cause_e       o_cause,
    output logic        [4:0] o_ev_wake,
    output logic        [2:0] o_ev_entry
);

  localparam logic [FRAMES_W-1:0] ONE_FRAME = 1;

  localparam int EV_WAKE_W = 5;
  localparam int EV_FORCED = 0;
  localparam int EV_REMOTE = 1;
  localparam int EV_TRAFFIC = 2;
  localparam int EV_SOFTWARE = 3;
  localparam int EV_TIMEBASE = 4;

  // Registers
  logic first_cycle_r;
  psm_state_e state_r;
  psm_state_e state_nxt;
  logic [FRAMES_W-1:0] state_timer_r;
  logic [FRAMES_W-1:0] state_timer_nxt;
  logic [FRAMES_W-1:0] lowpower_timer_r;
  logic [FRAMES_W-1:0] lowpower_timer_nxt;
  logic send_valid_r;
  logic send_valid_nxt;
  req_type_e send_type_r;
  req_type_e send_type_nxt;
  logic arm_req_r;
  logic arm_own_r;
  logic arm_own_nxt;
  logic [FRAMES_W-1:0] arm_frames_r;
  wake_cause_e cause_r;
  wake_cause_e cause_nxt;
  logic [EV_WAKE_W-1:0] ev_wake_r;
  logic [EV_WAKE_W-1:0] ev_wake_nxt;
  logic [NUM_MODES-1:0] ev_entry_r;
  logic [NUM_MODES-1:0] ev_entry_nxt;

  // Timer expiry
  // A timer expires in the cycle of its N-th frame strobe, or at once for N = 0.
  function automatic logic timer_done(logic [FRAMES_W-1:0] count, logic tick);
    return (count == '0) || ((count == ONE_FRAME) && tick);
  endfunction

  // The hold time register is in reset with us, so the state timer loads the
  // hold time in the first cycle after reset rather than at the reset edge. The
  // expiry check reads the hold time directly in that cycle.
  logic [FRAMES_W-1:0] state_timer;
  logic state_timer_done;
  logic lowpower_timer_done;

  assign state_timer = first_cycle_r ? i_cfg.t_hold : state_timer_r;
  assign state_timer_done = timer_done(state_timer, i_frame_tick);
  assign lowpower_timer_done = timer_done(lowpower_timer_r, i_frame_tick);

  // Mode of the current state
  logic in_doze;
  logic in_cyclic;
  logic in_watch;
  logic in_saving;
  psm_mode_e state_mode;
  req_type_e state_req;

  assign in_doze = (state_r == ST_DOZE_AWARE) || (state_r == ST_DOZE);
  assign in_cyclic = (state_r == ST_SLEEP_AWARE) || (state_r == ST_ASLEEP)
      || (state_r == ST_LISTEN);
  assign in_watch = (state_r == ST_WATCH_AWARE) || (state_r == ST_WATCH_OFF)
      || (state_r == ST_WATCH_ON);
  assign in_saving = in_doze || in_cyclic || in_watch;

  always_comb begin
    if (in_watch) begin
      state_mode = MODE_WATCH;
      state_req  = REQ_WATCH;
    end else if (in_cyclic) begin
      state_mode = MODE_CYCLIC;
      state_req  = REQ_SLEEP;
    end else begin
      state_mode = MODE_DOZE;
      state_req  = REQ_DOZE;
    end
  end

  // Wake causes and ranking
  logic cause_remote;
  logic cause_software;
  logic cause_timebase;
  logic wake;
  wake_cause_e wake_cause;
  logic [EV_WAKE_W-1:0] wake_event;

  // Pad the mask to four entries, so the unused mode code reads as not allowed
  logic [3:0] allow_padded;

  assign allow_padded = {1'b0, i_allow_mask};
  assign cause_remote = !allow_padded[state_mode];
  assign cause_software = i_sw_wake || !i_cfg.ps_enable;
  assign cause_timebase = i_tb_fault && (in_cyclic || in_watch);
  assign wake = in_saving
      && (i_forced || cause_remote || i_traffic || cause_software || cause_timebase);

  always_comb begin
    wake_cause = CAUSE_NONE;
    wake_event = '0;
    if (i_forced) begin
      wake_cause = CAUSE_FORCED;
      wake_event[EV_FORCED] = 1'b1;
    end else if (cause_remote) begin
      wake_cause = CAUSE_REMOTE;
      wake_event[EV_REMOTE] = 1'b1;
    end else if (i_traffic) begin
      wake_cause = CAUSE_TRAFFIC;
      wake_event[EV_TRAFFIC] = 1'b1;
    end else if (cause_software) begin
      wake_cause = CAUSE_SOFTWARE;
      wake_event[EV_SOFTWARE] = 1'b1;
    end else if (cause_timebase) begin
      wake_cause = CAUSE_TIMEBASE;
      wake_event[EV_TIMEBASE] = 1'b1;
    end
  end

  // Failed request of the current aware state
  logic fail_here;

  always_comb begin
    fail_here = 1'b0;
    if (i_req_fail) begin
      case (i_fail_type)
        REQ_DOZE:  fail_here = (state_r == ST_DOZE_AWARE);
        REQ_SLEEP: fail_here = (state_r == ST_SLEEP_AWARE);
        REQ_WATCH: fail_here = (state_r == ST_WATCH_AWARE);
        REQ_AWAKE: fail_here = 1'b0;
        default:   fail_here = 1'b0;
      endcase
    end
  end

  // Entry from active-free
  logic mode_allowed;
  logic entry_ok;

  always_comb begin
    case (i_cfg.mode)
      MODE_DOZE: mode_allowed = i_allow_mask[MODE_DOZE];
      MODE_CYCLIC: mode_allowed = i_allow_mask[MODE_CYCLIC];
      MODE_WATCH: mode_allowed = i_allow_mask[MODE_WATCH];
      default: mode_allowed = 1'b0;
    endcase
  end

  always_comb begin
    entry_ok = i_cfg.ps_enable && mode_allowed && !i_traffic && !i_sw_wake;
    if (i_cfg.mode != MODE_DOZE) begin
      entry_ok = entry_ok && i_est_lock && !i_tb_fault;
    end
  end

  // Exit from an aware state
  // Negotiation clears the acknowledgment record one cycle after a hand-over, so
  // we ignore the record while our own request is being handed over.
  logic acked_mode;
  logic aware_ready;
  logic grants_clear;

  assign acked_mode   = i_acked && (i_acked_type == state_req) && !send_valid_r;
  assign aware_ready  = state_timer_done && acked_mode && !i_burst;
  assign grants_clear = !i_burst && !i_grant_hold;

  // Arming
  // The timebase drops armed at the edge that takes our request, so an armed
  // flag seen after our own request belongs to it. A lapse of the conditions
  // gives up the arm, and a new one is made when they hold again.
  logic arm_context;
  logic arm_ready;
  logic arm_issue;

  always_comb begin
    arm_context = 1'b0;
    if ((state_r == ST_SLEEP_AWARE) || (state_r == ST_WATCH_AWARE)) begin
      arm_context = aware_ready && grants_clear;
    end else if (state_r == ST_WATCH_ON) begin
      arm_context = state_timer_done && grants_clear && !lowpower_timer_done;
    end
    arm_context = arm_context && !wake && !fail_here;
  end

  assign arm_ready = arm_own_r && !arm_req_r && i_armed;
  assign arm_issue = arm_context && !arm_req_r && !i_arm_busy && !(arm_own_r && i_armed);

  // Next state
  logic restart_hold;
  logic start_lowpower;

  always_comb begin
    state_nxt = state_r;
    send_valid_nxt = 1'b0;
    send_type_nxt = REQ_AWAKE;
    cause_nxt = cause_r;
    ev_wake_nxt = '0;
    ev_entry_nxt = '0;
    restart_hold = 1'b0;
    start_lowpower = 1'b0;

    if (wake) begin
      state_nxt = ST_ACTIVE_HELD;
      send_valid_nxt = 1'b1;
      send_type_nxt = REQ_AWAKE;
      cause_nxt = wake_cause;
      ev_wake_nxt = wake_event;
    end else if (fail_here) begin
      state_nxt = ST_ACTIVE_HELD;
      cause_nxt = CAUSE_REQ_FAIL;
    end else begin
      case (state_r)
        ST_ACTIVE_HELD: begin
          if (i_forced) begin
            restart_hold = 1'b1;
          end else if (state_timer_done) begin
            state_nxt = ST_ACTIVE_FREE;
          end
        end

        ST_ACTIVE_FREE: begin
          if (i_forced) begin
            state_nxt = ST_ACTIVE_HELD;
          end else if (entry_ok) begin
            send_valid_nxt = 1'b1;
            if (i_cfg.mode == MODE_CYCLIC) begin
              state_nxt = ST_SLEEP_AWARE;
              send_type_nxt = REQ_SLEEP;
            end else if (i_cfg.mode == MODE_WATCH) begin
              state_nxt = ST_WATCH_AWARE;
              send_type_nxt = REQ_WATCH;
            end else begin
              state_nxt = ST_DOZE_AWARE;
              send_type_nxt = REQ_DOZE;
            end
          end
        end

        ST_DOZE_AWARE: begin
          if (aware_ready) begin
            state_nxt = ST_DOZE;
            start_lowpower = 1'b1;
            ev_entry_nxt[MODE_DOZE] = 1'b1;
          end
        end

        ST_DOZE: begin
          if (lowpower_timer_done) begin
            state_nxt = ST_DOZE_AWARE;
          end
        end

        ST_SLEEP_AWARE: begin
          if (arm_context && arm_ready) begin
            state_nxt = ST_ASLEEP;
            ev_entry_nxt[MODE_CYCLIC] = 1'b1;
          end
        end

        ST_ASLEEP: begin
          if (i_timed_wake) begin
            state_nxt = ST_LISTEN;
          end
        end

        ST_LISTEN: begin
          if (state_timer_done) begin
            state_nxt = ST_SLEEP_AWARE;
          end
        end

        ST_WATCH_AWARE: begin
          if (arm_context && arm_ready) begin
            state_nxt = ST_WATCH_OFF;
            start_lowpower = 1'b1;
            ev_entry_nxt[MODE_WATCH] = 1'b1;
          end
        end

        ST_WATCH_OFF: begin
          if (i_timed_wake) begin
            state_nxt = ST_WATCH_ON;
          end
        end

        ST_WATCH_ON: begin
          if (lowpower_timer_done) begin
            state_nxt = ST_WATCH_AWARE;
          end else if (arm_context && arm_ready) begin
            state_nxt = ST_WATCH_OFF;
          end
        end

        default: begin
          state_nxt = ST_ACTIVE_HELD;
        end
      endcase
    end
  end

  // Timer loads
  always_comb begin
    state_timer_nxt = state_timer_r;
    if (first_cycle_r || restart_hold || (state_nxt != state_r)) begin
      case (state_nxt)
        ST_ACTIVE_HELD: state_timer_nxt = i_cfg.t_hold;
        ST_DOZE_AWARE, ST_SLEEP_AWARE, ST_WATCH_AWARE: state_timer_nxt = i_cfg.t_aware;
        ST_LISTEN, ST_WATCH_ON: state_timer_nxt = i_cfg.t_listen;
        ST_ACTIVE_FREE, ST_DOZE, ST_ASLEEP, ST_WATCH_OFF: state_timer_nxt = '0;
        default: state_timer_nxt = '0;
      endcase
    end else if (i_frame_tick && (state_timer_r != '0)) begin
      state_timer_nxt = state_timer_r - ONE_FRAME;
    end
  end

  always_comb begin
    lowpower_timer_nxt = lowpower_timer_r;
    if (start_lowpower) begin
      lowpower_timer_nxt = i_cfg.t_lowpower;
    end else if (i_frame_tick && (lowpower_timer_r != '0)) begin
      lowpower_timer_nxt = lowpower_timer_r - ONE_FRAME;
    end
  end

  assign arm_own_nxt = arm_issue || (arm_own_r && arm_context && (state_nxt == state_r));

  // State registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_cycle_r <= 1'b1;
      state_r <= ST_ACTIVE_HELD;
      state_timer_r <= '0;
      lowpower_timer_r <= '0;
      send_valid_r <= 1'b0;
      send_type_r <= REQ_AWAKE;
      arm_req_r <= 1'b0;
      arm_own_r <= 1'b0;
      arm_frames_r <= '0;
      cause_r <= CAUSE_NONE;
      ev_wake_r <= '0;
      ev_entry_r <= '0;
    end else begin
      first_cycle_r <= 1'b0;
      state_r <= state_nxt;
      state_timer_r <= state_timer_nxt;
      lowpower_timer_r <= lowpower_timer_nxt;
      send_valid_r <= send_valid_nxt;
      send_type_r <= send_type_nxt;
      arm_req_r <= arm_issue;
      arm_own_r <= arm_own_nxt;
      if (arm_issue) begin
        arm_frames_r <= in_watch ? i_cfg.t_sleep : i_cfg.t_lowpower;
      end
      cause_r <= cause_nxt;
      ev_wake_r <= ev_wake_nxt;
      ev_entry_r <= ev_entry_nxt;
    end
  end

  // Outputs decoded from the state register
  always_comb begin
    case (state_r)
      ST_ASLEEP, ST_WATCH_OFF: o_target = TGT_OFF;
      ST_DOZE, ST_LISTEN, ST_WATCH_ON: o_target = TGT_RX;
      ST_ACTIVE_HELD, ST_ACTIVE_FREE, ST_DOZE_AWARE, ST_SLEEP_AWARE, ST_WATCH_AWARE:
      o_target = TGT_FULL;
      default: o_target = TGT_FULL;
    endcase
  end

  assign o_rx_off = (state_r == ST_ASLEEP) || (state_r == ST_WATCH_OFF);
  assign o_tx_allowed = !o_rx_off;
  assign o_state = state_r;
  assign o_cause = cause_r;
  assign o_send_valid = send_valid_r;
  assign o_send_type = send_type_r;
  assign o_arm_req = arm_req_r;
  assign o_arm_frames = arm_frames_r;
  assign o_ev_wake = ev_wake_r;
  assign o_ev_entry = ev_entry_r;

`ifndef SYNTHESIS
  // Assertions

  function automatic logic step_allowed(psm_state_e from, psm_state_e to);
    case (from)
      ST_ACTIVE_HELD: return to == ST_ACTIVE_FREE;
      ST_ACTIVE_FREE:
      return (to == ST_ACTIVE_HELD) || (to == ST_DOZE_AWARE) || (to == ST_SLEEP_AWARE)
          || (to == ST_WATCH_AWARE);
      ST_DOZE_AWARE: return (to == ST_ACTIVE_HELD) || (to == ST_DOZE);
      ST_DOZE: return (to == ST_ACTIVE_HELD) || (to == ST_DOZE_AWARE);
      ST_SLEEP_AWARE: return (to == ST_ACTIVE_HELD) || (to == ST_ASLEEP);
      ST_ASLEEP: return (to == ST_ACTIVE_HELD) || (to == ST_LISTEN);
      ST_LISTEN: return (to == ST_ACTIVE_HELD) || (to == ST_SLEEP_AWARE);
      ST_WATCH_AWARE: return (to == ST_ACTIVE_HELD) || (to == ST_WATCH_OFF);
      ST_WATCH_OFF: return (to == ST_ACTIVE_HELD) || (to == ST_WATCH_ON);
      ST_WATCH_ON: return (to == ST_ACTIVE_HELD) || (to == ST_WATCH_OFF) || (to == ST_WATCH_AWARE);
      default: return 1'b0;
    endcase
  endfunction

  // Arm made in the current visit of the state, for the checks below
  logic check_arm_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_arm_seen_r <= 1'b0;
    end else if (state_nxt != state_r) begin
      check_arm_seen_r <= 1'b0;
    end else if (o_arm_req) begin
      check_arm_seen_r <= 1'b1;
    end
  end

  logic receiver_off;
  logic enters_off;
  logic enters_lowpower;
  logic off_mode_allowed;

  assign receiver_off = (state_r == ST_ASLEEP) || (state_r == ST_WATCH_OFF);
  assign enters_off = !receiver_off && ((state_nxt == ST_ASLEEP) || (state_nxt == ST_WATCH_OFF));
  assign enters_lowpower = ((state_r == ST_DOZE_AWARE) && (state_nxt == ST_DOZE)) || enters_off;
  assign off_mode_allowed = (state_nxt == ST_ASLEEP) ? i_allow_mask[MODE_CYCLIC]
      : i_allow_mask[MODE_WATCH];

  state_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r <= ST_WATCH_ON);

  // The hold timer starts in the first cycle after reset, and a strobe there
  // would not count
  hold_start_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_cycle_r |-> !i_frame_tick);

  state_step_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && (state_r != $past(
      state_r
  )) |-> step_allowed(
      $past(state_r), state_r
  ));

  forced_wake_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_forced |=> state_r == ST_ACTIVE_HELD);

  never_off_unsafe_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      enters_off |-> off_mode_allowed && i_cfg.ps_enable && !i_sw_wake && !i_forced
      && !i_traffic && !i_tb_fault && !i_burst && !i_grant_hold);

  never_off_stale_arm_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      enters_off |-> check_arm_seen_r && !o_arm_req && i_armed);

  lowpower_entry_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      enters_lowpower && (state_r != ST_WATCH_ON) |-> !i_burst && i_acked && !o_send_valid);

  cause_leaves_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != ST_ACTIVE_HELD) && (state_r != ST_ACTIVE_FREE)
      && (i_traffic || !allow_padded[state_mode] || !i_cfg.ps_enable)
      |=> state_r == ST_ACTIVE_HELD);

  timebase_fault_leaves_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (in_cyclic || in_watch) && i_tb_fault |=> state_r == ST_ACTIVE_HELD);

  target_off_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_target == TGT_OFF) == ((state_r == ST_ASLEEP) || (state_r == ST_WATCH_OFF)));

  target_rx_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_target == TGT_RX)
      == ((state_r == ST_DOZE) || (state_r == ST_LISTEN) || (state_r == ST_WATCH_ON)));

  transmit_gate_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_tx_allowed != o_rx_off) && (o_rx_off == (o_target == TGT_OFF)));

  arm_pulse_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_arm_req |=> !o_arm_req);

  arm_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_arm_req |-> $past(!i_arm_busy));

  send_type_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_send_valid |-> (o_send_type == REQ_AWAKE) == (state_r == ST_ACTIVE_HELD));

  wake_event_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_ev_wake
  ) && $onehot0(
      o_ev_entry
  ));

  wake_counted_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ev_wake != '0) |-> (state_r == ST_ACTIVE_HELD) && o_send_valid);

  // The grant hold covers every cycle of a burst, so a burst never starts
  // without a queued grant
  burst_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_burst |-> i_grant_hold);
`endif

endmodule
