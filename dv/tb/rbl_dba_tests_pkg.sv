`timescale 1ps / 1fs

// Test environment and tests of the top-level testbench
package rbl_dba_tests_pkg;
  import rbl_dba_pkg::*;

  // ------------------------------------------------------------------------
  // Reference model

  import "DPI-C" function chandle rbl_dba_model_new(input int num_alloc, input int num_onu, input int map_records,
                                                    input int g_start);
  import "DPI-C" function void rbl_dba_model_reset(input chandle handle);
  import "DPI-C" function void rbl_dba_model_init_done(input chandle handle);
  import "DPI-C" function void rbl_dba_model_apb_write(input chandle handle, input int addr, input int unsigned data,
                                                       input int strb);
  import "DPI-C" function int rbl_dba_model_apb_read(input chandle handle, input int addr, output int unsigned data,
                                                     output int care);
  import "DPI-C" function void rbl_dba_model_report(input chandle handle, input int entry, input int seq,
                                                    input int unsigned occupancy);
  import "DPI-C" function void rbl_dba_model_onu_event(input chandle handle, input int onu, input int kind,
                                                       input int profile);
  import "DPI-C" function int rbl_dba_model_directed(input chandle handle, input int kind, input int alloc_id,
                                                     input int words, input int dbru, input int ploamu, input int fwi,
                                                     input int profile);
  import "DPI-C" function int rbl_dba_model_frame_start(input chandle handle, input int build_running);
  import "DPI-C" function void rbl_dba_model_build_done(input chandle handle);
  import "DPI-C" function void rbl_dba_model_quiet(input chandle handle);
  import "DPI-C" function void rbl_dba_model_command_done(input chandle handle);
  import "DPI-C" function int rbl_dba_model_check_beat(input chandle handle, input int header, input int last,
                                                       input bit [RECORD_W-1:0] data);
  import "DPI-C" function string rbl_dba_model_message(input chandle handle);
  import "DPI-C" function int rbl_dba_model_irq(input chandle handle);
  import "DPI-C" function int rbl_dba_model_stat(input chandle handle, input int what, input int index);

  // Frame start outcomes and check results, as in the model's header
  localparam int FS_IGNORED = 0;
  localparam int FS_BUILT = 1;
  localparam int FS_OVERRUN = 2;
  localparam int FS_SKIPPED = 3;
  localparam int BEAT_MATCH = 0;
  localparam int BEAT_UNEXPECTED = 2;

  // Statistics
  localparam int STAT_BUILDS = 0;
  localparam int STAT_MAP_SEQ = 1;
  localparam int STAT_MAP_RECORDS = 2;
  localparam int STAT_MAP_FRAME_WORDS = 3;
  localparam int STAT_MAP_DIRECTED_WORDS = 4;
  localparam int STAT_MAP_DIRECTED_TAKEN = 5;
  localparam int STAT_MAP_FREE_PASS1 = 6;
  localparam int STAT_MAP_FREE_END = 7;
  localparam int STAT_MAP_IDLE = 8;
  localparam int STAT_MAP_ELIGIBLE_LEFT = 9;
  localparam int STAT_MAP_SHORTFALL = 10;
  localparam int STAT_MAP_RECORD_CUT = 11;
  localparam int STAT_MAP_ORDER_ERROR = 12;
  localparam int STAT_CLASS_WEIGHT = 16;
  localparam int STAT_CLASS_SHARE = 17;
  localparam int STAT_CLASS_SURPLUS = 18;
  localparam int STAT_CLASS_FREE = 19;
  localparam int STAT_ENTRY_ACTIVE = 32;
  localparam int STAT_ENTRY_DEMAND = 33;
  localparam int STAT_ENTRY_FIXED_DUE = 34;
  localparam int STAT_ENTRY_ASSURED_DUE = 35;
  localparam int STAT_ENTRY_FIXED = 36;
  localparam int STAT_ENTRY_ASSURED = 37;
  localparam int STAT_ENTRY_SURPLUS = 38;
  localparam int STAT_ENTRY_PAYLOAD = 39;
  localparam int STAT_ENTRY_DEMAND_LEFT = 40;
  localparam int STAT_ENTRY_RECORD = 41;
  localparam int STAT_ENTRY_DBRU = 42;
  localparam int STAT_ENTRY_START = 43;
  localparam int STAT_ENTRY_SIZE = 44;
  localparam int STAT_ENTRY_SHORT = 45;
  localparam int STAT_ENTRY_ELIGIBLE_END = 46;
  localparam int STAT_ENTRY_LOW_POWER = 47;
  localparam int STAT_G = 64;
  localparam int STAT_AC = 65;
  localparam int STAT_MC = 66;
  localparam int STAT_REM = 67;
  localparam int STAT_REPORT_VALID = 68;
  localparam int STAT_REPORT_OCC = 69;
  localparam int STAT_REPORT_GREF = 70;
  localparam int STAT_ONU = 80;
  localparam int STAT_COUNTER = 96;
  localparam int STAT_IRQ_STATUS = 97;
  localparam int STAT_DIRECTED_QUEUED = 98;
  localparam int STAT_MAPS_UNREAD = 99;

  localparam int STAT_MAP_DIRECTED_DROPPED = 13;
  localparam int STAT_MAP_IDLE_REASON = 15;
  localparam int STAT_ENTRY_OVER_GRANT = 54;
  localparam int STAT_ENTRY_BLOCKED = 55;
  localparam int BLOCKED_UNEXPLAINED = 5;
  localparam int IDLE_UNEXPLAINED = 16;

  localparam int RECORD_NONE = 0;
  localparam int RECORD_PLACED = 1;
  localparam int RECORD_DROPPED = 2;

  // ------------------------------------------------------------------------
  // Shared state of the models and the tests

  localparam realtime CLK_HALF_PS = 803.755;
  localparam realtime CLK_PS = 2.0 * CLK_HALF_PS;
  localparam int unsigned OCC_MAX_REPORTED = (1 << OCC_W) - 1;
  localparam int NO_ENTRY = -1;

  chandle model;
  string test_name = "";
  int unsigned seed = 1;
  bit result_done = 1'b0;
  bit trace = 1'b0;
  // What the test was doing, for the failure message
  string doing = "";

  // Upstream side: entry of each Alloc-ID, offered load and queue per entry
  int entry_of_alloc[1 << ALLOC_ID_W];
  int unsigned offered_words[MAX_ALLOC];
  int unsigned queue_words[MAX_ALLOC];
  longint granted_words[MAX_ALLOC];
  int unsigned dbru_words_now = RESET_DBRU_WORDS;

  // Reports the tests send through the upstream model, each from a given cycle
  typedef struct {
    longint at;
    report_in_t report;
  } injected_t;

  injected_t injected_reports[$];

  function automatic void inject_report(input int entry, input int seq, input int unsigned occupancy,
                                        input longint at = 0);
    injected_t item;
    item.at = at;
    item.report.entry = ENTRY_W'(entry);
    item.report.seq = SEQ_W'(seq);
    item.report.occupancy = OCC_W'(occupancy);
    injected_reports.push_back(item);
  endfunction

  function automatic void tb_fail(input string reason);
    if (!result_done) begin
      result_done = 1'b1;
      if (doing != "") reason = {reason, " (in ", doing, ")"};
      $display("RESULT FAIL %s: %s", test_name, reason);
      $fatal(1, "%s", reason);
    end
  endfunction

  function automatic void check(input bit ok, input string what);
    if (!ok) tb_fail(what);
  endfunction

  function automatic void metric(input string text);
    $display("METRIC %s", text);
  endfunction

  // Beats the framer took, handed to the model at the next edge, after that
  // edge's frame start as the model's call order wants
  typedef struct {
    longint cycle;
    logic header;
    logic last;
    logic [RECORD_W-1:0] data;
  } beat_t;

  beat_t beats_taken[$];

  // Maps as read, for the tests: records of the map being read and of the
  // last map read to its end
  record_t reading_records[$];
  record_t read_records[$];
  header_t read_header;
  int unsigned maps_checked = 0;

  `include "rbl_dba_tests_env.svh"

  rbl_dba_env env;

  function automatic void model_beat(input logic header, input logic last, input logic [RECORD_W-1:0] data);
    beat_t beat;
    beat.cycle = env.vif.cycle;
    beat.header = header;
    beat.last = last;
    beat.data = data;
    beats_taken.push_back(beat);
  endfunction

  // ------------------------------------------------------------------------
  // Port monitor, called once at every rising edge

  function automatic void monitor_edge();
    if (env != null) env.edge_work();
  endfunction

  // ------------------------------------------------------------------------
  // Tests

  `include "rbl_dba_tests_basic.svh"
  `include "rbl_dba_tests_traffic.svh"
  `include "rbl_dba_tests_frame.svh"
  `include "rbl_dba_tests_frame_gate.svh"
  `include "rbl_dba_tests_surplus.svh"
  `include "rbl_dba_tests_reports.svh"
  `include "rbl_dba_tests_onu.svh"
  `include "rbl_dba_tests_directed.svh"

  task automatic run_test(virtual rbl_dba_tests_if vif, input int num_alloc, input int num_onu,
                          input int map_records, input int g_start);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "dba_init_walk";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
    foreach (entry_of_alloc[i]) entry_of_alloc[i] = NO_ENTRY;
    model = rbl_dba_model_new(num_alloc, num_onu, map_records, g_start);
    env = new(vif, num_alloc, num_onu, map_records, g_start);
    $display("test %s seed %0d NUM_ALLOC %0d NUM_ONU %0d MAP_RECORDS %0d G_START %0d", test_name, seed, num_alloc,
             num_onu, map_records, g_start);
    case (test_name)
      "dba_init_walk": test_init_walk();
      "dba_fixed_assured": test_fixed_assured();
      "dba_overbooked": test_overbooked();
      "dba_grant_limit": test_grant_limit();
      "dba_empty_maps": test_empty_maps();
      "dba_record_limit": test_record_limit();
      "dba_slow_framer": test_slow_framer();
      "dba_reset_mid_build": test_reset_mid_build();
      "dba_frame_at_publish": test_frame_at_publish();
      "dba_count_at_publish": test_count_at_publish();
      "dba_overrun_cycle": test_overrun_cycle();
      "dba_frame_disabled": test_frame_disabled();
      "dba_enable_at_frame": test_enable_at_frame();
      "dba_overrun_no_buffer": test_overrun_no_buffer();
      "dba_soak": test_soak();
      "dba_surplus_saturation": test_surplus_saturation();
      "dba_surplus_capped": test_surplus_capped();
      "dba_surplus_chain": test_surplus_chain();
      "dba_surplus_reserve": test_surplus_reserve();
      "dba_surplus_record_limit": test_surplus_record_limit();
      "dba_reports_line_rate", "dba_stale_reports", "dba_seq_wrap", "dba_silent_onu", "dba_config_rewrite", "dba_over_grant": run_reports_test(test_name);
      "dba_onu_low_power", "dba_onu_fwi", "dba_onu_ploamu", "dba_onu_event_at_build": run_onu_test(test_name);
      "dba_directed_quiet", "dba_directed_full_queue", "dba_directed_too_large", "dba_directed_table_full": run_directed_test(test_name);
      default: tb_fail("unknown test");
    endcase
    env.finish();
  endtask

endpackage
