// Test environment: port monitor, drivers and register access

// Contract of one entry as the tests write it
typedef struct {
  bit enable;
  bit reporting;
  int alloc_id;
  int onu;
  int surplus_class;
  int fixed_words;
  int service_interval;
  int dbru_period;
  int weight;
  int assured_rate;
  int assured_bucket;
  int max_rate;
  int max_bucket;
} contract_t;

function automatic config_t config_of(input contract_t contract);
  config_t word;
  word = '0;
  word.enable = contract.enable;
  word.reporting = contract.reporting;
  word.alloc_id = ALLOC_ID_W'(contract.alloc_id);
  word.onu = ONU_W'(contract.onu);
  word.surplus_class = surplus_class_e'(contract.surplus_class);
  word.fixed_words = GRANT_W'(contract.fixed_words);
  word.service_interval = PHASE_W'(contract.service_interval - 1);
  word.dbru_period = PHASE_W'(contract.dbru_period);
  word.weight = WEIGHT_W'(contract.weight);
  word.assured_rate = CREDIT_W'(contract.assured_rate);
  word.assured_bucket = CREDIT_W'(contract.assured_bucket);
  word.max_rate = CREDIT_W'(contract.max_rate);
  word.max_bucket = CREDIT_W'(contract.max_bucket);
  return word;
endfunction

