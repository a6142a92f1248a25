`timescale 1ps / 1fs

// Ports of rbl_dba and the settings of its models, for the test package
interface rbl_dba_tests_if
  import rbl_dba_pkg::*;
(
    input logic clk
);

  longint cycle;
  logic rst_n;

  // APB bus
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

  // Requests to the APB master
  int unsigned apb_request_count;
  logic apb_request_write;
  logic [ADDR_W-1:0] apb_request_addr;
  logic [31:0] apb_request_wdata;
  logic [3:0] apb_request_strb;
  int unsigned apb_done_count;
  logic [31:0] apb_done_rdata;
  logic apb_done_error;
  logic apb_done_late;

  // Frame and map
  logic frame_start;
  logic map_valid;
  logic map_ready;
  logic map_header;
  logic map_last;
  logic [RECORD_W-1:0] map_data;

  // Reports
  logic report_valid;
  logic report_ready;
  logic [ENTRY_W-1:0] report_entry;
  logic [SEQ_W-1:0] report_seq;
  logic [OCC_W-1:0] report_occupancy;

  // ONU events
  logic onu_valid;
  logic onu_ready;
  logic [ONU_W-1:0] onu_index;
  onu_event_e onu_event;
  logic [PROFILE_W-1:0] onu_profile;

  // Directed requests
  logic directed_valid;
  logic directed_ready;
  directed_kind_e directed_kind;
  logic [ALLOC_ID_W-1:0] directed_alloc_id;
  logic [WORD_W-1:0] directed_words;
  logic directed_dbru;
  logic directed_ploamu;
  logic directed_fwi;
  logic [PROFILE_W-1:0] directed_profile;

  // Framer model: settings
  int framer_ready_ppm;
  logic framer_hold;
  longint framer_beat_limit;
  // Framer model: what it has read
  int unsigned maps_read;
  int unsigned beats_read;
  int unsigned maps_abandoned;
  int unsigned reading_records;
  logic reading_map;
  logic [SEQ_W-1:0] last_map_seq;
  int unsigned last_map_records;
  int unsigned last_map_end;
  int unsigned worst_map_end;
  longint last_map_header_cycle;

  // Upstream model: settings and counts
  logic upstream_on;
  int unsigned round_trip_min;
  int unsigned round_trip_max;
  int unsigned reports_sent;
  int unsigned reports_waiting;

endinterface
