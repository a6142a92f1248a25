`timescale 1ps / 1fs

// Top-level testbench of rbl_psm
module rbl_psm_tb
  import rbl_psm_pkg::*;
#(
    parameter int GRANT_DEPTH = 16,
    parameter int NUM_CLASSES = 8,
    parameter int NUM_DOMAINS = 6,
    parameter int FRAC_WIDTH = 32,
    parameter int BUILD = 1,
    parameter logic [31:0] LOCAL_TIME_START = '0
);

  localparam domain_kinds_t DOMAIN_KIND = BUILD == 0 ? DOMAIN_KIND_MIN :
                                          BUILD == 2 ? DOMAIN_KIND_MAX : DOMAIN_KIND_DEFAULT;
  localparam real MAIN_HZ = 622.08e6;
  localparam real MAIN_PERIOD_PS = 1.0e12 / MAIN_HZ;
  localparam real FRAME_PS = 125.0e6;

  // Reference model
  import "DPI-C" function chandle rbl_psm_model_new(input int num_classes, input int num_domains,
                                                    input int domain_kinds);
  import "DPI-C" function void rbl_psm_model_set_option(input chandle handle, input int option, input int value);
  import "DPI-C" function int rbl_psm_model_step(input chandle handle, input int in_words[41]);
  import "DPI-C" function string rbl_psm_model_message(input chandle handle);
  import "DPI-C" function int rbl_psm_model_read_check(input chandle handle, input int addr, input int data);
  import "DPI-C" function int rbl_psm_model_expected(input chandle handle, input int addr);
  import "DPI-C" function int rbl_psm_model_expected_care(input chandle handle, input int addr);
  import "DPI-C" function int rbl_psm_model_mapped(input chandle handle, input int addr);
  import "DPI-C" function void rbl_psm_model_note_read(input chandle handle, input int addr);
  import "DPI-C" function int rbl_psm_model_state(input chandle handle);
  import "DPI-C" function int rbl_psm_model_allow_mask(input chandle handle);
  import "DPI-C" function int rbl_psm_model_cause(input chandle handle);
  import "DPI-C" function int rbl_psm_model_pwr_fault(input chandle handle);
  import "DPI-C" function int rbl_psm_model_counter_lo(input chandle handle, input int index);
  import "DPI-C" function int rbl_psm_model_counter_hi(input chandle handle, input int index);
  import "DPI-C" function void rbl_psm_model_count(input chandle handle, input int index, input int lo_add,
                                                   input int hi_add);
  import "DPI-C" function void rbl_psm_model_counter_unknown(input chandle handle, input int index);
  import "DPI-C" function void rbl_psm_model_irq_unknown(input chandle handle, input int bit_index);
  import "DPI-C" function void rbl_psm_model_ratio_unknown(input chandle handle);
  import "DPI-C" function void rbl_psm_model_sleep_edge(input chandle handle, input int sleep_rst_n);

  // Step input words, as in the model's header
  localparam int IN_RST_N = 0;
  localparam int IN_OLT_VALID = 1;
  localparam int IN_OLT_READY = 2;
  localparam int IN_OLT_EVENT = 3;
  localparam int IN_OLT_MASK = 4;
  localparam int IN_OLT_ACK_TYPE = 5;
  localparam int IN_REQ_VALID = 6;
  localparam int IN_REQ_READY = 7;
  localparam int IN_REQ_TYPE = 8;
  localparam int IN_GRANT_VALID = 9;
  localparam int IN_GRANT_READY = 10;
  localparam int IN_GRANT_FORCED = 11;
  localparam int IN_RX_SYNC = 12;
  localparam int IN_FRAME_SYNC = 13;
  localparam int IN_STROBE_OOS = 14;
  localparam int IN_PWR_REQ = 15;
  localparam int IN_PWR_ACK = 16;
  localparam int IN_STATE = 17;
  localparam int IN_IRQ = 18;
  localparam int IN_APB_WRITE = 19;
  localparam int IN_APB_ADDR = 20;
  localparam int IN_APB_WDATA = 21;
  localparam int IN_APB_STRB = 22;
  localparam int IN_HINTS = 23;
  localparam int IN_MISS_VALID = 24;
  localparam int IN_OCC = 25;
  localparam int IN_WORDS = 41;

  localparam int HINT_ARMED = 0;
  localparam int HINT_LOCK = 1;
  localparam int HINT_TB_FAULT = 2;
  localparam int HINT_TIMED_WAKE = 3;
  localparam int HINT_BURST = 4;
  localparam int HINT_QUEUED = 5;
  localparam int HINT_DEMAND = 6;
  localparam int X0 = 0;
  localparam int X1 = 1;
  localparam int XX = 2;

  localparam int OPT_CHECK_STATE = 0;
  localparam int OPT_CHECK_REQ = 1;
  localparam int OPT_CHECK_PWR = 2;
  localparam int OPT_CHECK_IRQ = 3;

  // ------------------------------------------------------------------------
  // Clocks and resets

  logic clk = 1'b0;
  longint cyc = 0;

  logic sleep_clk;
  rbl_psm_sleep_osc u_osc (.o_clk(sleep_clk));

  logic rst_n = 1'b0;
  logic sleep_rst_n = 1'b0;

  // ------------------------------------------------------------------------
  // Design and its surroundings

  logic psel;
  logic penable;
  logic pwrite;
  logic [ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  logic olt_valid;
  logic olt_ready;
  olt_event_e olt_event;
  logic [NUM_MODES-1:0] olt_mask;
  req_type_e olt_ack_type;

  logic req_valid;
  logic req_ready;
  req_type_e req_type;

  logic grant_valid;
  logic grant_ready;
  logic [TIME_W-1:0] grant_start;
  logic [SIZE_W-1:0] grant_size;
  logic grant_forced;
  logic [TAG_W-1:0] grant_tag;

  logic miss_valid;
  logic [TAG_W-1:0] miss_tag;
  miss_reason_e miss_reason;

  logic rx_sync;
  logic frame_sync;
  logic [SFC_W-1:0] sfc;

  logic [TIME_W-1:0] local_time;
  logic pred_frame_start;
  logic [SFC_W-1:0] pred_sfc;
  logic pred_valid;

  logic [NUM_CLASSES-1:0][OCC_W-1:0] class_occ = '0;
  logic [NUM_DOMAINS-1:0] pwr_req;
  logic [NUM_DOMAINS-1:0] pwr_ack;
  psm_state_e state;

  // The main clock follows true time exactly while the receiver is in sync,
  // and runs main_ppm_oos off while it is not, as a free-running local
  // reference would. Each edge is placed from the running phase, so rounding
  // never builds up.
  real main_ppm_oos = 0.0;
  real main_ppm = 0.0;
  real main_seg_start_ps = 0.0;
  real main_seg_start_halves = 0.0;
  real main_halves = 0.0;
  real main_stretch = 1.0;
  event main_ppm_changed;

  initial begin
    forever begin
      real next_ps;
      real ppm_now;
      ppm_now = rx_sync ? 0.0 : main_ppm_oos;
      if (ppm_now != main_ppm) begin
        main_ppm = ppm_now;
        main_stretch = 1.0 + 1.0e-6 * main_ppm;
        main_seg_start_ps = $realtime;
        main_seg_start_halves = main_halves;
        ->main_ppm_changed;
      end
      main_halves += 1.0;
      next_ps = main_seg_start_ps + (main_halves - main_seg_start_halves) * (MAIN_PERIOD_PS / 2.0) / main_stretch;
      /* verilator lint_off ZERODLY */
      #(next_ps - $realtime);
      /* verilator lint_on ZERODLY */
      if (!clk) cyc++;
      clk = ~clk;
    end
  end

  rbl_psm #(
      .GRANT_DEPTH(GRANT_DEPTH),
      .NUM_CLASSES(NUM_CLASSES),
      .NUM_DOMAINS(NUM_DOMAINS),
      .FRAC_WIDTH      (FRAC_WIDTH),
      .DOMAIN_KIND     (DOMAIN_KIND),
      .LOCAL_TIME_START(LOCAL_TIME_START)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_sleep_clk       (sleep_clk),
      .i_sleep_rst_n     (sleep_rst_n),
      .i_psel            (psel),
      .i_penable         (penable),
      .i_pwrite          (pwrite),
      .i_paddr           (paddr),
      .i_pwdata          (pwdata),
      .i_pstrb           (pstrb),
      .i_pprot           (pprot),
      .o_prdata          (prdata),
      .o_pready          (pready),
      .o_pslverr         (pslverr),
      .o_irq             (irq),
      .i_olt_valid       (olt_valid),
      .o_olt_ready       (olt_ready),
      .i_olt_event       (olt_event),
      .i_olt_mask        (olt_mask),
      .i_olt_ack_type    (olt_ack_type),
      .o_req_valid       (req_valid),
      .i_req_ready       (req_ready),
      .o_req_type        (req_type),
      .i_grant_valid     (grant_valid),
      .o_grant_ready     (grant_ready),
      .i_grant_start     (grant_start),
      .i_grant_size      (grant_size),
      .i_grant_forced    (grant_forced),
      .i_grant_tag       (grant_tag),
      .o_miss_valid      (miss_valid),
      .o_miss_tag        (miss_tag),
      .o_miss_reason     (miss_reason),
      .i_rx_sync         (rx_sync),
      .i_frame_sync      (frame_sync),
      .i_sfc             (sfc),
      .o_local_time      (local_time),
      .o_pred_frame_start(pred_frame_start),
      .o_pred_sfc        (pred_sfc),
      .o_pred_valid      (pred_valid),
      .i_class_occ       (class_occ),
      .o_pwr_req         (pwr_req),
      .i_pwr_ack         (pwr_ack),
      .o_state           (state)
  );

  rbl_psm_apb_master u_apb (
      .i_clk    (clk),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  rbl_psm_olt_model u_olt (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .o_olt_valid   (olt_valid),
      .i_olt_ready   (olt_ready),
      .o_olt_event   (olt_event),
      .o_olt_mask    (olt_mask),
      .o_olt_ack_type(olt_ack_type),
      .i_req_valid   (req_valid),
      .o_req_ready   (req_ready),
      .i_req_type    (req_type)
  );

  rbl_psm_grant_source u_grant (
      .i_clk   (clk),
      .o_valid (grant_valid),
      .i_ready (grant_ready),
      .o_start (grant_start),
      .o_size  (grant_size),
      .o_forced(grant_forced),
      .o_tag   (grant_tag)
  );

  rbl_psm_framer_model #(
      .NUM_DOMAINS(NUM_DOMAINS),
      .DOMAIN_KIND(DOMAIN_KIND)
  ) u_framer (
      .i_clk       (clk),
      .i_pwr_ack   (pwr_ack),
      .o_rx_sync   (rx_sync),
      .o_frame_sync(frame_sync),
      .o_sfc       (sfc)
  );

  rbl_psm_pmu_model #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_pmu (
      .i_clk    (clk),
      .i_pwr_req(pwr_req),
      .o_pwr_ack(pwr_ack)
  );

  // ------------------------------------------------------------------------
  // Test bookkeeping

  chandle model;
  string test_name = "";
  int unsigned seed = 1;
  bit result_done = 1'b0;
  longint max_cycles = 40_000_000;

  function automatic void tb_fail(input string reason);
    if (!result_done) begin
      result_done = 1'b1;
      $display("RESULT FAIL %s: %s", test_name, reason);
      $fatal(1, "%s", reason);
    end
  endfunction

  task automatic tb_pass();
    if (!result_done) begin
      result_done = 1'b1;
      $display("RESULT PASS %s", test_name);
    end
    $finish;
  endtask

  function automatic void metric(input string key, input string value);
    $display("METRIC %s %s %s", test_name, key, value);
  endfunction

  function automatic void check(input bit ok, input string what);
    if (!ok) tb_fail(what);
  endfunction

  // Trace of the ports on +TRACE, for debugging
  bit trace = 1'b0;
  psm_state_e trace_state = ST_ACTIVE_HELD;
  always @(posedge clk) begin
    if (trace && (state != trace_state || frame_sync || pred_frame_start || (rx_sync != sync_hist[0])))
      $display("%0d state %s frame_sync %b rx_sync %b pred %b/%b window %0d", cyc, state.name(), frame_sync, rx_sync,
               pred_frame_start, pred_valid, strobe_oos_next);
    trace_state = state;
    if (trace && (psel || olt_valid || req_valid || grant_valid || miss_valid))
      $display("%0d apb %b%b%b a=%03h w=%08h r=%08h rdy=%b err=%b | olt %b%b %0d %b | req %b%b %0d | grant %b%b | miss %b | st %0d req %b ack %b",
               cyc, psel, penable, pwrite, paddr, pwdata, prdata, pready, pslverr, olt_valid, olt_ready, olt_event,
               olt_mask, req_valid, req_ready, req_type, grant_valid, grant_ready, miss_valid, state, pwr_req, pwr_ack);
  end

  always @(posedge clk) if (cyc > max_cycles) tb_fail($sformatf("watchdog: no result after %0d cycles", cyc));

  // ------------------------------------------------------------------------
  // UNI queues

  function automatic void set_occ(input int class_index, input int unsigned value);
    class_occ[class_index] <= OCC_W'(value);
  endfunction

  function automatic void clear_occ();
    class_occ <= '0;
  endfunction

  // ------------------------------------------------------------------------
  // Outstanding grant records, for the model's hints

  longint grant_end_cycle[$];
  logic [TAG_W-1:0] grant_open_tag[$];
  int unsigned grant_tag_next = 16'h100;

  function automatic bit grants_open();
    return grant_end_cycle.size() != 0 || !u_grant.quiet();
  endfunction

  always @(posedge clk) begin
    for (int i = grant_end_cycle.size() - 1; i >= 0; i--) begin
      if (cyc > grant_end_cycle[i] || (miss_valid && miss_tag == grant_open_tag[i])) begin
        if (miss_valid && miss_tag == grant_open_tag[i]) grant_end_cycle[i] = cyc + 16;
        else begin
          grant_end_cycle.delete(i);
          grant_open_tag.delete(i);
        end
      end
    end
  end

  // ------------------------------------------------------------------------
  // Model step on every edge

  int in_words[IN_WORDS];
  int hint_tb_fault = X0;
  int hint_lock = XX;
  int strobe_oos_next = 0;
  int strobe_window_cycles = 800;
  bit model_on = 1'b1;
  longint reset_exit_cycle = 0;
  bit oos_wide = 1'b1;
  real frame_clock_ps;

  initial begin
    model = rbl_psm_model_new(NUM_CLASSES, NUM_DOMAINS, int'(DOMAIN_KIND));
    rbl_psm_model_set_option(model, 7, FRAC_WIDTH);
  end

  // Sleep clock edges, from which the model takes the timebase fault of a
  // stopped oscillator or a sleep reset
  always @(posedge sleep_clk) if (model != null) rbl_psm_model_sleep_edge(model, int'(sleep_rst_n === 1'b1));

  // Occupancy words of the step. class_occ only changes by nonblocking
  // assignment, so these are written after a change and before the next edge.
  always @(class_occ) for (int c = 0; c < NUM_CLASSES; c++) in_words[IN_OCC+c] = int'(class_occ[c]);

  // Outside the strobe window the answer stays 0 until the true time of the
  // next window less two cycles, a margin far above the rounding of the phase
  real strobe_frame0_ps = 0.0;
  int strobe_until_window = 0;
  real strobe_zero_until_ps = 0.0;

  // Frame strobe window of the cycle that starts at this edge, for the model
  // while the receiver is out of sync. Before the first frame after reset the
  // frame timer phase is free, so each frame period is one wide window.
  function automatic int strobe_window();
    real offset_cycles;
    real frame_pos;
    real clear_cycles;
    longint since;
    if (oos_wide) begin
      since = cyc - reset_exit_cycle;
      if (since < 0) return 0;
      return (since % FRAME_CYCLES) == FRAME_CYCLES - 1 ? 2 : 1;
    end
    if (u_framer.frame0_ps == strobe_frame0_ps && strobe_window_cycles == strobe_until_window &&
        $realtime < strobe_zero_until_ps)
      return 0;
    frame_pos = ($realtime - u_framer.frame0_ps) / FRAME_PS;
    offset_cycles = (frame_pos - $floor(frame_pos + 0.5)) * FRAME_PS / MAIN_PERIOD_PS;
    if (offset_cycles < -strobe_window_cycles || offset_cycles > strobe_window_cycles) begin
      clear_cycles = offset_cycles > 0.0 ? FRAME_PS / MAIN_PERIOD_PS - offset_cycles - strobe_window_cycles :
          -offset_cycles - strobe_window_cycles;
      strobe_frame0_ps = u_framer.frame0_ps;
      strobe_until_window = strobe_window_cycles;
      strobe_zero_until_ps = $realtime + (clear_cycles - 2.0) * MAIN_PERIOD_PS;
      return 0;
    end
    if (offset_cycles + 1.0 > strobe_window_cycles) return 2;
    return 1;
  endfunction

  always @(posedge clk) begin
    int hints;
    int rc;
    bit open;
    open = grant_end_cycle.size() != 0 || !u_grant.quiet();
    hints = (XX << (2 * HINT_ARMED)) | (hint_lock << (2 * HINT_LOCK)) | (hint_tb_fault << (2 * HINT_TB_FAULT)) |
        (XX << (2 * HINT_TIMED_WAKE)) | ((open ? XX : X0) << (2 * HINT_BURST)) |
        ((open ? XX : X0) << (2 * HINT_QUEUED)) | ((open ? XX : X0) << (2 * HINT_DEMAND));
    in_words[IN_RST_N] = int'(rst_n);
    in_words[IN_OLT_VALID] = int'(olt_valid);
    in_words[IN_OLT_READY] = int'(olt_ready === 1'b1);
    in_words[IN_OLT_EVENT] = int'(olt_event);
    in_words[IN_OLT_MASK] = int'(olt_mask);
    in_words[IN_OLT_ACK_TYPE] = int'(olt_ack_type);
    in_words[IN_REQ_VALID] = int'(req_valid === 1'b1);
    in_words[IN_REQ_READY] = int'(req_ready);
    in_words[IN_REQ_TYPE] = int'(req_type);
    in_words[IN_GRANT_VALID] = int'(grant_valid);
    in_words[IN_GRANT_READY] = int'(grant_ready === 1'b1);
    in_words[IN_GRANT_FORCED] = int'(grant_forced);
    in_words[IN_RX_SYNC] = int'(rx_sync);
    in_words[IN_FRAME_SYNC] = int'(frame_sync);
    in_words[IN_STROBE_OOS] = strobe_oos_next;
    // The window holds for a main clock within the 100 ppm of a local
    // reference. Further off, the flywheel strobes between snapshots fall far
    // from true frame time and the specification gives no cycle for them, so
    // the window stays open and the model checks only their spacing and what
    // follows from them.
    if (!rx_sync && !oos_wide && (main_ppm > 100.0 || main_ppm < -100.0))
      in_words[IN_STROBE_OOS] = 1;
    in_words[IN_PWR_REQ] = int'(pwr_req);
    in_words[IN_PWR_ACK] = int'(pwr_ack);
    in_words[IN_STATE] = int'(state);
    in_words[IN_IRQ] = int'(irq === 1'b1);
    in_words[IN_APB_WRITE] = int'(psel && penable && pwrite && pready === 1'b1);
    in_words[IN_APB_ADDR] = int'(paddr);
    in_words[IN_APB_WDATA] = int'(pwdata);
    in_words[IN_APB_STRB] = int'(pstrb);
    in_words[IN_HINTS] = hints;
    in_words[IN_MISS_VALID] = int'(miss_valid === 1'b1);
    rc = rbl_psm_model_step(model, in_words);
    if (rc != 0 && model_on) tb_fail({"model: ", rbl_psm_model_message(model)});

    if (!rst_n) begin
      reset_exit_cycle = cyc + 1;
      oos_wide = 1'b1;
    end
    if (rx_sync && frame_sync) oos_wide = 1'b0;
    strobe_oos_next = strobe_window();
  end

  // ------------------------------------------------------------------------
  // Port properties of the requirements

  // Port-side copies of what the engine acts on
  logic [NUM_MODES-1:0] allow_port = '0;
  logic [NUM_MODES-1:0] allow_hist[3];
  logic [3:0] traffic_hist = '0;
  logic [2:0] sync_hist = '0;
  logic [2:0] forced_hist = '0;
  logic [2:0] reset_hist = '1;
  logic [1:0] ps_en_hist = '0;
  logic ps_en_reg = 1'b0;
  logic [NUM_CLASSES-1:0][OCC_W-1:0] thresh_reg;
  logic [3:0] urgent_class = '0;
  logic urgent_en = 1'b0;
  logic grant_held = 1'b0;
  logic [CYC_W-1:0] timeout_reg[NUM_DOMAINS];

  function automatic logic traffic_at_port();
    logic t;
    t = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) if (class_occ[c] > thresh_reg[c]) t = 1'b1;
    if (urgent_en && int'(urgent_class) < NUM_CLASSES && class_occ[urgent_class] != 0) t = 1'b1;
    return t;
  endfunction

  // Traffic at the port, worked out again only when the occupancy or a
  // threshold changes. The occupancy changes by nonblocking assignment, so
  // the value is current at every edge.
  logic traffic_port = 1'b0;

  always @(class_occ) traffic_port = traffic_at_port();

  // TX domains, for the check on receiver sync
  function automatic logic [NUM_DOMAINS-1:0] tx_domain_mask();
    logic [NUM_DOMAINS-1:0] mask;
    for (int d = 0; d < NUM_DOMAINS; d++) mask[d] = DOMAIN_KIND[d] == DK_TX;
    return mask;
  endfunction

  localparam logic [NUM_DOMAINS-1:0] TX_DOMAINS = tx_domain_mask();

  function automatic logic [31:0] lanes(input logic [31:0] old, input logic [31:0] data, input logic [3:0] strb);
    for (int b = 0; b < 4; b++) if (strb[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  // Power request bookkeeping for the acknowledgment bound
  longint req_change_cycle[NUM_DOMAINS];
  bit req_settled[NUM_DOMAINS];
  logic [NUM_DOMAINS-1:0] req_prev = '0;
  bit req_all_settled = 1'b1;
  bit out_of_reset = 1'b0;
  bit seen_reset = 1'b0;

  always @(posedge clk) begin
    logic apb_write_done;
    apb_write_done = psel && penable && pwrite && pready === 1'b1;

    // requirement: the transmitter is never enabled without receiver sync
    if (!reset_hist[0] && !sync_hist[1] && (|(pwr_req & TX_DOMAINS)) === 1'b1) begin
      for (int d = 0; d < NUM_DOMAINS; d++)
        if (TX_DOMAINS[d] && pwr_req[d] === 1'b1)
          tb_fail($sformatf("TX domain %0d requested while receiver sync was low", d));
    end

    // requirement: never a receiver-off state while sleep is disallowed or a
    // wake cause is pending
    if (!reset_hist[0] && (state == ST_ASLEEP || state == ST_WATCH_OFF)) begin
      int mode_bit;
      mode_bit = state == ST_ASLEEP ? MODE_CYCLIC : MODE_WATCH;
      if (!allow_hist[2][mode_bit]) tb_fail($sformatf("%s with sleep not allowed", state.name()));
      if (traffic_hist[2]) tb_fail($sformatf("%s with traffic pending", state.name()));
      if (!ps_en_hist[0]) tb_fail($sformatf("%s with power saving disabled", state.name()));
    end

    // requirement: forced wake reaches active-held within its bound
    if (forced_hist[1] && !reset_hist[0] && !reset_hist[1] && !reset_hist[2] && state != ST_ACTIVE_HELD)
      tb_fail($sformatf("forced wake offered 2 cycles ago, state is %s", state.name()));

    // requirement: every power request acknowledged or timed out in its bound.
    // A domain whose request is unchanged and settled has nothing to check.
    if (out_of_reset && (pwr_req !== req_prev || !req_all_settled)) begin
      req_all_settled = 1'b1;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (pwr_req[d] !== req_prev[d]) begin
          req_change_cycle[d] = cyc;
          req_settled[d] = 1'b0;
        end
        if (!req_settled[d] && pwr_ack[d] === pwr_req[d]) req_settled[d] = 1'b1;
        if (!req_settled[d] && cyc - req_change_cycle[d] > 2 * longint'(timeout_reg[d]) + 8) begin
          int fault;
          fault = rbl_psm_model_pwr_fault(model);
          if (!fault[d])
            tb_fail($sformatf("domain %0d request neither acknowledged nor timed out in %0d cycles", d,
                              timeout_reg[d]));
          req_settled[d] = 1'b1;
        end
        if (!req_settled[d]) req_all_settled = 1'b0;
      end
    end

    // No port takes a transfer at an edge where its logic is in reset, and
    // the OLT port is ready at every other edge but the first one after reset.
    if (seen_reset && !rst_n) begin
      if (olt_ready !== 1'b0) tb_fail("o_olt_ready high at an edge in reset");
      if (grant_ready !== 1'b0) tb_fail("o_grant_ready high at an edge in reset");
      if (pready !== 1'b0) tb_fail("o_pready high at an edge in reset");
    end else if (seen_reset && !reset_hist[0]) begin
      if (olt_ready !== 1'b1) tb_fail("o_olt_ready low out of reset");
    end

    // Outputs at their reset values from the second edge of a main reset on
    if (seen_reset && !rst_n && reset_hist[0]) begin
      if (req_valid !== 1'b0) tb_fail("o_req_valid high in reset");
      if (miss_valid !== 1'b0) tb_fail("o_miss_valid high in reset");
      if (pwr_req !== '0) tb_fail($sformatf("o_pwr_req %b in reset", pwr_req));
      if (irq !== 1'b0) tb_fail("o_irq high in reset");
      if (pred_valid !== 1'b0 || pred_frame_start !== 1'b0) tb_fail("prediction outputs high in reset");
      if (state !== ST_ACTIVE_HELD) tb_fail($sformatf("o_state %s in reset", state.name()));
    end

    // Outputs known from the second edge of the first main reset on, and
    // each field with its valid
    if (seen_reset) begin
      if ($isunknown({olt_ready, req_valid, grant_ready, miss_valid, irq, pwr_req, state, pred_valid,
                      pred_frame_start}))
        tb_fail({$sformatf("unknown output: o_olt_ready %b o_req_valid %b o_grant_ready %b o_miss_valid %b o_irq %b",
                           olt_ready, req_valid, grant_ready, miss_valid, irq),
                 $sformatf(" o_pwr_req %b o_state %b o_pred_valid %b o_pred_frame_start %b", pwr_req, state, pred_valid,
                           pred_frame_start)});
      if (req_valid === 1'b1 && $isunknown(req_type)) tb_fail($sformatf("o_req_type %b with o_req_valid", req_type));
      if (miss_valid === 1'b1 && $isunknown({miss_tag, miss_reason}))
        tb_fail($sformatf("o_miss_tag %h o_miss_reason %b with o_miss_valid", miss_tag, miss_reason));
      if (pred_valid === 1'b1 && $isunknown(pred_sfc)) tb_fail($sformatf("o_pred_sfc %h with o_pred_valid", pred_sfc));
      if (psel && penable && $isunknown(pready)) tb_fail("o_pready unknown in an access");
    end

    // port-side copies, updated with what was sampled at this edge
    if (olt_valid && olt_ready === 1'b1) begin
      if (olt_event == OLT_ALLOW_ON) allow_port = olt_mask;
      else if (olt_event != OLT_ACK) allow_port = '0;
    end
    if (!rst_n) allow_port = '0;
    allow_hist[2] = allow_hist[1];
    allow_hist[1] = allow_hist[0];
    allow_hist[0] = allow_port;
    traffic_hist = {traffic_hist[2:0], traffic_port};
    sync_hist = {sync_hist[1:0], rx_sync};
    forced_hist = {forced_hist[1:0], grant_valid && grant_forced && !grant_held};
    grant_held = grant_valid && grant_ready !== 1'b1;
    reset_hist = {reset_hist[1:0], !rst_n};
    if (!rst_n) seen_reset = 1'b1;
    ps_en_hist = {ps_en_hist[0], ps_en_reg};
    if (!rst_n) begin
      ps_en_reg = 1'b0;
      for (int c = 0; c < NUM_CLASSES; c++) thresh_reg[c] = 16'hFFFF;
      urgent_class = '0;
      urgent_en = 1'b0;
      for (int d = 0; d < NUM_DOMAINS; d++) timeout_reg[d] = RST_TIMEOUT;
      out_of_reset = 1'b0;
      traffic_port = traffic_at_port();
    end else begin
      out_of_reset = 1'b1;
      if (apb_write_done) begin
        logic [11:0] a;
        a = paddr & 12'hFFC;
        if (a == ADDR_CTRL && pstrb[0]) ps_en_reg = pwdata[0];
        if (a == ADDR_URGENT) begin
          if (pstrb[0]) urgent_class = pwdata[3:0];
          if (pstrb[1]) urgent_en = pwdata[8];
        end
        for (int c = 0; c < NUM_CLASSES; c++)
          if (a == ADDR_THRESH_BASE + 12'(4 * c)) thresh_reg[c] = 16'(lanes(32'(thresh_reg[c]), pwdata, pstrb));
        for (int d = 0; d < NUM_DOMAINS; d++)
          if (a == ADDR_TIMEOUT_BASE + 12'(4 * d)) timeout_reg[d] = 24'(lanes(32'(timeout_reg[d]), pwdata, pstrb));
        traffic_port = traffic_at_port();
      end
    end
    req_prev = pwr_req;
  end

  // Local time: LOCAL_TIME_START in reset and in the first cycle after it,
  // then one count per cycle, wrapping at 2^32
  longint local_expect = 0;
  bit local_known = 1'b0;

  always @(posedge clk) begin
    if (local_known && local_time !== local_expect[31:0])
      tb_fail($sformatf("o_local_time 0x%08h, expected 0x%08h", local_time, local_expect[31:0]));
    if (!rst_n) begin
      local_expect = longint'(LOCAL_TIME_START);
      local_known = 1'b1;
    end else if (local_known) begin
      local_expect++;
    end
  end

  // ------------------------------------------------------------------------
  // Settings of the common sequences

  // Long waits sleep on simulation time or on the signal itself, and a
  // clocked check enforces their limit, because a process woken on every
  // edge costs more than the design in the open simulator.
  longint wait_deadline = 0;
  string wait_what = "";

  always @(posedge clk)
    if (wait_deadline != 0 && cyc > wait_deadline) tb_fail({"time-out waiting for ", wait_what});

  // Release orders at power-up
  typedef enum {
    SLEEP_FIRST,
    MAIN_FIRST,
    BOTH_TOGETHER
  } release_order_e;

  // The sleep domain leaves reset after these many sleep edges in the
  // main-first order, and main_release_soon fires at the falling edge before
  // the main reset is released
  int main_first_sleep_edges = 4;
  event main_release_soon;

  // ------------------------------------------------------------------------
  // Monitors and settings of the test groups

  `include "rbl_psm_monitors_control.svh"
  `include "rbl_psm_monitors_sleep.svh"
  `include "rbl_psm_monitors_grant.svh"
  `include "rbl_psm_monitors_pairs.svh"
  `include "rbl_psm_monitors_meet.svh"

  // ------------------------------------------------------------------------
  // Tests and the sequences they share

  // Every task that waits lives in this class. The open simulator compiles
  // each method as a function of its own, where it would copy a module task
  // into every call site, and the bench reaches its signals and models by
  // name from here as before.
  class rbl_psm_tests;

    // Grant records, register access with protocol and model checks

    task automatic grant_send(input logic [TIME_W-1:0] start, input logic [SIZE_W-1:0] size, input logic forced,
                              input logic [TAG_W-1:0] tag);
      longint lead;
      lead = longint'(signed'(start - local_time));
      u_grant.send(start, size, forced, tag);
      grant_open_tag.push_back(tag);
      grant_end_cycle.push_back(cyc + (lead > 0 ? lead : 0) + size + 400);
      rbl_psm_model_counter_unknown(model, CNT_GRANT_SERVED);
    endtask

    task automatic reg_write(input logic [ADDR_W-1:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hF);
      logic [31:0] rdata;
      bit error;
      string protocol;
      u_apb.access(1'b1, addr, data, strb, rdata, error, protocol);
      if (protocol != "") tb_fail({"APB: ", protocol});
      if (error !== !rbl_psm_model_mapped(model, int'(addr)))
        tb_fail($sformatf("APB: PSLVERR %0b on write to 0x%03h", error, addr));
    endtask

    task automatic reg_read(input logic [ADDR_W-1:0] addr, output logic [31:0] data);
      bit error;
      string protocol;
      u_apb.access(1'b0, addr, 32'h0, 4'h0, data, error, protocol);
      if (protocol != "")
        tb_fail($sformatf("APB: %s, model expects 0x%08h (known bits 0x%08h)", protocol,
                          rbl_psm_model_expected(model, int'(addr)), rbl_psm_model_expected_care(model, int'(addr))));
      if (error !== !rbl_psm_model_mapped(model, int'(addr)))
        tb_fail($sformatf("APB: PSLVERR %0b on read of 0x%03h", error, addr));
      if (!rbl_psm_model_read_check(model, int'(addr), int'(data)))
        tb_fail($sformatf("register 0x%03h reads 0x%08h, model expects 0x%08h (known bits 0x%08h)", addr, data,
                          rbl_psm_model_expected(model, int'(addr)), rbl_psm_model_expected_care(model, int'(addr))));
      rbl_psm_model_note_read(model, int'(addr));
    endtask

    task automatic reg_check(input logic [ADDR_W-1:0] addr);
      logic [31:0] data;
      reg_read(addr, data);
    endtask

    task automatic counter_read(input int index, output logic [31:0] data);
      reg_read(ADDR_COUNTER_BASE + 12'(4 * index), data);
    endtask

    // Waits

    task automatic wait_cycles(input longint n);
      longint target;
      target = cyc + n;
      if (n > 64) #((n - 16) * MAIN_PERIOD_PS / (1.0 + 1.0e-6 * main_ppm));
      while (cyc < target) @(posedge clk);
    endtask

    task automatic wait_state(input psm_state_e want, input longint limit, input string what = "");
      wait_deadline = cyc + limit;
      wait_what = $sformatf("%s: state %s (%0d cycles)", what, want.name(), limit);
      // One trigger on the state serves every caller, where a wait on the
      // comparison would add one for each call site
      while ((state == want) !== 1'b1) @(state);
      @(posedge clk);
      wait_deadline = 0;
    endtask

    task automatic wait_sync(input longint limit);
      wait_deadline = cyc + limit;
      wait_what = "receiver sync";
      wait (rx_sync === 1'b1 && frame_sync === 1'b1);
      @(posedge clk);
      wait_deadline = 0;
    endtask

    // Requests and acknowledgments equal, and the PMU idle, for 8 cycles in a
    // row, which covers the synchronizers and the walk's decision
    task automatic wait_pwr_settled(input longint limit);
      int quiet;
      wait_deadline = cyc + limit;
      wait_what = "power requests to settle";
      quiet = 0;
      while (quiet < 8) begin
        wait (pwr_req === pwr_ack && u_pmu.busy_count == 0);
        @(posedge clk);
        if (pwr_req === pwr_ack && u_pmu.busy_count == 0) quiet++;
        else quiet = 0;
      end
      wait_deadline = 0;
    endtask

    // Wait until the next frame sync at the port, then some cycles more
    // Each call takes exactly one frame sync pulse, also when called back to back
    task automatic wait_frame(input int after = 0);
      @(posedge clk iff frame_sync === 1'b1);
      repeat (after) @(posedge clk);
    endtask

    // Sequences

    task automatic olt_allow(input logic [NUM_MODES-1:0] mask);
      u_olt.send(OLT_ALLOW_ON, mask);
    endtask

    task automatic olt_revoke();
      u_olt.send(OLT_ALLOW_OFF);
    endtask

    // Release the sleep reset on a sleep-clock edge, after two edges in reset
    task automatic sleep_reset_pulse();
      @(posedge sleep_clk);
      #1 sleep_rst_n = 1'b0;
      repeat (2) @(posedge sleep_clk);
      #1 sleep_rst_n = 1'b1;
    endtask

    task automatic main_reset(input int cycles);
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (cycles) @(posedge clk);
      rst_n <= 1'b1;
    endtask

    // Restart the hold timer with a forced-wake record that is already past,
    // so the engine's frame timers start from a known frame strobe.
    task automatic restart_hold();
      logic [TAG_W-1:0] tag;
      tag = TAG_W'(grant_tag_next++);
      grant_send(local_time - 32'd16, 17'd1, 1'b1, tag);
      @(posedge clk iff (grant_valid && grant_ready === 1'b1));
      wait_cycles(4);
    endtask

    // Both resets from the start, with frame starts placed in mid-cycle so the
    // frame sync lands on a known edge
    task automatic boot(input release_order_e order = SLEEP_FIRST);
      rst_n <= 1'b0;
      sleep_rst_n = 1'b0;
      u_framer.sfc0 = 64'($urandom) << 8;
      // Both domains see their reset on a clock edge before either leaves it,
      // as a reset controller would hold them at power-up.
      repeat (2) @(posedge sleep_clk);
      case (order)
        SLEEP_FIRST: begin
          #1 sleep_rst_n = 1'b1;
          repeat (15) @(posedge clk);
          @(negedge clk);
          ->main_release_soon;
          @(posedge clk);
          rst_n <= 1'b1;
        end
        BOTH_TOGETHER: begin
          @(negedge clk);
          ->main_release_soon;
          @(posedge clk);
          rst_n <= 1'b1;
          #1 sleep_rst_n = 1'b1;
        end
        default: begin
          @(negedge clk);
          ->main_release_soon;
          @(posedge clk);
          rst_n <= 1'b1;
          fork
            begin
              repeat (main_first_sleep_edges) @(posedge sleep_clk);
              #1 sleep_rst_n = 1'b1;
            end
          join_none
        end
      endcase
      u_framer.frame0_ps = $realtime + (4_000.0 + real'($urandom % 4_000) + 0.5) * MAIN_PERIOD_PS;
    endtask

    task automatic start_up(input int t_hold = 0, input int t_aware = 1, input int t_lowpower = 4,
                            input int retry_interval = 2, input int retry_limit = 3);
      boot();
      configure(t_hold, t_aware, t_lowpower, retry_interval, retry_limit);
    endtask

    // Settings a control test wants once the framer is in sync
    task automatic configure(input int t_hold = 0, input int t_aware = 1, input int t_lowpower = 4,
                             input int retry_interval = 2, input int retry_limit = 3);
      wait_sync(400_000);
      reg_write(ADDR_T_HOLD, 32'(t_hold));
      reg_write(ADDR_T_AWARE, 32'(t_aware));
      reg_write(ADDR_T_LOWPOWER, 32'(t_lowpower));
      reg_write(ADDR_RETRY, (32'(retry_limit) << 16) | 32'(retry_interval));
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        reg_write(ADDR_TIMEOUT_BASE + 12'(4 * d), 32'd20_000);
        reg_write(ADDR_LOCK_TIME_BASE + 12'(4 * d), 32'd600);
      end
      reg_write(ADDR_EST_LOCK, 32'h0002_0008);
      restart_hold();
    endtask

    `include "rbl_psm_tests_control.svh"
    `include "rbl_psm_tests_sleep.svh"
    `include "rbl_psm_tests_grant.svh"
    `include "rbl_psm_tests_pairs.svh"
    `include "rbl_psm_tests_meet.svh"
    `include "rbl_psm_tests_wander.svh"
  endclass

  rbl_psm_tests tests;

  initial begin
    bit known;
    if (NUM_DOMAINS != (BUILD == 0 ? 4 : BUILD == 2 ? 8 : 6)) $fatal(1, "NUM_DOMAINS does not match BUILD");
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      req_change_cycle[d] = 0;
      req_settled[d] = 1'b1;
      timeout_reg[d] = RST_TIMEOUT;
    end
    for (int c = 0; c < NUM_CLASSES; c++) thresh_reg[c] = 16'hFFFF;
    for (int i = 0; i < 3; i++) allow_hist[i] = '0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "control_smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    trace = $test$plusargs("TRACE");
    if ($test$plusargs("NOMODEL")) model_on = 1'b0;

    // The class is made before the seed is set, because making an object draws
    // from this process's generator in the team's simulator, and the tests
    // should see the same values as before they became methods
    tests = new();
    void'($urandom(seed));
    $display("test %s seed %0d build %0d", test_name, seed, BUILD);
    #1;
    known = 1'b0;
    tests.run_control_test(test_name, known);
    if (!known) tests.run_sleep_test(test_name, known);
    if (!known) tests.run_grant_test(test_name, known);
    if (!known) tests.run_pairs_test(test_name, known);
    if (!known) tests.run_meet_test(test_name, known);
    if (!known) tests.run_wander_test(test_name, known);
    if (!known) tb_fail("unknown test");
    tb_pass();
  end

endmodule
