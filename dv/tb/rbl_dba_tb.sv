`timescale 1ps / 1fs

// Top-level testbench of rbl_dba
module rbl_dba_tb
  import rbl_dba_pkg::*;
  import rbl_dba_tests_pkg::*;
#(
    parameter int NUM_ALLOC   = 256,
    parameter int NUM_ONU     = 64,
    parameter int MAP_RECORDS = 256,
    parameter int G_START     = 0
);

  // ------------------------------------------------------------------------
  // Clock

  logic clk = 1'b0;
  longint cycle = 0;

  initial begin
    forever begin
      #(CLK_HALF_PS);
      if (!clk) cycle++;
      clk = ~clk;
    end
  end

  rbl_dba_tests_if bus (.clk(clk));

  assign bus.cycle = cycle;

  // ------------------------------------------------------------------------
  // Design

  rbl_dba #(
      .NUM_ALLOC  (NUM_ALLOC),
      .NUM_ONU    (NUM_ONU),
      .MAP_RECORDS(MAP_RECORDS),
      .G_START    (G_START)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (bus.rst_n),
      .i_psel             (bus.psel),
      .i_penable          (bus.penable),
      .i_pwrite           (bus.pwrite),
      .i_paddr            (bus.paddr),
      .i_pwdata           (bus.pwdata),
      .i_pstrb            (bus.pstrb),
      .i_pprot            (bus.pprot),
      .o_prdata           (bus.prdata),
      .o_pready           (bus.pready),
      .o_pslverr          (bus.pslverr),
      .o_irq              (bus.irq),
      .i_frame_start      (bus.frame_start),
      .o_map_valid        (bus.map_valid),
      .i_map_ready        (bus.map_ready),
      .o_map_header       (bus.map_header),
      .o_map_last         (bus.map_last),
      .o_map_data         (bus.map_data),
      .i_report_valid     (bus.report_valid),
      .o_report_ready     (bus.report_ready),
      .i_report_entry     (bus.report_entry),
      .i_report_seq       (bus.report_seq),
      .i_report_occupancy (bus.report_occupancy),
      .i_onu_valid        (bus.onu_valid),
      .o_onu_ready        (bus.onu_ready),
      .i_onu_index        (bus.onu_index),
      .i_onu_event        (bus.onu_event),
      .i_onu_profile      (bus.onu_profile),
      .i_directed_valid   (bus.directed_valid),
      .o_directed_ready   (bus.directed_ready),
      .i_directed_kind    (bus.directed_kind),
      .i_directed_alloc_id(bus.directed_alloc_id),
      .i_directed_words   (bus.directed_words),
      .i_directed_dbru    (bus.directed_dbru),
      .i_directed_ploamu  (bus.directed_ploamu),
      .i_directed_fwi     (bus.directed_fwi),
      .i_directed_profile (bus.directed_profile)
  );

  // ------------------------------------------------------------------------
  // Models

  rbl_dba_apb_master u_apb (
      .i_clk          (clk),
      .i_request_count(bus.apb_request_count),
      .i_request_write(bus.apb_request_write),
      .i_request_addr (bus.apb_request_addr),
      .i_request_wdata(bus.apb_request_wdata),
      .i_request_strb (bus.apb_request_strb),
      .o_done_count   (bus.apb_done_count),
      .o_done_rdata   (bus.apb_done_rdata),
      .o_done_error   (bus.apb_done_error),
      .o_done_late    (bus.apb_done_late),
      .o_psel         (bus.psel),
      .o_penable      (bus.penable),
      .o_pwrite       (bus.pwrite),
      .o_paddr        (bus.paddr),
      .o_pwdata       (bus.pwdata),
      .o_pstrb        (bus.pstrb),
      .o_pprot        (bus.pprot),
      .i_prdata       (bus.prdata),
      .i_pready       (bus.pready),
      .i_pslverr      (bus.pslverr)
  );

  rbl_dba_framer_model u_framer (
      .i_clk              (clk),
      .i_rst_n            (bus.rst_n),
      .i_map_valid        (bus.map_valid),
      .o_map_ready        (bus.map_ready),
      .i_map_header       (bus.map_header),
      .i_map_last         (bus.map_last),
      .i_map_data         (bus.map_data),
      .i_ready_ppm        (bus.framer_ready_ppm),
      .i_hold             (bus.framer_hold),
      .i_beat_limit       (bus.framer_beat_limit),
      .o_maps_read        (bus.maps_read),
      .o_beats_read       (bus.beats_read),
      .o_maps_abandoned   (bus.maps_abandoned),
      .o_reading_records  (bus.reading_records),
      .o_reading          (bus.reading_map),
      .o_last_seq         (bus.last_map_seq),
      .o_last_records     (bus.last_map_records),
      .o_last_end         (bus.last_map_end),
      .o_worst_end        (bus.worst_map_end),
      .o_last_header_cycle(bus.last_map_header_cycle)
  );

  rbl_dba_upstream_model #(
      .NUM_ALLOC(NUM_ALLOC)
  ) u_upstream (
      .i_clk             (clk),
      .i_cycle           (cycle),
      .i_rst_n           (bus.rst_n),
      .i_frame_start     (bus.frame_start),
      .i_map_valid       (bus.map_valid),
      .i_map_ready       (bus.map_ready),
      .i_map_header      (bus.map_header),
      .i_map_last        (bus.map_last),
      .i_map_data        (bus.map_data),
      .o_report_valid    (bus.report_valid),
      .i_report_ready    (bus.report_ready),
      .o_report_entry    (bus.report_entry),
      .o_report_seq      (bus.report_seq),
      .o_report_occupancy(bus.report_occupancy),
      .i_on              (bus.upstream_on),
      .i_round_trip_min  (bus.round_trip_min),
      .i_round_trip_max  (bus.round_trip_max),
      .o_reports_sent    (bus.reports_sent),
      .o_reports_waiting (bus.reports_waiting)
  );

  // ------------------------------------------------------------------------
  // Port monitor: every transfer goes to the model at the edge that takes
  // it, inputs before the frame start of the same edge

  always @(posedge clk) monitor_edge();

  // ------------------------------------------------------------------------
  // Test

  initial begin
    bus.rst_n = 1'b0;
    bus.frame_start = 1'b0;
    bus.onu_valid = 1'b0;
    bus.directed_valid = 1'b0;
    bus.apb_request_count = 0;
    bus.framer_ready_ppm = 1_000_000;
    bus.framer_hold = 1'b0;
    bus.framer_beat_limit = -1;
    bus.upstream_on = 1'b0;
    bus.round_trip_min = 2;
    bus.round_trip_max = 6;
    run_test(bus, NUM_ALLOC, NUM_ONU, MAP_RECORDS, G_START);
  end

endmodule
