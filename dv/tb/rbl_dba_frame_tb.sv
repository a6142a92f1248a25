// Unit bench of build control: frame starts at random times against builds of
// random length, with the buffers, enable and init walk changing under them
module rbl_dba_frame_tb
  import rbl_dba_pkg::*;
#(
    parameter int NUM_ALLOC = 64
);

  localparam int FRAMES = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #804 clk = ~clk;

  logic frame_start = 1'b0;
  logic enable = 1'b0;
  logic init_done = 1'b0;
  logic [1:0] buffer_free = 2'b11;
  build_cfg_t regs_cfg = '0;
  logic directed_done = 1'b0;
  logic drain_done = 1'b0;
  logic sw_idle = 1'b1;
  logic pass1_done = 1'b0;
  logic surplus_done = 1'b0;
  logic layout_done = 1'b0;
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
  logic published;

  rbl_dba_frame #(
      .NUM_ALLOC(NUM_ALLOC)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_frame_start  (frame_start),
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
      .o_published    (published)
  );

  string test_name;
  int seed;
  int errors = 0;
  int cycle = 0;

  function automatic void fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  // Everything is driven and read 1 time unit after an edge, so a value read
  // belongs to the cycle that the edge opened
  always @(posedge clk) cycle++;

  // Bench state of the build, kept from the specification's rules
  bit running = 1'b0;
  int started = 0;
  int start_cycle;
  int last_buffer = 1;
  int want_buffer;
  build_cfg_t want_cfg;
  int overruns = 0;
  int skips = 0;
  int worst = 0;
  int builds_done = 0;
  bit starts_expected = 1'b0;

  // The slot toggles every cycle from reset
  logic last_slot;
  always @(posedge clk) begin
    #1;
    if (cycle > 4 && slot == last_slot) fail("slot did not toggle");
    last_slot = slot;
  end

  // Frame starts and their outcome. The buffers, enable and init done are
  // moved before each frame start.
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unit_frame_random";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    #1 if (slot !== 1'b0) fail("slot B in the first cycle after reset");
    @(posedge clk);
    #1 if (slot !== 1'b1) fail("slot A in the second cycle after reset");
    for (int f = 0; f < FRAMES; f++) begin
      bit take;
      bit was_running;
      repeat ($urandom_range(20, 300)) @(posedge clk);
      #2;
      init_done = f > 3 || $urandom_range(1);
      enable = f > 5 ? $urandom_range(9) != 0 : $urandom_range(1);
      if (!running || $urandom_range(3) == 0) buffer_free = 2'($urandom_range(3));
      if ($urandom_range(4) != 0 && buffer_free == 2'b00) buffer_free = 2'b11;
      regs_cfg = build_cfg_t'({$urandom, $urandom, $urandom, $urandom});
      frame_start = 1'b1;
      take = init_done && enable;
      was_running = running;
      want_buffer = &buffer_free ? 1 - last_buffer : int'(buffer_free[1]);

      // A refused frame start shows in its own cycle, so that a counter or
      // cause clear written in that cycle meets it there
      #1;
      if (take && was_running) begin
        if (!overrun || skipped) fail("overrun expected in the frame start cycle");
      end else if (take && buffer_free == 2'b00) begin
        if (!skipped || overrun) fail("skipped map expected in the frame start cycle");
      end else if (overrun || skipped) begin
        fail("frame start refused");
      end
      @(posedge clk);
      #2;
      frame_start = 1'b0;
      // A register write in the frame start cycle lands now and is used
      regs_cfg = build_cfg_t'({$urandom, $urandom, $urandom, $urandom});
      #1;
      if (overrun || skipped) fail("refusal after the frame start cycle");
      if (take && was_running) begin
        overruns++;
        if (build_start) fail("build start on an overrun");
      end else if (take && buffer_free == 2'b00) begin
        skips++;
        if (build_start) fail("build start on a skipped map");
      end else if (take) begin
        if (!build_start) fail("build start expected");
        if (build_buffer !== 1'(want_buffer)) fail($sformatf("buffer %0d chosen", build_buffer));
        if (build_count !== ENTRY_W'(started)) fail($sformatf("build count %0d", build_count));
        want_cfg = regs_cfg;
        if (build_cfg !== want_cfg) fail("build settings not from the frame start cycle");
        start_cycle = cycle - 1;
        started++;
        running = 1'b1;
      end else if (build_start) begin
        fail("frame start not ignored");
      end
      if (next_map !== SEQ_W'(started))
        fail($sformatf("next map %0d after %0d", next_map, started));
      if (builds_seen !== 4'(started > 8 ? 8 : started)) fail("builds seen");
      // A later write is not used
      @(posedge clk);
      #2 regs_cfg = build_cfg_t'({$urandom, $urandom, $urandom, $urandom});
    end
    while (running) @(posedge clk);
    repeat (5) @(posedge clk);
    $display("METRIC builds %0d", builds_done);
    $display("METRIC overruns %0d", overruns);
    $display("METRIC skipped %0d", skips);
    if (builds_done < FRAMES / 4 || overruns == 0 || skips == 0) fail("outcomes not all reached");
    if (errors != 0) begin
      $display("RESULT FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "frame errors");
    end
    $display("RESULT PASS %s", test_name);
    $finish;
  end

  // The other units: each step after a random delay, with a table command in
  // flight now and then
  task automatic pulse(ref logic signal);
    signal = 1'b1;
    @(posedge clk);
    #1 signal = 1'b0;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) begin
      @(posedge clk);
      #1;
      if (build_cfg !== want_cfg) fail("build settings changed during the build");
      if (build_count !== ENTRY_W'(started - 1)) fail("build count changed during the build");
      if (!build_busy) fail("build busy low during the build");
    end
  endtask

  initial begin
    int seen;
    forever begin
      @(posedge clk);
      #1;
      if (!build_start) begin
        if (hold || pass1_start || surplus_start || layout_start)
          fail("step signal outside a build");
        if (build_busy !== running) fail("build busy outside a build");
        continue;
      end
      if (!hold) fail("hold low at build start");
      fork
        begin
          if ($urandom_range(1)) wait_cycles($urandom_range(0, 20));
          pulse(directed_done);
        end
        begin
          if ($urandom_range(1)) wait_cycles($urandom_range(0, 20));
          pulse(drain_done);
        end
        begin
          if ($urandom_range(2) == 0) begin
            sw_idle = 1'b0;
            wait_cycles($urandom_range(1, 30));
            sw_idle = 1'b1;
          end
        end
      join
      // pass 1 starts only once all three are in
      seen = 0;
      while (!pass1_start) begin
        if (!hold) fail("hold low before pass 1");
        wait_cycles(1);
        seen++;
        if (seen > 3) fail("pass 1 start late");
      end
      wait_cycles($urandom_range(1, 200));
      if (!hold) fail("hold low during pass 1");
      pulse(pass1_done);
      if (!surplus_start) fail("no surplus start after pass 1");
      if (hold) fail("hold high after pass 1");
      wait_cycles($urandom_range(1, 300));
      pulse(surplus_done);
      if (!layout_start) fail("no layout start after surplus");
      wait_cycles($urandom_range(1, 200));
      layout_done = 1'b1;
      #1 if (!build_busy) fail("build busy low in the publish cycle");
      @(posedge clk);
      #1 layout_done = 1'b0;
      begin
        int cycles;
        cycles = cycle - 1 - start_cycle + 1;
        if (cycles > worst) worst = cycles;
        if (build_last !== BUILD_CYC_W'(cycles))
          fail($sformatf("build time %0d, expected %0d", build_last, cycles));
        if (build_worst !== BUILD_CYC_W'(worst)) fail("worst build time");
        if (last_seq !== SEQ_W'(started - 1) || !published) fail("last published sequence");
        if (build_busy) fail("build busy after the publish cycle");
      end
      last_buffer = build_buffer;
      builds_done++;
      running = 1'b0;
    end
  end

  initial begin
    #2000ms;
    $display("RESULT FAIL %s: timeout", test_name);
    $fatal(1, "timeout");
  end

endmodule
