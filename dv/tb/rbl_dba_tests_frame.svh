// Tests of frame timing: a slow framer, overruns and resets in mid-build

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
