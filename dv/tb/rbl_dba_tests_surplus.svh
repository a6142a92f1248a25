// Tests of the surplus classes under saturation

// Statistics of the model that the other groups do not name
localparam int SURPLUS_STAT_CLASS_ELIGIBLE = 21;
localparam int SURPLUS_STAT_CLASS_NEED = 22;
localparam int SURPLUS_STAT_CLASS_RECORD_CUT = 23;
localparam int SURPLUS_STAT_ENTRY_CLASS = 49;
localparam int SURPLUS_STAT_ENTRY_ELIGIBLE_START = 51;
localparam int SURPLUS_STAT_ENTRY_SERVICE_DUE = 56;

// Frame start as soon as the last map has been read, to keep long runs
// short. The build is known done once its map is read, so the model is
// never told a wrong running state.
task automatic quick_frame(output int outcome, input int gap = 64);
  int maps_before;
  longint deadline;
  maps_before = maps_checked;
  env.frame_pulse();
  env.wait_cycles(1);
  outcome = env.last_outcome;
  if (outcome != FS_BUILT) return;
  deadline = env.vif.cycle + 2 * longint'(env.frame_period);
  while (maps_checked == maps_before) begin
    if (env.vif.cycle > deadline) tb_fail("map not read within two frame periods");
    env.wait_cycles(8);
  end
  env.wait_cycles(gap);
endtask

// Payload of every Alloc-ID in the last map read, -1 without a record
function automatic void surplus_payloads(ref int payload[MAX_ALLOC]);
  foreach (payload[e]) payload[e] = -1;
  foreach (read_records[i]) begin
    int entry;
    entry = entry_of_alloc[read_records[i].alloc_id];
    if (entry >= 0) payload[entry] = record_payload(read_records[i]);
  end
endfunction

// ----------------------------------------------------------------------------

