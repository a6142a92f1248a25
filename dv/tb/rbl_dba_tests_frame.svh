// Tests of frame timing: a slow framer, overruns, resets in mid-build and
// the publish cycle

// A few ONUs with fixed words and reports, so every map has records
task automatic small_traffic(input int count);
  contract_t contract;
  int onus;
  int entry;
  onus = env.num_onu < 4 ? env.num_onu : 4;
  env.onus_up(onus);
  for (int n = 0; n < count; n++) begin
    entry = spread_entry(n, count);
    contract = plain_contract(500 + n, onu_of(n, count, onus));
    contract.reporting = 1'b1;
    contract.dbru_period = 1;
    contract.fixed_words = 100 + 10 * n;
    contract.assured_rate = 200;
    contract.assured_bucket = 400;
    contract.surplus_class = CLASS_BE0;
    contract.weight = 4;
    contract.max_rate = 800;
    contract.max_bucket = 1600;
    offered_words[entry] = 300;
    env.table_write(entry, contract);
  end
endtask

// ----------------------------------------------------------------------------

task automatic test_slow_framer();
  int outcome;
  int maps_before;
  int skipped_expected;
  longint limit;
  logic [31:0] data;

  env.start();
  small_traffic(8);
  env.vif.upstream_on = 1'b1;
  env.enable();
  env.run_frames(2);

  // A framer that stops: two maps wait, the next frame starts are skipped
  env.vif.framer_hold = 1'b1;
  env.wait_cycles(2);
  maps_before = maps_checked;
  env.run_frame(outcome);
  check(outcome == FS_BUILT, "first map with the framer stopped not built");
  env.run_frame(outcome);
  check(outcome == FS_BUILT, "second map with the framer stopped not built");
  for (int i = 0; i < 2; i++) begin
    env.run_frame(outcome);
    check(outcome == FS_SKIPPED, $sformatf("frame start %0d with both buffers full: outcome %0d", i, outcome));
  end
  skipped_expected = 2;
  env.vif.framer_hold = 1'b0;
  env.wait_cycles(4 * env.map_records + 64);
  check(maps_checked == maps_before + 2, $sformatf("%0d maps read after the framer resumed, expected 2",
                                                   maps_checked - maps_before));

  // The last beat of the older map is taken in the cycle of a frame start:
  // that buffer is free only from the next cycle
  env.vif.framer_beat_limit = longint'(env.vif.beats_read);
  env.run_frame(outcome);
  check(outcome == FS_BUILT, "map A not built");
  env.run_frame(outcome);
  check(outcome == FS_BUILT, "map B not built");
  env.vif.framer_beat_limit = longint'(env.vif.beats_read) + 1;
  env.wait_cycles(8);
  check(env.vif.reading_records > 0, "map A has no record");
  env.vif.framer_beat_limit = longint'(env.vif.beats_read) + longint'(env.vif.reading_records) - 1;
  env.wait_cycles(longint'(env.vif.reading_records) + 8);
  @(posedge env.vif.clk);
  env.vif.framer_beat_limit <= longint'(env.vif.beats_read) + 1;
  @(posedge env.vif.clk);
  env.vif.frame_start <= 1'b1;
  @(posedge env.vif.clk);
  // the same pulse stays for a second frame start in the next cycle
  @(posedge env.vif.clk);
  env.vif.frame_start <= 1'b0;
  env.wait_cycles(1);
  check(env.outcome_count[FS_SKIPPED] == skipped_expected + 1,
        "frame start in the cycle of the last beat was not skipped");
  check(env.last_outcome == FS_BUILT, "frame start in the cycle after the last beat did not build");
  skipped_expected++;
  env.vif.framer_beat_limit = -1;
  env.wait_cycles(env.frame_period);

  // A framer so slow that a map of nine beats takes about three frames
  env.vif.framer_ready_ppm = 3_000_000 / env.frame_period;
  env.run_frames(8);
  metric($sformatf("slow_framer_skipped %0d", env.outcome_count[FS_SKIPPED]));
  check(env.outcome_count[FS_SKIPPED] > skipped_expected, "a framer three frames a map never caused a skipped map");
  env.vif.framer_ready_ppm = 1_000_000;
  env.wait_cycles(env.frame_period);

  // Overruns: frame starts a few cycles after a build starts
  env.frame_pulse();
  env.wait_cycles(1 + $urandom % 16);
  env.frame_pulse();
  env.wait_cycles(1);
  check(env.last_outcome == FS_OVERRUN, "frame start early in a build not an overrun");
  env.wait_cycles(env.frame_period);
  env.run_frames(2);

  env.vif.upstream_on = 1'b0;
  env.settle();
  env.check_registers();
  env.counter_read(CNT_SKIPPED, data);
  check(data == 32'(env.outcome_count[FS_SKIPPED]), $sformatf("CNT_SKIPPED %0d, %0d frame starts skipped", data,
                                                              env.outcome_count[FS_SKIPPED]));
  env.counter_read(CNT_OVERRUNS, data);
  check(data == 1, $sformatf("CNT_OVERRUNS %0d after one overrun", data));
