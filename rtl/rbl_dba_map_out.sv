// Two map buffers and the beat stream to the downstream framer. Layout fills a
// buffer and publishes it, and we stream the published maps in publish order: a
// header beat, then the records in address order. Every beat, the header too,
// goes through the one-cycle read stage into a three-entry output queue, which
// keeps one beat a cycle under backpressure without the ready input reaching
// the RAM enables. A buffer is free again from the cycle after its last beat.
module rbl_dba_map_out
  import rbl_dba_pkg::*;
#(
    parameter int MAP_RECORDS = 256
) (
    input logic i_clk,
    input logic i_rst_n,

    // Layout side
    input  logic                              i_buf_wr_en,
    input  logic                              i_buf_wr_buffer,
    input  logic    [$clog2(MAP_RECORDS)-1:0] i_buf_wr_addr,
    input  record_t                           i_buf_wr_data,
    input  logic                              i_publish,
    input  logic                              i_publish_buffer,
    input  logic    [              SEQ_W-1:0] i_publish_seq,
    input  logic    [            COUNT_W-1:0] i_publish_count,
    output logic    [                    1:0] o_buffer_free,

    // Framer side
    output logic                o_map_valid,
    input  logic                i_map_ready,
    output logic                o_map_header,
    output logic                o_map_last,
    output logic [RECORD_W-1:0] o_map_data
);

  localparam int REC_ADDR_W = $clog2(MAP_RECORDS);
  localparam int QUEUE_DEPTH = 3;
  localparam int QUEUE_PTR_W = 2;
  localparam int QUEUE_COUNT_W = 2;

  typedef struct packed {
    logic                buffer;
    logic                header;
    logic                last;
    logic [RECORD_W-1:0] data;
  } beat_t;

  // Published maps, per buffer
  logic [1:0] published_r;
  logic [1:0] pending_r;
  logic first_pending_r;
  logic [1:0][SEQ_W-1:0] seq_r;
  logic [1:0][COUNT_W-1:0] count_r;

  // Stream issue
  logic issuing_r;
  logic stream_buffer_r;
  logic [COUNT_W-1:0] item_r;
  logic issue;
  logic issue_last;
  logic issue_header;
  logic next_buffer;
  logic map_done;

  // Read stage and queue
  logic stage_valid_r;
  logic stage_header_r;
  logic stage_last_r;
  logic stage_buffer_r;
  logic [1:0][RECORD_W-1:0] buffer_rdata;
  beat_t queue_r[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] head_r;
  logic [QUEUE_PTR_W-1:0] tail_r;
  logic [QUEUE_COUNT_W-1:0] fill_r;
  beat_t head_beat;
  beat_t stage_beat;
  logic pop;
  logic room;

  // A read is issued only with room for it whatever the framer does, so the
  // queue never overflows and ready stays out of the issue path
  assign room = 32'(fill_r) + 32'(stage_valid_r) < QUEUE_DEPTH;
  assign issue = issuing_r && room;
  assign issue_header = item_r == '0;
  assign issue_last = item_r == count_r[stream_buffer_r];

  // The next map to stream is the older of the published maps not yet begun
  assign next_buffer = &pending_r ? first_pending_r : pending_r[1];
  assign map_done = issue && issue_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      published_r <= '0;
      pending_r <= '0;
      first_pending_r <= 1'b0;
      issuing_r <= 1'b0;
      stream_buffer_r <= 1'b0;
      item_r <= '0;
    end else begin
      // Publish
      if (i_publish) begin
        published_r[i_publish_buffer] <= 1'b1;
        pending_r[i_publish_buffer]   <= 1'b1;
        if (!pending_r[!i_publish_buffer]) begin
          first_pending_r <= i_publish_buffer;
        end
      end

      // Issue one item a cycle, header first
      if (issue) begin
        item_r <= item_r + 1'b1;
      end
      // The next published map follows without a gap
      if (map_done || !issuing_r) begin
        issuing_r <= |pending_r;
        item_r <= '0;
        if (|pending_r) begin
          stream_buffer_r <= next_buffer;
          pending_r[next_buffer] <= 1'b0;
        end
      end

      // The buffer of a last beat is free after its transfer
      if (pop && head_beat.last) begin
        published_r[head_beat.buffer] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_publish) begin
      seq_r[i_publish_buffer]   <= i_publish_seq;
      count_r[i_publish_buffer] <= i_publish_count;
    end
  end

  // Buffers
  for (genvar b = 0; b < 2; b++) begin : g_buffer
    logic write;
    logic read;

    assign write = i_buf_wr_en && i_buf_wr_buffer == 1'(b);
    assign read  = issue && !issue_header && stream_buffer_r == 1'(b);

    rbl_dba_ram_1p #(
        .DEPTH(MAP_RECORDS),
        .WIDTH(RECORD_W)
    ) u_buffer_ram (
        .i_clk  (i_clk),
        .i_en   (write || read),
        .i_we   (write),
        .i_addr (write ? i_buf_wr_addr : REC_ADDR_W'(item_r - 1'b1)),
        .i_wdata(i_buf_wr_data),
        .o_rdata(buffer_rdata[b])
    );
  end

  // Read stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else begin
      stage_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      stage_header_r <= issue_header;
      stage_last_r   <= issue_last;
      stage_buffer_r <= stream_buffer_r;
    end
  end

  // Header word and beat of the stage
  header_t stage_header_word;

  assign stage_header_word = '{
          zero: '0,
          seq: seq_r[stage_buffer_r],
          count: count_r[stage_buffer_r]
      };

  always_comb begin
    stage_beat.buffer = stage_buffer_r;
    stage_beat.header = stage_header_r;
    stage_beat.last   = stage_last_r;
    if (stage_header_r) begin
      stage_beat.data = stage_header_word;
    end else begin
      stage_beat.data = buffer_rdata[stage_buffer_r];
    end
  end

  // Output queue
  assign pop = o_map_valid && i_map_ready;

  always_comb begin
    case (head_r)
      QUEUE_PTR_W'(1): head_beat = queue_r[1];
      QUEUE_PTR_W'(2): head_beat = queue_r[2];
      default: head_beat = queue_r[0];
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      fill_r <= '0;
    end else begin
      if (stage_valid_r) begin
        tail_r <= tail_r == QUEUE_PTR_W'(QUEUE_DEPTH - 1) ? '0 : tail_r + 1'b1;
      end
      if (pop) begin
        head_r <= head_r == QUEUE_PTR_W'(QUEUE_DEPTH - 1) ? '0 : head_r + 1'b1;
      end
      fill_r <= fill_r + QUEUE_COUNT_W'(stage_valid_r) - QUEUE_COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid_r) begin
      queue_r[tail_r] <= stage_beat;
    end
  end

  assign o_map_valid = i_rst_n && fill_r != '0;
  assign o_map_header = head_beat.header;
  assign o_map_last = head_beat.last;
  assign o_map_data = head_beat.data;
  assign o_buffer_free = ~published_r;

