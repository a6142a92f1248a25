// Tests of the init walk, the grant limit, empty maps and the record limit

// Alloc-IDs of directed allocations, above those of the entries
localparam int DIRECTED_ALLOC_ID = 16_000;

// An enabled entry with no contract yet: no class, service every frame
function automatic contract_t plain_contract(input int alloc_id, input int onu);
  contract_t contract;
  contract = '{default: 0};
  contract.enable = 1'b1;
  contract.alloc_id = alloc_id;
  contract.onu = onu;
  contract.service_interval = 1;
  return contract;
endfunction

// ONU of an entry when count entries are spread in order over onus ONUs
function automatic int onu_of(input int entry, input int count, input int onus);
  return entry * onus / count;
endfunction

// The record of an Alloc-ID in the last map read, or -1
function automatic int record_index(input int alloc_id);
  foreach (read_records[i]) if (int'(read_records[i].alloc_id) == alloc_id) return i;
  return -1;
endfunction

// Payload of a record, its size less the DBRu words
function automatic int record_payload(input record_t record);
  return int'(record.size) - (record.dbru ? int'(dbru_words_now) : 0);
endfunction

// The map of the last frame start was read to its end
task automatic expect_map_read(input int maps_before);
  check(maps_checked == maps_before + 1,
        $sformatf("%0d maps read in the frame, expected one", maps_checked - maps_before));
endtask

// ----------------------------------------------------------------------------

