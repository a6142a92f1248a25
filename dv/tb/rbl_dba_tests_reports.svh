// Tests of report intake and demand accounting

// Entries with a DBRu record in the last map read
function automatic void reports_dbru_entries(ref int entries[$]);
  entries.delete();
  foreach (read_records[i]) begin
    int entry;
    entry = entry_of_alloc[read_records[i].alloc_id];
    if (entry >= 0 && read_records[i].dbru) entries.push_back(entry);
  end
endfunction

// A report table entry straight from the table, without the model
task automatic reports_table_word(input int entry, output logic [REPORT_W-1:0] word);
  logic [127:0] words;
  env.table_read(TABLE_REPORT, entry, words);
  word = words[REPORT_W-1:0];
endtask

task automatic reports_counter(input counter_e index, output int value);
  logic [31:0] data;
  env.counter_read(index, data);
  value = int'(data);
endtask

// ----------------------------------------------------------------------------

task automatic test_reports_line_rate();
  int per_onu;
  int outcome;
  int older[$];
  int newer[$];
  int latest[$];
  int before_counts[4];
  int after_counts[4];
  int low_cycles;
  int accepted;
  int worst_frame;
  int total_sent;
  bit watching;
  int applied;
  int stale;

  env.start();
  per_onu = env.num_alloc / env.num_onu;
  env.onus_up(env.num_onu);

  // Every entry wants a DBRu-only record in every map, so each map carries
  // MAP_RECORDS of them
  for (int e = 0; e < env.num_alloc; e++) begin
    contract_t contract;
    contract = plain_contract(4000 + e, e / per_onu);
    contract.reporting = 1'b1;
    contract.dbru_period = 1;
    env.table_write(e, contract);
  end
  env.enable();
  env.run_frames(2);
  reports_dbru_entries(older);
  env.run_frames(1);
  reports_dbru_entries(newer);
  env.run_frames(1);
  reports_dbru_entries(latest);
  check(older.size() > 0 && newer.size() > 0, "no DBRu record to report on");

  // Every cycle: ready low after the init walk, and reports taken
  low_cycles = 0;
  accepted = 0;
  watching = 1'b1;
  fork
    while (watching) begin
      @(posedge env.vif.clk);
      if (env.vif.rst_n === 1'b1 && env.init_seen && env.vif.report_ready !== 1'b1) low_cycles++;
      if (env.vif.report_valid === 1'b1 && env.vif.report_ready === 1'b1) accepted++;
    end
  join_none

  // Bursts of one report a cycle around a frame start: the reports of the
  // two maps before the last one built, up to MAP_RECORDS each, split before
  // and after, all in the window
  before_counts = '{env.map_records, 0, 2 * env.map_records, env.map_records + 32};
  after_counts = '{env.map_records, 2 * env.map_records, 0, env.map_records + 32};
  worst_frame = 0;
  total_sent = 0;
  for (int round = 0; round < 8; round++) begin
    int count;
    int sent_before;
    int accepted_before;
    longint frame_cycle;
    int seq_older;
    int seq_newer;
    count = before_counts[round % 4] + after_counts[round % 4];
    seq_newer = (int'(read_header.seq) + 255) % 256;
    seq_older = (seq_newer + 255) % 256;
    frame_cycle = env.vif.cycle + before_counts[round % 4] + 16;
    sent_before = int'(env.vif.reports_sent);
    accepted_before = accepted;
    for (int i = 0; i < count; i++) begin
      longint at;
      at = frame_cycle - before_counts[round % 4];
      if (i % 2 == 0) inject_report(older[(i / 2) % older.size()], seq_older, $urandom % 5000, at);
      else inject_report(newer[(i / 2) % newer.size()], seq_newer, $urandom % 5000, at);
    end
    env.wait_until_cycle(frame_cycle - 1);
    env.run_frame(outcome);
    check(outcome == FS_BUILT, $sformatf("round %0d: map not built", round));
    while (env.vif.reports_waiting != 0 || env.vif.report_valid === 1'b1) env.wait_cycles(16);
    env.wait_cycles(2);
    check(int'(env.vif.reports_sent) - sent_before == count,
          $sformatf("round %0d: %0d reports sent of %0d", round, int'(env.vif.reports_sent) - sent_before, count));
    check(accepted - accepted_before == count,
          $sformatf("round %0d: %0d reports accepted of %0d", round, accepted - accepted_before, count));
    if (count > worst_frame) worst_frame = count;
    total_sent += count;
    older = newer;
    newer = latest;
    reports_dbru_entries(latest);
  end
  watching = 1'b0;

  env.settle();
  env.check_registers();
  reports_counter(CNT_REPORTS, applied);
  reports_counter(CNT_STALE, stale);
  metric($sformatf("report_ready_low_cycles %0d", low_cycles));
  metric($sformatf("reports_sent %0d accepted %0d applied %0d stale %0d", total_sent, accepted, applied, stale));
  metric($sformatf("reports_per_frame_worst %0d fifo %0d", worst_frame, 2 * env.map_records + 64));
  check(low_cycles == 0, $sformatf("o_report_ready low in %0d cycles", low_cycles));
  check(accepted == total_sent, $sformatf("%0d reports accepted of %0d sent", accepted, total_sent));
  check(applied == total_sent && stale == 0,
        $sformatf("%0d applied and %0d stale of %0d in the window", applied, stale, total_sent));
endtask

// ----------------------------------------------------------------------------

task automatic test_stale_reports();
  int outcome;
  int entry_a;
  int entry_b;
  int entry_c;
  int seq_last;
  int next_map;
  int expected_stale;
  int expected_applied;
  int value;
  logic [REPORT_W-1:0] before_word[3];
  logic [REPORT_W-1:0] after_word[3];
  int entries[3];
  contract_t contract;

  env.start();
  env.onus_up(2);
  entry_a = 1;
  entry_b = 2;
  entry_c = 3;
  entries = '{entry_a, entry_b, entry_c};

  // A reports every map, B every second map, C never has a DBRu record
  foreach (entries[i]) begin
    contract = plain_contract(600 + i, i == 2 ? 1 : 0);
    contract.reporting = 1'b1;
    contract.dbru_period = i == 0 ? 1 : i == 1 ? 2 : 0;
    contract.assured_rate = 100;
    contract.assured_bucket = 100;
    env.table_write(entries[i], contract);
  end
  env.enable();
  env.run_frames(10);
  seq_last = int'(read_header.seq);
  next_map = (seq_last + 1) % 256;

  // One report in the window, applied
  inject_report(entry_a, (seq_last + 255) % 256, 20_000);
  env.settle();
  expected_applied = 1;
  foreach (entries[i]) reports_table_word(entries[i], before_word[i]);

  // Stale reports of every kind between builds
  expected_stale = 0;
  if (env.num_alloc < (1 << ENTRY_W)) begin
    inject_report(env.num_alloc, (seq_last + 255) % 256, 1000);
    expected_stale++;
  end
  inject_report(entry_a, next_map, 1001);  // d = 0, not yet built
  inject_report(entry_a, seq_last, 1002);  // d = 1, published
  inject_report(entry_a, (next_map + 248) % 256, 1003);  // d = 8
  inject_report(entry_a, (next_map + 1) % 256, 1004);  // future map
  inject_report(entry_c, (seq_last + 255) % 256, 1005);  // slot never valid
  expected_stale += 5;
  // B's slot of a map without its DBRu record, still in the window
  if (record_index(601) >= 0 && read_records[record_index(601)].dbru)
    inject_report(entry_b, (seq_last + 255) % 256, 1006);
  else inject_report(entry_b, (seq_last + 254) % 256, 1006);
  expected_stale++;
  env.settle();
  foreach (entries[i]) begin
    reports_table_word(entries[i], after_word[i]);
    check(after_word[i] == before_word[i],
          $sformatf("report table of entry %0d changed by stale reports: 0x%0h, was 0x%0h", entries[i],
                    after_word[i], before_word[i]));
  end
  reports_counter(CNT_STALE, value);
  check(value == expected_stale, $sformatf("CNT_STALE %0d after %0d stale reports", value, expected_stale));
  reports_counter(CNT_REPORTS, value);
  check(value == expected_applied, $sformatf("CNT_REPORTS %0d, expected %0d", value, expected_applied));
  env.run_frames(2);

  // A report for the map being built, accepted during its build
  inject_report(entry_a, (int'(read_header.seq) + 1) % 256, 1007, env.vif.cycle + 6);
  env.run_frame(outcome);
  expected_stale++;
  env.settle();
  reports_counter(CNT_STALE, value);
  check(value == expected_stale, $sformatf("CNT_STALE %0d after a report for the map being built", value));
  env.check_registers();
  metric($sformatf("stale_reports_before_reset %0d", expected_stale));

  // After reset only three maps exist: d = 6 is stale and d = 3 is not
  env.start();
  env.onus_up(2);
  foreach (entries[i]) env.table_write(entries[i], env.contracts[entries[i]]);
  env.enable();
  env.run_frames(3);
  inject_report(entry_a, 253, 1008);
  inject_report(entry_a, 0, 1009);
  env.settle();
  reports_counter(CNT_STALE, value);
  check(value == 1, $sformatf("CNT_STALE %0d after one report beyond the maps since reset", value));
  reports_counter(CNT_REPORTS, value);
  check(value == 1, $sformatf("CNT_REPORTS %0d after one report in the window", value));
  env.run_frames(2);
  env.settle();
  env.check_registers();
endtask

// ----------------------------------------------------------------------------

task automatic test_seq_wrap();
  int outcome;
  int maps;
  int per_onu;
  int count;
  int wrap_payload;
  int payload[MAX_ALLOC];
  int sent_total;
  int applied;
  int stale;
  int seq_seen;
  contract_t contract;

  env.start();
  maps = 300;
  env.max_cycles += longint'(maps) * 2 * longint'(env.frame_period);
  count = env.num_alloc < 16 ? env.num_alloc : 16;
  per_onu = 4;
  env.onus_up(count / per_onu);
  for (int n = 0; n < count; n++) begin
    int entry;
    entry = n * (env.num_alloc / count);
    contract = plain_contract(700 + n, n / per_onu);
    contract.reporting = 1'b1;
    contract.dbru_period = 1 + n % 2;
    contract.assured_rate = 600;
    contract.assured_bucket = 1200;
    contract.surplus_class = CLASS_BE0;
    contract.weight = 1 + n;
    contract.max_rate = 1000;
    contract.max_bucket = 2000;
    offered_words[entry] = 500 + 50 * n;
    env.table_write(entry, contract);
  end
  env.vif.upstream_on = 1'b1;
  env.enable();

  wrap_payload = 0;
  seq_seen = 0;
  for (int map = 0; map < maps; map++) begin
    quick_frame(outcome);
    check(outcome == FS_BUILT, $sformatf("map %0d not built", map));
    check(int'(read_header.seq) == map % 256, $sformatf("map %0d read with sequence number %0d", map,
                                                       read_header.seq));
    // grants from reports in the maps after the wrap
    if (map >= 256 && map < 256 + 16) begin
      surplus_payloads(payload);
      for (int n = 0; n < count; n++) if (payload[n * (env.num_alloc / count)] > 0)
        wrap_payload += payload[n * (env.num_alloc / count)];
      seq_seen++;
    end
  end
  sent_total = int'(env.vif.reports_sent);
  env.vif.upstream_on = 1'b0;
  env.settle();
  env.check_registers();
  reports_counter(CNT_REPORTS, applied);
  reports_counter(CNT_STALE, stale);
  sent_total = int'(env.vif.reports_sent);
  metric($sformatf("seq_wrap_maps %0d reports %0d stale %0d words_after_wrap %0d", maps, applied, stale,
                   wrap_payload));
  check(stale == 0, $sformatf("%0d reports stale across the wrap", stale));
  check(applied == sent_total, $sformatf("%0d reports applied of %0d sent", applied, sent_total));
  check(wrap_payload > 0, "no words granted in the 16 maps after the wrap");
endtask

// ----------------------------------------------------------------------------

// An ONU goes silent after one report while its entry keeps fixed words.
// From the maps alone: the payload beyond the fixed words never exceeds
// what is left of the report, and once the report is used up the payload is
// exactly the fixed words, also after G - Gref would have wrapped.
task automatic test_silent_onu();
  localparam int FIXED = 16_000;
  localparam int OCCUPANCY = 100_000;
  int outcome;
  int entry;
  int maps;
  int report_seq;
  longint used;
  longint g_now;
  longint g_ref;
  bit report_live;
  bit wrapped_live;
  int extra_words;
  int used_up_maps;
  int payload[MAX_ALLOC];
  logic [REPORT_W-1:0] word;
  contract_t contract;

  env.start();
  env.onus_up(2);
  entry = env.num_alloc / 2 + 1;
  contract = plain_contract(800, 1);
  contract.reporting = 1'b1;
  contract.dbru_period = 1;
  contract.fixed_words = FIXED;
  contract.assured_rate = 1000;
  contract.assured_bucket = 2000;
  contract.surplus_class = CLASS_BE0;
  contract.weight = 10;
  contract.max_rate = 65535;
  contract.max_bucket = 65535;
  env.table_write(entry, contract);

  // Long enough for the granted words since the report to pass 2^24, or a
  // short run when the grant counter starts near its wrap
  maps = env.g_start != 0 ? 64 : (1 << G_W) / FIXED + 32;
  env.max_cycles += longint'(maps) * 2 * longint'(env.frame_period);
  g_now = ((longint'(1) << G_W) - longint'(env.g_start)) % (longint'(1) << G_W);

  env.enable();
  quick_frame(outcome);
  report_seq = int'(read_header.seq);
  surplus_payloads(payload);
  check(payload[entry] == FIXED, $sformatf("first map: payload %0d, fixed words %0d", payload[entry], FIXED));
  g_ref = g_now;
  used = payload[entry];
  g_now += payload[entry];
  quick_frame(outcome);
  surplus_payloads(payload);
  used += payload[entry];
  g_now += payload[entry];

  // The one report, for the first map, taken before the third build
  inject_report(entry, report_seq, OCCUPANCY);
  env.wait_cycles(64);

  report_live = 1'b1;
  wrapped_live = 1'b0;
  extra_words = 0;
  used_up_maps = 0;
  for (int map = 2; map < maps; map++) begin
    longint left;
    quick_frame(outcome);
    check(outcome == FS_BUILT, $sformatf("map %0d not built", map));
    surplus_payloads(payload);
    check(payload[entry] >= FIXED, $sformatf("map %0d: payload %0d below the fixed words", map, payload[entry]));
    left = used < OCCUPANCY ? OCCUPANCY - used : 0;
    if (payload[entry] > FIXED + (left > FIXED ? left - FIXED : 0))
      tb_fail($sformatf("map %0d: payload %0d with %0d words of the report left", map, payload[entry], left));
    if (left == 0) begin
      if (report_live && (g_now >> G_W) != (g_ref >> G_W)) wrapped_live = 1'b1;
      report_live = 1'b0;
      used_up_maps++;
    end
    if (report_live && (g_now >> G_W) != (g_ref >> G_W)) wrapped_live = 1'b1;
    extra_words += payload[entry] - FIXED;
    used += payload[entry];
    g_now += payload[entry];
  end
  check(!report_live, "the report was never used up");
  reports_table_word(entry, word);
  check(word[REPORT_W-1] == 1'b0, "report still valid after it was used up");

  metric($sformatf("silent_onu_maps %0d used_up_maps %0d words_since_report %0d", maps, used_up_maps, used));
  metric($sformatf("silent_onu_extra_words %0d report %0d", extra_words, OCCUPANCY));
  metric($sformatf("silent_onu_g_wrapped_while_valid %0d", wrapped_live));
  if (env.g_start == 0)
    check(used > (longint'(1) << G_W), "fewer than 2^24 words granted since the report");
  env.settle();
  env.check_registers();
endtask

// ----------------------------------------------------------------------------

task automatic test_config_rewrite();
  int outcome;
  int entry;
  int seq_before;
  int value;
  int payload[MAX_ALLOC];
  logic [REPORT_W-1:0] kept;
  logic [REPORT_W-1:0] word;
  logic [127:0] words;
  contract_t contract;

  env.start();
  env.onus_up(env.num_onu < 10 ? env.num_onu : 10);
  entry = 7;
  contract = plain_contract(1030, 3);
  contract.reporting = 1'b1;
  contract.dbru_period = 1;
  contract.assured_rate = 500;
  contract.assured_bucket = 1000;
  env.table_write(entry, contract);
  env.enable();
  env.run_frames(3);

  // A live report of 40,000 words
  inject_report(entry, (int'(read_header.seq) + 255) % 256, 40_000);
  env.run_frames(2);
  surplus_payloads(payload);
  check(payload[entry] == 500, $sformatf("payload %0d from the report, expected the assured 500", payload[entry]));
  env.settle();
  reports_table_word(entry, kept);
  check(kept[REPORT_W-1] == 1'b1, "report not valid before the rewrite");

  // Rewrite with the same Alloc-ID and ONU: the report stays
  contract.assured_rate = 800;
  contract.assured_bucket = 800;
  env.table_write(entry, contract);
  reports_table_word(entry, word);
  check(word == kept, $sformatf("report 0x%0h changed to 0x%0h by a rewrite that keeps the allocation", kept,
                                word));
  env.run_frames(2);
  surplus_payloads(payload);
  check(payload[entry] == 800, $sformatf("payload %0d after the rewrite, expected the assured 800", payload[entry]));

  // Move the entry to another Alloc-ID and ONU: report and snapshots clear,
  // and a report still in flight for the old allocation is stale
  seq_before = (int'(read_header.seq) + 255) % 256;
  contract.alloc_id = 2000;
  contract.onu = 9 % env.num_onu;
  env.table_write(entry, contract);
  reports_table_word(entry, word);
  check(word[REPORT_W-1] == 1'b0, "report still valid after the entry moved");
  for (int slot = 0; slot < SNAP_SLOTS; slot++) begin
    env.table_read(TABLE_SNAPSHOT, entry * SNAP_SLOTS + slot, words);
    check(words[SNAPSHOT_W-1] == 1'b0, $sformatf("snapshot slot %0d still valid after the entry moved", slot));
  end
  env.onu_event(9 % env.num_onu, ONU_ENABLE);
  inject_report(entry, seq_before, 30_000);
  env.settle();
  reports_counter(CNT_STALE, value);
  check(value == 1, $sformatf("CNT_STALE %0d after the in-flight report", value));
  reports_counter(CNT_REPORTS, value);
  check(value == 1, $sformatf("CNT_REPORTS %0d, only the first report applies", value));
  for (int map = 0; map < 3; map++) begin
    int index;
    env.run_frame(outcome);
    index = record_index(2000);
    check(index >= 0, $sformatf("map %0d: no record for the moved entry", map));
    check(record_payload(read_records[index]) == 0,
          $sformatf("map %0d: moved entry granted %0d words it never reported", map,
                    record_payload(read_records[index])));
    check(record_index(1030) < 0, $sformatf("map %0d: a record for the old Alloc-ID", map));
  end
  env.settle();
  env.check_registers();
endtask

// ----------------------------------------------------------------------------

task automatic test_over_grant();
  int maps;
  int outcome;
  int per_onu;
  int load;
  longint over_words;
  longint model_over;
  int checked;
  int payload[MAX_ALLOC];

  env.start(800_000);
  maps = map_count(60, 40, 16);
  per_onu = env.num_alloc / env.num_onu;
  env.onus_up(env.num_onu);
  load = 3 * int'(RESET_FRAME_WORDS) / env.num_alloc;
  if (load < 400) load = 400;
  for (int e = 0; e < env.num_alloc; e++) begin
    env.table_write(e, random_contract(e + 1, e / per_onu));
    offered_words[e] = $urandom % 4 == 0 ? 0 : int'($urandom % load);
  end
  env.vif.upstream_on = 1'b1;
  env.enable();

  over_words = 0;
  model_over = 0;
  checked = 0;
  for (int map = 0; map < maps; map++) begin
    env.run_frame(outcome);
    if (outcome != FS_BUILT) continue;
    surplus_payloads(payload);
    for (int e = 0; e < env.num_alloc; e++) begin
      int bound;
      model_over += rbl_dba_model_stat(model, STAT_ENTRY_OVER_GRANT, e);
      if (rbl_dba_model_stat(model, STAT_ENTRY_ACTIVE, e) == 0 || !env.contracts[e].reporting) continue;
      if (rbl_dba_model_stat(model, STAT_ENTRY_LOW_POWER, e) != 0) continue;
      bound = rbl_dba_model_stat(model, STAT_ENTRY_DEMAND, e) +
          (rbl_dba_model_stat(model, SURPLUS_STAT_ENTRY_SERVICE_DUE, e) != 0 ? env.contracts[e].fixed_words : 0);
      checked++;
      if (payload[e] > bound) begin
        over_words += payload[e] - bound;
        $display("map %0d: entry %0d payload %0d over demand and fixed words %0d", map, e, payload[e], bound);
      end
    end
  end
  metric($sformatf("over_grant_words %0d", over_words));
  metric($sformatf("over_grant_model_words %0d entry_maps %0d", model_over, checked));
  env.vif.upstream_on = 1'b0;
  env.settle();
  env.check_registers();
  check(checked > 0, "no reporting entry active");
  check(over_words == 0, $sformatf("%0d words granted beyond demand and fixed words", over_words));
  check(model_over == 0, $sformatf("model counts %0d words beyond demand or credit", model_over));
endtask

task automatic run_reports_test(input string name);
  case (name)
    "dba_reports_line_rate": test_reports_line_rate();
    "dba_stale_reports": test_stale_reports();
    "dba_seq_wrap": test_seq_wrap();
    "dba_silent_onu": test_silent_onu();
    "dba_config_rewrite": test_config_rewrite();
    default: test_over_grant();
  endcase
endtask
