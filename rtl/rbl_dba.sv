// Dynamic bandwidth allocation engine of a 50G-class PON OLT, one PON port.
// At every frame start the frame unit runs one build: directed requests,
// the drain of earlier reports, pass 1, the surplus classes and the layout
// walk, which publishes the map into one of two buffers for the framer. The
// tables sit behind one-port RAMs whose cycles alternate between two slots,
// so the build and software or the report unit share them without stalls.
module rbl_dba
  import rbl_dba_pkg::*;
#(
    parameter int NUM_ALLOC   = 256,
    parameter int NUM_ONU     = 64,
    parameter int MAP_RECORDS = 256,
    // Test builds only: grant counters start this far below their wrap
    parameter int G_START     = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic              i_psel,
    input  logic              i_penable,
    input  logic              i_pwrite,
    input  logic [ADDR_W-1:0] i_paddr,
    input  logic [      31:0] i_pwdata,
    input  logic [       3:0] i_pstrb,
    input  logic [       2:0] i_pprot,
    output logic [      31:0] o_prdata,
    output logic              o_pready,
    output logic              o_pslverr,
    output logic              o_irq,

    // Downstream framer
    input  logic                i_frame_start,
    output logic                o_map_valid,
    input  logic                i_map_ready,
    output logic                o_map_header,
    output logic                o_map_last,
    output logic [RECORD_W-1:0] o_map_data,

    // Queue reports
    input  logic               i_report_valid,
    output logic               o_report_ready,
    input  logic [ENTRY_W-1:0] i_report_entry,
    input  logic [  SEQ_W-1:0] i_report_seq,
    input  logic [  OCC_W-1:0] i_report_occupancy,

    // ONU events
    input  logic                       i_onu_valid,
    output logic                       o_onu_ready,
    input  logic       [    ONU_W-1:0] i_onu_index,
    input  onu_event_e                 i_onu_event,
    input  logic       [PROFILE_W-1:0] i_onu_profile,

    // Directed requests
    input  logic                            i_directed_valid,
    output logic                            o_directed_ready,
    input  directed_kind_e                  i_directed_kind,
    input  logic           [ALLOC_ID_W-1:0] i_directed_alloc_id,
    input  logic           [    WORD_W-1:0] i_directed_words,
    input  logic                            i_directed_dbru,
    input  logic                            i_directed_ploamu,
    input  logic                            i_directed_fwi,
    input  logic           [ PROFILE_W-1:0] i_directed_profile
);

  localparam int ALLOC_W = $clog2(NUM_ALLOC);
  localparam int ONU_IDX_W = $clog2(NUM_ONU);
  localparam int REC_ADDR_W = $clog2(MAP_RECORDS);
  localparam int SNAP_ADDR_W = ALLOC_W + SNAP_SLOT_W;

  // ------------------------------------------------------------------------
  // Frame control

  logic slot;
  logic build_start;
  logic build_busy;
  logic hold;
  build_cfg_t build_cfg;
  build_cfg_t regs_cfg;
  logic [ENTRY_W-1:0] build_count;
  logic [SEQ_W-1:0] next_map;
  logic [3:0] builds_seen;
  logic build_buffer;
  logic pass1_start;
  logic pass1_done;
  logic surplus_start;
  logic surplus_done;
  logic layout_start;
  logic layout_done;
  logic directed_done;
  logic drain_done;
  logic sw_idle;
  logic init_done;
  logic enable;
  logic [1:0] buffer_free;
  logic overrun;
  logic skipped;
  logic [BUILD_CYC_W-1:0] build_last;
  logic [BUILD_CYC_W-1:0] build_worst;
  logic [SEQ_W-1:0] last_seq;
  logic published_any;

  rbl_dba_frame #(
      .NUM_ALLOC(NUM_ALLOC)
  ) u_frame (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_frame_start  (i_frame_start),
      .i_enable       (enable),
      .i_init_done    (init_done),
      .i_buffer_free  (buffer_free),
      .i_regs_cfg     (regs_cfg),
      .i_directed_done(directed_done),
      .i_drain_done   (drain_done),
      .i_sw_idle      (sw_idle),
      .i_pass1_done   (pass1_done),
      .i_surplus_done (surplus_done),
      .i_layout_done  (layout_done),
      .o_slot         (slot),
      .o_build_start  (build_start),
      .o_build_busy   (build_busy),
      .o_hold         (hold),
      .o_build_cfg    (build_cfg),
      .o_build_count  (build_count),
      .o_next_map     (next_map),
      .o_builds_seen  (builds_seen),
      .o_build_buffer (build_buffer),
      .o_pass1_start  (pass1_start),
      .o_surplus_start(surplus_start),
      .o_layout_start (layout_start),
      .o_overrun      (overrun),
      .o_skipped      (skipped),
      .o_build_last   (build_last),
      .o_build_worst  (build_worst),
      .o_last_seq     (last_seq),
      .o_published    (published_any)
  );

  // ------------------------------------------------------------------------
  // Tables

  // Build side, slot A reads and slot B writes. Pass and layout never run
  // together, so their requests are merged by OR.
  logic pass_cfg_rd_en;
  logic [ALLOC_W-1:0] pass_cfg_rd_addr;
  logic layout_cfg_rd_en;
  logic [ALLOC_W-1:0] layout_cfg_rd_addr;
  logic pass_state_rd_en;
  logic [ALLOC_W-1:0] pass_state_rd_addr;
  logic layout_state_rd_en;
  logic [ALLOC_W-1:0] layout_state_rd_addr;
  logic pass_state_wr_en;
  logic [ALLOC_W-1:0] pass_state_wr_addr;
  state_t pass_state_wr_data;
  logic pass_state_wr_clear_new;
  logic layout_state_wr_en;
  logic [ALLOC_W-1:0] layout_state_wr_addr;
  state_t layout_state_wr_data;
  logic pass_rep_rd_en;
  logic [ALLOC_W-1:0] pass_rep_rd_addr;
  logic pass_rep_wr_en;
  logic [ALLOC_W-1:0] pass_rep_wr_addr;
  report_t pass_rep_wr_data;
  logic report_rep_wr_en;
  logic [ALLOC_W-1:0] report_rep_wr_addr;
  report_t report_rep_wr_data;
  logic layout_snap_wr_en;
  logic [SNAP_ADDR_W-1:0] layout_snap_wr_addr;
  snapshot_t layout_snap_wr_data;
  logic report_snap_rd_en;
  logic [SNAP_ADDR_W-1:0] report_snap_rd_addr;

  config_t cfg_rd_data;
  state_t state_rd_data;
  logic state_rd_new;
  report_t rep_rd_data;
  snapshot_t snap_rd_data;

  logic sw_valid;
  logic sw_write;
  table_e sw_table;
  logic [SNAP_ADDR_W-1:0] sw_index;
  logic [CONFIG_W-1:0] sw_wdata;
  logic sw_done;
  logic [CONFIG_W-1:0] sw_rdata;

  rbl_dba_tables #(
      .NUM_ALLOC(NUM_ALLOC),
      .G_START  (G_START)
  ) u_tables (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_slot              (slot),
      .i_build_busy        (build_busy),
      .i_cfg_rd_en         (pass_cfg_rd_en | layout_cfg_rd_en),
      .i_cfg_rd_addr       (pass_cfg_rd_addr | layout_cfg_rd_addr),
      .i_state_rd_en       (pass_state_rd_en | layout_state_rd_en),
      .i_state_rd_addr     (pass_state_rd_addr | layout_state_rd_addr),
      .i_state_wr_en       (pass_state_wr_en | layout_state_wr_en),
      .i_state_wr_addr     (pass_state_wr_addr | layout_state_wr_addr),
      .i_state_wr_data     (pass_state_wr_data | layout_state_wr_data),
      .i_state_wr_clear_new(pass_state_wr_clear_new),
      .i_rep_rd_en         (pass_rep_rd_en),
      .i_rep_rd_addr       (pass_rep_rd_addr),
      .i_rep_wr_en         (pass_rep_wr_en | report_rep_wr_en),
      .i_rep_wr_addr       (pass_rep_wr_addr | report_rep_wr_addr),
      .i_rep_wr_data       (pass_rep_wr_data | report_rep_wr_data),
      .i_snap_wr_en        (layout_snap_wr_en),
      .i_snap_wr_addr      (layout_snap_wr_addr),
      .i_snap_wr_data      (layout_snap_wr_data),
      .i_snap_rd_en        (report_snap_rd_en),
      .i_snap_rd_addr      (report_snap_rd_addr),
      .o_cfg_rd_data       (cfg_rd_data),
      .o_state_rd_data     (state_rd_data),
      .o_state_rd_new      (state_rd_new),
      .o_rep_rd_data       (rep_rd_data),
      .o_snap_rd_data      (snap_rd_data),
      .i_sw_valid          (sw_valid),
      .i_sw_write          (sw_write),
      .i_sw_table          (sw_table),
      .i_sw_index          (sw_index),
      .i_sw_wdata          (sw_wdata),
      .o_sw_done           (sw_done),
      .o_sw_rdata          (sw_rdata),
      .o_sw_idle           (sw_idle),
      .o_init_done         (init_done)
  );

  // ------------------------------------------------------------------------
  // ONU state

  logic [ONU_IDX_W-1:0] pass_onu_index;
  onu_state_t pass_onu_state;
  logic [ONU_IDX_W-1:0] layout_onu_index;
  onu_state_t layout_onu_state;
  logic ploamu_clear;
  logic [ONU_IDX_W-1:0] ploamu_clear_index;

  rbl_dba_onu #(
      .NUM_ONU(NUM_ONU)
  ) u_onu (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_init_done         (init_done),
      .i_build_busy        (build_busy),
      .i_onu_valid         (i_onu_valid),
      .o_onu_ready         (o_onu_ready),
      .i_onu_index         (i_onu_index),
      .i_onu_event         (i_onu_event),
      .i_onu_profile       (i_onu_profile),
      .i_pass_index        (pass_onu_index),
      .o_pass_state        (pass_onu_state),
      .i_layout_index      (layout_onu_index),
      .o_layout_state      (layout_onu_state),
      .i_ploamu_clear      (ploamu_clear),
      .i_ploamu_clear_index(ploamu_clear_index)
  );

  // ------------------------------------------------------------------------
  // Report intake

  logic report_applied;
  logic report_stale;

  rbl_dba_report #(
      .NUM_ALLOC  (NUM_ALLOC),
      .MAP_RECORDS(MAP_RECORDS)
  ) u_report (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_slot            (slot),
      .i_init_done       (init_done),
      .i_report_valid    (i_report_valid),
      .o_report_ready    (o_report_ready),
      .i_report_entry    (i_report_entry),
      .i_report_seq      (i_report_seq),
      .i_report_occupancy(i_report_occupancy),
      .i_next_map        (next_map),
      .i_builds_seen     (builds_seen),
      .i_build_start     (build_start),
      .i_hold            (hold),
      .o_drain_done      (drain_done),
      .o_snap_rd_en      (report_snap_rd_en),
      .o_snap_rd_addr    (report_snap_rd_addr),
      .i_snap_rd_data    (snap_rd_data),
      .o_rep_wr_en       (report_rep_wr_en),
      .o_rep_wr_addr     (report_rep_wr_addr),
      .o_rep_wr_data     (report_rep_wr_data),
      .o_applied         (report_applied),
      .o_stale           (report_stale)
  );

  // ------------------------------------------------------------------------
  // Passes

  logic [WORD_W-1:0] free_init;
  logic [COUNT_W-1:0] records_init;
  logic shortfall;
  logic pass_record_cut;

  rbl_dba_pass #(
      .NUM_ALLOC  (NUM_ALLOC),
      .NUM_ONU    (NUM_ONU),
      .MAP_RECORDS(MAP_RECORDS)
  ) u_pass (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_slot              (slot),
      .i_build_start       (build_start),
      .i_pass1_start       (pass1_start),
      .o_pass1_done        (pass1_done),
      .i_surplus_start     (surplus_start),
      .o_surplus_done      (surplus_done),
      .i_build_cfg         (build_cfg),
      .i_free_init         (free_init),
      .i_records_init      (records_init),
      .o_cfg_rd_en         (pass_cfg_rd_en),
      .o_cfg_rd_addr       (pass_cfg_rd_addr),
      .i_cfg_rd_data       (cfg_rd_data),
      .o_state_rd_en       (pass_state_rd_en),
      .o_state_rd_addr     (pass_state_rd_addr),
      .i_state_rd_data     (state_rd_data),
      .i_state_rd_new      (state_rd_new),
      .o_state_wr_en       (pass_state_wr_en),
      .o_state_wr_addr     (pass_state_wr_addr),
      .o_state_wr_data     (pass_state_wr_data),
      .o_state_wr_clear_new(pass_state_wr_clear_new),
      .o_rep_rd_en         (pass_rep_rd_en),
      .o_rep_rd_addr       (pass_rep_rd_addr),
      .i_rep_rd_data       (rep_rd_data),
      .o_rep_wr_en         (pass_rep_wr_en),
      .o_rep_wr_addr       (pass_rep_wr_addr),
      .o_rep_wr_data       (pass_rep_wr_data),
      .o_onu_index         (pass_onu_index),
      .i_onu_state         (pass_onu_state),
      .o_shortfall         (shortfall),
      .o_record_cut        (pass_record_cut)
  );

  // ------------------------------------------------------------------------
  // Layout

  directed_t directed_in;
  logic buf_wr_en;
  logic buf_wr_buffer;
  logic [REC_ADDR_W-1:0] buf_wr_addr;
  record_t buf_wr_data;
  logic publish;
  logic [COUNT_W-1:0] publish_count;
  logic order_error;
  logic directed_placed;
  logic directed_dropped;

  assign directed_in = '{
          kind: i_directed_kind,
          alloc_id: i_directed_alloc_id,
          words: i_directed_words,
          dbru: i_directed_dbru,
          ploamu: i_directed_ploamu,
          fwi: i_directed_fwi,
          profile: i_directed_profile
      };

  rbl_dba_layout #(
      .NUM_ALLOC  (NUM_ALLOC),
      .NUM_ONU    (NUM_ONU),
      .MAP_RECORDS(MAP_RECORDS)
  ) u_layout (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_slot              (slot),
      .i_init_done         (init_done),
      .i_directed_valid    (i_directed_valid),
      .o_directed_ready    (o_directed_ready),
      .i_directed          (directed_in),
      .i_build_start       (build_start),
      .o_directed_done     (directed_done),
      .o_free_init         (free_init),
      .o_records_init      (records_init),
      .i_layout_start      (layout_start),
      .o_layout_done       (layout_done),
      .i_build_cfg         (build_cfg),
      .i_map_seq           (build_count[SEQ_W-1:0]),
      .i_build_buffer      (build_buffer),
      .o_cfg_rd_en         (layout_cfg_rd_en),
      .o_cfg_rd_addr       (layout_cfg_rd_addr),
      .i_cfg_rd_data       (cfg_rd_data),
      .o_state_rd_en       (layout_state_rd_en),
      .o_state_rd_addr     (layout_state_rd_addr),
      .i_state_rd_data     (state_rd_data),
      .o_state_wr_en       (layout_state_wr_en),
      .o_state_wr_addr     (layout_state_wr_addr),
      .o_state_wr_data     (layout_state_wr_data),
      .o_snap_wr_en        (layout_snap_wr_en),
      .o_snap_wr_addr      (layout_snap_wr_addr),
      .o_snap_wr_data      (layout_snap_wr_data),
      .o_onu_index         (layout_onu_index),
      .i_onu_state         (layout_onu_state),
      .o_ploamu_clear      (ploamu_clear),
      .o_ploamu_clear_index(ploamu_clear_index),
      .o_buf_wr_en         (buf_wr_en),
      .o_buf_wr_buffer     (buf_wr_buffer),
      .o_buf_wr_addr       (buf_wr_addr),
      .o_buf_wr_data       (buf_wr_data),
      .o_publish           (publish),
      .o_publish_count     (publish_count),
      .o_order_error       (order_error),
      .o_directed_placed   (directed_placed),
      .o_directed_dropped  (directed_dropped)
  );

  // ------------------------------------------------------------------------
  // Map output

  rbl_dba_map_out #(
      .MAP_RECORDS(MAP_RECORDS)
  ) u_map_out (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_buf_wr_en     (buf_wr_en),
      .i_buf_wr_buffer (buf_wr_buffer),
      .i_buf_wr_addr   (buf_wr_addr),
      .i_buf_wr_data   (buf_wr_data),
      .i_publish       (publish),
      .i_publish_buffer(build_buffer),
      .i_publish_seq   (build_count[SEQ_W-1:0]),
      .i_publish_count (publish_count),
      .o_buffer_free   (buffer_free),
      .o_map_valid     (o_map_valid),
      .i_map_ready     (i_map_ready),
      .o_map_header    (o_map_header),
      .o_map_last      (o_map_last),
      .o_map_data      (o_map_data)
  );

  // ------------------------------------------------------------------------
  // Registers

  rbl_dba_regs #(
      .NUM_ALLOC  (NUM_ALLOC),
      .NUM_ONU    (NUM_ONU),
      .MAP_RECORDS(MAP_RECORDS)
  ) u_regs (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_psel                (i_psel),
      .i_penable             (i_penable),
      .i_pwrite              (i_pwrite),
      .i_paddr               (i_paddr),
      .i_pwdata              (i_pwdata),
      .i_pstrb               (i_pstrb),
      .i_pprot               (i_pprot),
      .o_prdata              (o_prdata),
      .o_pready              (o_pready),
      .o_pslverr             (o_pslverr),
      .o_irq                 (o_irq),
      .o_enable              (enable),
      .o_regs_cfg            (regs_cfg),
      .o_sw_valid            (sw_valid),
      .o_sw_write            (sw_write),
      .o_sw_table            (sw_table),
      .o_sw_index            (sw_index),
      .o_sw_wdata            (sw_wdata),
      .i_sw_done             (sw_done),
      .i_sw_rdata            (sw_rdata),
      .i_init_done           (init_done),
      .i_build_busy          (build_busy),
      .i_published           (published_any),
      .i_last_seq            (last_seq),
      .i_build_last          (build_last),
      .i_build_worst         (build_worst),
      .i_cnt_map             (publish),
      .i_cnt_overrun         (overrun),
      .i_cnt_report          (report_applied),
      .i_cnt_stale           (report_stale),
      .i_cnt_shortfall       (shortfall),
      .i_cnt_record_cut      (pass_record_cut),
      .i_cnt_order_error     (order_error),
      .i_cnt_skipped         (skipped),
      .i_cnt_directed        (directed_placed),
      .i_cnt_directed_dropped(directed_dropped)
  );

