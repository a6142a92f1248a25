// Register block on APB4 with the indirect table access, the interrupt and the
// event counters. Every access takes one access cycle: we decode the address
// and register the read data and the error in the setup cycle, and a write
// lands at the end of the access cycle. The counters add in 4-bit chunks whose
// carries come from registered all-ones flags, so no 32-bit carry chain sits
// between an event and its counter.
module rbl_dba_regs
  import rbl_dba_pkg::*;
#(
    parameter int NUM_ALLOC   = 256,
    parameter int NUM_ONU     = 64,
    parameter int MAP_RECORDS = 256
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

    // Build settings
    output logic       o_enable,
    output build_cfg_t o_regs_cfg,

    // Table commands
    output logic                                       o_sw_valid,
    output logic                                       o_sw_write,
    output table_e                                     o_sw_table,
    output logic   [$clog2(NUM_ALLOC)+SNAP_SLOT_W-1:0] o_sw_index,
    output logic   [                     CONFIG_W-1:0] o_sw_wdata,
    input  logic                                       i_sw_done,
    input  logic   [                     CONFIG_W-1:0] i_sw_rdata,

    // Status
    input logic                   i_init_done,
    input logic                   i_build_busy,
    input logic                   i_published,
    input logic [      SEQ_W-1:0] i_last_seq,
    input logic [BUILD_CYC_W-1:0] i_build_last,
    input logic [BUILD_CYC_W-1:0] i_build_worst,

    // Counter events
    input logic i_cnt_map,
    input logic i_cnt_overrun,
    input logic i_cnt_report,
    input logic i_cnt_stale,
    input logic i_cnt_shortfall,
    input logic i_cnt_record_cut,
    input logic i_cnt_order_error,
    input logic i_cnt_skipped,
    input logic i_cnt_directed,
    input logic i_cnt_directed_dropped
);

  localparam int DATA_W = 32;
  localparam int LANES = DATA_W / 8;
  localparam int WORD_ADDR_W = ADDR_W - 2;
  localparam int INDEX_W = 13;
  localparam int SW_INDEX_W = $clog2(NUM_ALLOC) + SNAP_SLOT_W;
  localparam int TBL_WORDS = CONFIG_W / DATA_W;
  localparam int COUNTER_IDX_W = 4;
  localparam logic [WORD_ADDR_W-1:0] COUNTER_WORD = ADDR_COUNTER0[ADDR_W-1:2];

  // Register layouts
  typedef struct packed {
    logic        busy;
    logic        error;
    logic [23:0] reserved_hi;
    logic [1:0]  table_sel;
    logic [2:0]  reserved_lo;
    logic        write;
  } tbl_cmd_reg_t;

  typedef struct packed {
    logic [15:0]      reserved_hi;
    logic [SEQ_W-1:0] seq;
    logic [4:0]       reserved_lo;
    logic             published;
    logic             building;
    logic             init_done;
  } status_reg_t;

  // Address decode
  function automatic logic word_mapped(input logic [WORD_ADDR_W-1:0] word);
    logic [ADDR_W-1:0] addr;
    addr = {word, 2'b00};
    case (addr)
      ADDR_ID, ADDR_CTRL, ADDR_FRAME_WORDS, ADDR_DBRU_WORDS, ADDR_PLOAMU_WORDS, ADDR_OVERHEAD0,
          ADDR_OVERHEAD1, ADDR_OVERHEAD2, ADDR_OVERHEAD3, ADDR_TBL_INDEX, ADDR_TBL_DATA0,
          ADDR_TBL_DATA1, ADDR_TBL_DATA2, ADDR_TBL_DATA3, ADDR_TBL_CMD, ADDR_STATUS,
          ADDR_BUILD_LAST, ADDR_BUILD_WORST, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_IRQ_TEST: begin
        return 1'b1;
      end
      default: begin
        return word >= COUNTER_WORD && word < COUNTER_WORD + WORD_ADDR_W'(NUM_COUNTERS);
      end
    endcase
  endfunction

  function automatic logic word_is_table(input logic [WORD_ADDR_W-1:0] word);
    logic [ADDR_W-1:0] addr;
    addr = {word, 2'b00};
    return addr == ADDR_TBL_INDEX || addr == ADDR_TBL_DATA0 || addr == ADDR_TBL_DATA1
        || addr == ADDR_TBL_DATA2 || addr == ADDR_TBL_DATA3 || addr == ADDR_TBL_CMD;
  endfunction

  // Registers
  logic enable_r;
  logic [WORD_W-1:0] frame_words_r;
  logic [DBRU_W-1:0] dbru_words_r;
  logic [PLOAMU_W-1:0] ploamu_words_r;
  logic [NUM_PROFILES-1:0][OVERHEAD_W-1:0] overhead_r;
  logic [INDEX_W-1:0] tbl_index_r;
  logic [TBL_WORDS-1:0][DATA_W-1:0] tbl_data_r;
  logic cmd_write_r;
  table_e cmd_table_r;
  logic busy_r;
  logic error_r;
  logic cmd_run;
  logic cmd_refused;
  logic [NUM_IRQ-1:0] irq_status_r;
  logic [NUM_IRQ-1:0] irq_enable_r;
  logic irq_r;
  logic [NUM_COUNTERS-1:0][DATA_W-1:0] count_r;

  // APB phases. A transfer is answered in the cycle after the one that first
  // selects it, which is the first access cycle of a well-formed transfer.
  logic pready_r;
  logic pslverr_r;
  logic [DATA_W-1:0] prdata_r;
  logic [WORD_ADDR_W-1:0] access_word_r;
  logic answer;
  logic busy_at_access;
  logic setup_mapped;
  logic setup_refused;
  logic [WORD_ADDR_W-1:0] setup_word;
  logic [DATA_W-1:0] read_view;

  assign answer = i_psel && !(i_penable && pready_r);
  assign setup_word = i_paddr[ADDR_W-1:2];
  assign busy_at_access = busy_r && !i_sw_done && !(cmd_run && cmd_refused);
  assign setup_mapped = word_mapped(setup_word);
  assign setup_refused = i_pwrite && busy_at_access && word_is_table(setup_word);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r <= 1'b0;
      pslverr_r <= 1'b0;
      prdata_r <= '0;
      access_word_r <= '0;
    end else begin
      pready_r <= answer;
      if (answer) begin
        pslverr_r <= !setup_mapped || setup_refused;
        prdata_r <= (!i_pwrite && setup_mapped) ? read_view : '0;
        access_word_r <= setup_word;
      end
    end
  end

  // Read multiplexer, from the setup cycle's address
  tbl_cmd_reg_t cmd_view;
  status_reg_t status_view;
  logic [ADDR_W-1:0] setup_addr;
  logic [COUNTER_IDX_W-1:0] setup_counter;

  assign setup_addr = {setup_word, 2'b00};
  assign setup_counter = COUNTER_IDX_W'(setup_word - COUNTER_WORD);

  always_comb begin
    cmd_view = '0;
    cmd_view.busy = busy_r;
    cmd_view.error = error_r;

    status_view = '0;
    status_view.init_done = i_init_done;
    status_view.building = i_build_busy;
    status_view.published = i_published;
    status_view.seq = i_last_seq;
  end

  always_comb begin
    case (setup_addr)
      ADDR_ID: read_view = ID_VALUE;
      ADDR_CTRL: read_view = DATA_W'(enable_r);
      ADDR_FRAME_WORDS: read_view = DATA_W'(frame_words_r);
      ADDR_DBRU_WORDS: read_view = DATA_W'(dbru_words_r);
      ADDR_PLOAMU_WORDS: read_view = DATA_W'(ploamu_words_r);
      ADDR_OVERHEAD0: read_view = DATA_W'(overhead_r[0]);
      ADDR_OVERHEAD1: read_view = DATA_W'(overhead_r[1]);
      ADDR_OVERHEAD2: read_view = DATA_W'(overhead_r[2]);
      ADDR_OVERHEAD3: read_view = DATA_W'(overhead_r[3]);
      ADDR_TBL_INDEX: read_view = DATA_W'(tbl_index_r);
      ADDR_TBL_DATA0: read_view = tbl_data_r[0];
      ADDR_TBL_DATA1: read_view = tbl_data_r[1];
      ADDR_TBL_DATA2: read_view = tbl_data_r[2];
      ADDR_TBL_DATA3: read_view = tbl_data_r[3];
      ADDR_TBL_CMD: read_view = cmd_view;
      ADDR_STATUS: read_view = status_view;
      ADDR_BUILD_LAST: read_view = DATA_W'(i_build_last);
      ADDR_BUILD_WORST: read_view = DATA_W'(i_build_worst);
      ADDR_IRQ_STATUS: read_view = DATA_W'(irq_status_r);
      ADDR_IRQ_ENABLE: read_view = DATA_W'(irq_enable_r);
      default: begin
        read_view = '0;
        for (int i = 0; i < NUM_COUNTERS; i++) begin
          if (int'(setup_counter) == i) begin
            read_view = count_r[i];
          end
        end
      end
    endcase
  end

  // CTRL.ENABLE for the frame unit. A frame start in the access cycle of a
  // CTRL write must see the written value, but the access-cycle write decode
  // from i_pwrite is too slow to sit in front of the build decision. APB4
  // holds the address, direction, strobes and data from setup to access, so
  // we decode the write in the setup cycle and only mux in the access cycle.
  logic ctrl_setup_r;
  logic ctrl_value_r;
  logic ctrl_access;
  logic enable_live;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_setup_r <= 1'b0;
      ctrl_value_r <= 1'b0;
    end else begin
      ctrl_setup_r <= answer && i_pwrite && setup_addr == ADDR_CTRL && i_pstrb[0];
      ctrl_value_r <= i_pwdata[CTRL_ENABLE];
    end
  end

  assign ctrl_access = ctrl_setup_r && i_psel && i_penable;
  assign enable_live = ctrl_access ? ctrl_value_r : enable_r;

  // Writes, in the access cycle
  logic write_enable;
  logic [ADDR_W-1:0] access_addr;
  logic [DATA_W-1:0] lane_mask;
  logic [NUM_IRQ-1:0] set_bits;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign lane_mask[lane*8+:8] = {8{i_pstrb[lane]}};
  end

  assign write_enable = i_psel && i_penable && i_pwrite && pready_r && !pslverr_r;
  assign access_addr = {access_word_r, 2'b00};
  assign set_bits = NUM_IRQ'(i_pwdata & lane_mask);

  function automatic logic [DATA_W-1:0] merge(input logic [DATA_W-1:0] current,
                                              input logic [DATA_W-1:0] written,
                                              input logic [DATA_W-1:0] mask);
    return (written & mask) | (current & ~mask);
  endfunction

  logic write_ctrl;
  logic write_frame_words;
  logic write_dbru_words;
  logic write_ploamu_words;
  logic [NUM_PROFILES-1:0] write_overhead;
  logic write_index;
  logic [TBL_WORDS-1:0] write_data;
  logic write_cmd;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_irq_test;

  assign write_ctrl = write_enable && access_addr == ADDR_CTRL;
  assign write_frame_words = write_enable && access_addr == ADDR_FRAME_WORDS;
  assign write_dbru_words = write_enable && access_addr == ADDR_DBRU_WORDS;
  assign write_ploamu_words = write_enable && access_addr == ADDR_PLOAMU_WORDS;
  assign write_overhead[0] = write_enable && access_addr == ADDR_OVERHEAD0;
  assign write_overhead[1] = write_enable && access_addr == ADDR_OVERHEAD1;
  assign write_overhead[2] = write_enable && access_addr == ADDR_OVERHEAD2;
  assign write_overhead[3] = write_enable && access_addr == ADDR_OVERHEAD3;
  assign write_index = write_enable && access_addr == ADDR_TBL_INDEX;
  assign write_data[0] = write_enable && access_addr == ADDR_TBL_DATA0;
  assign write_data[1] = write_enable && access_addr == ADDR_TBL_DATA1;
  assign write_data[2] = write_enable && access_addr == ADDR_TBL_DATA2;
  assign write_data[3] = write_enable && access_addr == ADDR_TBL_DATA3;
  assign write_irq_status = write_enable && access_addr == ADDR_IRQ_STATUS;
  assign write_irq_enable = write_enable && access_addr == ADDR_IRQ_ENABLE;
  assign write_irq_test = write_enable && access_addr == ADDR_IRQ_TEST;

  // The command fields sit in byte 0, so a write without that strobe starts
  // nothing
  assign write_cmd = write_enable && access_addr == ADDR_TBL_CMD && i_pstrb[0];

  // Build settings
  logic [  WORD_W-1:0] frame_words_word;
  logic [  DBRU_W-1:0] dbru_words_word;
  logic [PLOAMU_W-1:0] ploamu_words_word;
  logic [ INDEX_W-1:0] index_word;

  assign frame_words_word = WORD_W'(merge(DATA_W'(frame_words_r), i_pwdata, lane_mask));
  assign dbru_words_word = DBRU_W'(merge(DATA_W'(dbru_words_r), i_pwdata, lane_mask));
  assign ploamu_words_word = PLOAMU_W'(merge(DATA_W'(ploamu_words_r), i_pwdata, lane_mask));
  assign index_word = INDEX_W'(merge(DATA_W'(tbl_index_r), i_pwdata, lane_mask));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      frame_words_r <= RESET_FRAME_WORDS;
      dbru_words_r <= RESET_DBRU_WORDS;
      ploamu_words_r <= RESET_PLOAMU_WORDS;
      overhead_r <= {NUM_PROFILES{RESET_OVERHEAD}};
      tbl_index_r <= '0;
    end else begin
      if (write_ctrl && i_pstrb[0]) begin
        enable_r <= i_pwdata[CTRL_ENABLE];
      end
      if (write_frame_words) begin
        frame_words_r <= frame_words_word;
      end
      if (write_dbru_words) begin
        dbru_words_r <= dbru_words_word;
      end
      if (write_ploamu_words) begin
        ploamu_words_r <= ploamu_words_word;
      end
      for (int p = 0; p < NUM_PROFILES; p++) begin
        if (write_overhead[p]) begin
          overhead_r[p] <= OVERHEAD_W'(merge(DATA_W'(overhead_r[p]), i_pwdata, lane_mask));
        end
      end
      if (write_index) begin
        tbl_index_r <= index_word;
      end
    end
  end

  // Table command. A command runs under the same rule as the tables take it:
  // after the init walk and outside a build, where a build start cycle still
  // counts as outside because the command was written before its frame start.
  // It is checked when it runs, against the DBRU_WORDS of that cycle, and a
  // refused command ends there with the error and never reaches the tables.
  // Only the checked fields of the staged config are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  config_t cmd_config;
  /* verilator lint_on UNUSEDSIGNAL */
  logic issued_r;
  logic build_busy_prev_r;
  int index_limit;
  logic index_bad;
  logic config_bad;

  assign cmd_config = tbl_data_r;
  assign index_limit = cmd_table_r == TABLE_SNAPSHOT ? NUM_ALLOC * SNAP_SLOTS : NUM_ALLOC;
  assign index_bad = 32'(tbl_index_r) >= index_limit;
  assign config_bad = (15'(cmd_config.fixed_words) + 15'(dbru_words_r) > 15'(GRANT_MAX))
      || 32'(cmd_config.onu) >= NUM_ONU || cmd_config.surplus_class > CLASS_BE3;
  assign cmd_refused = index_bad || (cmd_write_r && (cmd_table_r != TABLE_CONFIG || config_bad));
  assign cmd_run = busy_r && !issued_r && i_init_done && !(i_build_busy && build_busy_prev_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_data_r <= '0;
      cmd_write_r <= 1'b0;
      cmd_table_r <= TABLE_CONFIG;
      busy_r <= 1'b0;
      issued_r <= 1'b0;
      error_r <= 1'b0;
      build_busy_prev_r <= 1'b0;
    end else begin
      build_busy_prev_r <= i_build_busy;
      for (int w = 0; w < TBL_WORDS; w++) begin
        if (write_data[w]) begin
          tbl_data_r[w] <= merge(tbl_data_r[w], i_pwdata, lane_mask);
        end
      end
      if (write_cmd) begin
        busy_r <= 1'b1;
        cmd_write_r <= i_pwdata[TBL_CMD_WRITE];
        cmd_table_r <= table_e'(i_pwdata[TBL_CMD_TABLE_LSB+:2]);
      end
      if (cmd_run) begin
        error_r  <= cmd_refused;
        busy_r   <= !cmd_refused;
        issued_r <= !cmd_refused;
      end
      if (i_sw_done) begin
        busy_r   <= 1'b0;
        issued_r <= 1'b0;
        if (!cmd_write_r) begin
          tbl_data_r <= i_sw_rdata;
        end
      end
    end
  end

  // Interrupt. A cause raised in the cycle of its clear stays set.
  logic [NUM_IRQ-1:0] irq_set;
  logic [NUM_IRQ-1:0] irq_clear;
  logic [NUM_IRQ-1:0] irq_status_nxt;
  logic [NUM_IRQ-1:0] irq_enable_nxt;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_MAP] = i_cnt_map;
    irq_set[IRQ_OVERRUN] = i_cnt_overrun;
    irq_set[IRQ_SKIPPED] = i_cnt_skipped;
    irq_set[IRQ_SHORTFALL] = i_cnt_shortfall;
    irq_set[IRQ_RECORD_CUT] = i_cnt_record_cut;
    irq_set[IRQ_ORDER_ERROR] = i_cnt_order_error;
    irq_set[IRQ_STALE] = i_cnt_stale;
    irq_set[IRQ_TABLE_ERROR] = cmd_run && cmd_refused;
    if (write_irq_test) begin
      irq_set = irq_set | set_bits;
    end
  end

  assign irq_clear = write_irq_status ? set_bits : '0;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;
  assign irq_enable_nxt = write_irq_enable ? NUM_IRQ'(merge(
      DATA_W'(irq_enable_r), i_pwdata, lane_mask
  )) : irq_enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r <= |(irq_status_nxt & irq_enable_nxt);
    end
  end

  // Event counters
  localparam int CHUNK_W = 4;
  localparam int CHUNKS = DATA_W / CHUNK_W;

  logic [NUM_COUNTERS-1:0] events;
  logic [COUNTER_IDX_W-1:0] access_counter;
  logic counter_hit;

  assign events[CNT_MAPS] = i_cnt_map;
  assign events[CNT_OVERRUNS] = i_cnt_overrun;
  assign events[CNT_REPORTS] = i_cnt_report;
  assign events[CNT_STALE] = i_cnt_stale;
  assign events[CNT_SHORTFALL] = i_cnt_shortfall;
  assign events[CNT_RECORD_CUT] = i_cnt_record_cut;
  assign events[CNT_ORDER_ERROR] = i_cnt_order_error;
  assign events[CNT_SKIPPED] = i_cnt_skipped;
  assign events[CNT_DIRECTED] = i_cnt_directed;
  assign events[CNT_DIRECTED_DROPPED] = i_cnt_directed_dropped;

  assign access_counter = COUNTER_IDX_W'(access_word_r - COUNTER_WORD);
  assign counter_hit = access_word_r >= COUNTER_WORD
      && access_word_r < COUNTER_WORD + WORD_ADDR_W'(NUM_COUNTERS);

  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter
    logic [CHUNKS-1:0] full_r;
    logic [CHUNKS-1:0] carry;
    logic [DATA_W-1:0] count_up;
    logic [DATA_W-1:0] count_nxt;
    logic clear;

    // Chunk c steps when every chunk below it is all ones
    assign carry[0] = events[i];
    for (genvar c = 1; c < CHUNKS; c++) begin : g_carry
      assign carry[c] = carry[c-1] && full_r[c-1];
    end

    for (genvar c = 0; c < CHUNKS; c++) begin : g_chunk
      assign count_up[c*CHUNK_W+:CHUNK_W] = count_r[i][c*CHUNK_W+:CHUNK_W] + CHUNK_W'(carry[c]);
    end

    // A write clears the written bytes, and the event of that cycle is lost
    assign clear = write_enable && counter_hit && int'(access_counter) == i;

    always_comb begin
      if (clear) begin
        count_nxt = count_r[i] & ~lane_mask;
      end else if (&full_r) begin
        count_nxt = count_r[i];
      end else begin
        count_nxt = count_up;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r[i] <= '0;
        full_r <= '0;
      end else begin
        count_r[i] <= count_nxt;
        for (int c = 0; c < CHUNKS; c++) begin
          full_r[c] <= &count_nxt[c*CHUNK_W+:CHUNK_W];
        end
      end
    end
  end

  // Outputs
  assign o_prdata = prdata_r;
  assign o_pready = pready_r && i_rst_n;
  assign o_pslverr = pslverr_r;
  assign o_irq = irq_r;
  assign o_enable = enable_live;
  assign o_regs_cfg = '{
          frame_words: frame_words_r,
          dbru_words: dbru_words_r,
          ploamu_words: ploamu_words_r,
          overhead: overhead_r
      };
  assign o_sw_valid = issued_r || (cmd_run && !cmd_refused);
  assign o_sw_write = cmd_write_r;
  assign o_sw_table = cmd_table_r;
  assign o_sw_index = tbl_index_r[SW_INDEX_W-1:0];
  assign o_sw_wdata = tbl_data_r;