`ifndef SYNTHESIS
  // Assertions

  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // A published buffer is never written, so the one being read is not either
  assert property (i_buf_wr_en |-> !published_r[i_buf_wr_buffer])
  else $error("write into published buffer %0d", i_buf_wr_buffer);

  // Only a free buffer is published, with a count that fits
  assert property (i_publish |-> !published_r[i_publish_buffer]
                   && 32'(i_publish_count) <= MAP_RECORDS)
  else $error("publish into a busy buffer or over the record limit");

  // The queue never overflows
  assert property (32'(fill_r) <= QUEUE_DEPTH)
  else $error("output queue overflow");

  assert property (stage_valid_r |-> 32'(fill_r) - 32'(pop) < QUEUE_DEPTH)
  else $error("beat pushed into a full queue");

  // Maps being read, from their publish to the transfer of their last beat,
  // kept apart from the unit's own flags. The framer reads them in publish
  // order, so the oldest unread map owns the next last beat.
  logic [1:0] reading_r;
  logic [1:0] read_order_r;
  logic [1:0] unread_r;
  logic map_end;

  assign map_end = o_map_valid && i_map_ready && o_map_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reading_r <= '0;
      read_order_r <= '0;
      unread_r <= '0;
    end else begin
      if (map_end) begin
        reading_r[read_order_r[0]] <= 1'b0;
        read_order_r[0] <= read_order_r[1];
      end
      if (i_publish) begin
        reading_r[i_publish_buffer] <= 1'b1;
        if (unread_r == 2'd0 || (unread_r == 2'd1 && map_end)) begin
          read_order_r[0] <= i_publish_buffer;
        end else begin
          read_order_r[1] <= i_publish_buffer;
        end
      end
      unread_r <= unread_r + 2'(i_publish) - 2'(map_end);
    end
  end

  a_no_write_while_read :
  assert property (i_buf_wr_en |-> !reading_r[i_buf_wr_buffer])
  else $error("write into buffer %0d while its map is read", i_buf_wr_buffer);

  a_no_read_write_meeting :
  assert property (!(g_buffer[0].write && g_buffer[0].read) && !(g_buffer[1].write
      && g_buffer[1].read))
  else $error("buffer read and written in one cycle");

  a_read_published :
  assert property (issue && !issue_header |-> reading_r[stream_buffer_r])
  else $error("read from buffer %0d, which holds no published map", stream_buffer_r);

  a_last_beat_owned :
  assert property (map_end |-> unread_r != 2'd0)
  else $error("last beat with no published map");
`endif

endmodule
