// Formal harness: the map buffer being read is never written
module rbl_dba_formal_buffer
  import rbl_dba_pkg::*;
#(
    parameter int NUM_ALLOC   = 4,
    parameter int MAP_RECORDS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Build control
    input logic       i_frame_start,
    input logic       i_enable,
    input logic       i_init_done,
    input build_cfg_t i_regs_cfg,
    input logic       i_directed_done,
    input logic       i_drain_done,
    input logic       i_sw_idle,
    input logic       i_pass1_done,
    input logic       i_surplus_done,

    // Layout, free within its contract
    input logic                              i_buf_wr_en,
    input logic    [$clog2(MAP_RECORDS)-1:0] i_buf_wr_addr,
    input record_t                           i_buf_wr_data,
    input logic                              i_publish,
    input logic    [            COUNT_W-1:0] i_publish_count,

    // Framer
    input logic i_map_ready
);

  // First cycle in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // Build control
  logic slot;
  logic build_start;
  logic build_busy;
  logic hold;
  build_cfg_t build_cfg;
  logic [ENTRY_W-1:0] build_count;
  logic [SEQ_W-1:0] next_map;
  logic [3:0] builds_seen;
  logic build_buffer;
  logic pass1_start;
  logic surplus_start;
  logic layout_start;
  logic overrun;
  logic skipped;
  logic [BUILD_CYC_W-1:0] build_last;
  logic [BUILD_CYC_W-1:0] build_worst;
  logic [SEQ_W-1:0] last_seq;
  logic published_any;
  logic [1:0] buffer_free;

  rbl_dba_frame #(
      .NUM_ALLOC(NUM_ALLOC)
  ) u_frame (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_frame_start  (i_frame_start),
      .i_enable       (i_enable),
      .i_init_done    (i_init_done),
      .i_buffer_free  (buffer_free),
      .i_regs_cfg     (i_regs_cfg),
      .i_directed_done(i_directed_done),
      .i_drain_done   (i_drain_done),
      .i_sw_idle      (i_sw_idle),
      .i_pass1_done   (i_pass1_done),
      .i_surplus_done (i_surplus_done),
      .i_layout_done  (i_publish),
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

  // Layout contract, proved by the layout harness: it writes only during a
  // build and into the build's buffer, publishes once at the end of its walk,
  // and publishes no more records than the buffer holds
  logic laying_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      laying_r <= 1'b0;
    end else if (layout_start) begin
      laying_r <= 1'b1;
    end else if (i_publish) begin
      laying_r <= 1'b0;
    end
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      assume (!i_buf_wr_en || (build_busy && !i_publish));
      assume (!i_publish || laying_r);
      assume (32'(i_publish_count) <= MAP_RECORDS);
    end
  end

  // Unit under proof
  logic map_valid;
  logic map_header;
  logic map_last;
  logic [RECORD_W-1:0] map_data;

  rbl_dba_map_out #(
      .MAP_RECORDS(MAP_RECORDS)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_buf_wr_en     (i_buf_wr_en),
      .i_buf_wr_buffer (build_buffer),
      .i_buf_wr_addr   (i_buf_wr_addr),
      .i_buf_wr_data   (i_buf_wr_data),
      .i_publish       (i_publish),
      .i_publish_buffer(build_buffer),
      .i_publish_seq   (build_count[SEQ_W-1:0]),
      .i_publish_count (i_publish_count),
      .o_buffer_free   (buffer_free),
      .o_map_valid     (map_valid),
      .i_map_ready     (i_map_ready),
      .o_map_header    (map_header),
      .o_map_last      (map_last),
      .o_map_data      (map_data)
  );

  // Maps being read, from their publish to the transfer of their last beat,
  // in publish order as the framer sees them
  logic [1:0] reading_r;
  logic [1:0] order_r;
  logic [1:0] maps_r;
  logic map_ends;

  assign map_ends = map_valid && i_map_ready && map_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reading_r <= '0;
      order_r <= '0;
      maps_r <= '0;
    end else begin
      if (map_ends) begin
        reading_r[order_r[0]] <= 1'b0;
      end
      if (i_publish) begin
        reading_r[build_buffer] <= 1'b1;
      end
      // Oldest unread map first
      if (map_ends) begin
        order_r[0] <= order_r[1];
      end
      if (i_publish) begin
        if (maps_r == 2'd0 || (maps_r == 2'd1 && map_ends)) begin
          order_r[0] <= build_buffer;
        end else begin
          order_r[1] <= build_buffer;
        end
      end
      maps_r <= maps_r + 2'(i_publish) - 2'(map_ends);
    end
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      // The buffer being read is never written
      no_write_while_read : assert (!(i_buf_wr_en && reading_r[build_buffer]));
      no_collision :
      assert (!(u_dut.g_buffer[0].write && u_dut.g_buffer[0].read)
          && !(u_dut.g_buffer[1].write && u_dut.g_buffer[1].read));
      // The model agrees with the unit: a buffer is free once its map is read
      free_when_read : assert (buffer_free == ~reading_r);
      reads_published :
      assert (!(u_dut.issue && !u_dut.issue_header) || reading_r[u_dut.stream_buffer_r]);
      no_stray_end : assert (!map_ends || maps_r != '0);
      maps_counted :
      assert (maps_r == 2'(reading_r[0]) + 2'(reading_r[1])
          && (maps_r != 2'd1 || reading_r[order_r[0]])
          && (maps_r != 2'd2 || order_r[0] != order_r[1]));
    end
  end

  // Reachability
  always_comb begin
    if (!init_r && i_rst_n) begin
      both_read : cover (reading_r == 2'b11 && map_valid);
      write_beside_read : cover (i_buf_wr_en && reading_r != '0);
      build_waits_for_free : cover (skipped);
    end
  end

endmodule
