`timescale 1ps / 1fs

// Downstream framer: reads maps with random backpressure and hands every
// beat it takes to the reference model
module rbl_dba_framer_model
  import rbl_dba_pkg::*;
  import rbl_dba_tests_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                i_map_valid,
    output logic                o_map_ready,
    input  logic                i_map_header,
    input  logic                i_map_last,
    input  logic [RECORD_W-1:0] i_map_data,

    // Settings
    input int   i_ready_ppm,
    input logic i_hold,
    // Beats read at which reading stops, below 0 for none
    input longint i_beat_limit,

    // What was read
    output int unsigned              o_maps_read,
    output int unsigned              o_beats_read,
    output int unsigned              o_maps_abandoned,
    output int unsigned              o_reading_records,
    output logic                     o_reading,
    output logic        [ SEQ_W-1:0] o_last_seq,
    output int unsigned              o_last_records,
    output int unsigned              o_last_end,
    output int unsigned              o_worst_end,
    output longint                   o_last_header_cycle
);

  // Map being read
  bit in_map;
  int unsigned expected_records;
  int unsigned records_seen;
  int unsigned map_end;
  longint cycle;
  longint beats;

  // Beat offered but not taken at the previous edge
  bit offered;
  logic offered_header;
  logic offered_last;
  logic [RECORD_W-1:0] offered_data;

  initial begin
    o_map_ready = 1'b0;
    o_maps_read = 0;
    o_beats_read = 0;
    o_maps_abandoned = 0;
    o_reading_records = 0;
    o_last_seq = '0;
    o_last_records = 0;
    o_last_end = 0;
    o_worst_end = 0;
    o_last_header_cycle = 0;
    in_map = 1'b0;
    offered = 1'b0;
    cycle = 0;
    beats = 0;
  end

  function automatic void fail(input string what);
    tb_fail($sformatf("map port: %s", what));
  endfunction

  // Shape of the stream, independent of the model: a header with the
  // record count, that many records in start order without overlap, and
  // last on the final beat only
  function automatic void take_beat(input logic header, input logic last, input logic [RECORD_W-1:0] data);
    if (header) begin
      header_t fields;
      fields = data;
      if (in_map) fail("header in the middle of a map");
      if (fields.zero != '0) fail($sformatf("header with nonzero upper bits 0x%0h", data));
      expected_records = fields.count;
      o_reading_records <= fields.count;
      records_seen = 0;
      map_end = 0;
      in_map = 1'b1;
      o_last_header_cycle <= cycle;
      o_last_seq <= fields.seq;
      if ((fields.count == 0) !== last) fail($sformatf("header of %0d records with last %b", fields.count, last));
    end else begin
      record_t record;
      record = data;
      if (!in_map) fail("record beat without a header");
      if (record.start < map_end)
        fail($sformatf("record %0d starts at %0d before the end %0d of the one before", records_seen, record.start,
                       map_end));
      map_end = int'(record.start) + int'(record.size);
      records_seen++;
      if ((records_seen == expected_records) !== last)
        fail($sformatf("record %0d of %0d with last %b", records_seen, expected_records, last));
    end
    if (last) begin
      in_map = 1'b0;
      o_maps_read <= o_maps_read + 1;
      o_last_records <= expected_records;
      o_last_end <= map_end;
      if (map_end > o_worst_end) o_worst_end <= map_end;
    end
    model_beat(header, last, data);
  endfunction

  assign o_reading = in_map;

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      if (in_map) o_maps_abandoned <= o_maps_abandoned + 1;
      in_map = 1'b0;
      offered = 1'b0;
    end else begin
      if ($isunknown(i_map_valid)) fail("o_map_valid unknown");
      if (i_map_valid === 1'b1 && $isunknown({i_map_header, i_map_last, i_map_data}))
        fail($sformatf("beat with unknown bits: header %b last %b data 0x%013h", i_map_header, i_map_last, i_map_data));
      if (offered && i_map_valid !== 1'b1) fail("valid dropped before the beat was taken");
      if (offered && (i_map_header !== offered_header || i_map_last !== offered_last || i_map_data !== offered_data))
        fail("beat changed before it was taken");
      if (i_map_valid === 1'b1 && o_map_ready) begin
        take_beat(i_map_header, i_map_last, i_map_data);
        beats++;
        o_beats_read <= int'(beats);
      end
      offered = i_map_valid === 1'b1 && !o_map_ready;
      offered_header = i_map_header;
      offered_last = i_map_last;
      offered_data = i_map_data;
    end
    o_map_ready <= !i_hold && (i_beat_limit < 0 || beats < i_beat_limit) &&
        (i_ready_ppm >= 1_000_000 || int'($urandom % 1_000_000) < i_ready_ppm);
  end

endmodule
