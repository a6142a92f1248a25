// Tests with traffic: contracts that fit, contracts that exceed the frame,
// and the random soak

// Number of maps a test runs, scaled down for the larger builds and
// overridden by +MAPS=n
function automatic int map_count(input int min_build, input int default_build, input int max_build);
  int maps;
  if ($value$plusargs("MAPS=%d", maps)) return maps;
  return env.num_alloc <= 64 ? min_build : env.num_alloc <= 256 ? default_build : max_build;
endfunction

// Table index of the n-th of count entries spread over the table
function automatic int spread_entry(input int n, input int count);
  return n * (env.num_alloc / count);
endfunction

// ----------------------------------------------------------------------------

task automatic test_fixed_assured();
  int count;
  int onus;
  int maps;
  int outcome;
  int maps_before;
  int since_fixed[MAX_ALLOC];
  int entry;
  int fixed_total;
  logic [31:0] data;
  contract_t contract;

  env.start(700_000);
  count = env.num_alloc < 64 ? env.num_alloc : 64;
  onus = env.num_onu < 16 ? env.num_onu : 16;
  maps = map_count(32, 24, 16);
  env.reg_write(ADDR_OVERHEAD1, 32'd32);
  env.reg_write(ADDR_OVERHEAD2, 32'd96);
  for (int u = 0; u < onus; u++) begin
    env.onu_event(u, ONU_ENABLE);
    env.onu_event(u, ONU_SET_PROFILE, u % 3);
  end

  // Fixed, assured or both; the sum of every contract with its overheads
  // stays under 34,000 words of the 38,880
  fixed_total = 0;
  for (int n = 0; n < count; n++) begin
    entry = spread_entry(n, count);
    contract = plain_contract(1000 + n, onu_of(n, count, onus));
    contract.reporting = 1'b1;
    contract.dbru_period = 1 + n % 3;
    if (n % 3 != 2) begin
      contract.fixed_words = 50 + int'($urandom % 250);
      contract.service_interval = 1 + int'($urandom % 4);
      fixed_total += contract.fixed_words;
    end
    if (n % 3 != 0) begin
      contract.assured_rate = 50 + int'($urandom % 150);
      contract.assured_bucket = 2 * contract.assured_rate;
      offered_words[entry] = n % 2 == 0 ? contract.assured_rate / 2 : 2 * contract.assured_rate;
    end
    env.table_write(entry, contract);
    since_fixed[entry] = 0;
  end

  env.vif.upstream_on = 1'b1;
  env.enable();
  for (int map = 0; map < maps; map++) begin
    maps_before = maps_checked;
    env.run_frame(outcome);
    check(outcome == FS_BUILT, $sformatf("map %0d not built", map));
    expect_map_read(maps_before);
    check(rbl_dba_model_stat(model, STAT_MAP_SHORTFALL, 0) == 0, $sformatf("map %0d: model counts a shortfall",
                                                                           map));
    for (int n = 0; n < count; n++) begin
      int index;
      int payload;
      entry = spread_entry(n, count);
      contract = env.contracts[entry];

      // From the model: everything due was granted
      check(rbl_dba_model_stat(model, STAT_ENTRY_ACTIVE, entry) == 1, $sformatf("entry %0d not active", entry));
      check(rbl_dba_model_stat(model, STAT_ENTRY_FIXED, entry) ==
                rbl_dba_model_stat(model, STAT_ENTRY_FIXED_DUE, entry) &&
            rbl_dba_model_stat(model, STAT_ENTRY_ASSURED, entry) ==
                rbl_dba_model_stat(model, STAT_ENTRY_ASSURED_DUE, entry) &&
            rbl_dba_model_stat(model, STAT_ENTRY_SHORT, entry) == 0,
            $sformatf("map %0d entry %0d: fixed %0d of %0d, assured %0d of %0d", map, entry,
                      rbl_dba_model_stat(model, STAT_ENTRY_FIXED, entry),
                      rbl_dba_model_stat(model, STAT_ENTRY_FIXED_DUE, entry),
                      rbl_dba_model_stat(model, STAT_ENTRY_ASSURED, entry),
                      rbl_dba_model_stat(model, STAT_ENTRY_ASSURED_DUE, entry)));

      check(rbl_dba_model_stat(model, STAT_ENTRY_OVER_GRANT, entry) == 0,
            $sformatf("map %0d entry %0d: model grants beyond demand and fixed words", map, entry));

      // From the map itself: the fixed words arrive in every service interval
      if (contract.fixed_words != 0) begin
        index = record_index(contract.alloc_id);
        payload = index >= 0 ? record_payload(read_records[index]) : 0;
        since_fixed[entry] = payload >= contract.fixed_words ? 0 : since_fixed[entry] + 1;
        check(since_fixed[entry] < contract.service_interval,
              $sformatf("entry %0d: no record of %0d fixed words in %0d maps (service interval %0d)", entry,
                        contract.fixed_words, since_fixed[entry], contract.service_interval));
      end
    end
  end
  metric($sformatf("fixed_assured_maps %0d entries %0d fixed_words %0d", maps, count, fixed_total));

  env.vif.upstream_on = 1'b0;
  env.settle();
  env.check_registers();
  env.counter_read(CNT_SHORTFALL, data);
  check(data == 0, $sformatf("%0d shortfalls with contracts that fit", data));
endtask

// ----------------------------------------------------------------------------

task automatic test_overbooked();
  int count;
  int onus;
  int maps;
  int outcome;
  int maps_before;
  int entry;
  logic [31:0] data;
  contract_t contract;

  env.start(600_000);
  count = env.num_alloc < 32 ? env.num_alloc : 32;
  onus = env.num_onu < 8 ? env.num_onu : 8;
  maps = map_count(16, 12, 8);
  env.onus_up(onus);

  // About 72,000 fixed words a frame for 38,880
  for (int n = 0; n < count; n++) begin
    entry = spread_entry(n, count);
    contract = plain_contract(2000 + n, onu_of(n, count, onus));
    contract.reporting = 1'b1;
    contract.dbru_period = 1;
    contract.fixed_words = 2000 + int'($urandom % 500);
    contract.assured_rate = 300;
    contract.assured_bucket = 600;
    contract.max_rate = 1000;
    contract.max_bucket = 4000;
    contract.surplus_class = CLASS_BE1;
    contract.weight = 1 + n;
    offered_words[entry] = 400;
    env.table_write(entry, contract);
  end

  env.vif.upstream_on = 1'b1;
  env.enable();
  for (int map = 0; map < maps; map++) begin
    maps_before = maps_checked;
    env.run_frame(outcome);
    check(outcome == FS_BUILT, $sformatf("map %0d not built", map));
    expect_map_read(maps_before);
    check(rbl_dba_model_stat(model, STAT_MAP_SHORTFALL, 0) > 0, $sformatf("map %0d: model counts no shortfall",
                                                                          map));
    // The frame is filled, never overfilled; every record end was checked
    // against FRAME_WORDS of its build as it was read
    check(env.vif.last_map_end + 2500 + 64 >= 32'(env.map_frame_words),
          $sformatf("map %0d ends at %0d of %0d words with contracts exceeding the frame", map,
                    env.vif.last_map_end, env.map_frame_words));

    // A smaller frame written during a build counts from the next map
    if (map == maps / 2) begin
      env.frame_pulse();
      env.reg_write(ADDR_FRAME_WORDS, 32'd20_000);
      env.wait_until_cycle(env.last_frame_cycle + env.frame_period);
      check(env.last_outcome == FS_BUILT, "map after the FRAME_WORDS write not built");
    end
  end
  metric($sformatf("overbooked_worst_map_end %0d", env.vif.worst_map_end));

  env.vif.upstream_on = 1'b0;
  env.settle();
  env.check_registers();
  env.counter_read(CNT_SHORTFALL, data);
  check(data != 0, "no shortfall counted with contracts exceeding the frame");
endtask

// ----------------------------------------------------------------------------

// A random contract; about one in forty breaks a rule of the config write
function automatic contract_t random_contract(input int alloc_id, input int onu);
  contract_t contract;
  int scale;
  // contracts grow in the smaller builds, so every build comes near the frame
  scale = env.num_alloc < 256 ? 256 / env.num_alloc : 1;
  contract = plain_contract(alloc_id, onu);
  contract.enable = $urandom % 16 != 0;
  contract.reporting = $urandom % 8 != 0;
  contract.surplus_class = int'($urandom % 6);
  contract.weight = $urandom % 8 == 0 ? 0 : 1 + int'($urandom % 255);
  contract.fixed_words = $urandom % 3 == 0 ? int'($urandom % (400 * scale)) : 0;
  contract.service_interval = 1 + int'($urandom % 16);
  contract.dbru_period = $urandom % 4 == 0 ? 0 : 1 + int'($urandom % 6);
  contract.assured_rate = $urandom % 2 == 0 ? int'($urandom % (300 * scale)) : 0;
  contract.assured_bucket = contract.assured_rate * (1 + int'($urandom % 4));
  contract.max_rate = contract.assured_rate + int'($urandom % 3000);
  contract.max_bucket = contract.max_rate * (1 + int'($urandom % 4));
  if (contract.assured_bucket > 65535) contract.assured_bucket = 65535;
  if (contract.max_bucket > 65535) contract.max_bucket = 65535;
  case ($urandom % 120)
    0: contract.fixed_words = int'(GRANT_MAX) - int'($urandom % 4);
    1: contract.onu = env.num_onu + int'($urandom % (MAX_ONU - env.num_onu + 1));
    2: contract.surplus_class = 6 + int'($urandom % 2);
    default: ;
  endcase
  if (contract.onu >= MAX_ONU) contract.onu = MAX_ONU - 1;
  return contract;
endfunction

task automatic soak_onu_event();
  int onu;
  onu = $urandom % 32 == 0 ? int'($urandom % MAX_ONU) : int'($urandom % env.num_onu);
  case ($urandom % 16)
    0: env.onu_event(onu, ONU_DISABLE);
    1, 2: env.onu_event(onu, ONU_ENABLE);
    3: env.onu_event(onu, ONU_SET_PROFILE, int'($urandom % NUM_PROFILES));
    4, 5: env.onu_event(onu, ONU_LOW_POWER_IN);
    6, 7, 8: env.onu_event(onu, ONU_LOW_POWER_OUT);
    9: env.onu_event(onu, ONU_FWI_ON);
    10, 11: env.onu_event(onu, ONU_FWI_OFF);
    default: env.onu_event(onu, ONU_PLOAMU);
  endcase
endtask

task automatic soak_directed();
  if ($urandom % 24 == 0) env.directed(DIRECTED_QUIET, 0, 65_535 - int'($urandom % 100));
  else if ($urandom % 3 == 0) env.directed(DIRECTED_QUIET, 0, 1 + int'($urandom % 3000));
  else
    env.directed(DIRECTED_ALLOC, DIRECTED_ALLOC_ID + int'($urandom % 64), 1 + int'($urandom % 3000),
                 1'($urandom), 1'($urandom), 1'($urandom), int'($urandom % NUM_PROFILES));
endtask

task automatic soak_software();
  logic [31:0] data;
  case ($urandom % 12)
    0, 1, 2: env.reg_check(ADDR_COUNTER0 + ADDR_W'(4 * ($urandom % NUM_COUNTERS)));
    3: begin
      int entry;
      entry = int'($urandom % env.num_alloc);
      // one rewrite in four moves the entry to another Alloc-ID
      env.table_write(entry, random_contract(entry + 1 + ($urandom % 4 == 0 ? 4096 : 0),
                                             onu_of(entry, env.num_alloc, env.num_onu)));
    end
    4: env.reg_write(ADDR_OVERHEAD0 + ADDR_W'(4 * ($urandom % NUM_PROFILES)), 32'(16 + $urandom % 200));
    5: env.reg_write(ADDR_FRAME_WORDS, 32'(30_000 + $urandom % 35_536));
    6: env.reg_write(ADDR_PLOAMU_WORDS, 32'(1 + $urandom % 40));
    7: begin
      bit error;
      env.apb_access(1'b0, ADDR_COUNTER0 + ADDR_W'(4 * (NUM_COUNTERS + $urandom % 16)), 32'h0, 4'h0, data, error);
      check(error, "unmapped read without PSLVERR");
    end
    8: env.reg_write(ADDR_IRQ_STATUS, 32'($urandom % 256));
    9: begin
      inject_report(int'($urandom % (env.num_alloc < MAX_ALLOC ? 2 * env.num_alloc : MAX_ALLOC)),
                    (env.expected_seq + 255 - int'($urandom % 10)) % 256,
                    $urandom % 4 == 0 ? OCC_MAX_REPORTED : $urandom % 100_000);
    end
    10: env.reg_check(ADDR_STATUS);
    default: begin
      logic [127:0] words;
      env.table_read(table_e'($urandom % 4), int'($urandom % env.num_alloc), words);
    end
  endcase
endtask

// A frame start that meets, in its own cycle, an APB write, a report, an
// ONU event and a directed request. Each transfer counts as accepted before
// the frame start; one that a busy port delays simply misses the cycle.
task automatic soak_frame_meeting(output int outcome);
  longint start;
  @(posedge env.vif.clk);
  start = env.vif.cycle;
  fork
    env.reg_write(ADDR_OVERHEAD0 + ADDR_W'(4 * ($urandom % NUM_PROFILES)), 32'(16 + $urandom % 200));
  join_none
  @(posedge env.vif.clk);
  inject_report(int'($urandom % env.num_alloc), (env.expected_seq + 254) % 256, $urandom % 50_000,
                env.vif.cycle + 1);
  @(posedge env.vif.clk);
  env.vif.frame_start <= 1'b1;
  fork
    soak_onu_event();
    soak_directed();
  join_none
  @(posedge env.vif.clk);
  env.vif.frame_start <= 1'b0;
  env.wait_cycles(1);
  outcome = env.last_outcome;
  env.wait_until_cycle(start + env.frame_period);
endtask

// Targets of the specification in the model's last map: no entry granted
// beyond its demand and fixed words or its credits, and no idle word or
// starved eligible entry that the specification does not explain
function automatic void check_map_targets(input string where);
  if ((rbl_dba_model_stat(model, STAT_MAP_IDLE_REASON, 0) & IDLE_UNEXPLAINED) != 0)
    tb_fail($sformatf("%s: words left idle without a reason", where));
  for (int e = 0; e < env.num_alloc; e++) begin
    if (rbl_dba_model_stat(model, STAT_ENTRY_OVER_GRANT, e) != 0)
      tb_fail($sformatf("%s: entry %0d granted %0d words beyond its demand or credit", where, e,
                        rbl_dba_model_stat(model, STAT_ENTRY_OVER_GRANT, e)));
    if (rbl_dba_model_stat(model, STAT_ENTRY_BLOCKED, e) == BLOCKED_UNEXPLAINED)
      tb_fail($sformatf("%s: entry %0d eligible after surplus with words left", where, e));
  end
endfunction

task automatic test_soak();
  int maps;
  int entries_per_onu;
  int load;
  bit done;
  contract_t contract;

  env.start(800_000);
  maps = map_count(240, 120, 40);
  for (int u = 0; u < env.num_onu; u++) begin
    env.onu_event(u, ONU_ENABLE);
    env.onu_event(u, ONU_SET_PROFILE, int'($urandom % NUM_PROFILES));
  end
  for (int p = 0; p < NUM_PROFILES; p++) env.reg_write(ADDR_OVERHEAD0 + ADDR_W'(4 * p), 32'(16 + $urandom % 100));

  // Entries of one ONU sit together, except a few placed out of order, one
  // of them always. The offered load is about one and a half frames.
  entries_per_onu = env.num_alloc / env.num_onu;
  load = 3 * int'(RESET_FRAME_WORDS) / env.num_alloc;
  if (load < 400) load = 400;
  for (int e = 0; e < env.num_alloc; e++) begin
    int onu;
    onu = $urandom % 100 == 0 ? int'($urandom % env.num_onu) : e / entries_per_onu;
    if (e == env.num_alloc / 2 + 1) onu = 0;
    contract = random_contract(e + 1, onu);
    if (e == env.num_alloc / 2 + 1) contract.enable = 1'b1;
    env.table_write(e, contract);
    offered_words[e] = $urandom % 4 == 0 ? 0 : int'($urandom % load);
  end
  env.vif.upstream_on = 1'b1;
  env.enable();

  done = 1'b0;
  fork
    begin
      int outcome;
      for (int map = 0; map < maps; map++) begin
        env.vif.framer_ready_ppm = 300_000 + int'($urandom % 700_001);
        if (map % 4 == 3) soak_frame_meeting(outcome);
        else env.run_frame(outcome);
        if (outcome == FS_BUILT) check_map_targets($sformatf("map %0d", map));
      end
      done = 1'b1;
    end
    while (!done) begin
      env.wait_cycles(200 + $urandom % 3000);
      if (!done) soak_onu_event();
    end
    while (!done) begin
      env.wait_cycles(1000 + $urandom % (2 * env.frame_period));
      if (!done) soak_directed();
    end
    while (!done) begin
      env.wait_cycles(300 + $urandom % env.frame_period);
      if (!done) soak_software();
    end
  join

  metric($sformatf("soak_maps %0d beats %0d reports %0d", maps, env.vif.beats_read, env.vif.reports_sent));
  env.vif.upstream_on = 1'b0;
  env.vif.framer_ready_ppm = 1_000_000;
  env.settle();
  env.check_registers();
endtask
