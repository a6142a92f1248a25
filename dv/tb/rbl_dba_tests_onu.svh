// Tests of the ONU events: low power, forced wake, PLOAMu and an event in
// the frame-start cycle

// Records of the last map read whose Alloc-ID is in the list
function automatic void onu_records_of(input int alloc_ids[$], ref record_t found[$]);
  found.delete();
  foreach (read_records[i])
    foreach (alloc_ids[j]) if (int'(read_records[i].alloc_id) == alloc_ids[j]) found.push_back(read_records[i]);
endfunction

// An ONU event accepted at the same edge as a frame start; returns the
// outcome of that frame start after the rest of the frame period
task automatic onu_event_at_frame_start(input int onu, input onu_event_e kind, output int outcome);
  longint start;
  int met;
  met = env.cover_count.exists("frame_start_with_onu_event") ? env.cover_count["frame_start_with_onu_event"] : 0;
  @(posedge env.vif.clk);
  start = env.vif.cycle;
  env.vif.frame_start <= 1'b1;
  fork
    env.onu_event(onu, kind);
  join_none
  @(posedge env.vif.clk);
  env.vif.frame_start <= 1'b0;
  env.wait_cycles(1);
  outcome = env.last_outcome;
  check(env.cover_count.exists("frame_start_with_onu_event") && env.cover_count["frame_start_with_onu_event"] == met + 1,
        "ONU event not accepted in the frame-start cycle");
  env.wait_until_cycle(start + env.frame_period);
endtask

// ----------------------------------------------------------------------------

task automatic test_onu_low_power();
  int outcome;
  int sleeper[$];
  int awake[$];
  record_t found[$];
  int dbru_only;
  int ploamu_seen;
  int fwi_seen;
  contract_t contract;

  env.start();
  env.onus_up(2);
  sleeper = '{900, 901};
  awake = '{902};

  // ONU 0 has fixed, assured and surplus words; ONU 1 stays awake
  for (int i = 0; i < 3; i++) begin
    contract = plain_contract(900 + i, i < 2 ? 0 : 1);
    contract.fixed_words = 300;
    contract.assured_rate = 200;
    contract.assured_bucket = 400;
    contract.surplus_class = CLASS_BE0 + i;
    contract.weight = 5;
    contract.max_rate = 2000;
    contract.max_bucket = 4000;
    if (i != 1) begin
      contract.reporting = 1'b1;
      contract.dbru_period = 1;
      offered_words[i] = 800;
    end
    env.table_write(i, contract);
  end
  env.vif.upstream_on = 1'b1;
  env.enable();
  env.run_frames(4);
  onu_records_of(sleeper, found);
  check(found.size() == 2 && record_payload(found[0]) > 0, "ONU 0 not served while awake");

  // Low power: only DBRu-only records, then PLOAMu and FWI records
  env.onu_event(0, ONU_LOW_POWER_IN);
  dbru_only = 0;
  ploamu_seen = 0;
  fwi_seen = 0;
  for (int map = 0; map < 8; map++) begin
    if (map == 2) env.onu_event(0, ONU_PLOAMU);
    if (map == 4) env.onu_event(0, ONU_FWI_ON);
    env.run_frame(outcome);
    onu_records_of(sleeper, found);
    foreach (found[i]) begin
      check(record_payload(found[i]) == 0, $sformatf("map %0d: ONU in low power granted %0d words for Alloc-ID %0d",
                                                     map, record_payload(found[i]), found[i].alloc_id));
      if (found[i].dbru) dbru_only++;
      if (found[i].ploamu) ploamu_seen++;
      if (found[i].fwi) fwi_seen++;
    end
    if (map == 2) check(found.size() > 0 && found[0].ploamu, "no PLOAMu record for the ONU in low power");
    if (map >= 4) check(found.size() > 0 && found[0].fwi, $sformatf("map %0d: no FWI record for the ONU", map));
    onu_records_of(awake, found);
    check(found.size() == 1 && record_payload(found[0]) > 0, $sformatf("map %0d: the awake ONU not served", map));
  end
  metric($sformatf("low_power_dbru_only %0d ploamu %0d fwi %0d", dbru_only, ploamu_seen, fwi_seen));
  check(dbru_only >= 8 && ploamu_seen == 1 && fwi_seen >= 4, "records of the ONU in low power missing");

  // Awake again: payload from the next map
  env.onu_event(0, ONU_LOW_POWER_OUT);
  env.onu_event(0, ONU_FWI_OFF);
  env.run_frame(outcome);
  onu_records_of(sleeper, found);
  check(found.size() > 0 && record_payload(found[0]) > 0, "ONU 0 not served after low power");
  foreach (found[i]) check(!found[i].fwi, "FWI after forced wake off");
  env.vif.upstream_on = 1'b0;
  env.settle();
  env.check_registers();
endtask

// ----------------------------------------------------------------------------

task automatic test_onu_fwi();
  int outcome;
  int busy_onu[$];
  int idle_onu[$];
  int other_onu[$];
  record_t found[$];
  contract_t contract;

  env.start();
  env.onus_up(3);
  busy_onu = '{910, 911};
  idle_onu = '{912};
  other_onu = '{913};

  // ONU 0: fixed words every map and DBRu every third; ONU 1: nothing due;
  // ONU 2: fixed words
  contract = plain_contract(910, 0);
  contract.fixed_words = 200;
  env.table_write(0, contract);
  contract = plain_contract(911, 0);
  contract.reporting = 1'b1;
  contract.dbru_period = 3;
  env.table_write(1, contract);
  env.table_write(2, plain_contract(912, 1));
  contract = plain_contract(913, 2);
  contract.fixed_words = 150;
  env.table_write(3, contract);
  env.enable();
  env.run_frames(2);
  onu_records_of(idle_onu, found);
  check(found.size() == 0, "record for an ONU with nothing due");

  // FWI on ONU 0 and 1 from the next map, on every record of theirs
  env.onu_event(0, ONU_FWI_ON);
  env.onu_event(1, ONU_FWI_ON);
  for (int map = 0; map < 4; map++) begin
    env.run_frame(outcome);
    onu_records_of(busy_onu, found);
    check(found.size() > 0, $sformatf("map %0d: no record of ONU 0", map));
    foreach (found[i]) check(found[i].fwi, $sformatf("map %0d: record of Alloc-ID %0d without FWI", map,
                                                     found[i].alloc_id));
    onu_records_of(idle_onu, found);
    check(found.size() == 1 && found[0].fwi && found[0].size == 0,
          $sformatf("map %0d: no empty FWI record for the ONU with nothing due", map));
    onu_records_of(other_onu, found);
    check(found.size() == 1 && !found[0].fwi, $sformatf("map %0d: FWI on another ONU", map));
  end

  // Off again from the next map
  env.onu_event(0, ONU_FWI_OFF);
  env.onu_event(1, ONU_FWI_OFF);
  env.run_frame(outcome);
  foreach (read_records[i]) check(!read_records[i].fwi, "FWI after forced wake off");
  onu_records_of(idle_onu, found);
  check(found.size() == 0, "record for the ONU with nothing due after forced wake off");
  env.settle();
  env.check_registers();
endtask

// ----------------------------------------------------------------------------

task automatic test_onu_ploamu();
  localparam int PLOAMU = 20;
  localparam int OVERHEAD = 40;
  int outcome;
  int first[$];
  int second[$];
  int idle_onu[$];
  record_t found[$];
  contract_t contract;

  env.start();
  env.reg_write(ADDR_PLOAMU_WORDS, 32'(PLOAMU));
  env.reg_write(ADDR_OVERHEAD1, 32'(OVERHEAD));
  env.onus_up(3, 1);
  first = '{920};
  second = '{921};
  idle_onu = '{922};

  // ONU 0 leads the map with two records; ONU 1 has nothing due
  for (int i = 0; i < 2; i++) begin
    contract = plain_contract(920 + i, 0);
    contract.fixed_words = 100 + 10 * i;
    env.table_write(i, contract);
  end
  env.table_write(2, plain_contract(922, 1));
  env.enable();
  env.run_frames(2);
  onu_records_of(first, found);
  check(found.size() == 1 && int'(found[0].start) == OVERHEAD && !found[0].ploamu, "first burst not at its overhead");

  // PLOAMu words sit between the overhead and the ONU's first record, once
  env.onu_event(0, ONU_PLOAMU);
  env.onu_event(1, ONU_PLOAMU);
  env.run_frame(outcome);
  onu_records_of(first, found);
  check(found.size() == 1 && found[0].ploamu && int'(found[0].start) == OVERHEAD + PLOAMU,
        $sformatf("first record of the ONU with PLOAMu at %0d, expected %0d", found.size() ? int'(found[0].start) : -1,
                  OVERHEAD + PLOAMU));
  onu_records_of(second, found);
  check(found.size() == 1 && !found[0].ploamu && int'(found[0].start) == OVERHEAD + PLOAMU + 100,
        "second record of the ONU carries PLOAMu or moved");
  onu_records_of(idle_onu, found);
  check(found.size() == 1 && found[0].ploamu && found[0].size == 0,
        "no PLOAMu record for the ONU with nothing else due");
  begin
    int index;
    index = record_index(922);
    if (index > 0)
      check(int'(read_records[index].start) == int'(read_records[index - 1].start) + int'(read_records[index - 1].size)
                + OVERHEAD + PLOAMU, "PLOAMu record of ONU 1 not after its overhead and PLOAMu words");
  end

  // Cleared once placed
  env.run_frame(outcome);
  foreach (read_records[i]) check(!read_records[i].ploamu, "PLOAMu flag in the map after it was placed");
  onu_records_of(idle_onu, found);
  check(found.size() == 0, "record for the ONU after its PLOAMu was placed");
  onu_records_of(first, found);
  check(found.size() == 1 && int'(found[0].start) == OVERHEAD, "first burst moved after PLOAMu");
  env.settle();
  env.check_registers();
endtask

// ----------------------------------------------------------------------------

task automatic test_onu_event_at_build();
  int outcome;
  int index;
  contract_t contract;

  env.start();
  env.onus_up(1);
  contract = plain_contract(950, 0);
  contract.fixed_words = 300;
  env.table_write(0, contract);
  contract = plain_contract(951, 1);
  contract.fixed_words = 200;
  env.table_write(1, contract);
  env.enable();
  env.run_frames(2);
  check(record_index(950) >= 0 && record_index(951) < 0, "maps before the events");

  // Each event meets a frame start and counts before its build
  onu_event_at_frame_start(1, ONU_ENABLE, outcome);
  check(outcome == FS_BUILT, "frame start with an ONU event did not build");
  index = record_index(951);
  check(index >= 0 && read_records[index].size == 200, "ONU enabled in the frame-start cycle not in that map");

  onu_event_at_frame_start(0, ONU_LOW_POWER_IN, outcome);
  check(record_index(950) < 0, "ONU sent to low power in the frame-start cycle still granted in that map");

  onu_event_at_frame_start(1, ONU_PLOAMU, outcome);
  index = record_index(951);
  check(index >= 0 && read_records[index].ploamu, "PLOAMu of the frame-start cycle not in that map");

  onu_event_at_frame_start(0, ONU_LOW_POWER_OUT, outcome);
  check(record_index(950) >= 0, "ONU woken in the frame-start cycle not granted in that map");

  onu_event_at_frame_start(1, ONU_FWI_ON, outcome);
  index = record_index(951);
  check(index >= 0 && read_records[index].fwi, "FWI of the frame-start cycle not in that map");

  onu_event_at_frame_start(1, ONU_DISABLE, outcome);
  check(record_index(951) < 0, "ONU disabled in the frame-start cycle still in that map");
  env.settle();
  env.check_registers();
endtask

task automatic run_onu_test(input string name);
  case (name)
    "dba_onu_low_power": test_onu_low_power();
    "dba_onu_fwi": test_onu_fwi();
    "dba_onu_ploamu": test_onu_ploamu();
    default: test_onu_event_at_build();
  endcase
endtask
