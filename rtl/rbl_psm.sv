// Rubellite-PSM top level.
// We register the framer inputs once and hand them to every unit, so all units
// see receiver sync and frame sync on the same cycle. The engine owns the power
// state, the sequencer turns its target into per-domain requests, and the
// timebase keeps frame time on the sleep clock while the receiver is off.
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

  // Configuration and status
  psm_cfg_t cfg;
  psm_status_t status;
  logic sw_wake;
  logic ratio_load;
  logic [RATIO_SW_W-1:0] ratio_load_value;
  logic [NUM_COUNTERS-1:0] events;
  logic [NUM_IRQS-1:0] irq_set;

  // Port input stage
  logic rx_sync_r;
  logic frame_sync_r;
  logic [SFC_W-1:0] sfc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_sync_r <= 1'b0;
      frame_sync_r <= 1'b0;
      sfc_r <= '0;
    end else begin
      rx_sync_r <= i_rx_sync;
      frame_sync_r <= i_frame_sync;
      sfc_r <= i_sfc;
    end
  end

  // Inter-unit signals
  psm_state_e state;
  pwr_target_e target;
  wake_cause_e cause;
  logic tx_allowed;
  logic rx_off;
  logic frame_tick;

  logic traffic;

  logic [NUM_MODES-1:0] allow_mask;
  logic send_valid;
  req_type_e send_type;
  logic acked;
  req_type_e acked_type;
  logic req_fail;
  req_type_e fail_type;

  logic forced_wake;
  logic tx_demand;
  logic burst;
  logic grant_hold;
  logic tx_ready;

  logic arm_req;
  logic [FRAMES_W-1:0] arm_frames;
  logic armed;
  logic arm_busy;
  logic timed_wake;
  logic tb_fault;
  logic tick_valid;
  logic [TIME_W-1:0] tick_stamp;
  logic [ERR_W-1:0] phase_err;
  logic phase_err_valid;

  logic [RATIO_INT_W+FRAC_WIDTH-1:0] ratio;
  logic [RATIO_SW_W-1:0] ratio_sw;
  logic est_lock;
  logic [ERR_W-1:0] est_err;

  logic [NUM_DOMAINS-1:0] pwr_ack_sync;
  logic [NUM_DOMAINS-1:0] pwr_fault;

  // Event and interrupt sources, one pulse each
  logic ev_wake_forced;
  logic ev_wake_remote;
  logic ev_wake_traffic;
  logic ev_wake_software;
  logic ev_wake_timebase;
  logic ev_entry_doze;
  logic ev_entry_cyclic;
  logic ev_entry_watch;
  logic ev_grant_miss;
  logic ev_grant_served;
  logic ev_pwr_timeout;
  logic ev_pwr_drop;
  logic ev_req_retry;
  logic ev_req_supersede;
  logic ev_req_fail;
  logic ev_ack_mismatch;
  logic ev_est_outlier;
  logic ev_est_reinit;
  logic ev_osc_fault;

  // Power-state engine
  rbl_psm_engine u_engine (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_frame_tick(frame_tick),
      .i_cfg(cfg),
      .i_traffic(traffic),
      .i_forced(forced_wake),
      .i_sw_wake(sw_wake),
      .i_timed_wake(timed_wake),
      .i_tb_fault(tb_fault),
      .i_allow_mask(allow_mask),
      .i_acked(acked),
      .i_acked_type(acked_type),
      .i_req_fail(req_fail),
      .i_fail_type(fail_type),
      .i_burst(burst),
      .i_grant_hold(grant_hold),
      .i_est_lock(est_lock),
      .i_armed(armed),
      .i_arm_busy(arm_busy),
      .o_send_valid(send_valid),
      .o_send_type(send_type),
      .o_arm_req(arm_req),
      .o_arm_frames(arm_frames),
      .o_state(state),
      .o_target(target),
      .o_tx_allowed(tx_allowed),
      .o_rx_off(rx_off),
      .o_cause(cause),
      .o_ev_wake({
        ev_wake_timebase, ev_wake_software, ev_wake_traffic, ev_wake_remote, ev_wake_forced
      }),
      .o_ev_entry({ev_entry_watch, ev_entry_cyclic, ev_entry_doze})
  );

  // Power sequencer
  rbl_psm_sequencer #(
      .NUM_DOMAINS(NUM_DOMAINS),
      .DOMAIN_KIND(DOMAIN_KIND)
  ) u_sequencer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_target    (target),
      .i_tx_demand (tx_demand),
      .i_rx_sync   (rx_sync_r),
      .i_timeout   (cfg.timeout[NUM_DOMAINS-1:0]),
      .o_pwr_req   (o_pwr_req),
      .i_pwr_ack   (i_pwr_ack),
      .o_ack_sync  (pwr_ack_sync),
      .o_tx_ready  (tx_ready),
      .o_fault     (pwr_fault),
      .o_ev_timeout(ev_pwr_timeout),
      .o_ev_drop   (ev_pwr_drop)
  );

  // Sleep timebase
  rbl_psm_timebase #(
      .NUM_DOMAINS     (NUM_DOMAINS),
      .FRAC_WIDTH      (FRAC_WIDTH),
      .DOMAIN_KIND     (DOMAIN_KIND),
      .LOCAL_TIME_START(LOCAL_TIME_START)
  ) u_timebase (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_sleep_clk       (i_sleep_clk),
      .i_sleep_rst_n     (i_sleep_rst_n),
      .i_rx_sync         (rx_sync_r),
      .i_frame_sync      (frame_sync_r),
      .i_sfc             (sfc_r),
      .i_rx_off          (rx_off),
      .i_cfg             (cfg),
      .i_ratio           (ratio),
      .i_arm_req         (arm_req),
      .i_arm_frames      (arm_frames),
      .o_armed           (armed),
      .o_arm_busy        (arm_busy),
      .o_timed_wake      (timed_wake),
      .o_tb_fault        (tb_fault),
      .o_local_time      (o_local_time),
      .o_frame_tick      (frame_tick),
      .o_pred_frame_start(o_pred_frame_start),
      .o_pred_sfc        (o_pred_sfc),
      .o_pred_valid      (o_pred_valid),
      .o_tick_valid      (tick_valid),
      .o_tick_stamp      (tick_stamp),
      .o_phase_err       (phase_err),
      .o_phase_err_valid (phase_err_valid),
      .o_ev_osc_fault    (ev_osc_fault)
  );

  // Negotiation with the OLT
  rbl_psm_negotiation u_negotiation (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_frame_tick  (frame_tick),
      .i_cfg         (cfg),
      .i_olt_valid   (i_olt_valid),
      .o_olt_ready   (o_olt_ready),
      .i_olt_event   (i_olt_event),
      .i_olt_mask    (i_olt_mask),
      .i_olt_ack_type(i_olt_ack_type),
      .o_req_valid   (o_req_valid),
      .i_req_ready   (i_req_ready),
      .o_req_type    (o_req_type),
      .i_send_valid  (send_valid),
      .i_send_type   (send_type),
      .o_allow_mask  (allow_mask),
      .o_acked       (acked),
      .o_acked_type  (acked_type),
      .o_req_fail    (req_fail),
      .o_fail_type   (fail_type),
      .o_ev_retry    (ev_req_retry),
      .o_ev_supersede(ev_req_supersede),
      .o_ev_fail     (ev_req_fail),
      .o_ev_mismatch (ev_ack_mismatch)
  );

  // Drift estimator
  rbl_psm_estimator #(
      .FRAC_WIDTH(FRAC_WIDTH)
  ) u_estimator (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_local_time      (o_local_time),
      .i_cfg             (cfg),
      .i_tick_valid      (tick_valid),
      .i_tick_stamp      (tick_stamp),
      .i_frame_sync      (frame_sync_r),
      .i_rx_sync         (rx_sync_r),
      .i_rx_off          (rx_off),
      .i_freeze          (tb_fault),
      .i_ratio_load      (ratio_load),
      .i_ratio_load_value(ratio_load_value),
      .o_ratio           (ratio),
      .o_ratio_sw        (ratio_sw),
      .o_lock            (est_lock),
      .o_err             (est_err),
      .o_ev_outlier      (ev_est_outlier),
      .o_ev_reinit       (ev_est_reinit)
  );

  // Grant look-ahead and transmit scheduler
  rbl_psm_grant_sched #(
      .GRANT_DEPTH     (GRANT_DEPTH),
      .LOCAL_TIME_START(LOCAL_TIME_START)
  ) u_grant_sched (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg),
      .i_grant_valid(i_grant_valid),
      .o_grant_ready(o_grant_ready),
      .i_grant      ({i_grant_start, i_grant_size, i_grant_forced, i_grant_tag}),
      .o_miss_valid (o_miss_valid),
      .o_miss_tag   (o_miss_tag),
      .o_miss_reason(o_miss_reason),
      .i_local_time (o_local_time),
      .i_tx_allowed (tx_allowed),
      .i_tx_ready   (tx_ready),
      .i_rx_sync    (rx_sync_r),
      .o_forced     (forced_wake),
      .o_tx_demand  (tx_demand),
      .o_burst      (burst),
      .o_hold       (grant_hold),
      .o_ev_served  (ev_grant_served),
      .o_ev_miss    (ev_grant_miss)
  );

  // Wake-on-traffic detector
  rbl_psm_wake_detect #(
      .NUM_CLASSES(NUM_CLASSES)
  ) u_wake_detect (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (cfg),
      .i_class_occ(i_class_occ),
      .o_traffic  (traffic)
  );

  // Event map
  always_comb begin
    events = '0;
    events[CNT_WAKE_FORCED] = ev_wake_forced;
    events[CNT_WAKE_REMOTE] = ev_wake_remote;
    events[CNT_WAKE_TRAFFIC] = ev_wake_traffic;
    events[CNT_WAKE_SOFTWARE] = ev_wake_software;
    events[CNT_WAKE_TIMEBASE] = ev_wake_timebase;
    events[CNT_ENTRY_DOZE] = ev_entry_doze;
    events[CNT_ENTRY_CYCLIC] = ev_entry_cyclic;
    events[CNT_ENTRY_WATCH] = ev_entry_watch;
    events[CNT_GRANT_MISS] = ev_grant_miss;
    events[CNT_PWR_TIMEOUT] = ev_pwr_timeout;
    events[CNT_PWR_DROP] = ev_pwr_drop;
    events[CNT_REQ_RETRY] = ev_req_retry;
    events[CNT_REQ_SUPERSEDE] = ev_req_supersede;
    events[CNT_REQ_FAIL] = ev_req_fail;
    events[CNT_ACK_MISMATCH] = ev_ack_mismatch;
    events[CNT_EST_OUTLIER] = ev_est_outlier;
    events[CNT_OSC_FAULT] = ev_osc_fault;
    events[CNT_GRANT_SERVED] = ev_grant_served;
  end

  // Interrupt map
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_WAKE] = ev_wake_forced | ev_wake_remote | ev_wake_traffic | ev_wake_software
        | ev_wake_timebase;
    irq_set[IRQ_ENTRY] = ev_entry_doze | ev_entry_cyclic | ev_entry_watch;
    irq_set[IRQ_PWR_FAULT] = ev_pwr_timeout | ev_pwr_drop;
    irq_set[IRQ_REQ_FAIL] = ev_req_fail;
    irq_set[IRQ_OSC_FAULT] = ev_osc_fault;
    irq_set[IRQ_GRANT_MISS] = ev_grant_miss;
    irq_set[IRQ_EST_REINIT] = ev_est_reinit;
    irq_set[IRQ_PHASE_ERR] = phase_err_valid;
  end

  // Status
  always_comb begin
    status = '0;
    status.state = state;
    status.cause = cause;
    status.target = target;
    status.allow_mask = allow_mask;
    status.est_lock = est_lock;
    status.pred_valid = o_pred_valid;
    status.armed = armed;
    status.tb_fault = tb_fault;
    status.burst = burst;
    status.tx_demand = tx_demand;
    status.rx_sync = rx_sync_r;
    status.pwr_req[NUM_DOMAINS-1:0] = o_pwr_req;
    status.pwr_ack[NUM_DOMAINS-1:0] = pwr_ack_sync;
    status.ratio = ratio_sw;
    status.phase_err = phase_err;
    status.est_err = est_err;
  end

  // Register block
  logic pready;
  logic pslverr;

  rbl_psm_regs #(
      .NUM_CLASSES(NUM_CLASSES),
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .i_pstrb           (i_pstrb),
      .i_pprot           (i_pprot),
      .o_prdata          (o_prdata),
      .o_pready          (pready),
      .o_pslverr         (pslverr),
      .o_irq             (o_irq),
      .o_cfg             (cfg),
      .o_sw_wake         (sw_wake),
      .o_ratio_load      (ratio_load),
      .o_ratio_load_value(ratio_load_value),
      .i_status          (status),
      .i_events          (events),
      .i_irq_set         (irq_set),
      .i_pwr_fault       (pwr_fault)
  );

  // An APB access in flight when the reset comes must not complete, so ready
  // is taken low at once rather than at the first reset edge.
  assign o_pready  = pready && i_rst_n;
  assign o_pslverr = pslverr && i_rst_n;
  assign o_state   = state;