`ifndef SYNTHESIS
  // Assertions

  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  initial begin
    assert (MAP_RECORDS <= MAX_RECORDS && NUM_ALLOC <= MAX_ALLOC && NUM_ONU <= MAX_ONU)
    else $error("build parameters over the package limits");
    assert (NUM_COUNTERS <= (1 << COUNTER_IDX_W))
    else $error("counter index too narrow");
  end

  // A done comes only for a command in flight
  assert property (i_sw_done |-> issued_r)
  else $error("table command done while none was issued");

  // The command fields hold while it is in flight
  assert property (busy_r && !i_sw_done |=> $stable(
      tbl_index_r
  ) && $stable(
      cmd_write_r
  ) && $stable(
      cmd_table_r
  ) && (cmd_write_r ? $stable(
      tbl_data_r
  ) : 1'b1))
  else $error("table command changed in flight");

  // The enable seen by the frame unit in an access cycle is the value that
  // CTRL.ENABLE takes at its end
  assert property (i_psel && i_penable |=> enable_r == $past(enable_live))
  else $error("CTRL.ENABLE for the frame unit differs from the register");

  // A setup-phase CTRL write always meets its access cycle answered
  assert property (ctrl_setup_r |-> pready_r)
  else $error("CTRL write decoded without an access cycle");

  // A counter never wraps
  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter_check
    assert property ($past(
        i_rst_n
    ) && $past(
        count_r[i]
    ) == '1 && !$past(
        g_counter[i].clear
    ) |-> count_r[i] == '1)
    else $error("counter %0d wrapped", i);
  end
`endif

endmodule