task automatic test_surplus_saturation();
  int onus_per_class;
  int entries_per_onu;
  int per_class;
  int warmup;
  int maps;
  int outcome;
  int overhead[NUM_PROFILES];
  int class_of[MAX_ALLOC];
  int weight_of[MAX_ALLOC];
  longint entry_sum[MAX_ALLOC];
  longint class_sum[NUM_CLASSES + 1];
  longint class_weight[NUM_CLASSES + 1];
  int payload[MAX_ALLOC];
  bit asleep[NUM_CLASSES + 1];
  int missed_maps;
  longint idle_unexplained;
  int idle_maps;
  real worst_error;
  int worst_entry;
  logic [31:0] build_worst;
  contract_t contract;

  env.start();
  entries_per_onu = env.num_alloc / env.num_onu;
  onus_per_class = env.num_onu / NUM_CLASSES > 4 ? 4 : env.num_onu / NUM_CLASSES;
  per_class = onus_per_class * entries_per_onu;
  warmup = 10;
  maps = 256;
  env.max_cycles += longint'(warmup + maps) * 2 * longint'(env.frame_period);

  overhead = '{64, 40, 96, 24};
  for (int p = 0; p < NUM_PROFILES; p++) env.reg_write(ADDR_OVERHEAD0 + ADDR_W'(4 * p), 32'(overhead[p]));
  for (int u = 0; u < env.num_onu; u++) begin
    env.onu_event(u, ONU_ENABLE);
    if (u % NUM_PROFILES != 0) env.onu_event(u, ONU_SET_PROFILE, u % NUM_PROFILES);
  end

  // Each class has its own ONUs and weights spread from 1 to 255 in a
  // shuffled order. Half the entries report a queue that never drains, the
  // others do not report. The maximum rate never binds.
  for (int k = 1; k <= NUM_CLASSES; k++) begin
    int ranks[$];
    for (int n = 0; n < per_class; n++) ranks.push_back(n);
    ranks.shuffle();
    class_weight[k] = 0;
    class_sum[k] = 0;
    for (int n = 0; n < per_class; n++) begin
      int onu;
      int entry;
      onu = (k - 1) * onus_per_class + n / entries_per_onu;
      entry = onu * entries_per_onu + n % entries_per_onu;
      contract = plain_contract(3000 + entry, onu);
      contract.surplus_class = k;
      contract.weight = 1 + 254 * ranks[n] / (per_class - 1);
      contract.max_rate = 65535;
      contract.max_bucket = 65535;
      if (n % 2 == 1) begin
        contract.reporting = 1'b1;
        contract.dbru_period = 1;
        queue_words[entry] = OCC_MAX_REPORTED;
        offered_words[entry] = 60_000;
      end
      env.table_write(entry, contract);
      class_of[entry] = k;
      weight_of[entry] = contract.weight;
      class_weight[k] += contract.weight;
    end
  end

  // The rest of the table is active without a class, so every build walks
  // a full table
  for (int e = NUM_CLASSES * per_class; e < env.num_alloc; e++) begin
    env.table_write(e, plain_contract(3000 + e, e / entries_per_onu));
    class_of[e] = 0;
  end
  for (int e = 0; e < MAX_ALLOC; e++) entry_sum[e] = 0;
  foreach (asleep[k]) asleep[k] = 1'b0;

  env.vif.round_trip_min = 2;
  env.vif.round_trip_max = 3;
  env.vif.upstream_on = 1'b1;
  env.enable();

  // In map m the classes above class m mod 5 have their ONUs in low power,
  // so each class in turn receives the capacity and saturates it
  missed_maps = 0;
  idle_unexplained = 0;
  idle_maps = 0;
  for (int map = 0; map < warmup + maps; map++) begin
    int top;
    int frame_words;
    int idle;
    bit unexplained;
    top = 1 + map % NUM_CLASSES;
    for (int k = 1; k <= NUM_CLASSES; k++) begin
      if (asleep[k] != (k < top)) begin
        asleep[k] = k < top;
        for (int j = 0; j < onus_per_class; j++)
          env.onu_event((k - 1) * onus_per_class + j, asleep[k] ? ONU_LOW_POWER_IN : ONU_LOW_POWER_OUT);
      end
    end
    quick_frame(outcome);
    check(outcome == FS_BUILT, $sformatf("map %0d not built", map));
    if (map < warmup) continue;
    surplus_payloads(payload);

    // Words per entry and class, from the map as read
    for (int e = 0; e < NUM_CLASSES * per_class; e++) begin
      if (payload[e] > 0) begin
        entry_sum[e] += payload[e];
        class_sum[class_of[e]] += payload[e];
      end
    end

    // Missed surplus: the class received at least one record and one burst
    // overhead for each eligible entry, and no record was cut
    for (int k = 1; k <= NUM_CLASSES; k++) begin
      int class_free;
      class_free = rbl_dba_model_stat(model, STAT_CLASS_FREE, k);
      if (class_free == 0 || rbl_dba_model_stat(model, SURPLUS_STAT_CLASS_ELIGIBLE, k) == 0) continue;
      if (class_free < rbl_dba_model_stat(model, SURPLUS_STAT_CLASS_NEED, k) ||
          rbl_dba_model_stat(model, SURPLUS_STAT_CLASS_RECORD_CUT, k) != 0)
        continue;
      for (int e = 0; e < NUM_CLASSES * per_class; e++) begin
        if (class_of[e] != k || rbl_dba_model_stat(model, SURPLUS_STAT_ENTRY_ELIGIBLE_START, e) == 0) continue;
        if (payload[e] <= 0) begin
          missed_maps++;
          $display("map %0d: entry %0d of class %0d (weight %0d) got no surplus, class free %0d need %0d", map, e,
                   k, weight_of[e], class_free, rbl_dba_model_stat(model, SURPLUS_STAT_CLASS_NEED, k));
          break;
        end
      end
    end

    // Idle words while an entry is still eligible, each explained from the
    // map by its record size, the record limit or a burst overhead larger
    // than the words left
    frame_words = env.map_frame_words;
    idle = frame_words - int'(env.vif.last_map_end);
    unexplained = (rbl_dba_model_stat(model, STAT_MAP_IDLE_REASON, 0) & IDLE_UNEXPLAINED) != 0;
    if (idle > 0 && rbl_dba_model_stat(model, STAT_MAP_ELIGIBLE_LEFT, 0) > 0) begin
      idle_maps++;
      for (int e = 0; e < env.num_alloc; e++) begin
        bit onu_placed;
        int onu;
        if (rbl_dba_model_stat(model, STAT_ENTRY_ELIGIBLE_END, e) == 0) continue;
        onu = env.contracts[e].onu;
        onu_placed = 1'b0;
        for (int i = onu * entries_per_onu; i < (onu + 1) * entries_per_onu; i++)
          if (payload[i] >= 0) onu_placed = 1'b1;
        if (payload[e] >= 0 && payload[e] + (env.contracts[e].reporting ? int'(dbru_words_now) : 0) >=
            int'(GRANT_MAX))
          continue;
        if (payload[e] < 0 && int'(read_header.count) >= env.map_records) continue;
        if (payload[e] < 0 && !onu_placed && overhead[env.contracts[e].onu % NUM_PROFILES] >= idle) continue;
        unexplained = 1'b1;
        $display("map %0d: %0d words idle while entry %0d (class %0d) is still eligible", map, idle, e,
                 class_of[e]);
        break;
      end
    end
    if (unexplained) idle_unexplained += idle > 0 ? idle : 1;
  end

  // Share of each entry against its weight's share of its class
  worst_error = 0.0;
  worst_entry = -1;
  for (int e = 0; e < NUM_CLASSES * per_class; e++) begin
    real expected;
    real error;
    int k;
    k = class_of[e];
    check(class_sum[k] > 0, $sformatf("class %0d received nothing in %0d maps", k, maps));
    expected = real'(class_sum[k]) * real'(weight_of[e]) / real'(class_weight[k]);
    error = 100.0 * (real'(entry_sum[e]) - expected) / expected;
    if (error < 0.0) error = -error;
    if (error > worst_error) begin
      worst_error = error;
      worst_entry = e;
    end
  end
  for (int k = 1; k <= NUM_CLASSES; k++)
    metric($sformatf("surplus_class_words %0d %0d weight_sum %0d", k, class_sum[k], class_weight[k]));
  metric($sformatf("surplus_share_error_pct_worst %0.2f", worst_error));
  if (worst_entry >= 0)
    $display("worst share: entry %0d class %0d weight %0d words %0d of %0d", worst_entry, class_of[worst_entry],
             weight_of[worst_entry], entry_sum[worst_entry], class_sum[class_of[worst_entry]]);
  metric($sformatf("idle_words_unexplained %0d", idle_unexplained));
  metric($sformatf("surplus_idle_maps %0d", idle_maps));
  metric($sformatf("surplus_missed_maps %0d", missed_maps));

  env.vif.upstream_on = 1'b0;
  for (int k = 1; k <= NUM_CLASSES; k++)
    if (asleep[k]) for (int j = 0; j < onus_per_class; j++)
      env.onu_event((k - 1) * onus_per_class + j, ONU_LOW_POWER_OUT);
  env.settle();
  env.check_registers();

  // No report waited at any frame start, so the bound without the drain
  // term applies
  env.reg_read_raw(ADDR_BUILD_WORST, build_worst);
  metric($sformatf("surplus_build_cycles_worst %0d bound %0d reports_waiting_worst %0d", build_worst,
                   env.build_bound, env.waiting_worst));
  if (env.waiting_worst == 0)
    check(build_worst <= 32'(env.build_bound),
          $sformatf("BUILD_WORST %0d over %0d with every class active", build_worst, env.build_bound));

  check(worst_error <= 5.0, $sformatf("entry %0d has a share %0.2f %% off its weight's share", worst_entry,
                                      worst_error));
  check(idle_unexplained == 0, $sformatf("%0d idle words without a reason", idle_unexplained));
  check(missed_maps == 0, $sformatf("%0d maps with an eligible entry of a funded class left out", missed_maps));
endtask

// Weighted shares of total words with a cap on each. An entry whose share
// would pass its cap gets the cap, and what it leaves is divided again by
// weight among the others.
function automatic void capped_shares(input real total, input int weight[], input real cap[], ref real share[]);
  bit capped[];
  bit changed;
  real left;
  longint weight_sum;
  capped = new[weight.size()];
  share = new[weight.size()];
  left = total;
  do begin
    changed = 1'b0;
    weight_sum = 0;
    foreach (weight[i]) if (!capped[i]) weight_sum += weight[i];
    if (weight_sum == 0) break;
    foreach (weight[i]) begin
      if (capped[i] || left * real'(weight[i]) / real'(weight_sum) <= cap[i]) continue;
      capped[i] = 1'b1;
      share[i] = cap[i];
      left -= cap[i];
      changed = 1'b1;
    end
  end while (changed);
  foreach (weight[i]) begin
    if (capped[i]) continue;
    share[i] = weight_sum > 0 ? left * real'(weight[i]) / real'(weight_sum) : 0.0;
  end
endfunction

// One surplus class of non-reporting entries, each alone on its ONU with
// profile 0 and none bound by its credits, whose heaviest shares pass the
// record limit. The metric lines start with the given name.
task automatic surplus_capped_class(input string name, input int weights[], input int frame_words,
                                    input int surplus_class);
  int entries;
  int maps;
  int outcome;
  int payload[MAX_ALLOC];
  longint words[];
  real expected[];
  real share[];
  real cap[];
  int capped_maps;
  int idle_maps;
  real worst_error;
  int worst_entry;
  contract_t contract;

  env.start();
  entries = weights.size();
  maps = map_count(256, 256, 256);
  env.max_cycles += longint'(maps) * 2 * longint'(env.frame_period);
  words = new[entries];
  expected = new[entries];
  cap = new[entries];

  env.reg_write(ADDR_FRAME_WORDS, 32'(frame_words));
  env.reg_write(ADDR_OVERHEAD0, 32'd64);
  env.onus_up(entries);
  for (int e = 0; e < entries; e++) begin
    contract = plain_contract(4000 + e, e);
    contract.surplus_class = surplus_class;
    contract.weight = weights[e];
    contract.max_rate = 65535;
    contract.max_bucket = 65535;
    env.table_write(e, contract);
    words[e] = 0;
    expected[e] = 0.0;
    cap[e] = real'(GRANT_MAX);
  end
  env.enable();

  // What a capped share cannot take goes to the others by weight, again
  // after every cap. The expected words are summed map by map because the
  // cap is per record.
  capped_maps = 0;
  idle_maps = 0;
  for (int map = 0; map < maps; map++) begin
    longint received;
    int idle;
    bit any_capped;
    quick_frame(outcome);
    check(outcome == FS_BUILT, $sformatf("map %0d not built", map));
    surplus_payloads(payload);

    received = 0;
    for (int e = 0; e < entries; e++) begin
      check(payload[e] > 0, $sformatf("map %0d: entry %0d (weight %0d) has no record", map, e, weights[e]));
      words[e] += payload[e];
      received += payload[e];
    end
    capped_shares(real'(received), weights, cap, share);
    any_capped = 1'b0;
    for (int e = 0; e < entries; e++) begin
      expected[e] += share[e];
      if (share[e] >= cap[e]) any_capped = 1'b1;
    end
    if (any_capped) begin
      capped_maps++;
      env.note_cover("surplus_share_capped");
    end

    // Words left idle while an entry is below its record limit
    idle = env.map_frame_words - int'(env.vif.last_map_end);
    if (idle > 0) begin
      for (int e = 0; e < entries; e++) begin
        if (payload[e] < int'(GRANT_MAX)) begin
          idle_maps++;
          $display("map %0d: %0d words idle while entry %0d has %0d", map, idle, e, payload[e]);
          break;
        end
      end
    end
  end

  worst_error = 0.0;
  worst_entry = -1;
  for (int e = 0; e < entries; e++) begin
    real error;
    error = 100.0 * (real'(words[e]) - expected[e]) / expected[e];
    if (error < 0.0) error = -error;
    metric($sformatf("%s_words %0d weight %0d words %0d expected %0.0f error_pct %0.2f", name, e, weights[e],
                     words[e], expected[e], error));
    if (error > worst_error) begin
      worst_error = error;
      worst_entry = e;
    end
  end
  metric($sformatf("%s_share_error_pct_worst %0.2f", name, worst_error));
  metric($sformatf("%s_maps %0d of %0d", name, capped_maps, maps));
  metric($sformatf("%s_idle_maps %0d", name, idle_maps));

  env.settle();
  env.check_registers();

  check(capped_maps == maps, $sformatf("the record limit capped a share in only %0d of %0d maps", capped_maps,
                                       maps));
  check(worst_error <= 5.0, $sformatf("entry %0d (weight %0d) has a share %0.2f %% off its weight's share",
                                      worst_entry, weights[worst_entry], worst_error));
  check(idle_maps == 0, $sformatf("%0d maps with words idle while an entry was below its record limit",
                                  idle_maps));
endtask

task automatic test_surplus_capped();
  int weights[];
  weights = '{14, 1, 233, 169};
  surplus_capped_class("surplus_capped", weights, 40_000, CLASS_BE0);
endtask

// The first three records fill one after the other, and the weight-3 and
// weight-1 entries share what is left 3 to 1
task automatic test_surplus_chain();
  int weights[];
  weights = '{255, 60, 14, 3, 1};
  surplus_capped_class("surplus_chain", weights, 65_535, CLASS_BE1);
endtask

// Records of the last map read for Alloc-IDs base to base + entries - 1: how
// many each entry has and their words. Any other record is a stray.
function automatic void reserve_map(input int base, input int entries, ref int records[], ref int words[],
                                    output int strays);
  records = new[entries];
  words = new[entries];
  strays = 0;
  foreach (read_records[i]) begin
    int entry;
    entry = int'(read_records[i].alloc_id) - base;
    if (entry < 0 || entry >= entries) begin
      strays++;
      continue;
    end
    records[entry]++;
    words[entry] += record_payload(read_records[i]);
  end
endfunction

// Words of the last map read: every record, the overhead of each ONU's
// burst and the PLOAMu words of each flagged record
function automatic int reserve_map_words(input int base, input int onu_of[], input int burst_overhead[],
                                         input int ploamu_words);
  bit seen[int];
  int used;
  used = 0;
  foreach (read_records[i]) begin
    int entry;
    used += int'(read_records[i].size);
    if (read_records[i].ploamu) used += ploamu_words;
    entry = int'(read_records[i].alloc_id) - base;
    if (entry < 0 || entry >= onu_of.size() || seen.exists(onu_of[entry])) continue;
    seen[onu_of[entry]] = 1'b1;
    used += burst_overhead[onu_of[entry]];
  end
  return used;
endfunction

// One phase of dba_surplus_reserve. Every entry must have exactly one
// record with at least one word in every map and no word may be idle. With
// share_check set, each entry's words over the maps must also be within 5 %
// of an equal share of what the class received. Failures are gathered, so
// the figures are printed whatever the outcome.
task automatic surplus_reserve_run(input string name, input int maps, input int base, input int onu_of[],
                                   input int burst_overhead[], input int frame_words, input int ploamu_onu,
                                   input int ploamu_words, input bit share_check, output string failure);
  int entries;
  int outcome;
  int records[];
  int words[];
  int strays;
  longint total[];
  int lacking[];
  longint received;
  int words_min;
  int words_max;
  int bad_maps;
  int idle_maps;
  longint idle_words;
  int stray_records;
  int ploamu_missing;
  real worst_error;
  int worst_entry;

  entries = onu_of.size();
  total = new[entries];
  lacking = new[entries];
  received = 0;
  words_min = int'(GRANT_MAX);
  words_max = 0;
  bad_maps = 0;
  idle_maps = 0;
  idle_words = 0;
  stray_records = 0;
  ploamu_missing = 0;
  failure = "";

  for (int map = 0; map < maps; map++) begin
    int idle;
    bit bad;

    // PLOAMu is cleared once placed, so it is raised again for every map
    if (ploamu_onu >= 0) env.onu_event(ploamu_onu, ONU_PLOAMU);
    quick_frame(outcome);
    check(outcome == FS_BUILT, $sformatf("%s map %0d not built", name, map));
    reserve_map(base, entries, records, words, strays);

    bad = 1'b0;
    for (int e = 0; e < entries; e++) begin
      int taken;
      taken = records[e] == 1 ? words[e] : 0;
      if (taken < words_min) words_min = taken;
      if (taken > words_max) words_max = taken;
      total[e] += words[e];
      received += words[e];
      if (records[e] == 1 && words[e] >= 1) continue;
      lacking[e]++;
      if (bad_maps < 8)
        $display("%s map %0d: entry %0d has %0d records and %0d words", name, map, e, records[e], words[e]);
      bad = 1'b1;
    end
    if (bad) bad_maps++;
    stray_records += strays;

    if (ploamu_onu >= 0) begin
      int flagged;
      flagged = 0;
      foreach (read_records[i]) begin
        int entry;
        entry = int'(read_records[i].alloc_id) - base;
        if (read_records[i].ploamu && entry >= 0 && entry < entries && onu_of[entry] == ploamu_onu) flagged++;
      end
      if (flagged != 1) ploamu_missing++;
    end

    idle = frame_words - reserve_map_words(base, onu_of, burst_overhead, ploamu_words);
    if (idle != 0) begin
      if (idle_maps < 8) $display("%s map %0d: %0d words idle", name, map, idle);
      idle_maps++;
      idle_words += idle;
    end
  end

  worst_error = 0.0;
  worst_entry = -1;
  for (int e = 0; e < entries; e++) begin
    real share;
    real error;
    share = real'(received) / real'(entries);
    error = share > 0.0 ? 100.0 * (real'(total[e]) - share) / share : 100.0;
    if (error < 0.0) error = -error;
    if (error > worst_error) begin
      worst_error = error;
      worst_entry = e;
    end
    metric($sformatf("%s_entry %0d words %0d maps_lacking %0d error_pct %0.2f", name, e, total[e], lacking[e],
                     error));
  end
  if (share_check)
    metric($sformatf("%s maps %0d words_min %0d words_max %0d share_error_pct_worst %0.2f idle_words %0d", name,
                     maps, words_min, words_max, worst_error, idle_words));
  else
    metric($sformatf("%s maps %0d words_min %0d words_max %0d idle_words %0d", name, maps, words_min, words_max,
                     idle_words));

  if (bad_maps != 0)
    failure = $sformatf("%s: %0d of %0d maps leave an entry without exactly one record of at least a word", name,
                        bad_maps, maps);
  else if (stray_records != 0)
    failure = $sformatf("%s: %0d records of Alloc-IDs the test never wrote", name, stray_records);
  else if (idle_maps != 0)
    failure = $sformatf("%s: %0d maps whose words and overheads miss FRAME_WORDS by %0d in all", name, idle_maps,
                        idle_words);
  else if (ploamu_missing != 0)
    failure = $sformatf("%s: %0d maps without one PLOAMu record for ONU %0d", name, ploamu_missing, ploamu_onu);
  else if (share_check && worst_error > 5.0)
    failure = $sformatf("%s: entry %0d has %0d words, %0.2f %% off an equal share of %0d", name, worst_entry,
                        total[worst_entry], worst_error, received);

  env.settle();
  env.check_registers();
endtask

task automatic test_surplus_reserve();
  localparam int FILED_FRAME_WORDS = 789;
  localparam int MIXED_FRAME_WORDS = 478;
  localparam int PLOAMU = 20;
  int filed_maps;
  int mixed_maps;
  int onu_of[];
  int burst_overhead[];
  int overhead[NUM_PROFILES];
  int classes[];
  int weights[];
  int max_credit[];
  string filed_failure;
  string mixed_failure;
  contract_t contract;

  filed_maps = 256;
  mixed_maps = map_count(256, 256, 256);
  env.max_cycles += longint'(filed_maps + mixed_maps) * 2 * longint'(env.frame_period);
  env.mismatch_go_on = 1'b1;

  // The filed case: twelve weight-1 entries of best effort 1, each alone on
  // a profile-0 ONU with the reset overhead of 64. 789 = 12 x (64 + 1) + 9,
  // so after the overheads 21 words are left, 1.75 an entry.
  env.start();
  env.reg_write(ADDR_FRAME_WORDS, 32'(FILED_FRAME_WORDS));
  env.onus_up(12);
  onu_of = new[12];
  burst_overhead = new[12];
  for (int e = 0; e < 12; e++) begin
    contract = plain_contract(5000 + e, e);
    contract.surplus_class = CLASS_BE1;
    contract.weight = 1;
    contract.max_rate = 65535;
    contract.max_bucket = 65535;
    env.table_write(e, contract);
    onu_of[e] = e;
    burst_overhead[e] = 64;
  end
  env.enable();
  surplus_reserve_run("surplus_reserve_filed", filed_maps, 5000, onu_of, burst_overhead, FILED_FRAME_WORDS, -1,
                      PLOAMU, 1'b1, filed_failure);

  // Two classes on ONUs of all four profiles. ONU 2 has an entry in each
  // class, ONU 3 two best-effort ones, and ONU 6 has PLOAMu pending in every
  // map. Each non-assured entry has one word of credit a map, so the class
  // takes exactly a word an entry and leaves the rest to best effort 0.
  //
  //   entry  ONU  profile  class  weight  burst cost
  //   0      0    0        NA     3       64
  //   1      1    1        BE0    1       40
  //   2      2    2        NA     255     96
  //   3      2    2        BE0    255     (ONU 2)
  //   4      3    3        BE0    3       24
  //   5      3    3        BE0    1       (ONU 3)
  //   6      4    0        BE0    17      64
  //   7      5    1        NA     1       40
  //   8      6    2        BE0    64      96 + 20 PLOAMu
  //   9      7    3        BE0    2       24
  //
  // Burst costs come to 468, and ten words make FRAME_WORDS 478. Pass 1
  // places ONU 6 for its PLOAMu (116), leaving 362. Non-assured has a
  // reserve of 64 + 96 + 40 = 200 for 3 entries and takes 203. Best effort
  // 0 then finds 159 words and, with ONU 2 placed, a reserve of
  // 40 + 24 + 64 + 24 = 152, so 7 words for its 7 entries of weight sum 343.
  env.start();
  overhead = '{64, 40, 96, 24};
  for (int p = 0; p < NUM_PROFILES; p++) env.reg_write(ADDR_OVERHEAD0 + ADDR_W'(4 * p), 32'(overhead[p]));
  env.reg_write(ADDR_PLOAMU_WORDS, 32'(PLOAMU));
  env.reg_write(ADDR_FRAME_WORDS, 32'(MIXED_FRAME_WORDS));
  burst_overhead = new[8];
  for (int u = 0; u < 8; u++) begin
    env.onu_event(u, ONU_ENABLE);
    if (u % NUM_PROFILES != 0) env.onu_event(u, ONU_SET_PROFILE, u % NUM_PROFILES);
    burst_overhead[u] = overhead[u % NUM_PROFILES];
  end
  onu_of = '{0, 1, 2, 2, 3, 3, 4, 5, 6, 7};
  classes = '{CLASS_NA, CLASS_BE0, CLASS_NA, CLASS_BE0, CLASS_BE0, CLASS_BE0, CLASS_BE0, CLASS_NA, CLASS_BE0,
              CLASS_BE0};
  weights = '{3, 1, 255, 255, 3, 1, 17, 1, 64, 2};
  max_credit = '{1, 65535, 1, 65535, 65535, 65535, 65535, 1, 65535, 65535};
  foreach (onu_of[e]) begin
    contract = plain_contract(5100 + e, onu_of[e]);
    contract.surplus_class = classes[e];
    contract.weight = weights[e];
    contract.max_rate = max_credit[e];
    contract.max_bucket = max_credit[e];
    env.table_write(e, contract);
  end
  env.enable();
  surplus_reserve_run("surplus_reserve_mixed", mixed_maps, 5100, onu_of, burst_overhead, MIXED_FRAME_WORDS, 6,
                      PLOAMU, 1'b0, mixed_failure);

  metric($sformatf("surplus_reserve_model_mismatch beats %0d maps %0d", env.mismatch_beats, env.mismatch_maps));
  if (filed_failure != "" && mixed_failure != "") tb_fail({filed_failure, ", and ", mixed_failure});
  check(filed_failure == "", filed_failure);
  check(mixed_failure == "", mixed_failure);
endtask

// One best-effort class near the record limit. Eight directed allocations
// take records ahead of the table in every map, so fewer records are left
// than the class has saturated entries.
task automatic test_surplus_record_limit();
  localparam int DIRECTED_RECORDS = 8;
  localparam int DIRECTED_BASE = 'h3000;
  localparam int DIRECTED_WORDS = 16;
  localparam int ALLOC_BASE = 'h200;
  int entries;
  int per_onu;
  int records_left;
  int maps;
  int outcome;
  int payload[MAX_ALLOC];
  int weight_of[];
  longint words[];
  int record_maps[];
  longint weight_sum;
  longint class_words;
  int recorded_min;
  int recorded_max;
  int unrefused_maps;
  int directed_missing;
  int record_maps_min;
  int record_maps_max;
  int checked;
  real over;
  real under;
  int over_entry;
  int under_entry;
  string failure;
  contract_t contract;

  // The class and the ONUs it is spread over, by build
  if (env.num_alloc <= 64) begin
    entries = 64;
    per_onu = 4;
  end else if (env.num_alloc <= 256) begin
    entries = 256;
    per_onu = 4;
  end else begin
    entries = 640;
    per_onu = 5;
  end
  records_left = env.map_records - DIRECTED_RECORDS;
  maps = map_count(256, 256, 256);
  env.max_cycles += longint'(maps) * 2 * longint'(env.frame_period);
  env.mismatch_go_on = 1'b1;

  env.start();
  env.reg_write(ADDR_FRAME_WORDS, 32'd65_535);
  env.onus_up(entries / per_onu);
  weight_of = new[entries];
  words = new[entries];
  record_maps = new[entries];
  weight_sum = 0;
  for (int e = 0; e < entries; e++) begin
    contract = plain_contract(ALLOC_BASE + e, e / per_onu);
    contract.surplus_class = CLASS_BE1;
    contract.weight = e % 16 == 5 ? 1 : 40;
    contract.max_rate = 65535;
    contract.max_bucket = 65535;
    env.table_write(e, contract);
    weight_of[e] = contract.weight;
    weight_sum += contract.weight;
  end
  env.enable();

  recorded_min = entries;
  recorded_max = 0;
  unrefused_maps = 0;
  directed_missing = 0;
  class_words = 0;
  for (int map = 0; map < maps; map++) begin
    int recorded;
    int directed_records;

    for (int d = 0; d < DIRECTED_RECORDS; d++)
      env.directed(DIRECTED_ALLOC, DIRECTED_BASE + d, DIRECTED_WORDS, 1'b0, 1'b0, 1'b0, 0);
    quick_frame(outcome);
    check(outcome == FS_BUILT, $sformatf("map %0d not built", map));
    surplus_payloads(payload);

    // Words and records of the class, from the map as read
    recorded = 0;
    for (int e = 0; e < entries; e++) begin
      if (payload[e] < 0) continue;
      recorded++;
      record_maps[e]++;
      words[e] += payload[e];
      class_words += payload[e];
    end
    if (recorded < recorded_min) recorded_min = recorded;
    if (recorded > recorded_max) recorded_max = recorded;
    if (recorded >= entries) unrefused_maps++;

    directed_records = 0;
    foreach (read_records[i])
      if (int'(read_records[i].alloc_id) - DIRECTED_BASE inside {[0 : DIRECTED_RECORDS - 1]} &&
          int'(read_records[i].size) == DIRECTED_WORDS)
        directed_records++;
    if (directed_records != DIRECTED_RECORDS) directed_missing++;
  end

  // Deviation of each entry from its weight's share of the class total,
  // signed, over the entries whose share comes to a word a map or more
  over = 0.0;
  under = 0.0;
  over_entry = -1;
  under_entry = -1;
  checked = 0;
  record_maps_min = maps;
  record_maps_max = 0;
  for (int e = 0; e < entries; e++) begin
    real expected;
    real error;
    expected = real'(class_words) * real'(weight_of[e]) / real'(weight_sum);
    error = expected > 0.0 ? 100.0 * (real'(words[e]) - expected) / expected : 0.0;
    if (record_maps[e] < record_maps_min) record_maps_min = record_maps[e];
    if (record_maps[e] > record_maps_max) record_maps_max = record_maps[e];
    metric($sformatf("surplus_record_limit_entry %0d weight %0d maps %0d words %0d expected %0.0f error_pct %0.2f",
                     e, weight_of[e], record_maps[e], words[e], expected, error));
    if (expected < real'(maps)) continue;
    checked++;
    if (error > over) begin
      over = error;
      over_entry = e;
    end
    if (error < under) begin
      under = error;
      under_entry = e;
    end
  end
  metric($sformatf("surplus_record_limit maps %0d entries %0d records_left %0d class_words %0d weight_sum %0d",
                   maps, entries, records_left, class_words, weight_sum));
  metric($sformatf("surplus_record_limit_error_pct_over %0.2f entry %0d", over, over_entry));
  metric($sformatf("surplus_record_limit_error_pct_under %0.2f entry %0d", under, under_entry));
  metric($sformatf("surplus_record_limit_entries_with_record_per_map min %0d max %0d", recorded_min,
                   recorded_max));
  metric($sformatf("surplus_record_limit_maps_with_record_per_entry min %0d max %0d", record_maps_min,
                   record_maps_max));
  metric($sformatf("surplus_record_limit_entries_checked %0d of %0d", checked, entries));
  metric($sformatf("surplus_record_limit_model_mismatch beats %0d maps %0d", env.mismatch_beats,
                   env.mismatch_maps));

  env.settle();
  env.check_registers();

  // The case must be met before the shares mean anything
  check(directed_missing == 0, $sformatf("%0d maps without the %0d directed records of %0d words", directed_missing,
                                         DIRECTED_RECORDS, DIRECTED_WORDS));
  check(unrefused_maps == 0, $sformatf("%0d of %0d maps gave every entry a record", unrefused_maps, maps));
  check(checked == entries, $sformatf("only %0d of %0d entries have a share of a word a map", checked, entries));

  failure = "";
  if (over > 5.0)
    failure = $sformatf("entry %0d (weight %0d) has %0d words, %0.2f %% over its weight's share", over_entry,
                        weight_of[over_entry], words[over_entry], over);
  if (under < -5.0)
    failure = {failure, failure != "" ? ", and " : "", $sformatf(
               "entry %0d (weight %0d) has %0d words, %0.2f %% under its weight's share", under_entry,
               weight_of[under_entry], words[under_entry], -under)};
  if (failure != "" && env.mismatch_beats != 0)
    tb_fail($sformatf("%s, and %0d map beats in %0d maps differ from the model", failure, env.mismatch_beats,
                      env.mismatch_maps));
  check(failure == "", failure);
endtask