`ifndef SYNTHESIS
  // Assertions

  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Pass and layout never share a table port
  assert property (!((pass_cfg_rd_en || pass_state_rd_en || pass_state_wr_en)
                     && (layout_cfg_rd_en || layout_state_rd_en || layout_state_wr_en)))
  else $error("pass and layout use the tables together");

  // Pass 1 and the report unit never write the report table together
  assert property (!(pass_rep_wr_en && report_rep_wr_en))
  else $error("report table written twice");

  // Stream payload holds until taken
  assert property (o_map_valid && !i_map_ready |=> o_map_valid && $stable(
      o_map_data
  ) && $stable(
      o_map_header
  ) && $stable(
      o_map_last
  ))
  else $error("map beat changed before it was taken");

  // Each build takes the next map number, from 0 after reset
  logic [ENTRY_W-1:0] next_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_count_r <= '0;
    end else if (build_start) begin
      next_count_r <= build_count + 1'b1;
    end
  end

  assert property (build_start |-> build_count == next_count_r)
  else $error("map number %0d out of sequence", build_count);

  // No port offers or takes a transfer in reset
  assert property (@(posedge i_clk) disable iff (1'b0)
                   !i_rst_n |-> !o_map_valid && !o_report_ready && !o_onu_ready
                   && !o_directed_ready && !o_pready)
  else $error("port active in reset");
`endif

endmodule
