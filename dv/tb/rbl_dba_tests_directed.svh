// Tests of the directed-request queue

task automatic directed_counter_is(input counter_e index, input int expected, input string what);
  logic [31:0] data;
  env.counter_read(index, data);
  check(int'(data) == expected, $sformatf("%s: %s %0d, expected %0d", what, index.name(), data, expected));
endtask

// ----------------------------------------------------------------------------

task automatic test_directed_quiet();
  int outcome;
  int index;
  contract_t contract;

  env.start();
  env.onus_up(1);
  contract = plain_contract(960, 0);
  contract.fixed_words = 500;
  env.table_write(0, contract);
  env.enable();
  env.run_frames(1);
  index = record_index(960);
  check(index >= 0 && int'(read_records[index].start) == int'(RESET_OVERHEAD), "first burst not at its overhead");

  // A window alone moves the table's records behind it and makes no record
  env.directed(DIRECTED_QUIET, 0, 3000);
  env.run_frame(outcome);
  index = record_index(960);
  check(read_header.count == 1 && index >= 0 && int'(read_records[index].start) == 3000 + int'(RESET_OVERHEAD),
        $sformatf("record after a window of 3,000 words at %0d", index >= 0 ? int'(read_records[index].start) : -1));
  directed_counter_is(CNT_DIRECTED, 1, "one window");

  // A window of 0 words is taken and moves nothing
  env.directed(DIRECTED_QUIET, 0, 0);
  env.run_frame(outcome);
  index = record_index(960);
  check(index >= 0 && int'(read_records[index].start) == int'(RESET_OVERHEAD), "window of 0 words moved the map");
  directed_counter_is(CNT_DIRECTED, 2, "window of 0 words");

  // A window of the whole frame leaves no room for the table
  env.directed(DIRECTED_QUIET, 0, int'(RESET_FRAME_WORDS));
  env.run_frame(outcome);
  check(read_header.count == 0, $sformatf("%0d records beside a window of the whole frame", read_header.count));
  directed_counter_is(CNT_DIRECTED, 3, "window of the whole frame");
  env.run_frame(outcome);
  check(record_index(960) >= 0, "table record missing after the window");
  env.settle();
  env.check_registers();
endtask

// ----------------------------------------------------------------------------

task automatic test_directed_full_queue();
  int outcome;
  bit ninth_taken;
  int low_cycles;
  int cursor;

  env.start();

  // Eight requests with no build to take them fill the queue
  for (int i = 0; i < DIRECTED_DEPTH; i++) begin
    if (i % 2 == 0) env.directed(DIRECTED_QUIET, 0, 100 + i);
    else env.directed(DIRECTED_ALLOC, DIRECTED_ALLOC_ID + i, 200 + i, 1'b1, 1'b0, 1'b0, i % NUM_PROFILES);
  end
  low_cycles = 0;
  for (int c = 0; c < 32; c++) begin
    @(posedge env.vif.clk);
    if (env.vif.directed_ready === 1'b0) low_cycles++;
  end
  metric($sformatf("directed_ready_low_cycles_full %0d of 32", low_cycles));
  check(low_cycles == 32, "o_directed_ready high with eight requests queued");

  // A ninth waits until a build has taken some
  ninth_taken = 1'b0;
  fork
    begin
      env.directed(DIRECTED_QUIET, 0, 50);
      ninth_taken = 1'b1;
    end
  join_none
  env.wait_cycles(200);
  check(!ninth_taken, "ninth request taken with the queue full");
  env.enable();
  env.run_frame(outcome);
  check(ninth_taken, "ninth request not taken after a build");

  // The eight in queue order, each allocation after its overhead
  check(read_header.count == DIRECTED_DEPTH / 2, $sformatf("%0d directed records, expected %0d", read_header.count,
                                                           DIRECTED_DEPTH / 2));
  cursor = 0;
  for (int i = 0; i < DIRECTED_DEPTH; i++) begin
    if (i % 2 == 0) begin
      cursor += 100 + i;
    end else begin
      record_t record;
      record = read_records[i / 2];
      cursor += int'(RESET_OVERHEAD);
      check(int'(record.alloc_id) == DIRECTED_ALLOC_ID + i && int'(record.start) == cursor &&
            int'(record.size) == 200 + i && record.dbru && int'(record.profile) == i % NUM_PROFILES,
            $sformatf("directed record %0d: Alloc-ID %0d start %0d size %0d, expected start %0d", i / 2,
                      record.alloc_id, record.start, record.size, cursor));
      cursor += 200 + i;
    end
  end
  directed_counter_is(CNT_DIRECTED, DIRECTED_DEPTH, "first map");
  env.run_frame(outcome);
  directed_counter_is(CNT_DIRECTED, DIRECTED_DEPTH + 1, "second map");
  env.settle();
  env.check_registers();
endtask

// ----------------------------------------------------------------------------

task automatic test_directed_too_large();
  localparam int OVERHEAD = 96;
  int outcome;
  int index;
  int queued;
  contract_t contract;

  env.start();
  env.reg_write(ADDR_OVERHEAD2, 32'(OVERHEAD));
  env.onus_up(1);
  contract = plain_contract(970, 0);
  contract.fixed_words = 300;
  env.table_write(0, contract);
  env.enable();
  env.run_frames(1);

  // Larger than the capacity left: the second window waits, and the
  // allocation behind it waits too although it would fit
  env.directed(DIRECTED_QUIET, 0, 20_000);
  env.directed(DIRECTED_QUIET, 0, 20_000);
  env.directed(DIRECTED_ALLOC, DIRECTED_ALLOC_ID, 100, 1'b0, 1'b1, 1'b0, 2);
  env.run_frame(outcome);
  check(record_index(DIRECTED_ALLOC_ID) < 0, "allocation taken ahead of the window before it");
  index = record_index(970);
  check(index >= 0 && int'(read_records[index].start) == 20_000 + int'(RESET_OVERHEAD),
        "table record not after the first window");
  directed_counter_is(CNT_DIRECTED, 1, "first window only");

  // Next map: the window, then the allocation with its PLOAMu words after
  // its overhead
  env.run_frame(outcome);
  index = record_index(DIRECTED_ALLOC_ID);
  check(index == 0, "directed allocation not the first record");
  if (index == 0)
    check(int'(read_records[0].start) == 20_000 + OVERHEAD + int'(RESET_PLOAMU_WORDS) && read_records[0].ploamu &&
          int'(read_records[0].size) == 100,
          $sformatf("directed allocation with PLOAMu at %0d size %0d, expected %0d", read_records[0].start,
                    read_records[0].size, 20_000 + OVERHEAD + int'(RESET_PLOAMU_WORDS)));
  index = record_index(970);
  check(index >= 0 &&
        int'(read_records[index].start) == 20_000 + OVERHEAD + int'(RESET_PLOAMU_WORDS) + 100 + int'(RESET_OVERHEAD),
        "table record not after the directed allocation");
  directed_counter_is(CNT_DIRECTED, 3, "window and allocation");

  // Larger than the frame: dropped and counted, and the queue moves on
  env.reg_write(ADDR_FRAME_WORDS, 32'd10_000);
  env.directed(DIRECTED_ALLOC, DIRECTED_ALLOC_ID + 1, 12_000);
  env.directed(DIRECTED_QUIET, 0, 40_000);
  env.directed(DIRECTED_ALLOC, DIRECTED_ALLOC_ID + 2, 500);
  for (int map = 0; map < 3; map++) env.run_frame(outcome);
  queued = rbl_dba_model_stat(model, STAT_DIRECTED_QUEUED, 0);
  check(queued == 0, $sformatf("%0d requests still queued", queued));
  check(record_index(DIRECTED_ALLOC_ID + 1) < 0, "request larger than the frame placed");
  directed_counter_is(CNT_DIRECTED_DROPPED, 2, "two requests larger than the frame");
  directed_counter_is(CNT_DIRECTED, 4, "allocation behind them");
  env.settle();
  env.check_registers();
endtask

// ----------------------------------------------------------------------------

task automatic test_directed_table_full();
  int outcome;
  int per_onu;
  int fixed;
  int maps;
  int expected;
  contract_t contract;

  env.start();
  per_onu = env.num_alloc / env.num_onu;
  env.onus_up(env.num_onu);

  // Every entry wants a DBRu record and fixed words, together more than the
  // frame and, in the larger builds, more records than a map holds
  fixed = 48_000 / env.num_alloc;
  for (int e = 0; e < env.num_alloc; e++) begin
    contract = plain_contract(1 + e, e / per_onu);
    contract.reporting = 1'b1;
    contract.dbru_period = 1;
    contract.fixed_words = fixed;
    env.table_write(e, contract);
  end
  env.enable();
  env.run_frames(1);

  // Each map: a window and four allocations ahead of the table
  maps = 4;
  expected = 0;
  for (int map = 0; map < maps; map++) begin
    int cursor;
    env.directed(DIRECTED_QUIET, 0, 1000);
    for (int d = 0; d < 4; d++)
      env.directed(DIRECTED_ALLOC, DIRECTED_ALLOC_ID + d, 200, 1'b0, d % 2 == 1, 1'b0, d % NUM_PROFILES);
    env.run_frame(outcome);
    expected += 5;
    cursor = 1000;
    for (int d = 0; d < 4; d++) begin
      record_t record;
      record = read_records[d];
      cursor += int'(RESET_OVERHEAD) + (d % 2 == 1 ? int'(RESET_PLOAMU_WORDS) : 0);
      check(int'(record.alloc_id) == DIRECTED_ALLOC_ID + d && int'(record.start) == cursor &&
            int'(record.size) == 200 && record.ploamu == (d % 2 == 1),
            $sformatf("map %0d directed record %0d: Alloc-ID %0d start %0d, expected start %0d", map, d,
                      record.alloc_id, record.start, cursor));
      cursor += 200;
    end
    check(int'(read_records[4].start) >= cursor, "table record inside the directed part");
    check(rbl_dba_model_stat(model, STAT_MAP_SHORTFALL, 0) + rbl_dba_model_stat(model, STAT_MAP_RECORD_CUT, 0) > 0,
          "model counts no shortfall or record cut with the table full");
    if (rbl_dba_model_stat(model, STAT_MAP_RECORD_CUT, 0) > 0)
      check(int'(read_header.count) == env.map_records, $sformatf("map %0d: %0d records, MAP_RECORDS %0d", map,
                                                                  read_header.count, env.map_records));
  end
  directed_counter_is(CNT_DIRECTED, expected, "every map");
  env.settle();
  env.check_registers();
endtask

task automatic run_directed_test(input string name);
  case (name)
    "dba_directed_quiet": test_directed_quiet();
    "dba_directed_full_queue": test_directed_full_queue();
    "dba_directed_too_large": test_directed_too_large();
    default: test_directed_table_full();
  endcase
endtask