`ifndef SYNTHESIS
  // Assertions

  // Ports in reset
  ready_in_reset_a :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_olt_ready && !o_grant_ready && !o_pready);

  req_idle_in_reset_a :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_req_valid);

  olt_ready_a :
  assert property (@(posedge i_clk) o_olt_ready == i_rst_n);

  // Crossings idle while either side is in reset
  arm_idle_in_reset_a :
  assert property (@(posedge i_clk) !i_rst_n |-> !u_timebase.arm_src_ready);

  snapshot_idle_in_reset_a :
  assert property (@(posedge i_clk) !i_rst_n |-> !u_timebase.snap_dst_valid);

  arm_idle_in_sleep_reset_a :
  assert property (@(posedge i_sleep_clk) !i_sleep_rst_n |-> !u_timebase.arm_dst_valid);

  snapshot_idle_in_sleep_reset_a :
  assert property (@(posedge i_sleep_clk) !i_sleep_rst_n |-> !u_timebase.snap_src_ready);

  // Valid and payload held until ready, assumed of the grant and OLT sources
  grant_held_m :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant_valid && !o_grant_ready |=> i_grant_valid && $stable(
      {i_grant_start, i_grant_size, i_grant_forced, i_grant_tag}
  ));

  olt_held_m :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_olt_valid && !o_olt_ready |=> i_olt_valid && $stable(
      {i_olt_event, i_olt_mask, i_olt_ack_type}
  ));

  req_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req_type
  ));

  // Transmitter only with receiver sync. The request flop takes the sync
  // that the input flop registered, so the port sync leads by two cycles.
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_check_tx
    if (kind_is_tx(DOMAIN_KIND[d])) begin : g_tx
      tx_needs_sync_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pwr_req[d] |-> $past(
          i_rx_sync, 2
      ));
    end
  end

  // Sleep-allow mask rebuilt from the OLT port: as accepted, as the engine
  // sees it two cycles after the event, and one cycle older for its decision
  logic [NUM_MODES-1:0] check_allow_r;
  logic [NUM_MODES-1:0] check_allow_seen_r;
  logic [NUM_MODES-1:0] check_allow_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_allow_r <= '0;
      check_allow_seen_r <= '0;
      check_allow_prev_r <= '0;
    end else begin
      if (i_olt_valid && o_olt_ready) begin
        unique case (i_olt_event)
          OLT_ALLOW_ON: check_allow_r <= i_olt_mask;
          OLT_ALLOW_OFF, OLT_OS_LOST: check_allow_r <= '0;
          OLT_ACK: ;
        endcase
      end
      check_allow_seen_r <= check_allow_r;
      check_allow_prev_r <= check_allow_seen_r;
    end
  end

  // Traffic from the occupancy port, one input flop behind it
  logic [NUM_CLASSES-1:0][OCC_W-1:0] check_occ_r;
  logic check_traffic;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_occ_r <= '0;
    end else begin
      check_occ_r <= i_class_occ;
    end
  end

  always_comb begin
    check_traffic = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (check_occ_r[c] > cfg.class_thresh[c]) begin
        check_traffic = 1'b1;
      end
      if (cfg.urgent_en && (int'(cfg.urgent_class) == c) && (check_occ_r[c] != '0)) begin
        check_traffic = 1'b1;
      end
    end
  end

  // A record's forced-wake flag counts in the first cycle it is offered
  logic check_offer_held_r;
  logic check_first_forced;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_offer_held_r <= 1'b0;
    end else begin
      check_offer_held_r <= i_grant_valid && !o_grant_ready;
    end
  end

  assign check_first_forced = i_grant_valid && i_grant_forced && !check_offer_held_r;

  // Low-power states and their modes
  logic check_cyclic;
  logic check_watch;
  logic check_lowpower;
  logic check_off;
  logic check_off_prev_r;
  logic check_mode_allowed;

  assign check_cyclic = (o_state == ST_ASLEEP) || (o_state == ST_LISTEN);
  assign check_watch = (o_state == ST_WATCH_OFF) || (o_state == ST_WATCH_ON);
  assign check_lowpower = (o_state == ST_DOZE) || check_cyclic || check_watch;
  assign check_off = (o_state == ST_ASLEEP) || (o_state == ST_WATCH_OFF);
  assign check_mode_allowed = check_cyclic ? check_allow_prev_r[MODE_CYCLIC]
      : check_watch ? check_allow_prev_r[MODE_WATCH] : check_allow_prev_r[MODE_DOZE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_off_prev_r <= 1'b0;
    end else begin
      check_off_prev_r <= check_off;
    end
  end

  // No sleep while disallowed or a wake cause is pending. Each cause is taken
  // at the port as many cycles before the state as it has flops on the way,
  // the state flop included: three for the mask and for traffic, two for the
  // forced flag, one for the registers and the timebase fault.
  sleep_allowed_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_lowpower |-> check_mode_allowed);

  sleep_no_cause_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_lowpower |-> $past(
      cfg.ps_enable && !sw_wake
  ) && !$past(
      check_traffic, 2
  ) && !$past(
      check_first_forced, 2
  ));

  sleep_no_timebase_fault_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_cyclic || check_watch |-> !$past(
      tb_fault
  ));

  // A record accepted as the engine decides still holds it awake.
  off_entry_no_grant_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_off && !check_off_prev_r |-> !$past(
      i_grant_valid && o_grant_ready
  ));

  // Every power request change ends acknowledged or timed out within the
  // round-trip bound. The acknowledgment is seen at the port, two cycles
  // before the sequencer sees it, and a timeout by its fault pulse one cycle
  // after the last cycle in flight.
  logic [NUM_DOMAINS-1:0] check_req_prev_r;
  logic [NUM_DOMAINS-1:0] check_ack_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_req_prev_r <= '0;
      check_ack_prev_r <= '0;
    end else begin
      check_req_prev_r <= o_pwr_req;
      check_ack_prev_r <= i_pwr_ack;
    end
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_check_pwr
    logic changed;
    logic landed;
    logic open_r;
    logic [PWR_BOUND_W-1:0] age_r;
    logic [CYC_W-1:0] timeout_r;
    logic [CYC_W-1:0] timeout_max;
    logic [PWR_BOUND_W-1:0] limit;

    assign changed = o_pwr_req[d] != check_req_prev_r[d];
    assign landed = (i_pwr_ack[d] != check_ack_prev_r[d]) && (i_pwr_ack[d] == o_pwr_req[d]);
    assign timeout_max = (cfg.timeout[d] > timeout_r) ? cfg.timeout[d] : timeout_r;
    assign limit = pwr_round_trip_bound(timeout_max);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        open_r <= 1'b0;
        age_r <= '0;
        timeout_r <= '0;
      end else if (changed) begin
        open_r <= !landed;
        age_r <= PWR_BOUND_W'(1);
        timeout_r <= cfg.timeout[d];
      end else if (open_r) begin
        open_r <= !landed && !pwr_fault[d];
        age_r <= age_r + PWR_BOUND_W'(1);
        timeout_r <= timeout_max;
      end
    end

    pwr_bound_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        open_r && !changed && (age_r >= limit) |-> landed || pwr_fault[d]);
  end

  // Forced wake: active-held two cycles after the flag, through the input
  // flop of the grant scheduler and the engine
  forced_wake_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_first_forced |-> ##2 o_state == ST_ACTIVE_HELD);

  // A request may move in the cycle the wake reaches the sequencer when the
  // quiet cycles after reset are over, nothing is being taken down, and either
  // no transition is in flight and some request differs from the full target,
  // or the one in flight was started by the walk and now wants to turn back.
  // Raising keeps the dependency order, so a reversal upward also needs every
  // lower domain up or not wanted.
  logic [2:0] check_since_reset_r;
  logic [NUM_DOMAINS-1:0] check_wanted_full;
  logic [NUM_DOMAINS-1:0] check_in_flight;
  logic [NUM_DOMAINS-1:0] check_need;
  logic [NUM_DOMAINS-1:0] check_lower_rising;
  logic check_may_move;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_since_reset_r <= '0;
    end else if (check_since_reset_r != '1) begin
      check_since_reset_r <= check_since_reset_r + 3'd1;
    end
  end

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      check_wanted_full[d]  = kind_is_tx(DOMAIN_KIND[d]) ? rx_sync_r : 1'b1;
      check_lower_rising[d] = 1'b0;
      for (int lower = 0; lower < d; lower++) begin
        if (!o_pwr_req[lower] && check_wanted_full[lower]) begin
          check_lower_rising[d] = 1'b1;
        end
      end
    end
  end

  assign check_in_flight = u_sequencer.open_r;
  assign check_need = o_pwr_req ^ check_wanted_full;
  assign check_may_move = (check_since_reset_r >= 3'd4) && (u_sequencer.reopen == '0)
      && ((check_in_flight & ~u_sequencer.driven_r) == '0) && ($countones(
      check_in_flight
  ) <= 1) && (((check_in_flight == '0) && (check_need != '0)) ||
              ((check_in_flight & check_need & ~(check_lower_rising & check_wanted_full)) != '0));

  // A power request moves within three cycles of the flag when one may move.
  forced_wake_request_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_first_forced ##2 check_may_move |=> (o_pwr_req != $past(
      o_pwr_req
  )) || ($past(
      o_pwr_req
  ) != $past(
      o_pwr_req, 2
  )) || ($past(
      o_pwr_req, 2
  ) != $past(
      o_pwr_req, 3
  )));
`endif

endmodule
