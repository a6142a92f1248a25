// Layout unit of the minimum build held in reset in the first cycle, for
// equivalence from reset. The outputs leave through one register, so that no
// output of the unit is a match point of the proof.
module rbl_dba_layout_from_reset
  import rbl_dba_pkg::*;
#(
    parameter int NUM_ALLOC = 64,
    parameter int NUM_ONU = 16,
    parameter int MAP_RECORDS = 64,
    parameter int ALLOC_W = $clog2(NUM_ALLOC),
    parameter int ONU_IDX_W = $clog2(NUM_ONU),
    parameter int REC_ADDR_W = $clog2(MAP_RECORDS),
    parameter int SNAP_ADDR_W = ALLOC_W + SNAP_SLOT_W,
    parameter int ALL_W = 14 + WORD_W + 2 * COUNT_W + 3 * ALLOC_W + STATE_W + SNAP_ADDR_W
        + SNAPSHOT_W + 2 * ONU_IDX_W + REC_ADDR_W + RECORD_W
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_slot,
    input  logic                   i_init_done,
    input  logic                   i_directed_valid,
    input  directed_t              i_directed,
    input  logic                   i_build_start,
    input  logic                   i_layout_start,
    input  build_cfg_t             i_build_cfg,
    input  logic       [SEQ_W-1:0] i_map_seq,
    input  logic                   i_build_buffer,
    input  config_t                i_cfg_rd_data,
    input  state_t                 i_state_rd_data,
    input  onu_state_t             i_onu_state,
    output logic       [ALL_W-1:0] o_all
);

  // The only initialized flop: it forces reset in the first cycle
  logic started = 1'b0;
  logic directed_ready;
  logic directed_done;
  logic [WORD_W-1:0] free_init;
  logic [COUNT_W-1:0] records_init;
  logic layout_done;
  logic cfg_rd_en;
  logic [ALLOC_W-1:0] cfg_rd_addr;
  logic state_rd_en;
  logic [ALLOC_W-1:0] state_rd_addr;
  logic state_wr_en;
  logic [ALLOC_W-1:0] state_wr_addr;
  state_t state_wr_data;
  logic snap_wr_en;
  logic [SNAP_ADDR_W-1:0] snap_wr_addr;
  snapshot_t snap_wr_data;
  logic [ONU_IDX_W-1:0] onu_index;
  logic ploamu_clear;
  logic [ONU_IDX_W-1:0] ploamu_clear_index;
  logic buf_wr_en;
  logic buf_wr_buffer;
  logic [REC_ADDR_W-1:0] buf_wr_addr;
  record_t buf_wr_data;
  logic publish;
  logic [COUNT_W-1:0] publish_count;
  logic order_error;
  logic directed_placed;
  logic directed_dropped;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
    o_all <= {
      directed_ready,
      directed_done,
      free_init,
      records_init,
      layout_done,
      cfg_rd_en,
      cfg_rd_addr,
      state_rd_en,
      state_rd_addr,
      state_wr_en,
      state_wr_addr,
      state_wr_data,
      snap_wr_en,
      snap_wr_addr,
      snap_wr_data,
      onu_index,
      ploamu_clear,
      ploamu_clear_index,
      buf_wr_en,
      buf_wr_buffer,
      buf_wr_addr,
      buf_wr_data,
      publish,
      publish_count,
      order_error,
      directed_placed,
      directed_dropped
    };
  end

  rbl_dba_layout #(
      .NUM_ALLOC  (NUM_ALLOC),
      .NUM_ONU    (NUM_ONU),
      .MAP_RECORDS(MAP_RECORDS)
  ) u_unit (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n && started),
      .i_slot              (i_slot),
      .i_init_done         (i_init_done),
      .i_directed_valid    (i_directed_valid),
      .o_directed_ready    (directed_ready),
      .i_directed          (i_directed),
      .i_build_start       (i_build_start),
      .o_directed_done     (directed_done),
      .o_free_init         (free_init),
      .o_records_init      (records_init),
      .i_layout_start      (i_layout_start),
      .o_layout_done       (layout_done),
      .i_build_cfg         (i_build_cfg),
      .i_map_seq           (i_map_seq),
      .i_build_buffer      (i_build_buffer),
      .o_cfg_rd_en         (cfg_rd_en),
      .o_cfg_rd_addr       (cfg_rd_addr),
      .i_cfg_rd_data       (i_cfg_rd_data),
      .o_state_rd_en       (state_rd_en),
      .o_state_rd_addr     (state_rd_addr),
      .i_state_rd_data     (i_state_rd_data),
      .o_state_wr_en       (state_wr_en),
      .o_state_wr_addr     (state_wr_addr),
      .o_state_wr_data     (state_wr_data),
      .o_snap_wr_en        (snap_wr_en),
      .o_snap_wr_addr      (snap_wr_addr),
      .o_snap_wr_data      (snap_wr_data),
      .o_onu_index         (onu_index),
      .i_onu_state         (i_onu_state),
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

endmodule
