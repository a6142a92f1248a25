// Shared types, formats and register map of the bandwidth allocation engine
package rbl_dba_pkg;

  // Frame and word limits
  localparam int unsigned FRAME_CYCLES = 77_760;
  localparam int WORD_W = 16;
  localparam int GRANT_W = 14;
  localparam int unsigned GRANT_MAX = 16_383;
  localparam int ALLOC_ID_W = 14;
  localparam int SEQ_W = 8;
  localparam int G_W = 24;
  localparam int OCC_W = 24;
  localparam int unsigned OCC_CLAMP = (1 << 24) - (1 << 15) - 1;
  localparam int CREDIT_W = 16;
  localparam int REM_W = 16;
  localparam int SHARE_W = 32;
  localparam int WEIGHT_W = 8;
  localparam int WSUM_W = 18;
  localparam int PHASE_W = 4;
  localparam int PROFILE_W = 2;
  localparam int NUM_PROFILES = 4;
  localparam int DBRU_W = 8;
  localparam int PLOAMU_W = 8;
  localparam int OVERHEAD_W = 12;
  localparam int BUILD_CYC_W = 17;
  localparam int SNAP_SLOTS = 8;
  localparam int SNAP_SLOT_W = 3;
  localparam int WINDOW_MIN = 2;
  localparam int WINDOW_MAX = 7;
  localparam int DIRECTED_DEPTH = 8;

  // Parameter limits
  localparam int MAX_ALLOC = 1024;
  localparam int MAX_ONU = 256;
  localparam int MAX_RECORDS = 512;
  localparam int ENTRY_W = 10;
  localparam int ONU_W = 8;
  localparam int COUNT_W = 10;

  // Surplus classes in priority order, 0 means no surplus
  typedef enum logic [2:0] {
    CLASS_NONE = 3'd0,
    CLASS_NA   = 3'd1,
    CLASS_BE0  = 3'd2,
    CLASS_BE1  = 3'd3,
    CLASS_BE2  = 3'd4,
    CLASS_BE3  = 3'd5
  } surplus_class_e;

  localparam int NUM_CLASSES = 5;

  // Allocation table entry, the four indirect data words in order
  typedef struct packed {
    // data word 3
    logic [CREDIT_W-1:0]   max_bucket;
    logic [CREDIT_W-1:0]   assured_bucket;
    // data word 2
    logic [CREDIT_W-1:0]   max_rate;
    logic [CREDIT_W-1:0]   assured_rate;
    // data word 1
    logic [WEIGHT_W-1:0]   weight;
    logic [PHASE_W-1:0]    dbru_period;
    logic [PHASE_W-1:0]    service_interval;
    logic [1:0]            reserved1;
    logic [GRANT_W-1:0]    fixed_words;
    // data word 0
    logic                  enable;
    logic                  reporting;
    logic [2:0]            reserved0;
    surplus_class_e        surplus_class;
    logic [ONU_W-1:0]      onu;
    logic [1:0]            reserved2;
    logic [ALLOC_ID_W-1:0] alloc_id;
  } config_t;

  localparam int CONFIG_W = $bits(config_t);

  // Per-entry build state. The new-configuration flag is kept beside it in
  // flops and travels with every read.
  typedef struct packed {
    logic [G_W-1:0]      grant_count;
    logic [CREDIT_W-1:0] assured_credit;
    logic [CREDIT_W-1:0] max_credit;
    logic [REM_W-1:0]    share_rem;
    logic [PHASE_W-1:0]  si_phase;
    logic [PHASE_W-1:0]  dbru_phase;
    logic [OCC_W-1:0]    demand;
    logic [GRANT_W-1:0]  payload;
    logic                dbru_due;
    logic                has_record;
  } state_t;

  localparam int STATE_W = $bits(state_t);

  typedef struct packed {
    logic             valid;
    logic [OCC_W-1:0] occupancy;
    logic [G_W-1:0]   grant_ref;
  } report_t;

  localparam int REPORT_W = $bits(report_t);

  typedef struct packed {
    logic             valid;
    logic [SEQ_W-1:0] tag;
    logic [G_W-1:0]   grant_count;
  } snapshot_t;

  localparam int SNAPSHOT_W = $bits(snapshot_t);

  // Map record and beat
  typedef struct packed {
    logic [ALLOC_ID_W-1:0] alloc_id;
    logic [WORD_W-1:0]     start;
    logic [GRANT_W-1:0]    size;
    logic                  dbru;
    logic                  ploamu;
    logic                  fwi;
    logic [PROFILE_W-1:0]  profile;
  } record_t;

  localparam int RECORD_W = $bits(record_t);

  // A header beat carries the sequence number and record count in the low bits
  typedef struct packed {
    logic [RECORD_W-SEQ_W-COUNT_W-1:0] zero;
    logic [SEQ_W-1:0]                  seq;
    logic [COUNT_W-1:0]                count;
  } header_t;

  // Report from the upstream framer
  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    logic [SEQ_W-1:0]   seq;
    logic [OCC_W-1:0]   occupancy;
  } report_in_t;

  // ONU events
  typedef enum logic [2:0] {
    ONU_ENABLE        = 3'd0,
    ONU_DISABLE       = 3'd1,
    ONU_SET_PROFILE   = 3'd2,
    ONU_LOW_POWER_IN  = 3'd3,
    ONU_LOW_POWER_OUT = 3'd4,
    ONU_FWI_ON        = 3'd5,
    ONU_FWI_OFF       = 3'd6,
    ONU_PLOAMU        = 3'd7
  } onu_event_e;

  typedef struct packed {
    logic                 enabled;
    logic                 low_power;
    logic                 fwi;
    logic                 ploamu;
    logic [PROFILE_W-1:0] profile;
  } onu_state_t;

  // Directed requests
  typedef enum logic {
    DIRECTED_ALLOC = 1'b0,
    DIRECTED_QUIET = 1'b1
  } directed_kind_e;

  typedef struct packed {
    directed_kind_e        kind;
    logic [ALLOC_ID_W-1:0] alloc_id;
    logic [WORD_W-1:0]     words;
    logic                  dbru;
    logic                  ploamu;
    logic                  fwi;
    logic [PROFILE_W-1:0]  profile;
  } directed_t;

  // Register values taken at build start
  typedef struct packed {
    logic [WORD_W-1:0]                       frame_words;
    logic [DBRU_W-1:0]                       dbru_words;
    logic [PLOAMU_W-1:0]                     ploamu_words;
    logic [NUM_PROFILES-1:0][OVERHEAD_W-1:0] overhead;
  } build_cfg_t;

  // Tables of the indirect access
  typedef enum logic [1:0] {
    TABLE_CONFIG   = 2'd0,
    TABLE_STATE    = 2'd1,
    TABLE_REPORT   = 2'd2,
    TABLE_SNAPSHOT = 2'd3
  } table_e;

  // Event counters
  typedef enum logic [3:0] {
    CNT_MAPS             = 4'd0,
    CNT_OVERRUNS         = 4'd1,
    CNT_REPORTS          = 4'd2,
    CNT_STALE            = 4'd3,
    CNT_SHORTFALL        = 4'd4,
    CNT_RECORD_CUT       = 4'd5,
    CNT_ORDER_ERROR      = 4'd6,
    CNT_SKIPPED          = 4'd7,
    CNT_DIRECTED         = 4'd8,
    CNT_DIRECTED_DROPPED = 4'd9
  } counter_e;

  localparam int NUM_COUNTERS = 10;

  // Interrupt causes, bit positions of IRQ_STATUS
  localparam int IRQ_MAP = 0;
  localparam int IRQ_OVERRUN = 1;
  localparam int IRQ_SKIPPED = 2;
  localparam int IRQ_SHORTFALL = 3;
  localparam int IRQ_RECORD_CUT = 4;
  localparam int IRQ_ORDER_ERROR = 5;
  localparam int IRQ_STALE = 6;
  localparam int IRQ_TABLE_ERROR = 7;
  localparam int NUM_IRQ = 8;

  // Register map
  localparam int ADDR_W = 12;
  localparam logic [ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [ADDR_W-1:0] ADDR_FRAME_WORDS = 12'h008;
  localparam logic [ADDR_W-1:0] ADDR_DBRU_WORDS = 12'h00C;
  localparam logic [ADDR_W-1:0] ADDR_PLOAMU_WORDS = 12'h010;
  localparam logic [ADDR_W-1:0] ADDR_OVERHEAD0 = 12'h014;
  localparam logic [ADDR_W-1:0] ADDR_OVERHEAD1 = 12'h018;
  localparam logic [ADDR_W-1:0] ADDR_OVERHEAD2 = 12'h01C;
  localparam logic [ADDR_W-1:0] ADDR_OVERHEAD3 = 12'h020;
  localparam logic [ADDR_W-1:0] ADDR_TBL_INDEX = 12'h030;
  localparam logic [ADDR_W-1:0] ADDR_TBL_DATA0 = 12'h034;
  localparam logic [ADDR_W-1:0] ADDR_TBL_DATA1 = 12'h038;
  localparam logic [ADDR_W-1:0] ADDR_TBL_DATA2 = 12'h03C;
  localparam logic [ADDR_W-1:0] ADDR_TBL_DATA3 = 12'h040;
  localparam logic [ADDR_W-1:0] ADDR_TBL_CMD = 12'h044;
  localparam logic [ADDR_W-1:0] ADDR_STATUS = 12'h050;
  localparam logic [ADDR_W-1:0] ADDR_BUILD_LAST = 12'h054;
  localparam logic [ADDR_W-1:0] ADDR_BUILD_WORST = 12'h058;
  localparam logic [ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h060;
  localparam logic [ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h064;
  localparam logic [ADDR_W-1:0] ADDR_IRQ_TEST = 12'h068;
  localparam logic [ADDR_W-1:0] ADDR_COUNTER0 = 12'h080;

  localparam logic [31:0] ID_VALUE = 32'h4442_0100;

  // Field positions
  localparam int CTRL_ENABLE = 0;
  localparam int TBL_CMD_WRITE = 0;
  localparam int TBL_CMD_TABLE_LSB = 4;
  localparam int TBL_CMD_ERROR = 30;
  localparam int TBL_CMD_BUSY = 31;
  localparam int STATUS_INIT_DONE = 0;
  localparam int STATUS_BUILDING = 1;
  localparam int STATUS_PUBLISHED = 2;
  localparam int STATUS_SEQ_LSB = 8;

  localparam logic [15:0] RESET_FRAME_WORDS = 16'd38_880;
  localparam logic [DBRU_W-1:0] RESET_DBRU_WORDS = 8'd2;
  localparam logic [PLOAMU_W-1:0] RESET_PLOAMU_WORDS = 8'd12;
  localparam logic [OVERHEAD_W-1:0] RESET_OVERHEAD = 12'd64;

endpackage