endtask

// ----------------------------------------------------------------------------

// Reset with a transfer offered on every input port and an APB read in the
// first cycle after it ends
task automatic reset_with_offers(input int cycles);
  @(posedge env.vif.clk);
  env.vif.rst_n <= 1'b0;
  env.wait_cycles(cycles - 1);

  // the APB master and the upstream model start one edge after a request
  inject_report(int'($urandom % env.num_alloc), 0, 1000);
  fork
    env.reg_check(ADDR_STATUS);
  join_none
  @(posedge env.vif.clk);
  env.vif.rst_n <= 1'b1;
  env.vif.frame_start <= 1'b1;
  fork
    env.onu_event(0, ONU_ENABLE);
    env.directed(DIRECTED_QUIET, 0, 64);
  join_none
  @(posedge env.vif.clk);
  env.vif.frame_start <= 1'b0;
  check(env.vif.psel === 1'b1 && env.vif.report_valid === 1'b1 && env.vif.onu_valid === 1'b1 &&
        env.vif.directed_valid === 1'b1, "an offer missing in the first cycle after reset");
endtask

task automatic test_reset_mid_build();
  int outcome;
  longint delay;
  longint build_time;
  int rounds;

  rounds = map_count(6, 5, 4);
  env.start();
  small_traffic(8);
  env.vif.upstream_on = 1'b1;
  env.enable();
  env.run_frames(3);

  for (int round = 0; round < rounds; round++) begin
    // Last build time seen at the port, to place the reset inside a build
    build_time = env.build_observed_worst > 8 ? env.build_observed_worst : longint'(env.build_bound);
    case (round % 3)
      0: delay = 1 + longint'($urandom % 8);
      1: delay = 1 + longint'($urandom % build_time);
      default: delay = build_time - 1 - longint'($urandom % 8);
    endcase
    if (round % 2 == 1) begin
      // mid-read: a slow framer has taken the header when reset comes
      longint deadline;
      env.vif.framer_ready_ppm = 50_000;
      env.frame_pulse();
      deadline = env.vif.cycle + 2 * longint'(env.frame_period);
      while (env.vif.reading_map !== 1'b1) begin
        if (env.vif.cycle > deadline) tb_fail("the framer never started on the map");
        env.wait_cycles(1);
      end
      delay = 1 + longint'($urandom % 20);
      env.wait_cycles(delay);
    end else begin
      env.frame_pulse();
      env.wait_cycles(delay);
    end
    metric($sformatf("reset_round %0d delay %0d mid_read %0d", round, delay, round % 2));
    // after the frame start, or after the header for a reset in mid-read
    reset_with_offers(2 + $urandom % 6);
    env.vif.framer_ready_ppm = 1_000_000;
    env.wait_init();
    env.reg_write(ADDR_IRQ_ENABLE, 32'hFF);

    // The walk cleared the tables: the same contracts again
    for (int n = 0; n < 8; n++) env.table_write(spread_entry(n, 8), env.contracts[spread_entry(n, 8)]);
    for (int u = 1; u < (env.num_onu < 4 ? env.num_onu : 4); u++) env.onu_event(u, ONU_ENABLE);
    env.enable();
    env.run_frames(3);
    check(env.outcome_count[FS_BUILT] > 0, "no map built after reset");
  end
  metric($sformatf("maps_abandoned %0d", env.vif.maps_abandoned));
  check(env.vif.maps_abandoned > 0, "no reset came while a map was being read");

  env.vif.upstream_on = 1'b0;
  env.settle();
  env.check_registers();
endtask

// ----------------------------------------------------------------------------

// A frame start pulse sampled at an edge of the given parity. The tables
// alternate two slots a cycle, so a build's length can follow the parity of
// its frame start cycle.
task automatic frame_pulse_parity(input int parity);
  if ((env.vif.cycle + 1) % 2 != longint'(parity)) env.wait_cycles(1);
  env.frame_pulse();
endtask

// One build of the tables in place, with a write aimed at the cycle delay
// cycles after its frame start: a clear of CNT_MAPS or of the map cause.
// Returns whether the map was still counted, or its cause still set, and
// the build's BUILD_LAST.
task automatic publish_probe(input int parity, input bit clear_counter, input int delay, output bit counted,
                             output int build_cycles);
  longint frame_cycle;
  int maps_before;
  logic [ADDR_W-1:0] address;
  logic [31:0] data;

  address = clear_counter ? ADDR_COUNTER0 + ADDR_W'(4 * int'(CNT_MAPS)) : ADDR_IRQ_STATUS;
  maps_before = maps_checked;
  frame_pulse_parity(parity);
  frame_cycle = env.vif.cycle;
  env.wait_cycles(1);
  check(env.last_outcome == FS_BUILT, "probe build did not start");

  // The APB master takes a request at the next edge, so the write lands
  // three edges after it is asked for
  env.wait_until_cycle(frame_cycle + longint'(delay) - 3);
  env.reg_write(address, clear_counter ? 32'h0 : 32'(1 << IRQ_MAP));
  check(env.apb_write_cycle == frame_cycle + longint'(delay),
        $sformatf("probe write %0d cycles after the frame start, aimed at %0d", env.apb_write_cycle - frame_cycle,
                  delay));
  env.wait_until_cycle(frame_cycle + longint'(env.frame_period));
  check(maps_checked == maps_before + 1, "probe map not read within the frame period");
  env.reg_read_raw(address, data);
  counted = clear_counter ? data != 0 : data[IRQ_MAP];
  env.reg_read_raw(ADDR_BUILD_LAST, data);
  build_cycles = int'(data);

  // Cleared again with no build running, so the model knows both again
  env.reg_write(ADDR_COUNTER0 + ADDR_W'(4 * int'(CNT_MAPS)), 32'h0);
  env.reg_write(ADDR_IRQ_STATUS, 32'hFF);
endtask

// Publish cycle of the tables in place for frame starts of one parity, as
// cycles after the frame start. It is the cycle that raises the map cause,
// found from the interface's rule that a cause cleared in the cycle it is
// raised stays set. The probes cover two cycles either side of BUILD_LAST.
task automatic measure_publish(input string phase, input int parity, output int publish_delay,
                               output int build_cycles);
  int probe_cycles;
  bit counted;
  string pattern;
  logic [31:0] data;

  frame_pulse_parity(parity);
  env.wait_cycles(1);
  check(env.last_outcome == FS_BUILT, "frame start before the probes did not build");
  env.wait_cycles(env.frame_period);
  env.reg_read_raw(ADDR_BUILD_LAST, data);
  build_cycles = int'(data);
  publish_delay = -1;
  pattern = "";
  for (int delay = build_cycles - 2; delay <= build_cycles + 1; delay++) begin
    publish_probe(parity, 1'b0, delay, counted, probe_cycles);
    check(probe_cycles == build_cycles, $sformatf("probe build took %0d cycles, the one before %0d", probe_cycles,
                                                  build_cycles));
    if (counted) publish_delay = delay;
    pattern = {pattern, $sformatf(" %0d:%0b", delay, counted)};
  end
  metric($sformatf("publish_probe %s parity %0d build_cycles %0d cause_kept_by_clear_delay%s", phase, parity,
                   build_cycles, pattern));
  check(publish_delay > build_cycles - 2 && publish_delay < build_cycles + 1,
        $sformatf("map cause not raised within a cycle of BUILD_LAST %0d after the frame start", build_cycles));
endtask

// A frame start offset cycles from the publish cycle of a build of the same
// tables and parity as the probes. The build's own BUILD_LAST shows it as
// long as theirs.
task automatic frame_at_publish_round(input string phase, input int parity, input int offset,
                                      input int publish_delay, input int build_cycles);
  bit overrun;
  int maps_before;
  longint frame_cycle;
  longint publish;
  longint aimed;
  longint deadline;
  longint first_offer;
  logic onu_ready_at_publish;
  logic [31:0] overruns_before;
  logic [31:0] maps_counted_before;
  logic [31:0] data;

  doing = $sformatf("%s, parity %0d, frame start at publish offset %0d", phase, parity, offset);
  env.counter_read(CNT_OVERRUNS, overruns_before);
  env.counter_read(CNT_MAPS, maps_counted_before);
  env.reg_check(ADDR_IRQ_STATUS);

  maps_before = maps_checked;
  frame_pulse_parity(parity);
  frame_cycle = env.vif.cycle;
  env.wait_cycles(1);
  check(env.last_outcome == FS_BUILT && env.built_cycle == frame_cycle, "aimed build did not start");
  publish = frame_cycle + longint'(publish_delay);
  env.publish_cycle = publish;
  aimed = publish + longint'(offset);

  // The ONU port in the publish cycle and the first offer of the map
  onu_ready_at_publish = 1'bx;
  first_offer = 0;
  fork
    begin
      while (env.vif.cycle < publish + 8) begin
        @(posedge env.vif.clk);
        if (env.vif.cycle == publish) onu_ready_at_publish = env.vif.onu_ready;
        if (first_offer == 0 && env.vif.map_valid === 1'b1) first_offer = env.vif.cycle;
      end
    end
  join_none

  env.wait_until_cycle(aimed - 1);
  env.frame_pulse();
  env.wait_cycles(1);
  check(env.last_frame_cycle == aimed, $sformatf("frame start at cycle %0d, aimed at %0d", env.last_frame_cycle,
                                                 aimed));
  overrun = offset <= 0;
  check(env.last_outcome == (overrun ? FS_OVERRUN : FS_BUILT), $sformatf("model outcome %0d", env.last_outcome));

  // BUILD_LAST of the aimed build, read before a second build can end
  deadline = env.vif.cycle + longint'(env.frame_period);
  while (env.vif.last_map_header_cycle <= frame_cycle) begin
    if (env.vif.cycle > deadline) tb_fail("aimed build published no map");
    env.wait_cycles(1);
  end
  env.reg_read_raw(ADDR_BUILD_LAST, data);
  env.wait_until_cycle(publish + 8);
  metric($sformatf("frame_at_publish %s parity %0d offset %0d publish_delay %0d build_cycles %0d first_offer %0d",
                   phase, parity, aimed - publish, publish_delay, data, first_offer - publish));
  check(int'(data) == build_cycles, $sformatf("aimed build took %0d cycles, the probes %0d", data, build_cycles));
  if (offset == 0) env.note_cover("frame_start_at_publish");

  // The map is published either way, and a second one is built only after
  // the publish cycle
  env.wait_until_cycle(aimed + longint'(env.frame_period));
  check(maps_checked == maps_before + 2 - int'(overrun), $sformatf("%0d maps read, expected %0d",
                                                                   maps_checked - maps_before, 2 - int'(overrun)));
  env.counter_read(CNT_OVERRUNS, data);
  check(data == overruns_before + 32'(overrun), $sformatf("CNT_OVERRUNS %0d, %0d before", data, overruns_before));
  env.counter_read(CNT_MAPS, data);
  check(data == maps_counted_before + 32'(2 - int'(overrun)), $sformatf("CNT_MAPS %0d, %0d before", data,
                                                                        maps_counted_before));
  env.reg_read(ADDR_IRQ_STATUS, data);
  check(data[IRQ_OVERRUN] == overrun, $sformatf("IRQ_STATUS 0x%02h", data));
  env.reg_check(ADDR_STATUS);
  check(onu_ready_at_publish === 1'b0, "o_onu_ready high in the publish cycle");
  env.reg_write(ADDR_IRQ_STATUS, 32'hFF);
  doing = "";
endtask

// Frame starts one cycle before, in and after the publish cycle, for both
// parities of the frame start cycle
task automatic frame_at_publish_phase(input string phase);
  int offsets[$] = '{-1, 0, 1};
  int publish_delay;
  int build_cycles;
  for (int parity = 0; parity < 2; parity++) begin
    measure_publish(phase, parity, publish_delay, build_cycles);
    offsets.shuffle();
    foreach (offsets[i]) frame_at_publish_round(phase, parity, offsets[i], publish_delay, build_cycles);
  end
endtask

task automatic test_frame_at_publish();
  env.start();
  // The overrun cause is left out of o_irq here, because the line's timing
  // after an overrun is the subject of dba_overrun_cycle
  env.reg_write(ADDR_IRQ_ENABLE, 32'hFF & ~32'(1 << IRQ_OVERRUN));
  env.enable();
  env.run_frames(2);

  // An empty table, then a few ONUs with traffic
  frame_at_publish_phase("empty");
  small_traffic(8);
  env.run_frames(3);
  frame_at_publish_phase("traffic");

  env.settle();
  env.check_registers();
endtask

// ----------------------------------------------------------------------------

// The map's count and cause in the publish cycle: a CNT_MAPS clear written
// in the cycle the cause is raised wins over the count, one written a cycle
// earlier does not
task automatic test_count_at_publish();
  int publish_delay;
  int build_cycles;
  int probe_cycles;
  bit counted;
  string pattern;

  env.start();
  env.enable();
  small_traffic(8);
  env.run_frames(3);
  for (int parity = 0; parity < 2; parity++) begin
    measure_publish("traffic", parity, publish_delay, build_cycles);
    pattern = "";
    for (int offset = -1; offset <= 1; offset++) begin
      publish_probe(parity, 1'b1, publish_delay + offset, counted, probe_cycles);
      check(probe_cycles == build_cycles, $sformatf("probe build took %0d cycles, the probes before %0d",
                                                    probe_cycles, build_cycles));
      pattern = {pattern, $sformatf(" %0d:%0b", offset, counted)};
    end
    metric($sformatf("count_at_publish parity %0d publish_delay %0d counted_by_clear_offset%s", parity,
                     publish_delay, pattern));
    check(pattern == " -1:1 0:0 1:0",
          $sformatf("CNT_MAPS after a clear a cycle before, in and after the publish cycle:%s", pattern));
  end

  env.settle();
  env.check_registers();
endtask

// ----------------------------------------------------------------------------

// A frame start delay cycles into a build, with a clear of CNT_OVERRUNS or
// of the overrun cause written clear_offset cycles from it. Returns whether
// the overrun was still counted, or its cause still set.
task automatic overrun_probe(input int delay, input bit clear_counter, input int clear_offset, output bit kept);
  longint frame_cycle;
  longint overrun_cycle;
  logic [ADDR_W-1:0] address;
  logic [31:0] data;

  address = clear_counter ? ADDR_COUNTER0 + ADDR_W'(4 * int'(CNT_OVERRUNS)) : ADDR_IRQ_STATUS;
  env.frame_pulse();
  frame_cycle = env.vif.cycle;
  overrun_cycle = frame_cycle + longint'(delay);
  env.wait_cycles(1);
  check(env.last_outcome == FS_BUILT, "probe build did not start");

  // The write lands three edges after it is asked for
  check(env.vif.cycle < overrun_cycle + longint'(clear_offset) - 3, "probe frame start too early to aim a write at");
  env.wait_until_cycle(overrun_cycle + longint'(clear_offset) - 3);
  fork
    env.reg_write(address, clear_counter ? 32'h0 : 32'(1 << IRQ_OVERRUN));
  join_none
  env.wait_until_cycle(overrun_cycle - 1);
  env.frame_pulse();
  env.wait_cycles(8);
  check(env.last_frame_cycle == overrun_cycle && env.last_outcome == FS_OVERRUN, "probe frame start not an overrun");
  check(env.apb_write_cycle == overrun_cycle + longint'(clear_offset),
        $sformatf("probe write %0d cycles from the overrun, aimed at %0d", env.apb_write_cycle - overrun_cycle,
                  clear_offset));
  env.wait_until_cycle(frame_cycle + longint'(env.frame_period));
  env.reg_read_raw(address, data);
  kept = clear_counter ? data != 0 : data[IRQ_OVERRUN];

  // Cleared again with no build running, so the model knows both again
  env.reg_write(ADDR_COUNTER0 + ADDR_W'(4 * int'(CNT_OVERRUNS)), 32'h0);
  env.reg_write(ADDR_IRQ_STATUS, 32'hFF);
endtask

// The cycle of an overrun's count and cause, from the interface's rules for
// a clear written in the cycle of its event, then o_irq after overruns with
// no other cause enabled
task automatic test_overrun_cycle();
  bit kept;
  string pattern;
  int delay;
  int outcome;

  env.start();
  env.reg_write(ADDR_IRQ_ENABLE, 32'h0);
  env.enable();
  small_traffic(8);
  env.run_frames(3);

  // The write wins over a count of its own cycle, and a cause raised in the
  // cycle of its clear stays set
  pattern = "";
  for (int round = 0; round < 2; round++) begin
    delay = 8 + int'($urandom % 16);
    overrun_probe(delay, 1'b1, -1, kept);
    check(kept, $sformatf("overrun %0d cycles into a build lost to a CNT_OVERRUNS clear a cycle before it", delay));
    pattern = {pattern, $sformatf(" counter-1:%0b", kept)};
    for (int offset = 0; offset <= 1; offset++) begin
      overrun_probe(delay, 1'b1, offset, kept);
      pattern = {pattern, $sformatf(" counter%0d:%0b", offset, kept)};
    end
    for (int offset = 0; offset <= 2; offset++) begin
      overrun_probe(delay, 1'b0, offset, kept);
      pattern = {pattern, $sformatf(" cause%0d:%0b", offset, kept)};
    end
  end
  metric($sformatf("overrun_clear_by_offset%s", pattern));
  check(pattern == {2{" counter-1:1 counter0:0 counter1:0 cause0:1 cause1:0 cause2:0"}},
        $sformatf("overrun kept after clears around its frame start cycle:%s", pattern));

  // o_irq from the overrun cause alone, against the model at every edge
  env.reg_write(ADDR_IRQ_ENABLE, 32'(1 << IRQ_OVERRUN));
  for (int round = 0; round < 4; round++) begin
    env.frame_pulse();
    env.wait_cycles(1 + $urandom % 16);
    env.frame_pulse();
    env.wait_cycles(4);
    check(env.last_outcome == FS_OVERRUN, "frame start early in a build not an overrun");
    env.wait_cycles(env.frame_period);
    env.reg_write(ADDR_IRQ_STATUS, 32'hFF);
    env.run_frame(outcome);
  end

  env.settle();
  env.check_registers();
endtask
