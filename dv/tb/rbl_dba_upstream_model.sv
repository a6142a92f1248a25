`timescale 1ps / 1fs

// Upstream framer and ONUs: one queue per entry, drained by the grants of
// each map that the framer read out, reported back after a round trip
module rbl_dba_upstream_model
  import rbl_dba_pkg::*;
  import rbl_dba_tests_pkg::*;
#(
    parameter int NUM_ALLOC = 256
) (
    input logic   i_clk,
    input longint i_cycle,
    input logic   i_rst_n,
    input logic   i_frame_start,

    // Map stream as the framer takes it
    input logic                i_map_valid,
    input logic                i_map_ready,
    input logic                i_map_header,
    input logic                i_map_last,
    input logic [RECORD_W-1:0] i_map_data,

    // Reports
    output logic               o_report_valid,
    input  logic               i_report_ready,
    output logic [ENTRY_W-1:0] o_report_entry,
    output logic [  SEQ_W-1:0] o_report_seq,
    output logic [  OCC_W-1:0] o_report_occupancy,

    // Settings and counts
    input  logic        i_on,
    input  int unsigned i_round_trip_min,
    input  int unsigned i_round_trip_max,
    output int unsigned o_reports_sent,
    output int unsigned o_reports_waiting
);

  typedef struct {
    longint due_frame;
    report_in_t report;
  } pending_t;

  // Records of the map being read, applied at its last beat
  record_t records[$];
  logic [SEQ_W-1:0] map_seq;
  bit in_map;

  pending_t pending[$];
  report_in_t outgoing[$];
  longint frames_seen;

  initial begin
    o_report_valid = 1'b0;
    o_report_entry = '0;
    o_report_seq = '0;
    o_report_occupancy = '0;
    o_reports_sent = 0;
    o_reports_waiting = 0;
    frames_seen = 0;
    in_map = 1'b0;
    map_seq = '0;
  end

  // Each entry keeps the round trip it was first given, so its reports stay in order
  int unsigned entry_round_trip[MAX_ALLOC];

  function automatic int unsigned round_trip(input int entry);
    int unsigned span;
    if (entry_round_trip[entry] == 0) begin
      span = i_round_trip_max >= i_round_trip_min ? i_round_trip_max - i_round_trip_min + 1 : 1;
      entry_round_trip[entry] = i_round_trip_min + ($urandom % span);
    end
    return entry_round_trip[entry];
  endfunction

  // Queues grow once a frame by the offered load, give or take a quarter
  function automatic void offer_traffic();
    for (int e = 0; e < NUM_ALLOC; e++) begin
      longint unsigned grown;
      int unsigned load;
      load = offered_words[e];
      if (load == 0) continue;
      grown = longint'(queue_words[e]) + load - load / 4 + ($urandom % (load / 2 + 1));
      queue_words[e] = grown > 64'(OCC_MAX_REPORTED) ? OCC_MAX_REPORTED : int'(grown);
    end
  endfunction

  // Apply a map that was read out whole: drain each entry by its payload and
  // queue a report for every record with the DBRu flag, counting the data
  // queued before this map's grant
  function automatic void apply_map();
    foreach (records[i]) begin
      record_t record;
      int entry;
      int unsigned payload;
      record = records[i];
      entry = entry_of_alloc[record.alloc_id];
      if (entry < 0 || entry >= NUM_ALLOC) continue;
      payload = record.size;
      if (record.dbru) payload = payload > dbru_words_now ? payload - dbru_words_now : 0;
      if (record.dbru && i_on) begin
        pending_t item;
        item.due_frame = frames_seen + longint'(round_trip(entry)) - 1;
        item.report.entry = ENTRY_W'(entry);
        item.report.seq = map_seq;
        item.report.occupancy = OCC_W'(queue_words[entry]);
        pending.push_back(item);
      end
      queue_words[entry] = queue_words[entry] > payload ? queue_words[entry] - payload : 0;
      granted_words[entry] += longint'(payload);
    end
  endfunction

  always @(posedge i_clk) begin
    // map beats
    if (!i_rst_n) begin
      records.delete();
      in_map = 1'b0;
    end else if (i_map_valid && i_map_ready) begin
      if (i_map_header) begin
        header_t header;
        header = i_map_data;
        records.delete();
        map_seq = header.seq;
        in_map = !i_map_last;
      end else if (in_map) begin
        records.push_back(record_t'(i_map_data));
        if (i_map_last) begin
          apply_map();
          in_map = 1'b0;
        end
      end
    end

    // frames and reports due
    if (i_rst_n && i_frame_start) begin
      frames_seen++;
      offer_traffic();
    end
    for (int i = 0; i < pending.size(); i++) begin
      if (pending[i].due_frame <= frames_seen) begin
        outgoing.push_back(pending[i].report);
        pending.delete(i);
        i--;
      end
    end
    // Reset drops the reports of earlier maps. A report already on the port
    // or injected by the test stays offered.
    if (!i_rst_n) begin
      pending.delete();
      outgoing.delete();
    end
    // switched off, the ONUs stop reporting
    if (!i_on) pending.delete();
    while (injected_reports.size() != 0 && injected_reports[0].at <= i_cycle)
      outgoing.push_back(injected_reports.pop_front().report);

    // the report port, one a cycle
    if (o_report_valid && i_report_ready === 1'b1) o_reports_sent <= o_reports_sent + 1;
    if (!o_report_valid || i_report_ready === 1'b1) begin
      if (outgoing.size() != 0) begin
        report_in_t next;
        next = outgoing.pop_front();
        o_report_valid <= 1'b1;
        o_report_entry <= next.entry;
        o_report_seq <= next.seq;
        o_report_occupancy <= next.occupancy;
      end else begin
        o_report_valid <= 1'b0;
      end
    end
    o_reports_waiting <= pending.size() + outgoing.size();
  end

endmodule
