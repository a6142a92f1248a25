// Unit bench of the map output: random maps into free buffers, a framer with
// random backpressure, and a reset in the middle of a map
module rbl_dba_map_out_tb
  import rbl_dba_pkg::*;
#(
    parameter int MAP_RECORDS = 64
);

  localparam int REC_ADDR_W = $clog2(MAP_RECORDS);
  localparam int MAPS = 60;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #804 clk = ~clk;

  logic buf_wr_en;
  logic buf_wr_buffer;
  logic [REC_ADDR_W-1:0] buf_wr_addr;
  record_t buf_wr_data;
  logic publish;
  logic publish_buffer;
  logic [SEQ_W-1:0] publish_seq;
  logic [COUNT_W-1:0] publish_count;
  logic [1:0] buffer_free;
  logic map_valid;
  logic map_ready;
  logic map_header;
  logic map_last;
  logic [RECORD_W-1:0] map_data;

  rbl_dba_map_out #(
      .MAP_RECORDS(MAP_RECORDS)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_buf_wr_en     (buf_wr_en),
      .i_buf_wr_buffer (buf_wr_buffer),
      .i_buf_wr_addr   (buf_wr_addr),
      .i_buf_wr_data   (buf_wr_data),
      .i_publish       (publish),
      .i_publish_buffer(publish_buffer),
      .i_publish_seq   (publish_seq),
      .i_publish_count (publish_count),
      .o_buffer_free   (buffer_free),
      .o_map_valid     (map_valid),
      .i_map_ready     (map_ready),
      .o_map_header    (map_header),
      .o_map_last      (map_last),
      .o_map_data      (map_data)
  );

  string test_name;
  int seed;
  int errors = 0;
  int cycle = 0;

  function automatic void fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  always @(posedge clk) cycle++;

  // Expected beats, in publish order
  typedef struct {
    logic buffer;
    logic header;
    logic last;
    logic [RECORD_W-1:0] data;
  } beat_t;

  beat_t expected[$];
  int ready_percent = 50;
  bit building[2];
  int maps_read = 0;
  int beats_read = 0;

  // Framer: random ready, checks every beat and the payload under backpressure
  logic held_valid = 1'b0;
  logic [RECORD_W+1:0] held_beat;
  logic free_after[2];

  always @(posedge clk) begin
    beat_t want;
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      if (held_valid && !(map_valid && {map_header, map_last, map_data} == held_beat)) begin
        fail("beat changed or dropped before its transfer");
      end
      held_valid <= map_valid && !map_ready;
      held_beat  <= {map_header, map_last, map_data};
      if (map_valid && map_ready) begin
        if (expected.size() == 0) begin
          fail("beat with no map published");
        end else begin
          want = expected.pop_front();
          beats_read++;
          if (map_header !== want.header || map_last !== want.last || map_data !== want.data) begin
            fail($sformatf(
                 "beat header %b last %b data %h, expected %b %b %h",
                 map_header,
                 map_last,
                 map_data,
                 want.header,
                 want.last,
                 want.data
                 ));
          end
          if (want.last) begin
            maps_read++;
            if (buffer_free[want.buffer]) fail("buffer free before its last beat");
            free_after[want.buffer] <= 1'b1;
          end
        end
      end
    end
  end

  // The buffer of a last beat is free in the next cycle
  always @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (free_after[b]) begin
        free_after[b] <= 1'b0;
        if (rst_n && !buffer_free[b]) fail($sformatf("buffer %0d not free after its last beat", b));
      end
    end
  end

  always @(negedge clk) begin
    map_ready <= $urandom_range(99) < ready_percent;
    if (!rst_n && map_valid) fail("map valid in reset");
  end

  // One beat a cycle while the framer is always ready
  logic in_map = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      in_map <= 1'b0;
    end else begin
      if (ready_percent == 100 && in_map && !map_valid) fail("gap inside a map");
      if (map_valid && map_ready) in_map <= !map_last;
    end
  end

  // Layout side: fill a free buffer and publish it
  task automatic build_map(input int seq, input int count, input bit gaps);
    int b;
    record_t records[$];
    beat_t beat;
    b = -1;
    while (b < 0) begin
      for (int i = 0; i < 2; i++) if (b < 0 && buffer_free[i] && !building[i]) b = i;
      if (b < 0) @(posedge clk);
    end
    building[b] = 1'b1;
    for (int r = 0; r < count; r++) begin
      record_t rec;
      rec = record_t'({$urandom, $urandom});
      records.push_back(rec);
      while (gaps && $urandom_range(3) == 0) @(posedge clk);
      #1;
      buf_wr_en = 1'b1;
      buf_wr_buffer = 1'(b);
      buf_wr_addr = REC_ADDR_W'(r);
      buf_wr_data = rec;
      @(posedge clk);
      #1;
      buf_wr_en   = 1'b0;
      buf_wr_data = '0;
    end
    #1;
    publish = 1'b1;
    publish_buffer = 1'(b);
    publish_seq = SEQ_W'(seq);
    publish_count = COUNT_W'(count);
    beat.buffer = 1'(b);
    beat.header = 1'b1;
    beat.last = count == 0;
    beat.data = RECORD_W'({SEQ_W'(seq), COUNT_W'(count)});
    expected.push_back(beat);
    foreach (records[r]) begin
      beat.header = 1'b0;
      beat.last   = r == count - 1;
      beat.data   = records[r];
      expected.push_back(beat);
    end
    @(posedge clk);
    #1;
    publish = 1'b0;
    building[b] = 1'b0;
  endtask

  function automatic int random_count();
    case ($urandom_range(
        4
    ))
      0: return 0;
      1: return MAP_RECORDS;
      2: return 1;
      default: return $urandom_range(MAP_RECORDS);
    endcase
  endfunction

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unit_map_out_random";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    buf_wr_en = 1'b0;
    buf_wr_buffer = 1'b0;
    buf_wr_addr = '0;
    buf_wr_data = '0;
    publish = 1'b0;
    publish_buffer = 1'b0;
    publish_seq = '0;
    publish_count = '0;
    free_after = '{default: 1'b0};
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    if (buffer_free !== 2'b11) fail("buffers not free after reset");

    // Random backpressure, then a framer that is always ready, then a slow one
    for (int m = 0; m < MAPS; m++) begin
      ready_percent = m < MAPS / 3 ? 50 : (m < 2 * MAPS / 3 ? 100 : 10);
      build_map(m, random_count(), m % 2 == 1);
    end
    while (expected.size() != 0) @(posedge clk);
    repeat (2) @(posedge clk);
    if (buffer_free !== 2'b11) fail("buffers not free after every map was read");
    if (maps_read != MAPS) fail($sformatf("%0d maps read of %0d", maps_read, MAPS));

    // Reset in the middle of a map: valid drops in the first reset cycle and
    // the buffers come back free
    ready_percent = 30;
    build_map(MAPS, MAP_RECORDS, 1'b0);
    build_map(MAPS + 1, MAP_RECORDS, 1'b0);
    while (expected.size() > 2 * (MAP_RECORDS + 1) - 3) @(posedge clk);
    #1 rst_n = 1'b0;
    #1 if (map_valid) fail("map valid in the first reset cycle");
    expected.delete();
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    if (buffer_free !== 2'b11) fail("buffers not free after reset");
    ready_percent = 70;
    build_map(7, 5, 1'b0);
    while (expected.size() != 0) @(posedge clk);

    $display("METRIC maps_read %0d", maps_read);
    if (errors != 0) begin
      $display("RESULT FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "map output errors");
    end
    $display("RESULT PASS %s", test_name);
    $finish;
  end

  initial begin
    #500ms;
    $display("RESULT FAIL %s: timeout", test_name);
    $fatal(1, "timeout");
  end

endmodule
