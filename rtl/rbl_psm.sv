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
      .o_pready          (o_pready),
      .o_pslverr         (o_pslverr),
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

  assign o_state = state;

endmodule