task automatic test_init_walk();
  logic [31:0] data;
  logic [127:0] words;
  longint onu_taken;
  longint directed_taken;
  int limit;
  int unmapped[] = '{12'h024, 12'h028, 12'h02C, 12'h048, 12'h04C, 12'h05C, 12'h06C, 12'h07C,
                     int'(ADDR_COUNTER0) + 4 * NUM_COUNTERS, 12'h100, 12'hFFC};
  logic [ADDR_W-1:0] registers[] = '{ADDR_ID, ADDR_CTRL, ADDR_FRAME_WORDS, ADDR_DBRU_WORDS, ADDR_PLOAMU_WORDS,
                                     ADDR_OVERHEAD0, ADDR_OVERHEAD1, ADDR_OVERHEAD2, ADDR_OVERHEAD3,
                                     ADDR_TBL_INDEX, ADDR_TBL_DATA0, ADDR_TBL_DATA1, ADDR_TBL_DATA2,
                                     ADDR_TBL_DATA3, ADDR_STATUS, ADDR_BUILD_LAST, ADDR_BUILD_WORST,
                                     ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_IRQ_TEST};

  limit = 2 * 8 * env.num_alloc;
  env.reset(8);

  // Offers on every input port while the walk runs
  inject_report(0, 0, 1000);
  onu_taken = 0;
  directed_taken = 0;
  fork
    begin
      env.onu_event(0, ONU_ENABLE);
      onu_taken = env.vif.cycle;
    end
    begin
      env.directed(DIRECTED_QUIET, 0, 100);
      directed_taken = env.vif.cycle;
    end
  join_none

  // Status, enable and a table command during the walk. The frame start is
  // ignored even though the block is enabled.
  env.reg_check(ADDR_STATUS);
  env.reg_write(ADDR_CTRL, 32'h1);
  env.frame_pulse();
  env.wait_cycles(1);
  check(env.last_outcome == FS_IGNORED, "frame start in the init walk not ignored by the model");
  env.reg_write(ADDR_TBL_INDEX, 32'd3);
  env.reg_write(ADDR_TBL_CMD, 32'(TABLE_CONFIG) << TBL_CMD_TABLE_LSB);
  env.reg_read_raw(ADDR_TBL_CMD, data);
  if (!env.init_seen) check(data[TBL_CMD_BUSY] === 1'b1, "table command not busy during the init walk");
  check(!env.init_seen, $sformatf("init walk done %0d cycles after reset, before the first accesses",
                                  env.init_cycle - env.reset_end_cycle));

  env.wait_init();
  metric($sformatf("init_cycles %0d bound %0d", env.init_cycle - env.reset_end_cycle, limit));
  check(env.init_cycle - env.reset_end_cycle <= longint'(limit),
        $sformatf("init walk took %0d cycles, bound %0d", env.init_cycle - env.reset_end_cycle, limit));
  env.wait_cycles(4);
  check(onu_taken >= env.init_cycle && directed_taken >= env.init_cycle,
        "an input port took a transfer before the init walk was done");
  check(onu_taken != 0 && directed_taken != 0, "ONU event or directed request not taken after the init walk");
  check(env.vif.maps_read == 0, "a map appeared from a frame start in the init walk");

  // The command given in the walk ran after it
  env.table_wait_idle();
  for (int i = 0; i < 4; i++) env.reg_check(ADDR_TBL_DATA0 + ADDR_W'(4 * i));
  env.reg_check(ADDR_STATUS);

  // Tables as the walk left them
  foreach (registers[i]) env.reg_check(registers[i]);
  for (int n = 0; n < NUM_COUNTERS; n++) env.reg_check(ADDR_COUNTER0 + ADDR_W'(4 * n));
  begin
    int entries[] = '{0, 1, env.num_alloc / 2, env.num_alloc - 1, int'($urandom % env.num_alloc)};
    foreach (entries[i]) begin
      env.table_read(TABLE_CONFIG, entries[i], words);
      env.table_read(TABLE_STATE, entries[i], words);
      env.table_read(TABLE_REPORT, entries[i], words);
      env.table_read(TABLE_SNAPSHOT, entries[i] * SNAP_SLOTS + int'($urandom % SNAP_SLOTS), words);
    end
  end

  // Refused commands: an index out of range, a write to another table
  env.reg_write(ADDR_TBL_INDEX, 32'(env.num_alloc));
  env.reg_write(ADDR_TBL_CMD, 32'(TABLE_CONFIG) << TBL_CMD_TABLE_LSB);
  env.table_wait_idle();
  env.reg_read(ADDR_TBL_CMD, data);
  check(data[TBL_CMD_ERROR] === 1'b1, "config read beyond NUM_ALLOC not refused");
  env.reg_write(ADDR_TBL_INDEX, 32'(env.num_alloc * SNAP_SLOTS - 1));
  env.reg_write(ADDR_TBL_CMD, 32'(TABLE_SNAPSHOT) << TBL_CMD_TABLE_LSB);
  env.table_wait_idle();
  env.reg_read(ADDR_TBL_CMD, data);
  check(data[TBL_CMD_ERROR] === 1'b0, "read of the last snapshot slot refused");
  env.reg_write(ADDR_TBL_INDEX, 32'd0);
  env.reg_write(ADDR_TBL_CMD, 32'(1 << TBL_CMD_WRITE) | (32'(TABLE_STATE) << TBL_CMD_TABLE_LSB));
  env.table_wait_idle();
  env.reg_read(ADDR_TBL_CMD, data);
  check(data[TBL_CMD_ERROR] === 1'b1, "write to the state table not refused");
  env.reg_check(ADDR_IRQ_STATUS);

  // Unmapped addresses answer PSLVERR and read as 0
  foreach (unmapped[i]) begin
    bit error;
    env.apb_access(1'b0, ADDR_W'(unmapped[i]), 32'h0, 4'h0, data, error);
    check(error && data == 32'h0, $sformatf("read of unmapped 0x%03h: PSLVERR %0b data 0x%08h", unmapped[i], error,
                                            data));
    check(env.apb_expect_error, $sformatf("model maps 0x%03h", unmapped[i]));
    env.reg_write(ADDR_W'(unmapped[i]), 32'hFFFF_FFFF);
  end

  // Byte strobes, the test register and the write-one-to-clear causes
  env.reg_write(ADDR_FRAME_WORDS, 32'h0000_1234, 4'b0001);
  env.reg_check(ADDR_FRAME_WORDS);
  env.reg_write(ADDR_OVERHEAD2, 32'h0000_0ABC, 4'b0010);
  env.reg_check(ADDR_OVERHEAD2);
  env.reg_write(ADDR_FRAME_WORDS, 32'(RESET_FRAME_WORDS));
  env.reg_write(ADDR_OVERHEAD2, 32'(RESET_OVERHEAD));
  env.reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  env.reg_write(ADDR_IRQ_TEST, 32'(1 << IRQ_ORDER_ERROR));
  env.reg_check(ADDR_IRQ_STATUS);
  env.reg_write(ADDR_IRQ_STATUS, 32'hFF);
  env.reg_check(ADDR_IRQ_STATUS);
  env.reg_write(ADDR_COUNTER0 + ADDR_W'(4 * CNT_STALE), 32'h0);

  // A frame start now builds an empty map
  begin
    int maps_before;
    int outcome;
    maps_before = maps_checked;
    env.run_frame(outcome);
    check(outcome == FS_BUILT, "frame start after the init walk did not build");
    expect_map_read(maps_before);
    check(read_header.count == 0, $sformatf("map of %0d records with no entry enabled", read_header.count));
  end
  env.settle();
  env.check_registers();
endtask

// ----------------------------------------------------------------------------

task automatic test_grant_limit();
  contract_t contract;
  logic [127:0] words;
  int entry;
  int alloc_id;
  int full_maps;
  int outcome;
  int maps_before;

  env.start();
  env.onus_up(2);
  entry = int'($urandom % env.num_alloc);
  alloc_id = 100;
  contract = plain_contract(alloc_id, 0);
  contract.reporting = 1'b1;
  contract.surplus_class = CLASS_BE0;
  contract.weight = 16;
  contract.dbru_period = 1;
  contract.max_rate = 65535;
  contract.max_bucket = 65535;
  env.table_write(entry, contract);

  // One entry alone with a deep queue: every map after the first report
  // grants the whole record, 16,383 words with the DBRu words
  queue_words[entry] = 100_000;
  env.vif.round_trip_min = 2;
  env.vif.round_trip_max = 2;
  env.vif.upstream_on = 1'b1;
  env.enable();
  full_maps = 0;
  for (int map = 0; map < 8; map++) begin
    int index;
    maps_before = maps_checked;
    env.run_frame(outcome);
    expect_map_read(maps_before);
    index = record_index(alloc_id);
    check(index >= 0, $sformatf("map %0d has no record for the entry", map));
    if (read_records[index].size == 14'(GRANT_MAX)) full_maps++;
    check(rbl_dba_model_stat(model, STAT_ENTRY_PAYLOAD, entry) <= int'(GRANT_MAX) - int'(dbru_words_now),
          "model grants more than the record can carry");
  end
  metric($sformatf("grant_limit_full_maps %0d", full_maps));
  check(full_maps >= 4, $sformatf("only %0d maps with a full record of %0d words", full_maps, GRANT_MAX));
  env.vif.upstream_on = 1'b0;

  // A directed allocation above the limit is cut to it
  env.directed(DIRECTED_ALLOC, DIRECTED_ALLOC_ID, 20_000, 1'b0, 1'b0, 1'b0, 1);
  maps_before = maps_checked;
  env.run_frame(outcome);
  expect_map_read(maps_before);
  check(record_index(DIRECTED_ALLOC_ID) >= 0, "no record for the directed allocation");
  check(read_records[record_index(DIRECTED_ALLOC_ID)].size == 14'(GRANT_MAX),
        $sformatf("directed allocation of 20,000 words has size %0d", read_records[record_index(DIRECTED_ALLOC_ID)].size));

  // Fixed words at and above the limit, with two DBRu sizes
  contract = plain_contract(200, 1);
  contract.dbru_period = 1;
  contract.fixed_words = int'(GRANT_MAX) - int'(dbru_words_now) + 1;
  env.table_write((entry + 1) % env.num_alloc, contract);
  env.table_read(TABLE_CONFIG, (entry + 1) % env.num_alloc, words);
  env.reg_check(ADDR_IRQ_STATUS);
  contract.fixed_words = int'(GRANT_MAX) - int'(dbru_words_now);
  env.table_write((entry + 1) % env.num_alloc, contract);
  env.reg_write(ADDR_DBRU_WORDS, 32'd10);
  contract.fixed_words = int'(GRANT_MAX) - 10 + 1;
  env.table_write((entry + 1) % env.num_alloc, contract);
  env.table_read(TABLE_CONFIG, (entry + 1) % env.num_alloc, words);
  contract.fixed_words = int'(GRANT_MAX) - 10;
  env.table_write((entry + 1) % env.num_alloc, contract);

  // The entry at its limit gets exactly one full record
  for (int map = 0; map < 2; map++) begin
    int index;
    maps_before = maps_checked;
    env.run_frame(outcome);
    expect_map_read(maps_before);
    index = record_index(200);
    check(index >= 0 && read_records[index].size == 14'(GRANT_MAX),
          $sformatf("fixed words at the limit: record size %0d", index >= 0 ? int'(read_records[index].size) : -1));
  end
  env.settle();
  env.check_registers();
endtask

// ----------------------------------------------------------------------------

task automatic test_empty_maps();
  int outcome;
  int maps_before;
  int quiet_words;
  contract_t contract;

  env.start();
  env.enable();

  // No entry: header-only maps back to back
  for (int map = 0; map < 8; map++) begin
    maps_before = maps_checked;
    env.run_frame(outcome);
    check(outcome == FS_BUILT, $sformatf("empty map %0d not built", map));
    expect_map_read(maps_before);
    check(read_header.count == 0 && read_records.size() == 0, $sformatf("map %0d not empty", map));
  end

  // Maps of only a quiet window, one or two windows a map; a pair that
  // does not fit leaves the second for the next map
  for (int map = 0; map < 6; map++) begin
    quiet_words = map == 0 ? int'(RESET_FRAME_WORDS) : 1 + int'($urandom % RESET_FRAME_WORDS);
    env.directed(DIRECTED_QUIET, 0, quiet_words);
    if (map % 2 == 1) env.directed(DIRECTED_QUIET, 0, 1 + int'($urandom % RESET_FRAME_WORDS));
    maps_before = maps_checked;
    env.run_frame(outcome);
    check(outcome == FS_BUILT, $sformatf("quiet-window map %0d not built", map));
    expect_map_read(maps_before);
    check(read_header.count == 0, $sformatf("quiet-window map %0d has %0d records", map, read_header.count));
  end

  // A window longer than the frame can never fit and leaves the queue
  // unplaced, ahead of a window that fits. The windows left over from the
  // pairs go first.
  for (int map = 0; map < DIRECTED_DEPTH && rbl_dba_model_stat(model, STAT_DIRECTED_QUEUED, 0) != 0; map++)
    env.run_frame(outcome);
  env.directed(DIRECTED_QUIET, 0, int'(RESET_FRAME_WORDS) + 1);
  env.directed(DIRECTED_QUIET, 0, 1000);
  maps_before = maps_checked;
  env.run_frame(outcome);
  expect_map_read(maps_before);
  env.settle();
  env.reg_check(ADDR_COUNTER0 + ADDR_W'(4 * CNT_DIRECTED));
  begin
    logic [31:0] data;
    env.counter_read(CNT_DIRECTED_DROPPED, data);
    check(data == 1, $sformatf("CNT_DIRECTED_DROPPED %0d after one window longer than the frame", data));
  end

  // Entries whose ONUs are in low power with nothing due
  env.onus_up(2);
  for (int e = 0; e < 4; e++) begin
    contract = plain_contract(300 + e, e / 2);
    contract.fixed_words = 100;
    contract.assured_rate = 200;
    contract.assured_bucket = 400;
    env.table_write(e, contract);
  end
  env.onu_event(0, ONU_LOW_POWER_IN);
  env.onu_event(1, ONU_LOW_POWER_IN);
  for (int map = 0; map < 4; map++) begin
    maps_before = maps_checked;
    env.run_frame(outcome);
    expect_map_read(maps_before);
    check(read_header.count == 0, $sformatf("low-power map %0d has %0d records", map, read_header.count));
  end
  env.settle();
  env.check_registers();
endtask

// ----------------------------------------------------------------------------

task automatic test_record_limit();
  contract_t contract;
  int outcome;
  int maps_before;
  int per_onu;

  env.start();
  env.onus_up(env.num_onu);
  env.reg_write(ADDR_OVERHEAD0, 32'd16);
  per_onu = env.num_alloc / env.num_onu;

  // Every entry wants a DBRu record in every map, and some carry payload
  for (int e = 0; e < env.num_alloc; e++) begin
    contract = plain_contract(e + 1, e / per_onu);
    contract.dbru_period = 1;
    contract.reporting = 1'b1;
    if (e % 4 == 1) contract.fixed_words = 8;
    env.table_write(e, contract);
  end
  env.enable();

  for (int map = 0; map < 4; map++) begin
    for (int d = 0; d < 4; d++) env.directed(DIRECTED_ALLOC, DIRECTED_ALLOC_ID + d, 8, 1'b0, 1'b0, 1'b0, 0);
    maps_before = maps_checked;
    env.run_frame(outcome);
    expect_map_read(maps_before);
    check(int'(read_header.count) == env.map_records,
          $sformatf("map %0d: %0d records for %0d wanted, MAP_RECORDS %0d", map, read_header.count,
                    env.num_alloc + 4, env.map_records));
    check(rbl_dba_model_stat(model, STAT_MAP_RECORD_CUT, 0) > 0, "model counts no record cut");
  end
  env.settle();
  env.check_registers();
endtask