class rbl_dba_env;
  virtual rbl_dba_tests_if vif;
  int num_alloc;
  int num_onu;
  int map_records;
  int g_start;
  int build_bound;
  int frame_period;
  longint max_cycles;

  contract_t contracts[MAX_ALLOC];

  // Monitor state
  bit in_reset;
  bit reset_seen;
  bit init_seen;
  longint reset_end_cycle;
  longint init_cycle;
  bit build_in_flight;
  longint built_cycle;
  int in_flight_seq;
  bit measure_build;
  longint build_observed_worst;
  longint build_allowed;
  int fifo_bound;
  int waiting_worst;
  bit directed_full_before;
  int outcome_count[4];
  int last_outcome;
  longint last_frame_cycle;
  longint disabled_frame_cycle;
  // Publish cycle of the build in flight where a test has measured it, else
  // -1. The build still runs in that cycle.
  longint publish_cycle;
  longint apb_write_cycle;
  int frame_words_now;
  int frame_words_of_build[$];
  int expected_seq;
  int map_frame_words;
  longint observed_since_reset;

  // Cover points: how often each condition the tests aim at was met
  int cover_count[string];

  // A test that sets mismatch_go_on has map beats that differ from the model
  // printed and counted, and fails at its end rather than at the first one,
  // so its own checks of the maps still report
  bit mismatch_go_on;
  int mismatch_beats;
  int mismatch_maps;
  bit mismatch_in_map;
  bit model_map_ended;

  // Register access
  bit apb_busy;
  bit apb_expect_error;
  int unsigned apb_expect_data;
  int apb_expect_care;
  bit command_may_be_busy;

  // Port drivers in use
  bit onu_busy;
  bit directed_busy;

  function new(virtual rbl_dba_tests_if vif, input int num_alloc, input int num_onu, input int map_records,
               input int g_start);
    this.vif = vif;
    this.num_alloc = num_alloc;
    this.num_onu = num_onu;
    this.map_records = map_records;
    this.g_start = g_start;
    build_bound = 24 * num_alloc + 512;
    frame_period = build_bound + 512;
    // The longest test runs a few hundred frame periods
    max_cycles = 400 * longint'(frame_period);
    begin
      int maps;
      if ($value$plusargs("MAPS=%d", maps)) max_cycles += 2 * longint'(maps) * longint'(frame_period);
    end
    in_reset = 1'b0;
    reset_seen = 1'b0;
    init_seen = 1'b0;
    reset_end_cycle = 0;
    init_cycle = 0;
    build_in_flight = 1'b0;
    built_cycle = 0;
    in_flight_seq = 0;
    measure_build = 1'b0;
    build_observed_worst = 0;
    build_allowed = build_bound;
    fifo_bound = 0;
    waiting_worst = 0;
    directed_full_before = 1'b0;
    foreach (outcome_count[i]) outcome_count[i] = 0;
    last_outcome = FS_IGNORED;
    last_frame_cycle = 0;
    disabled_frame_cycle = 0;
    publish_cycle = -1;
    apb_write_cycle = 0;
    frame_words_now = RESET_FRAME_WORDS;
    expected_seq = 0;
    map_frame_words = 0;
    observed_since_reset = 0;
    mismatch_go_on = 1'b0;
    mismatch_beats = 0;
    mismatch_maps = 0;
    mismatch_in_map = 1'b0;
    model_map_ended = 1'b0;
    apb_busy = 1'b0;
    command_may_be_busy = 1'b0;
    onu_busy = 1'b0;
    directed_busy = 1'b0;
    for (int e = 0; e < MAX_ALLOC; e++) contracts[e] = '{default: 0};
  endfunction

  // ------------------------------------------------------------------------
  // Monitor

  function void note_cover(input string name);
    if (cover_count.exists(name)) cover_count[name]++;
    else cover_count[name] = 1;
  endfunction

  function void settle_build();
    rbl_dba_model_build_done(model);
    build_in_flight = 1'b0;
    measure_build = 1'b0;
  endfunction

  function void hand_beat(input beat_t beat);
    int result;
    int unread;
    bit ended;
    string text;
    if (beat.header) begin
      model_map_ended = 1'b0;
      mismatch_in_map = 1'b0;
    end
    result = BEAT_MATCH;
    ended = 1'b0;
    if (!model_map_ended) begin
      unread = rbl_dba_model_stat(model, STAT_MAPS_UNREAD, 0);
      result = rbl_dba_model_check_beat(model, int'(beat.header), int'(beat.last), beat.data);
      ended = rbl_dba_model_stat(model, STAT_MAPS_UNREAD, 0) < unread;
    end
    if (result != BEAT_MATCH) begin
      text = $sformatf("map beat %s%s 0x%013h at cycle %0d: %s", beat.header ? "header" : "record",
                       beat.last ? " (last)" : "", beat.data, beat.cycle,
                       result == BEAT_UNEXPECTED ? "no beat expected" : rbl_dba_model_message(model));
      if (!mismatch_go_on) tb_fail(text);
      if (mismatch_beats < 8) $display("model mismatch: %s", text);
      mismatch_beats++;
      if (!mismatch_in_map) mismatch_maps++;
      mismatch_in_map = 1'b1;
    end

    // Keep the model on the design's map boundaries: beats of the design
    // past the model's last are not compared, and the rest of a longer
    // model map is consumed at the design's last beat
    if (mismatch_go_on && result != BEAT_UNEXPECTED) begin
      if (ended && !beat.last) model_map_ended = 1'b1;
      if (!ended && !model_map_ended && beat.last) begin
        for (int i = 0; i <= map_records; i++) begin
          unread = rbl_dba_model_stat(model, STAT_MAPS_UNREAD, 0);
          void'(rbl_dba_model_check_beat(model, 0, 1, '0));
          if (rbl_dba_model_stat(model, STAT_MAPS_UNREAD, 0) < unread) break;
        end
      end
    end
    if (trace) $display("%0d beat %b%b %013h", beat.cycle, beat.header, beat.last, beat.data);
    // Maps are read in the order of their builds, and a skipped frame
    // start takes no sequence number
    if (beat.header) begin
      read_header = beat.data;
      reading_records.delete();
      if (int'(read_header.seq) != expected_seq)
        tb_fail($sformatf("map with sequence number %0d, expected %0d", read_header.seq, expected_seq));
      expected_seq = (expected_seq + 1) % 256;
      if (frame_words_of_build.size() == 0) tb_fail("map read with no build started");
      else map_frame_words = frame_words_of_build.pop_front();
      if (build_in_flight && int'(read_header.seq) == in_flight_seq) settle_build();
    end else begin
      record_t record;
      record = beat.data;
      if (int'(record.start) + int'(record.size) > map_frame_words)
        tb_fail($sformatf("record of Alloc-ID %0d ends at %0d, beyond FRAME_WORDS %0d", record.alloc_id,
                          int'(record.start) + int'(record.size), map_frame_words));
      reading_records.push_back(record);
    end
    if (beat.last) begin
      read_records = reading_records;
      maps_checked++;
    end
  endfunction

  function void edge_work();
    longint now;
    int irq_expected;
    now = vif.cycle;
    if (now > max_cycles) tb_fail($sformatf("watchdog: no result after %0d cycles", now));

    // beats of earlier edges
    while (beats_taken.size() != 0 && beats_taken[0].cycle < now) hand_beat(beats_taken.pop_front());

    // interrupt line against the model's state after the previous edge
    irq_expected = rbl_dba_model_irq(model);
    if (reset_seen && irq_expected != 2 && vif.irq !== irq_expected[0])
      tb_fail($sformatf("o_irq %b, model expects %0d", vif.irq, irq_expected));

    // ready and valid outputs in reset
    if (vif.rst_n !== 1'b1) begin
      if (vif.map_valid !== 1'b0) tb_fail("o_map_valid high in reset");
      if (vif.report_ready !== 1'b0) tb_fail("o_report_ready high in reset");
      if (vif.onu_ready !== 1'b0) tb_fail("o_onu_ready high in reset");
      if (vif.directed_ready !== 1'b0) tb_fail("o_directed_ready high in reset");
      if (vif.pready !== 1'b0) tb_fail("o_pready high in reset");
    end

    // directed queue full in the model, so full in the design too
    if (directed_full_before && vif.directed_ready === 1'b1)
      tb_fail("o_directed_ready high with 8 directed requests queued");

    // register reads: what the model expects before this edge's transfers
    if (vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1) begin
      int unsigned data;
      int care;
      apb_expect_error = rbl_dba_model_apb_read(model, int'(vif.paddr), data, care) != 0;
      apb_expect_data = data;
      apb_expect_care = care;
    end

    if (vif.rst_n !== 1'b1) begin
      if (!in_reset) begin
        if (build_in_flight) note_cover("reset_in_build");
        if (vif.reading_map === 1'b1) note_cover("reset_in_map_read");
        rbl_dba_model_reset(model);
        beats_taken.delete();
        reading_records.delete();
        model_map_ended = 1'b0;
        mismatch_in_map = 1'b0;
        build_in_flight = 1'b0;
        measure_build = 1'b0;
        publish_cycle = -1;
        disabled_frame_cycle = 0;
        command_may_be_busy = 1'b0;
        frame_words_of_build.delete();
        fifo_bound = 0;
        expected_seq = 0;
        observed_since_reset = 0;
        frame_words_now = RESET_FRAME_WORDS;
        dbru_words_now = RESET_DBRU_WORDS;
      end
      in_reset = 1'b1;
      reset_seen = 1'b1;
      init_seen = 1'b0;
      directed_full_before = 1'b0;
      return;
    end
    if (in_reset) reset_end_cycle = now;
    in_reset = 1'b0;

    // ready and interrupt outputs known out of reset
    if ($isunknown({vif.report_ready, vif.onu_ready, vif.directed_ready, vif.irq}))
      tb_fail($sformatf("unknown output: o_report_ready %b o_onu_ready %b o_directed_ready %b o_irq %b",
                        vif.report_ready, vif.onu_ready, vif.directed_ready, vif.irq));
    if (vif.psel === 1'b1 && vif.penable === 1'b1 && $isunknown(vif.pready)) tb_fail("o_pready unknown in an access");

    // the init walk ends where the report port first becomes ready
    if (!init_seen) begin
      if (vif.report_ready === 1'b1) begin
        rbl_dba_model_init_done(model);
        init_seen = 1'b1;
        init_cycle = now;
      end else if (vif.onu_ready === 1'b1 || vif.directed_ready === 1'b1) begin
        tb_fail("an input port became ready before the report port after reset");
      end
    end

    // transfers of this edge, in the model's order
    if (vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1 && vif.pwrite === 1'b1 &&
        vif.pslverr !== 1'b1) begin
      rbl_dba_model_apb_write(model, int'(vif.paddr), vif.pwdata, int'(vif.pstrb));
      apb_write_cycle = now;
      note_write(vif.paddr, vif.pwdata, vif.pstrb);
    end
    if (vif.report_valid === 1'b1 && vif.report_ready === 1'b1) begin
      rbl_dba_model_report(model, int'(vif.report_entry), int'(vif.report_seq), vif.report_occupancy);
      fifo_bound++;
    end
    if (vif.onu_valid === 1'b1 && vif.onu_ready === 1'b1)
      rbl_dba_model_onu_event(model, int'(vif.onu_index), int'(vif.onu_event), int'(vif.onu_profile));
    if (vif.directed_valid === 1'b1 && vif.directed_ready === 1'b1) begin
      if (rbl_dba_model_directed(model, int'(vif.directed_kind), int'(vif.directed_alloc_id),
                                 int'(vif.directed_words), int'(vif.directed_dbru), int'(vif.directed_ploamu),
                                 int'(vif.directed_fwi), int'(vif.directed_profile)) != 0)
        tb_fail("directed request taken with 8 already queued");
    end

    // the ONU port stays closed through the first cycles of a build
    if (build_in_flight && now - built_cycle <= 2 && vif.onu_ready === 1'b1)
      tb_fail($sformatf("o_onu_ready high %0d cycles after the frame start of a build", now - built_cycle));

    // A frame start that builds nothing leaves the ONU port open
    if (!build_in_flight && disabled_frame_cycle > 0 && now > disabled_frame_cycle &&
        now - disabled_frame_cycle <= 2 && vif.onu_ready !== 1'b1)
      tb_fail($sformatf("o_onu_ready low %0d cycles after a frame start with CTRL.ENABLE clear",
                        now - disabled_frame_cycle));

    // frame start
    if (vif.frame_start === 1'b1) begin
      bit running;
      bit no_buffer;
      running = build_in_flight && now - built_cycle <= build_allowed;
      if (build_in_flight && publish_cycle > built_cycle) running = now <= publish_cycle;
      no_buffer = rbl_dba_model_stat(model, STAT_MAPS_UNREAD, 0) >= 2;
      last_outcome = rbl_dba_model_frame_start(model, int'(running));
      outcome_count[last_outcome]++;
      case (last_outcome)
        FS_BUILT: note_cover("frame_start_built");
        FS_OVERRUN: note_cover("frame_start_overrun");
        FS_SKIPPED: note_cover("frame_start_skipped");
        default: note_cover(init_seen ? "frame_start_disabled" : "frame_start_in_init_walk");
      endcase
      if (last_outcome == FS_OVERRUN && no_buffer) note_cover("frame_start_overrun_no_buffer");
      if (last_outcome == FS_IGNORED && init_seen) disabled_frame_cycle = now;
      if (last_outcome == FS_IGNORED && init_seen && running) note_cover("frame_start_disabled_in_build");
      if (last_outcome == FS_IGNORED && init_seen && no_buffer) note_cover("frame_start_disabled_no_buffer");
      if (vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1 && vif.pwrite === 1'b1)
        note_cover("frame_start_with_apb_write");
      if (vif.report_valid === 1'b1 && vif.report_ready === 1'b1) note_cover("frame_start_with_report");
      if (vif.onu_valid === 1'b1 && vif.onu_ready === 1'b1) note_cover("frame_start_with_onu_event");
      if (vif.directed_valid === 1'b1 && vif.directed_ready === 1'b1) note_cover("frame_start_with_directed");
      if (vif.map_valid === 1'b1 && vif.map_ready === 1'b1 && vif.map_last === 1'b1)
        note_cover("frame_start_with_last_beat");
      last_frame_cycle = now;
      if (trace) $display("%0d frame start: outcome %0d", now, last_outcome);
      if (last_outcome == FS_BUILT) begin
        build_in_flight = 1'b1;
        built_cycle = now;
        publish_cycle = -1;
        // Each report still waiting adds two cycles to the bound
        build_allowed = longint'(build_bound) + 2 * longint'(fifo_bound);
        if (fifo_bound > waiting_worst) waiting_worst = fifo_bound;
        fifo_bound = 0;
        in_flight_seq = rbl_dba_model_stat(model, STAT_MAP_SEQ, 0);
        frame_words_of_build.push_back(frame_words_now);
        // The build time shows at the port when no older map is waiting
        measure_build = rbl_dba_model_stat(model, STAT_MAPS_UNREAD, 0) == 1 && vif.map_valid !== 1'b1;
      end
    end

    // first offer of a map that no older map delayed
    if (measure_build && vif.map_valid === 1'b1 && now > built_cycle) begin
      if (now - built_cycle > build_allowed)
        tb_fail($sformatf("map first offered %0d cycles after its frame start, bound %0d", now - built_cycle,
                          build_allowed));
      if (now - built_cycle > build_observed_worst) build_observed_worst = now - built_cycle;
      if (now - built_cycle > observed_since_reset) observed_since_reset = now - built_cycle;
      measure_build = 1'b0;
    end

    // a build is known done at its bound
    if (build_in_flight && now > built_cycle + build_allowed) settle_build();

    // Reports that may still wait in the FIFO: none drain while a build may
    // hold them, one every two cycles otherwise
    if (!build_in_flight && fifo_bound > 0 && now % 2 == 0) fifo_bound--;

    directed_full_before = rbl_dba_model_stat(model, STAT_DIRECTED_QUEUED, 0) >= DIRECTED_DEPTH;
  endfunction

  // Register values the models and checks of the testbench follow
  function void note_write(input logic [ADDR_W-1:0] addr, input logic [31:0] data, input logic [3:0] strb);
    if (addr == ADDR_FRAME_WORDS) begin
      if (strb[0]) frame_words_now[7:0] = data[7:0];
      if (strb[1]) frame_words_now[15:8] = data[15:8];
    end
    if (addr == ADDR_DBRU_WORDS && strb[0]) dbru_words_now = data[7:0];
    if (addr == ADDR_TBL_CMD) command_may_be_busy = 1'b1;
  endfunction

  // ------------------------------------------------------------------------
  // Time

  // Return at the rising edge n cycles after the last one, from any point
  // of a cycle. Long waits sleep on time rather than waking on every edge.
  task wait_cycles(input longint n);
    longint target;
    realtime wake_time;
    target = vif.cycle + n;
    wake_time = realtime'(target - 1) * CLK_PS;
    /* verilator lint_off ZERODLY */
    if (wake_time > $realtime) #(wake_time - $realtime);
    /* verilator lint_on ZERODLY */
    while (vif.cycle < target) @(posedge vif.clk);
  endtask

  task wait_until_cycle(input longint target);
    if (target > vif.cycle) wait_cycles(target - vif.cycle);
  endtask

  // ------------------------------------------------------------------------
  // Reset and start-up

  task reset(input int cycles = 4);
    @(posedge vif.clk);
    vif.rst_n <= 1'b0;
    wait_cycles(cycles);
    vif.rst_n <= 1'b1;
  endtask

  task wait_init();
    longint limit;
    limit = vif.cycle + 2 * 8 * num_alloc + 64;
    while (!init_seen) begin
      if (vif.cycle > limit) tb_fail("init walk not done in time");
      wait_cycles(16);
    end
  endtask

  // Reset, init walk, interrupts on; the block stays disabled
  task start(input int ready_ppm = 1_000_000);
    vif.framer_ready_ppm = ready_ppm;
    reset(8);
    wait_init();
    reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  endtask

  task enable(input bit on = 1'b1);
    reg_write(ADDR_CTRL, 32'(on));
  endtask

  // ------------------------------------------------------------------------
  // APB

  task apb_access(input bit write, input logic [ADDR_W-1:0] addr, input logic [31:0] data, input logic [3:0] strb,
                  output logic [31:0] rdata, output bit error);
    int unsigned ticket;
    while (apb_busy) @(posedge vif.clk);
    apb_busy = 1'b1;
    ticket = vif.apb_request_count + 1;
    vif.apb_request_write <= write;
    vif.apb_request_addr <= addr;
    vif.apb_request_wdata <= data;
    vif.apb_request_strb <= strb;
    vif.apb_request_count <= ticket;
    do @(posedge vif.clk); while (vif.apb_done_count != ticket);
    if (vif.apb_done_late) tb_fail($sformatf("APB: no PREADY in the first access cycle at 0x%03h", addr));
    // Every register bit reads as a defined value, unmapped addresses as 0
    if ($isunknown(vif.apb_done_error))
      tb_fail($sformatf("APB: PSLVERR %b on %s 0x%03h", vif.apb_done_error, write ? "write to" : "read of", addr));
    if (!write && $isunknown(vif.apb_done_rdata))
      tb_fail($sformatf("register 0x%03h reads 0x%08h with unknown bits, model expects 0x%08h (bits 0x%08h)", addr,
                        vif.apb_done_rdata, apb_expect_data, apb_expect_care));
    rdata = vif.apb_done_rdata;
    error = vif.apb_done_error;
    apb_busy = 1'b0;
  endtask

  function bit table_register(input logic [ADDR_W-1:0] addr);
    return addr >= ADDR_TBL_INDEX && addr <= ADDR_TBL_CMD;
  endfunction

  task reg_write(input logic [ADDR_W-1:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit error;
    bit table_busy;
    table_busy = command_may_be_busy || !init_seen;
    apb_access(1'b1, addr, data, strb, rdata, error);
    // A table register answers PSLVERR while a command may be busy, which
    // the testbench knows only from its next read of TBL_CMD
    if (!(table_register(addr) && table_busy) && error != apb_expect_error)
      tb_fail($sformatf("APB: PSLVERR %0b on write of 0x%08h to 0x%03h", error, data, addr));
  endtask

  task reg_read(input logic [ADDR_W-1:0] addr, output logic [31:0] data);
    bit error;
    apb_access(1'b0, addr, 32'h0, 4'h0, data, error);
    if (error != apb_expect_error) tb_fail($sformatf("APB: PSLVERR %0b on read of 0x%03h", error, addr));
    if (((data ^ apb_expect_data) & apb_expect_care) != 0)
      tb_fail($sformatf("register 0x%03h reads 0x%08h, model expects 0x%08h (bits 0x%08h)", addr, data,
                        apb_expect_data, apb_expect_care));
  endtask

  task reg_check(input logic [ADDR_W-1:0] addr);
    logic [31:0] data;
    reg_read(addr, data);
  endtask

  // A read whose value the test judges itself
  task reg_read_raw(input logic [ADDR_W-1:0] addr, output logic [31:0] data);
    bit error;
    apb_access(1'b0, addr, 32'h0, 4'h0, data, error);
    if (error) tb_fail($sformatf("APB: PSLVERR on read of 0x%03h", addr));
  endtask

  task counter_read(input counter_e index, output logic [31:0] data);
    reg_read(ADDR_COUNTER0 + ADDR_W'(4 * int'(index)), data);
  endtask

  // ------------------------------------------------------------------------
  // Tables

  task table_wait_idle(input longint limit = 0);
    logic [31:0] command;
    longint deadline;
    deadline = vif.cycle + (limit != 0 ? limit : 2 * longint'(frame_period) + 16 * num_alloc);
    forever begin
      reg_read(ADDR_TBL_CMD, command);
      if (!command[TBL_CMD_BUSY]) break;
      if (vif.cycle > deadline) tb_fail("table command still busy");
      wait_cycles(8);
    end
    if (command_may_be_busy) rbl_dba_model_command_done(model);
    command_may_be_busy = 1'b0;
  endtask

  // Write one config entry; a refused write is checked against the rule of
  // the interface document
  task table_write(input int entry, input contract_t contract);
    config_t word;
    logic [31:0] command;
    bit refused;
    word = config_of(contract);
    doing = $sformatf("config write of entry %0d", entry);
    refused = entry >= num_alloc || contract.fixed_words > int'(GRANT_MAX) - int'(dbru_words_now) ||
        contract.onu >= num_onu || contract.surplus_class > 5;
    table_wait_idle();
    reg_write(ADDR_TBL_INDEX, 32'(entry));
    reg_write(ADDR_TBL_DATA0, word[31:0]);
    reg_write(ADDR_TBL_DATA1, word[63:32]);
    reg_write(ADDR_TBL_DATA2, word[95:64]);
    reg_write(ADDR_TBL_DATA3, word[127:96]);
    reg_write(ADDR_TBL_CMD, 32'(1 << TBL_CMD_WRITE) | (32'(TABLE_CONFIG) << TBL_CMD_TABLE_LSB));
    table_wait_idle();
    reg_read(ADDR_TBL_CMD, command);
    if (command[TBL_CMD_ERROR] !== refused)
      tb_fail($sformatf("config write of entry %0d (fixed words %0d, ONU %0d, class %0d): error %b, expected %b",
                        entry, contract.fixed_words, contract.onu, contract.surplus_class, command[TBL_CMD_ERROR],
                        refused));
    if (!refused) begin
      if (contracts[entry].enable && entry_of_alloc[contracts[entry].alloc_id] == entry)
        entry_of_alloc[contracts[entry].alloc_id] = NO_ENTRY;
      contracts[entry] = contract;
      if (contract.enable) entry_of_alloc[contract.alloc_id] = entry;
    end
    doing = "";
  endtask

  // Read one entry of any table into TBL_DATAn and check the words
  task table_read(input table_e which, input int index, output logic [127:0] words);
    logic [31:0] command;
    bit refused;
    doing = $sformatf("read of %s entry %0d", which.name(), index);
    refused = index >= (which == TABLE_SNAPSHOT ? SNAP_SLOTS * num_alloc : num_alloc);
    table_wait_idle();
    reg_write(ADDR_TBL_INDEX, 32'(index));
    reg_write(ADDR_TBL_CMD, 32'(which) << TBL_CMD_TABLE_LSB);
    table_wait_idle();
    reg_read(ADDR_TBL_CMD, command);
    if (command[TBL_CMD_ERROR] !== refused)
      tb_fail($sformatf("table read: error %b, expected %b", command[TBL_CMD_ERROR], refused));
    reg_read(ADDR_TBL_DATA0, words[31:0]);
    reg_read(ADDR_TBL_DATA1, words[63:32]);
    reg_read(ADDR_TBL_DATA2, words[95:64]);
    reg_read(ADDR_TBL_DATA3, words[127:96]);
    doing = "";
  endtask

  // ------------------------------------------------------------------------
  // Input ports

  // A port that stays closed for four frame periods fails the test
  function void port_deadline(input longint since, input string port);
    if (vif.cycle > since + 4 * longint'(frame_period) + 16 * longint'(num_alloc))
      tb_fail($sformatf("%s not ready for %0d cycles", port, vif.cycle - since));
  endfunction

  task onu_event(input int onu, input onu_event_e kind, input int profile = 0);
    longint since;
    while (onu_busy) @(posedge vif.clk);
    onu_busy = 1'b1;
    since = vif.cycle;
    vif.onu_valid <= 1'b1;
    vif.onu_index <= ONU_W'(onu);
    vif.onu_event <= kind;
    vif.onu_profile <= PROFILE_W'(profile);
    do begin
      @(posedge vif.clk);
      port_deadline(since, "o_onu_ready");
    end while (vif.onu_ready !== 1'b1 || vif.rst_n !== 1'b1);
    vif.onu_valid <= 1'b0;
    onu_busy = 1'b0;
  endtask

  task directed(input directed_kind_e kind, input int alloc_id, input int words, input bit dbru = 1'b0,
                input bit ploamu = 1'b0, input bit fwi = 1'b0, input int profile = 0);
    longint since;
    while (directed_busy) @(posedge vif.clk);
    directed_busy = 1'b1;
    since = vif.cycle;
    vif.directed_valid <= 1'b1;
    vif.directed_kind <= kind;
    vif.directed_alloc_id <= ALLOC_ID_W'(alloc_id);
    vif.directed_words <= WORD_W'(words);
    vif.directed_dbru <= dbru;
    vif.directed_ploamu <= ploamu;
    vif.directed_fwi <= fwi;
    vif.directed_profile <= PROFILE_W'(profile);
    do begin
      @(posedge vif.clk);
      port_deadline(since, "o_directed_ready");
    end while (vif.directed_ready !== 1'b1 || vif.rst_n !== 1'b1);
    vif.directed_valid <= 1'b0;
    directed_busy = 1'b0;
  endtask

  // Enable ONUs 0 to count-1 with the given profile
  task onus_up(input int count, input int profile = 0);
    for (int u = 0; u < count; u++) begin
      onu_event(u, ONU_ENABLE);
      if (profile != 0) onu_event(u, ONU_SET_PROFILE, profile);
    end
  endtask

  // ------------------------------------------------------------------------
  // Frames

  // One frame start pulse; returns at the edge that samples it
  task frame_pulse();
    vif.frame_start <= 1'b1;
    @(posedge vif.clk);
    vif.frame_start <= 1'b0;
  endtask

  // A frame start and the rest of the frame period, after which the map has
  // been read unless the framer is slow. Returns the model's outcome.
  task run_frame(output int outcome, input int period = 0);
    longint start;
    start = vif.cycle;
    frame_pulse();
    wait_cycles(1);
    outcome = last_outcome;
    wait_until_cycle(start + (period != 0 ? period : frame_period));
  endtask

  task run_frames(input int count, input int period = 0);
    int outcome;
    repeat (count) run_frame(outcome, period);
  endtask

  // ------------------------------------------------------------------------
  // Settling and final checks

  // Wait wake_time no build runs, every report has been applied and no table
  // command is busy, then tell the model. The test has stopped frame starts
  // and the upstream model.
  task settle();
    longint deadline;
    deadline = vif.cycle + 4 * longint'(frame_period);
    while (build_in_flight) wait_cycles(64);
    while (vif.reports_waiting != 0 || vif.report_valid === 1'b1) begin
      if (vif.cycle > deadline) tb_fail("reports still waiting to be sent");
      wait_cycles(16);
    end
    wait_cycles(4 * (map_records + 64) + 64);
    table_wait_idle();
    rbl_dba_model_quiet(model);
  endtask

  // Every counter, the causes and the status against the model
  task check_registers();
    string counts;
    counts = "";
    for (int n = 0; n < NUM_COUNTERS; n++) begin
      logic [31:0] data;
      counter_e index;
      index = counter_e'(n);
      reg_read(ADDR_COUNTER0 + ADDR_W'(4 * n), data);
      counts = {counts, $sformatf(" %s %0d", index.name(), data)};
    end
    metric({"counters", counts});
    reg_check(ADDR_IRQ_STATUS);
    reg_check(ADDR_STATUS);
    reg_check(ADDR_CTRL);
    reg_check(ADDR_FRAME_WORDS);
  endtask

  // Worst build time against the bound, then the result line
  task finish();
    logic [31:0] worst;
    int bound;
    bound = build_bound + 2 * waiting_worst;
    reg_read_raw(ADDR_BUILD_WORST, worst);
    metric($sformatf("build_cycles_worst %0d bound %0d", worst, bound));
    metric($sformatf("build_cycles_observed %0d reports_waiting_worst %0d", build_observed_worst, waiting_worst));
    check(worst <= 32'(bound), $sformatf("BUILD_WORST %0d over the bound %0d", worst, bound));
    // The register counts from the frame start to the publication, a cycle
    // or two short of the first offer at the port
    if (longint'(worst) + 3 < observed_since_reset)
      tb_fail($sformatf("BUILD_WORST %0d, yet a map was first offered %0d cycles after its frame start", worst,
                        observed_since_reset));
    if (mismatch_go_on)
      check(mismatch_beats == 0, $sformatf("%0d map beats in %0d maps differ from the model", mismatch_beats,
                                           mismatch_maps));
    foreach (cover_count[name]) metric($sformatf("cover %s %0d", name, cover_count[name]));
    if (!result_done) begin
      result_done = 1'b1;
      $display("RESULT PASS %s", test_name);
    end
    $finish;
  endtask

endclass
