// Shared types, constants and register map of the power-saving controller
package rbl_psm_pkg;

  // Clock and frame constants
  localparam int unsigned FRAME_CYCLES = 77_760;
  localparam int TIME_W = 32;
  localparam int PHASE_W = 17;
  localparam int SFC_W = 51;
  localparam int TICK_W = 16;
  localparam int RATIO_INT_W = 15;
  localparam int RATIO_SW_FRAC_W = 32;
  localparam int RATIO_SW_W = RATIO_INT_W + RATIO_SW_FRAC_W;

  // Nominal ratio 18,984.375 cycles per tick in the software 15.32 view
  localparam logic [RATIO_SW_W-1:0] RATIO_NOMINAL_SW = {15'd18_984, 32'h6000_0000};

  // Field widths
  localparam int OCC_W = 16;
  localparam int TAG_W = 16;
  localparam int SIZE_W = 17;
  localparam int FRAMES_W = 16;
  localparam int CYC_W = 24;
  localparam int GAIN_W = 16;
  localparam int ERR_W = 32;

  // Parameter limits
  localparam int MAX_CLASSES = 16;
  localparam int MAX_DOMAINS = 8;
  localparam int CLASS_IDX_W = 4;

  // Power-state engine states
  typedef enum logic [3:0] {
    ST_ACTIVE_HELD = 4'd0,
    ST_ACTIVE_FREE = 4'd1,
    ST_DOZE_AWARE  = 4'd2,
    ST_DOZE        = 4'd3,
    ST_SLEEP_AWARE = 4'd4,
    ST_ASLEEP      = 4'd5,
    ST_LISTEN      = 4'd6,
    ST_WATCH_AWARE = 4'd7,
    ST_WATCH_OFF   = 4'd8,
    ST_WATCH_ON    = 4'd9
  } psm_state_e;

  // Low-power modes, also the bit positions of the sleep-allow mask
  typedef enum logic [1:0] {
    MODE_DOZE   = 2'd0,
    MODE_CYCLIC = 2'd1,
    MODE_WATCH  = 2'd2
  } psm_mode_e;

  localparam int NUM_MODES = 3;

  // Power target of the engine
  typedef enum logic [1:0] {
    TGT_OFF  = 2'd0,
    TGT_RX   = 2'd1,
    TGT_FULL = 2'd2
  } pwr_target_e;

  // Power domain kinds, domains are indexed in dependency order
  typedef enum logic [2:0] {
    DK_PLL    = 3'd0,
    DK_RX     = 3'd1,
    DK_CDR    = 3'd2,
    DK_SERDES = 3'd3,
    DK_TX     = 3'd4
  } domain_kind_e;

  typedef logic [MAX_DOMAINS-1:0][2:0] domain_kinds_t;

  localparam domain_kinds_t DOMAIN_KIND_MIN = {
    DK_TX, DK_TX, DK_TX, DK_TX, DK_TX, DK_SERDES, DK_RX, DK_PLL
  };
  localparam domain_kinds_t DOMAIN_KIND_DEFAULT = {
    DK_TX, DK_TX, DK_TX, DK_SERDES, DK_SERDES, DK_CDR, DK_RX, DK_PLL
  };
  localparam domain_kinds_t DOMAIN_KIND_MAX = {
    DK_TX, DK_TX, DK_SERDES, DK_SERDES, DK_CDR, DK_RX, DK_PLL, DK_PLL
  };

  // Recorded wake causes, in rank order where several meet
  typedef enum logic [2:0] {
    CAUSE_NONE     = 3'd0,
    CAUSE_FORCED   = 3'd1,
    CAUSE_REMOTE   = 3'd2,
    CAUSE_TRAFFIC  = 3'd3,
    CAUSE_SOFTWARE = 3'd4,
    CAUSE_TIMEBASE = 3'd5,
    CAUSE_REQ_FAIL = 3'd6
  } wake_cause_e;

  // OLT control events
  typedef enum logic [1:0] {
    OLT_ALLOW_ON  = 2'd0,
    OLT_ALLOW_OFF = 2'd1,
    OLT_ACK       = 2'd2,
    OLT_OS_LOST   = 2'd3
  } olt_event_e;

  // Requests to the PLOAM engine
  typedef enum logic [1:0] {
    REQ_AWAKE = 2'd0,
    REQ_DOZE  = 2'd1,
    REQ_SLEEP = 2'd2,
    REQ_WATCH = 2'd3
  } req_type_e;

  // Grant miss reasons
  typedef enum logic [2:0] {
    MISS_ORDER = 3'd0,
    MISS_PAST  = 3'd1,
    MISS_LEAD  = 3'd2,
    MISS_STATE = 3'd3,
    MISS_LATE  = 3'd4,
    MISS_SYNC  = 3'd5
  } miss_reason_e;

  // Upstream allocation record
  typedef struct packed {
    logic [TIME_W-1:0] start;
    logic [SIZE_W-1:0] size;
    logic              forced;
    logic [TAG_W-1:0]  tag;
  } grant_t;

  // Event counters
  localparam int CNT_WAKE_FORCED = 0;
  localparam int CNT_WAKE_REMOTE = 1;
  localparam int CNT_WAKE_TRAFFIC = 2;
  localparam int CNT_WAKE_SOFTWARE = 3;
  localparam int CNT_WAKE_TIMEBASE = 4;
  localparam int CNT_ENTRY_DOZE = 5;
  localparam int CNT_ENTRY_CYCLIC = 6;
  localparam int CNT_ENTRY_WATCH = 7;
  localparam int CNT_GRANT_MISS = 8;
  localparam int CNT_PWR_TIMEOUT = 9;
  localparam int CNT_PWR_DROP = 10;
  localparam int CNT_REQ_RETRY = 11;
  localparam int CNT_REQ_SUPERSEDE = 12;
  localparam int CNT_REQ_FAIL = 13;
  localparam int CNT_ACK_MISMATCH = 14;
  localparam int CNT_EST_OUTLIER = 15;
  localparam int CNT_OSC_FAULT = 16;
  localparam int CNT_GRANT_SERVED = 17;
  localparam int NUM_COUNTERS = 18;

  // Interrupt causes
  localparam int IRQ_WAKE = 0;
  localparam int IRQ_ENTRY = 1;
  localparam int IRQ_PWR_FAULT = 2;
  localparam int IRQ_REQ_FAIL = 3;
  localparam int IRQ_OSC_FAULT = 4;
  localparam int IRQ_GRANT_MISS = 5;
  localparam int IRQ_EST_REINIT = 6;
  localparam int IRQ_PHASE_ERR = 7;
  localparam int NUM_IRQS = 8;

  // Register map, byte addresses
  localparam int ADDR_W = 12;
  localparam logic [ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h00C;
  localparam logic [ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h010;
  localparam logic [ADDR_W-1:0] ADDR_CAUSE = 12'h014;
  localparam logic [ADDR_W-1:0] ADDR_PWR_STATUS = 12'h018;
  localparam logic [ADDR_W-1:0] ADDR_PWR_FAULT = 12'h01C;
  localparam logic [ADDR_W-1:0] ADDR_T_HOLD = 12'h020;
  localparam logic [ADDR_W-1:0] ADDR_T_AWARE = 12'h024;
  localparam logic [ADDR_W-1:0] ADDR_T_LOWPOWER = 12'h028;
  localparam logic [ADDR_W-1:0] ADDR_T_SLEEP = 12'h02C;
  localparam logic [ADDR_W-1:0] ADDR_T_LISTEN = 12'h030;
  localparam logic [ADDR_W-1:0] ADDR_RETRY = 12'h034;
  localparam logic [ADDR_W-1:0] ADDR_GUARD = 12'h040;
  localparam logic [ADDR_W-1:0] ADDR_WARMUP = 12'h044;
  localparam logic [ADDR_W-1:0] ADDR_GAP = 12'h048;
  localparam logic [ADDR_W-1:0] ADDR_URGENT = 12'h04C;
  localparam logic [ADDR_W-1:0] ADDR_EST_GAIN = 12'h050;
  localparam logic [ADDR_W-1:0] ADDR_EST_OUTLIER = 12'h054;
  localparam logic [ADDR_W-1:0] ADDR_EST_LOCK = 12'h058;
  localparam logic [ADDR_W-1:0] ADDR_RATIO_INT = 12'h05C;
  localparam logic [ADDR_W-1:0] ADDR_RATIO_FRAC = 12'h060;
  localparam logic [ADDR_W-1:0] ADDR_RATIO_LOAD = 12'h064;
  localparam logic [ADDR_W-1:0] ADDR_DRIFT_GUARD = 12'h068;
  localparam logic [ADDR_W-1:0] ADDR_WDOG = 12'h06C;
  localparam logic [ADDR_W-1:0] ADDR_PHASE_ERR = 12'h070;
  localparam logic [ADDR_W-1:0] ADDR_EST_ERR = 12'h074;
  localparam logic [ADDR_W-1:0] ADDR_THRESH_BASE = 12'h080;
  localparam logic [ADDR_W-1:0] ADDR_TIMEOUT_BASE = 12'h0C0;
  localparam logic [ADDR_W-1:0] ADDR_LOCK_TIME_BASE = 12'h0E0;
  localparam logic [ADDR_W-1:0] ADDR_COUNTER_BASE = 12'h100;

  localparam logic [31:0] ID_VALUE = 32'h5250_0100;

  // Reset values of the configuration
  localparam logic [FRAMES_W-1:0] RST_T_HOLD = 16'd8;
  localparam logic [FRAMES_W-1:0] RST_T_AWARE = 16'd8;
  localparam logic [FRAMES_W-1:0] RST_T_LOWPOWER = 16'd160;
  localparam logic [FRAMES_W-1:0] RST_T_SLEEP = 16'd1600;
  localparam logic [FRAMES_W-1:0] RST_T_LISTEN = 16'd16;
  localparam logic [FRAMES_W-1:0] RST_RETRY_INTERVAL = 16'd16;
  localparam logic [3:0] RST_RETRY_LIMIT = 4'd3;
  localparam logic [15:0] RST_GUARD = 16'd64;
  localparam logic [CYC_W-1:0] RST_WARMUP = 24'd31_200;
  localparam logic [CYC_W-1:0] RST_GAP = 24'd62_208;
  localparam logic [GAIN_W-1:0] RST_KP = 16'h4000;
  localparam logic [GAIN_W-1:0] RST_KI = 16'h0100;
  localparam logic [15:0] RST_OUTLIER_THRESH = 16'd64;
  localparam logic [7:0] RST_OUTLIER_RUN = 8'd4;
  localparam logic [15:0] RST_LOCK_BOUND = 16'd8;
  localparam logic [7:0] RST_LOCK_RUN = 8'd64;
  localparam logic [15:0] RST_DRIFT_GUARD = 16'h0BAA;
  localparam logic [CYC_W-1:0] RST_WDOG_THRESH = 24'd60_000;
  localparam logic [7:0] RST_WDOG_RUN = 8'd4;
  localparam logic [CYC_W-1:0] RST_TIMEOUT = 24'd124_416;
  localparam logic [CYC_W-1:0] RST_LOCK_TIME = 24'd12_442;
  localparam logic [OCC_W-1:0] RST_THRESH = 16'hFFFF;

  // Configuration from the register block
  typedef struct packed {
    logic                              ps_enable;
    psm_mode_e                         mode;
    logic [FRAMES_W-1:0]               t_hold;
    logic [FRAMES_W-1:0]               t_aware;
    logic [FRAMES_W-1:0]               t_lowpower;
    logic [FRAMES_W-1:0]               t_sleep;
    logic [FRAMES_W-1:0]               t_listen;
    logic [FRAMES_W-1:0]               retry_interval;
    logic [3:0]                        retry_limit;
    logic [15:0]                       guard;
    logic [CYC_W-1:0]                  warmup;
    logic [CYC_W-1:0]                  gap;
    logic [CLASS_IDX_W-1:0]            urgent_class;
    logic                              urgent_en;
    logic [GAIN_W-1:0]                 kp;
    logic [GAIN_W-1:0]                 ki;
    logic [15:0]                       outlier_thresh;
    logic [7:0]                        outlier_run;
    logic [15:0]                       lock_bound;
    logic [7:0]                        lock_run;
    logic [15:0]                       drift_guard;
    logic [CYC_W-1:0]                  wdog_thresh;
    logic [7:0]                        wdog_run;
    logic [MAX_CLASSES-1:0][OCC_W-1:0] class_thresh;
    logic [MAX_DOMAINS-1:0][CYC_W-1:0] timeout;
    logic [MAX_DOMAINS-1:0][CYC_W-1:0] lock_time;
  } psm_cfg_t;

  // Status into the register block
  typedef struct packed {
    psm_state_e             state;
    wake_cause_e            cause;
    pwr_target_e            target;
    logic [NUM_MODES-1:0]   allow_mask;
    logic                   est_lock;
    logic                   pred_valid;
    logic                   armed;
    logic                   tb_fault;
    logic                   burst;
    logic                   tx_demand;
    logic                   rx_sync;
    logic [MAX_DOMAINS-1:0] pwr_req;
    logic [MAX_DOMAINS-1:0] pwr_ack;
    logic [RATIO_SW_W-1:0]  ratio;
    logic [ERR_W-1:0]       phase_err;
    logic [ERR_W-1:0]       est_err;
  } psm_status_t;

  // Domain kind helpers
  function automatic logic kind_is_rx_path(logic [2:0] kind);
    return kind != DK_TX;
  endfunction

  function automatic logic kind_is_tx(logic [2:0] kind);
    return kind == DK_TX;
  endfunction

  // Power transition bounds
  // Counted in main cycles, from 1 in the first cycle that shows the new
  // request on o_pwr_req (or the first cycle of a take-down) to the last
  // cycle in flight. A leg that the PMU started before the latest request
  // change, such as a rise cut off by a main reset, reloads the timeout when
  // it ends, so a round trip needs four cycles beyond the two timeouts.
  localparam int PWR_BOUND_W = CYC_W + 2;
  localparam int PWR_ROUND_TRIP_SLACK = 4;

  function automatic logic [PWR_BOUND_W-1:0] pwr_leg_bound(logic [CYC_W-1:0] timeout);
    return PWR_BOUND_W'(timeout) + PWR_BOUND_W'(1);
  endfunction

  function automatic logic [PWR_BOUND_W-1:0] pwr_round_trip_bound(logic [CYC_W-1:0] timeout);
    return {1'b0, timeout, 1'b0} + PWR_BOUND_W'(PWR_ROUND_TRIP_SLACK);
  endfunction

endpackage
