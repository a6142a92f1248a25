// Register block on APB4, with the interrupt and the saturating event counters.
// We capture the address in the setup cycle, so the access cycle decodes from
// flops. A write lands in its first access cycle, and a read registers the read
// multiplexer then and completes one cycle later.
module rbl_psm_regs
  import rbl_psm_pkg::*;
#(
    parameter int NUM_CLASSES = 8,
    parameter int NUM_DOMAINS = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic              i_psel,
    input  logic              i_penable,
    input  logic              i_pwrite,
    // Addresses are word aligned, so bits 1:0 are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ADDR_W-1:0] i_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [      31:0] i_pwdata,
    input  logic [       3:0] i_pstrb,
    // Protection attributes carry no meaning for this block.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [       2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [      31:0] o_prdata,
    output logic              o_pready,
    output logic              o_pslverr,
    output logic              o_irq,

    // Configuration and commands
    output psm_cfg_t                  o_cfg,
    output logic                      o_sw_wake,
    output logic                      o_ratio_load,
    output logic     [RATIO_SW_W-1:0] o_ratio_load_value,

    // Status, events and interrupt sources
    input psm_status_t                    i_status,
    input logic        [NUM_COUNTERS-1:0] i_events,
    input logic        [    NUM_IRQS-1:0] i_irq_set,
    input logic        [ NUM_DOMAINS-1:0] i_pwr_fault
);

  localparam int DATA_W = 32;
  localparam int LANES = DATA_W / 8;
  localparam int DOMAIN_IDX_W = $clog2(MAX_DOMAINS);
  localparam int COUNTER_IDX_W = $clog2(NUM_COUNTERS);

  // Register layouts
  typedef struct packed {
    logic [22:0] reserved_hi;
    logic        sw_wake;
    logic [4:0]  reserved_lo;
    logic [1:0]  mode;
    logic        ps_enable;
  } ctrl_reg_t;

  typedef struct packed {
    logic [15:0]          reserved;
    logic                 rx_sync;
    logic                 tx_demand;
    logic                 burst;
    logic                 tb_fault;
    logic                 armed;
    logic                 pred_valid;
    logic                 est_lock;
    logic [NUM_MODES-1:0] allow_mask;
    logic [1:0]           target;
    logic [3:0]           state;
  } status_reg_t;

  typedef struct packed {
    logic [15:0]            reserved;
    logic [MAX_DOMAINS-1:0] ack;
    logic [MAX_DOMAINS-1:0] req;
  } pwr_status_reg_t;

  typedef struct packed {
    logic [11:0]         reserved;
    logic [3:0]          limit;
    logic [FRAMES_W-1:0] interval;
  } retry_reg_t;

  typedef struct packed {
    logic [22:0]            reserved_hi;
    logic                   enable;
    logic [3:0]             reserved_lo;
    logic [CLASS_IDX_W-1:0] class_idx;
  } urgent_reg_t;

  typedef struct packed {
    logic [GAIN_W-1:0] ki;
    logic [GAIN_W-1:0] kp;
  } gain_reg_t;

  // EST_OUTLIER and EST_LOCK share this layout
  typedef struct packed {
    logic [7:0]  reserved;
    logic [7:0]  run;
    logic [15:0] level;
  } level_run_reg_t;

  typedef struct packed {
    logic [7:0]       run;
    logic [CYC_W-1:0] thresh;
  } wdog_reg_t;

  // Address helpers
  function automatic logic in_block(input logic [ADDR_W-1:0] addr, input logic [ADDR_W-1:0] base,
                                    input int index_w);
    logic [ADDR_W-1:0] span;
    span = ~({ADDR_W{1'b1}} << (index_w + 2));
    return ((addr ^ base) & ~span) == '0;
  endfunction

  function automatic logic addr_mapped(input logic [ADDR_W-1:0] addr);
    logic hit;
    hit = 1'b0;
    case (addr)
      ADDR_ID, ADDR_CTRL, ADDR_STATUS, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_CAUSE,
          ADDR_PWR_STATUS, ADDR_PWR_FAULT, ADDR_T_HOLD, ADDR_T_AWARE, ADDR_T_LOWPOWER,
          ADDR_T_SLEEP, ADDR_T_LISTEN, ADDR_RETRY, ADDR_GUARD, ADDR_WARMUP, ADDR_GAP,
          ADDR_URGENT, ADDR_EST_GAIN, ADDR_EST_OUTLIER, ADDR_EST_LOCK, ADDR_RATIO_INT,
          ADDR_RATIO_FRAC, ADDR_RATIO_LOAD, ADDR_DRIFT_GUARD, ADDR_WDOG, ADDR_PHASE_ERR,
          ADDR_EST_ERR: begin
        hit = 1'b1;
      end
      default: begin
        if (in_block(addr, ADDR_THRESH_BASE, CLASS_IDX_W)) begin
          hit = int'(addr[CLASS_IDX_W+1:2]) < NUM_CLASSES;
        end
        if (in_block(addr, ADDR_TIMEOUT_BASE, DOMAIN_IDX_W)) begin
          hit = int'(addr[DOMAIN_IDX_W+1:2]) < NUM_DOMAINS;
        end
        if (in_block(addr, ADDR_LOCK_TIME_BASE, DOMAIN_IDX_W)) begin
          hit = int'(addr[DOMAIN_IDX_W+1:2]) < NUM_DOMAINS;
        end
        if (in_block(addr, ADDR_COUNTER_BASE, COUNTER_IDX_W)) begin
          hit = int'(addr[COUNTER_IDX_W+1:2]) < NUM_COUNTERS;
        end
      end
    endcase
    return hit;
  endfunction

  function automatic psm_cfg_t cfg_reset();
    psm_cfg_t cfg;
    cfg = '0;
    cfg.ps_enable = 1'b0;
    cfg.mode = MODE_DOZE;
    cfg.t_hold = RST_T_HOLD;
    cfg.t_aware = RST_T_AWARE;
    cfg.t_lowpower = RST_T_LOWPOWER;
    cfg.t_sleep = RST_T_SLEEP;
    cfg.t_listen = RST_T_LISTEN;
    cfg.retry_interval = RST_RETRY_INTERVAL;
    cfg.retry_limit = RST_RETRY_LIMIT;
    cfg.guard = RST_GUARD;
    cfg.warmup = RST_WARMUP;
    cfg.gap = RST_GAP;
    cfg.kp = RST_KP;
    cfg.ki = RST_KI;
    cfg.outlier_thresh = RST_OUTLIER_THRESH;
    cfg.outlier_run = RST_OUTLIER_RUN;
    cfg.lock_bound = RST_LOCK_BOUND;
    cfg.lock_run = RST_LOCK_RUN;
    cfg.drift_guard = RST_DRIFT_GUARD;
    cfg.wdog_thresh = RST_WDOG_THRESH;
    cfg.wdog_run = RST_WDOG_RUN;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cfg.class_thresh[c] = RST_THRESH;
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      cfg.timeout[d]   = RST_TIMEOUT;
      cfg.lock_time[d] = RST_LOCK_TIME;
    end
    return cfg;
  endfunction

  localparam psm_cfg_t CFG_RESET = cfg_reset();

  // APB phase tracking
  logic pending_r;
  logic pready_r;
  logic pslverr_r;
  logic [ADDR_W-1:2] word_r;
  logic mapped_r;

  logic capture;
  logic mapped_in;
  logic pready_nxt;
  logic write_enable;
  logic read_capture;

  // A transfer starts at the first selected cycle. Its address is decoded then
  // and held in flops, because APB keeps it stable to the end of the transfer.
  assign capture = i_psel && !pending_r;
  assign mapped_in = addr_mapped({i_paddr[ADDR_W-1:2], 2'b00});

  // The write response is set up in the setup cycle. An access seen without a
  // setup cycle (a master leaving reset mid-transfer) is answered one cycle later
  // instead of hanging the bus.
  assign read_capture = i_psel && i_penable && !i_pwrite && pending_r && !pready_r;
  assign pready_nxt = (i_psel && i_pwrite && (!i_penable || !pready_r)) || read_capture;
  assign write_enable = i_psel && i_penable && i_pwrite && pready_r && pending_r && mapped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
      word_r    <= '0;
      mapped_r  <= 1'b0;
    end else begin
      pending_r <= i_psel && !(i_penable && pready_r);
      pready_r  <= pready_nxt;
      pslverr_r <= pready_nxt && !(pending_r ? mapped_r : mapped_in);
      if (capture) begin
        word_r   <= i_paddr[ADDR_W-1:2];
        mapped_r <= mapped_in;
      end
    end
  end

  // Access decode
  logic [ADDR_W-1:0] access_addr;
  logic [DATA_W-1:0] lane_mask;
  logic [CLASS_IDX_W-1:0] class_idx;
  logic [DOMAIN_IDX_W-1:0] domain_idx;
  logic [COUNTER_IDX_W-1:0] counter_idx;
  logic thresh_hit;
  logic timeout_hit;
  logic lock_time_hit;
  logic counter_hit;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign lane_mask[lane*8+:8] = {8{i_pstrb[lane]}};
  end

  assign access_addr = {word_r, 2'b00};
  assign class_idx = access_addr[CLASS_IDX_W+1:2];
  assign domain_idx = access_addr[DOMAIN_IDX_W+1:2];
  assign counter_idx = access_addr[COUNTER_IDX_W+1:2];
  assign thresh_hit = in_block(access_addr, ADDR_THRESH_BASE, CLASS_IDX_W);
  assign timeout_hit = in_block(access_addr, ADDR_TIMEOUT_BASE, DOMAIN_IDX_W);
  assign lock_time_hit = in_block(access_addr, ADDR_LOCK_TIME_BASE, DOMAIN_IDX_W);
  assign counter_hit = in_block(access_addr, ADDR_COUNTER_BASE, COUNTER_IDX_W);

  // Registers
  psm_cfg_t cfg_r;
  psm_cfg_t cfg_nxt;
  logic [NUM_IRQS-1:0] irq_status_r;
  logic [NUM_IRQS-1:0] irq_status_nxt;
  logic [NUM_IRQS-1:0] irq_enable_r;
  logic [NUM_IRQS-1:0] irq_enable_nxt;
  logic [NUM_IRQS-1:0] irq_clear;
  logic [NUM_DOMAINS-1:0] pwr_fault_r;
  logic [NUM_DOMAINS-1:0] pwr_fault_clear;
  logic [RATIO_INT_W-1:0] ratio_int_r;
  logic [RATIO_SW_FRAC_W-1:0] ratio_frac_r;
  logic [RATIO_SW_FRAC_W-1:0] ratio_capture_r;
  logic sw_wake_r;
  logic ratio_load_r;
  logic irq_r;
  logic [DATA_W-1:0] prdata_r;
  logic [NUM_COUNTERS-1:0][DATA_W-1:0] count_r;

  // Read multiplexer
  logic [DATA_W-1:0] read_view;
  ctrl_reg_t ctrl_view;
  status_reg_t status_view;
  pwr_status_reg_t pwr_status_view;
  retry_reg_t retry_view;
  urgent_reg_t urgent_view;
  gain_reg_t gain_view;
  level_run_reg_t outlier_view;
  level_run_reg_t lock_view;
  wdog_reg_t wdog_view;

  always_comb begin
    ctrl_view = '0;
    ctrl_view.ps_enable = cfg_r.ps_enable;
    ctrl_view.mode = cfg_r.mode;

    status_view = '0;
    status_view.state = i_status.state;
    status_view.target = i_status.target;
    status_view.allow_mask = i_status.allow_mask;
    status_view.est_lock = i_status.est_lock;
    status_view.pred_valid = i_status.pred_valid;
    status_view.armed = i_status.armed;
    status_view.tb_fault = i_status.tb_fault;
    status_view.burst = i_status.burst;
    status_view.tx_demand = i_status.tx_demand;
    status_view.rx_sync = i_status.rx_sync;

    pwr_status_view = '0;
    pwr_status_view.req = i_status.pwr_req;
    pwr_status_view.ack = i_status.pwr_ack;

    retry_view = '0;
    retry_view.interval = cfg_r.retry_interval;
    retry_view.limit = cfg_r.retry_limit;

    urgent_view = '0;
    urgent_view.class_idx = cfg_r.urgent_class;
    urgent_view.enable = cfg_r.urgent_en;

    gain_view.kp = cfg_r.kp;
    gain_view.ki = cfg_r.ki;

    outlier_view = '0;
    outlier_view.level = cfg_r.outlier_thresh;
    outlier_view.run = cfg_r.outlier_run;

    lock_view = '0;
    lock_view.level = cfg_r.lock_bound;
    lock_view.run = cfg_r.lock_run;

    wdog_view.thresh = cfg_r.wdog_thresh;
    wdog_view.run = cfg_r.wdog_run;
  end

  always_comb begin
    read_view = '0;
    case (access_addr)
      ADDR_ID: read_view = ID_VALUE;
      ADDR_CTRL: read_view = ctrl_view;
      ADDR_STATUS: read_view = status_view;
      ADDR_IRQ_STATUS: read_view = DATA_W'(irq_status_r);
      ADDR_IRQ_ENABLE: read_view = DATA_W'(irq_enable_r);
      ADDR_CAUSE: read_view = DATA_W'(i_status.cause);
      ADDR_PWR_STATUS: read_view = pwr_status_view;
      ADDR_PWR_FAULT: read_view = DATA_W'(pwr_fault_r);
      ADDR_T_HOLD: read_view = DATA_W'(cfg_r.t_hold);
      ADDR_T_AWARE: read_view = DATA_W'(cfg_r.t_aware);
      ADDR_T_LOWPOWER: read_view = DATA_W'(cfg_r.t_lowpower);
      ADDR_T_SLEEP: read_view = DATA_W'(cfg_r.t_sleep);
      ADDR_T_LISTEN: read_view = DATA_W'(cfg_r.t_listen);
      ADDR_RETRY: read_view = retry_view;
      ADDR_GUARD: read_view = DATA_W'(cfg_r.guard);
      ADDR_WARMUP: read_view = DATA_W'(cfg_r.warmup);
      ADDR_GAP: read_view = DATA_W'(cfg_r.gap);
      ADDR_URGENT: read_view = urgent_view;
      ADDR_EST_GAIN: read_view = gain_view;
      ADDR_EST_OUTLIER: read_view = outlier_view;
      ADDR_EST_LOCK: read_view = lock_view;
      ADDR_RATIO_INT: read_view = DATA_W'(i_status.ratio[RATIO_SW_W-1:RATIO_SW_FRAC_W]);
      ADDR_RATIO_FRAC: read_view = ratio_capture_r;
      ADDR_DRIFT_GUARD: read_view = DATA_W'(cfg_r.drift_guard);
      ADDR_WDOG: read_view = wdog_view;
      ADDR_PHASE_ERR: read_view = i_status.phase_err;
      ADDR_EST_ERR: read_view = i_status.est_err;
      default: begin
        if (thresh_hit) begin
          read_view = DATA_W'(cfg_r.class_thresh[class_idx]);
        end
        if (timeout_hit) begin
          read_view = DATA_W'(cfg_r.timeout[domain_idx]);
        end
        if (lock_time_hit) begin
          read_view = DATA_W'(cfg_r.lock_time[domain_idx]);
        end
        for (int i = 0; i < NUM_COUNTERS; i++) begin
          if (counter_hit && int'(counter_idx) == i) begin
            read_view = count_r[i];
          end
        end
      end
    endcase
  end

  // Byte-lane merge
  logic [DATA_W-1:0] write_word;
  // Reserved bits of a layout ignore writes, so they are left unread here.
  /* verilator lint_off UNUSEDSIGNAL */
  ctrl_reg_t ctrl_word;
  retry_reg_t retry_word;
  urgent_reg_t urgent_word;
  gain_reg_t gain_word;
  level_run_reg_t level_run_word;
  wdog_reg_t wdog_word;
  logic [DATA_W-1:0] set_bits;
  ctrl_reg_t ctrl_set;
  /* verilator lint_on UNUSEDSIGNAL */

  // The unwritten lanes come from the read view. That holds for every register
  // with writable fields but RATIO_INT and RATIO_FRAC, whose reads do not show
  // the staged value, so those two merge with their own flops below.
  assign write_word = (i_pwdata & lane_mask) | (read_view & ~lane_mask);
  assign ctrl_word = write_word;
  assign retry_word = write_word;
  assign urgent_word = write_word;
  assign gain_word = write_word;
  assign level_run_word = write_word;
  assign wdog_word = write_word;
  assign set_bits = i_pwdata & lane_mask;
  assign ctrl_set = set_bits;

  // Configuration writes
  always_comb begin
    cfg_nxt = cfg_r;
    if (write_enable) begin
      case (access_addr)
        ADDR_CTRL: begin
          cfg_nxt.ps_enable = ctrl_word.ps_enable;
          cfg_nxt.mode = psm_mode_e'(ctrl_word.mode);
        end
        ADDR_T_HOLD: cfg_nxt.t_hold = write_word[FRAMES_W-1:0];
        ADDR_T_AWARE: cfg_nxt.t_aware = write_word[FRAMES_W-1:0];
        ADDR_T_LOWPOWER: cfg_nxt.t_lowpower = write_word[FRAMES_W-1:0];
        ADDR_T_SLEEP: cfg_nxt.t_sleep = write_word[FRAMES_W-1:0];
        ADDR_T_LISTEN: cfg_nxt.t_listen = write_word[FRAMES_W-1:0];
        ADDR_RETRY: begin
          cfg_nxt.retry_interval = retry_word.interval;
          cfg_nxt.retry_limit = retry_word.limit;
        end
        ADDR_GUARD: cfg_nxt.guard = write_word[15:0];
        ADDR_WARMUP: cfg_nxt.warmup = write_word[CYC_W-1:0];
        ADDR_GAP: cfg_nxt.gap = write_word[CYC_W-1:0];
        ADDR_URGENT: begin
          cfg_nxt.urgent_class = urgent_word.class_idx;
          cfg_nxt.urgent_en = urgent_word.enable;
        end
        ADDR_EST_GAIN: begin
          cfg_nxt.kp = gain_word.kp;
          cfg_nxt.ki = gain_word.ki;
        end
        ADDR_EST_OUTLIER: begin
          cfg_nxt.outlier_thresh = level_run_word.level;
          cfg_nxt.outlier_run = level_run_word.run;
        end
        ADDR_EST_LOCK: begin
          cfg_nxt.lock_bound = level_run_word.level;
          cfg_nxt.lock_run   = level_run_word.run;
        end
        ADDR_DRIFT_GUARD: cfg_nxt.drift_guard = write_word[15:0];
        ADDR_WDOG: begin
          cfg_nxt.wdog_thresh = wdog_word.thresh;
          cfg_nxt.wdog_run = wdog_word.run;
        end
        default: begin
          if (thresh_hit) begin
            cfg_nxt.class_thresh[class_idx] = write_word[OCC_W-1:0];
          end
          if (timeout_hit) begin
            cfg_nxt.timeout[domain_idx] = write_word[CYC_W-1:0];
          end
          if (lock_time_hit) begin
            cfg_nxt.lock_time[domain_idx] = write_word[CYC_W-1:0];
          end
        end
      endcase
    end

    // Entries past the build's counts stay zero
    for (int c = NUM_CLASSES; c < MAX_CLASSES; c++) begin
      cfg_nxt.class_thresh[c] = '0;
    end
    for (int d = NUM_DOMAINS; d < MAX_DOMAINS; d++) begin
      cfg_nxt.timeout[d]   = '0;
      cfg_nxt.lock_time[d] = '0;
    end
  end

  // Interrupt and fault bits
  logic irq_status_write;
  logic irq_enable_write;
  logic pwr_fault_write;

  assign irq_status_write = write_enable && access_addr == ADDR_IRQ_STATUS;
  assign irq_enable_write = write_enable && access_addr == ADDR_IRQ_ENABLE;
  assign pwr_fault_write = write_enable && access_addr == ADDR_PWR_FAULT;

  // A set in the cycle of a write of 1 leaves the bit set
  assign irq_clear = irq_status_write ? set_bits[NUM_IRQS-1:0] : '0;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | i_irq_set;
  assign irq_enable_nxt = irq_enable_write ? write_word[NUM_IRQS-1:0] : irq_enable_r;
  assign pwr_fault_clear = pwr_fault_write ? set_bits[NUM_DOMAINS-1:0] : '0;

  // Ratio staging and write pulses
  logic ratio_int_write;
  logic ratio_frac_write;
  logic sw_wake_nxt;
  logic ratio_load_nxt;
  logic [RATIO_INT_W-1:0] ratio_int_word;
  logic [DATA_W-1:0] ratio_frac_word;

  assign ratio_int_write = write_enable && access_addr == ADDR_RATIO_INT;
  assign ratio_frac_write = write_enable && access_addr == ADDR_RATIO_FRAC;
  assign ratio_int_word = (i_pwdata[RATIO_INT_W-1:0] & lane_mask[RATIO_INT_W-1:0])
      | (ratio_int_r & ~lane_mask[RATIO_INT_W-1:0]);
  assign ratio_frac_word = (i_pwdata & lane_mask) | (ratio_frac_r & ~lane_mask);
  assign sw_wake_nxt = write_enable && access_addr == ADDR_CTRL && ctrl_set.sw_wake;
  assign ratio_load_nxt = write_enable && access_addr == ADDR_RATIO_LOAD && set_bits[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= CFG_RESET;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
      pwr_fault_r <= '0;
      ratio_int_r <= RATIO_NOMINAL_SW[RATIO_SW_W-1:RATIO_SW_FRAC_W];
      ratio_frac_r <= RATIO_NOMINAL_SW[RATIO_SW_FRAC_W-1:0];
      ratio_capture_r <= RATIO_NOMINAL_SW[RATIO_SW_FRAC_W-1:0];
      sw_wake_r <= 1'b0;
      ratio_load_r <= 1'b0;
      prdata_r <= '0;
    end else begin
      cfg_r <= cfg_nxt;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r <= |(irq_status_nxt & irq_enable_nxt);
      pwr_fault_r <= (pwr_fault_r & ~pwr_fault_clear) | i_pwr_fault;
      if (ratio_int_write) begin
        ratio_int_r <= ratio_int_word;
      end
      if (ratio_frac_write) begin
        ratio_frac_r <= ratio_frac_word;
      end
      sw_wake_r <= sw_wake_nxt;
      ratio_load_r <= ratio_load_nxt;

      // RATIO_INT returns the integer part now and keeps the fraction of the
      // same cycle for the RATIO_FRAC read that follows.
      if (read_capture) begin
        prdata_r <= mapped_r ? read_view : '0;
        if (access_addr == ADDR_RATIO_INT) begin
          ratio_capture_r <= i_status.ratio[RATIO_SW_FRAC_W-1:0];
        end
      end
    end
  end

  // Event counters
  localparam int CHUNK_W = 4;
  localparam int CHUNKS = DATA_W / CHUNK_W;

  typedef logic [CHUNKS-1:0] chunk_flags_t;

  function automatic chunk_flags_t full_chunks(input logic [DATA_W-1:0] value);
    chunk_flags_t full;
    for (int c = 0; c < CHUNKS; c++) begin
      full[c] = &value[c*CHUNK_W+:CHUNK_W];
    end
    return full;
  endfunction

  // Plus 0 to 2 with saturation, with the carry out of the low chunk given.
  // The carries into the upper chunks come from registered all-ones flags
  // rather than from the value, because synthesis rebuilds any carry it can
  // see as one slow ripple chain.
  function automatic logic [DATA_W-1:0] count_step(input logic [DATA_W-1:0] value,
                                                   input chunk_flags_t full, input logic [1:0] step,
                                                   input logic low_carry);
    logic [DATA_W-1:0] sum;
    logic carry;

    sum[CHUNK_W-1:0] = value[CHUNK_W-1:0] + CHUNK_W'(step);
    carry = low_carry;
    for (int c = 1; c < CHUNKS; c++) begin
      sum[c*CHUNK_W+:CHUNK_W] = value[c*CHUNK_W+:CHUNK_W] + CHUNK_W'(carry);
      carry = carry && full[c];
    end
    return carry ? '1 : sum;
  endfunction

  logic [NUM_COUNTERS-1:0] counter_write;
  logic [NUM_COUNTERS-1:0] counter_apply_r;
  logic [NUM_COUNTERS-1:0][CHUNKS-1:0] count_full_r;
  logic [DATA_W-1:0] count_selected;
  logic [DATA_W-1:0] merged_value;
  logic [DATA_W-1:0] count_merged_r;
  chunk_flags_t merged_full_r;
  logic merged_carry_two_r;
  logic merged_held_r;
  logic merged_load;
  logic [DATA_W-1:0] merged_hold;
  logic [DATA_W-1:0] merged_step;

  always_comb begin
    count_selected = '0;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (int'(counter_idx) == i) begin
        count_selected = count_r[i];
      end
    end
  end

  // A counter write is merged in its access cycle and lands in the cycle after,
  // so the bus ports stay out of the adders. The counter still counts the event
  // of the access cycle, but the landing discards that and adds it to the merged
  // value together with its own. No read can see the counter in between, because
  // the next read registers its data two cycles after the write at the earliest.
  assign merged_load  = pending_r && pready_r && mapped_r && counter_hit;
  assign merged_value = (i_pwdata & lane_mask) | (count_selected & ~lane_mask);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counter_apply_r <= '0;
      merged_held_r   <= 1'b0;
    end else begin
      counter_apply_r <= counter_write;
      merged_held_r   <= |(counter_write & i_events);
    end
  end

  // The flags of the merged value come from the bus in the access cycle, so
  // the landing needs no carry that depends on the value. These registers are
  // read only in the landing cycle and need no reset.
  always_ff @(posedge i_clk) begin
    if (merged_load) begin
      count_merged_r <= merged_value;
      merged_full_r <= full_chunks(merged_value);
      merged_carry_two_r <= merged_value[CHUNK_W-1:1] == '1;
    end
  end

  // One counter lands at a time, so the merged sums are shared
  assign merged_hold = count_step(
      count_merged_r, merged_full_r, {1'b0, merged_held_r}, merged_held_r && merged_full_r[0]
  );
  assign merged_step = count_step(
      count_merged_r,
      merged_full_r,
      merged_held_r ? 2'd2 : 2'd1,
      merged_held_r ? merged_carry_two_r : merged_full_r[0]
  );

  // Events come late from the other units, so they only pick between sums
  // that are ready.
  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter
    logic [DATA_W-1:0] count_up;
    logic [DATA_W-1:0] count_nxt;

    assign counter_write[i] = write_enable && counter_hit && int'(counter_idx) == i;
    assign count_up = count_step(count_r[i], count_full_r[i], 2'd1, count_full_r[i][0]);

    always_comb begin
      if (counter_apply_r[i]) begin
        count_nxt = i_events[i] ? merged_step : merged_hold;
      end else begin
        count_nxt = i_events[i] ? count_up : count_r[i];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r[i] <= '0;
        count_full_r[i] <= '0;
      end else begin
        count_r[i] <= count_nxt;
        count_full_r[i] <= full_chunks(count_nxt);
      end
    end
  end

  // Outputs
  assign o_prdata = prdata_r;
  assign o_pready = pready_r;
  assign o_pslverr = pslverr_r;
  assign o_irq = irq_r;
  assign o_cfg = cfg_r;
  assign o_sw_wake = sw_wake_r;
  assign o_ratio_load = ratio_load_r;
  assign o_ratio_load_value = {ratio_int_r, ratio_frac_r};

`ifndef SYNTHESIS
  // Assertions

  initial begin
    assert (NUM_CLASSES >= 4 && NUM_CLASSES <= MAX_CLASSES)
    else $error("NUM_CLASSES out of range");
    assert (NUM_DOMAINS >= 4 && NUM_DOMAINS <= MAX_DOMAINS)
    else $error("NUM_DOMAINS out of range");
    assert (ADDR_THRESH_BASE[CLASS_IDX_W+1:0] == '0)
    else $error("THRESH block not aligned to its size");
    assert (ADDR_TIMEOUT_BASE[DOMAIN_IDX_W+1:0] == '0)
    else $error("TIMEOUT block not aligned to its size");
    assert (ADDR_LOCK_TIME_BASE[DOMAIN_IDX_W+1:0] == '0)
    else $error("LOCK_TIME block not aligned to its size");
    assert (ADDR_COUNTER_BASE[COUNTER_IDX_W+1:0] == '0)
    else $error("COUNTER block not aligned to its size");
  end

  // Last-cycle values for the checks below
  logic [DATA_W-1:0] prdata_last_r;
  logic [NUM_COUNTERS-1:0][DATA_W-1:0] count_step_r;
  logic [NUM_COUNTERS-1:0][DATA_W+1:0] write_expect_r;

  // A counter written in cycle W must read, from cycle W + 2 on, the merged
  // value plus the events of W and W + 1, saturated
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_last_r  <= '0;
      count_step_r   <= '0;
      write_expect_r <= '0;
    end else begin
      prdata_last_r <= o_prdata;
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        count_step_r[i] <= count_r[i] + DATA_W'(i_events[i]);
        if (counter_write[i]) begin
          write_expect_r[i] <= {2'b00, (i_pwdata & lane_mask) | (count_r[i] & ~lane_mask)}
              + (DATA_W + 2)'(i_events[i]);
        end else begin
          write_expect_r[i] <= write_expect_r[i] + (DATA_W + 2)'(i_events[i]);
        end
      end
    end
  end

  // Known inputs and read data. An X taken in at an input sticks in a counter or
  // an interrupt bit until software writes it, so we report it here in the cycle
  // it enters. The checks below compare with === so that it is not reported
  // again in every later cycle.
  events_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_events));

  irq_set_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_irq_set));

  pwr_fault_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_pwr_fault));

  status_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_status));

  logic read_return;

  assign read_return = o_pready && !i_pwrite;

  read_data_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_return |-> !$isunknown(o_prdata));

  // APB response
  pready_in_reset_a :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pready);

  write_no_wait_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && !i_penable && i_pwrite |=> o_pready);

  read_one_wait_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && !i_penable && !i_pwrite ##1 i_psel && i_penable |-> !o_pready ##1 o_pready);

  pready_single_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready);

  pslverr_with_pready_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);

  pslverr_read_zero_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pslverr && !i_pwrite |-> o_prdata == '0);

  prdata_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_psel && i_penable && !i_pwrite) |=> o_prdata === prdata_last_r);

  unmapped_no_write_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_enable |-> mapped_r && !o_pslverr);

  // Interrupt and fault bits
  irq_line_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r));

  for (genvar b = 0; b < NUM_IRQS; b++) begin : g_irq_check
    irq_set_wins_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_irq_set[b] |=> irq_status_r[b]);

    irq_clear_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        irq_clear[b] && !i_irq_set[b] |=> !irq_status_r[b]);

    irq_sticky_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        irq_status_r[b] && !irq_clear[b] |=> irq_status_r[b]);
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_fault_check
    fault_set_wins_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pwr_fault[d] |=> pwr_fault_r[d]);

    fault_clear_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pwr_fault_clear[d] && !i_pwr_fault[d] |=> !pwr_fault_r[d]);

    fault_sticky_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pwr_fault_r[d] && !pwr_fault_clear[d] |=> pwr_fault_r[d]);
  end

  // Counters
  localparam logic [DATA_W-1:0] COUNT_MAX = '1;
  logic [NUM_COUNTERS-1:0][DATA_W-1:0] write_expect_sat;

  write_spacing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |counter_apply_r |-> !(|counter_write) && !read_capture);

  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_count_check
    count_flags_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_full_r[i] == full_chunks(
        count_r[i]
    ));

    count_saturates_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        &count_r[i] && !counter_apply_r[i] |=> &count_r[i]);

    count_step_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !counter_write[i] && !counter_apply_r[i] && !(&count_r[i]) |=> count_r[i] === count_step_r[i]);

    assign write_expect_sat[i] = write_expect_r[i] > (DATA_W + 2)'(COUNT_MAX) ? COUNT_MAX
        : write_expect_r[i][DATA_W-1:0];

    count_write_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        counter_apply_r[i] |=> count_r[i] === write_expect_sat[i]);
  end
`endif

endmodule
