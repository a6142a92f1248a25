// Tests of CTRL.ENABLE at frame starts, and of frame starts that find a
// build running and no free buffer

// The overrun and skipped causes stay out of o_irq, because the cycle in
// which they are raised is the subject of dba_overrun_cycle
task automatic frame_gate_irq_enable();
  env.reg_write(ADDR_IRQ_ENABLE, 32'hFF & ~(32'(1 << IRQ_OVERRUN) | 32'(1 << IRQ_SKIPPED)));
endtask

task automatic counters_now(output logic [31:0] maps, output logic [31:0] overruns, output logic [31:0] skipped);
  env.counter_read(CNT_MAPS, maps);
  env.counter_read(CNT_OVERRUNS, overruns);
  env.counter_read(CNT_SKIPPED, skipped);
endtask

// Read the maps the framer held back
task automatic release_framer();
  env.vif.framer_hold = 1'b0;
  env.wait_cycles(4 * env.map_records + 64);
endtask

// ----------------------------------------------------------------------------

// One frame start with CTRL.ENABLE clear and no build running: no map, no
// count, no change of the status
task automatic disabled_frame();
  int maps_before;
  longint frame_cycle;
  maps_before = maps_checked;
  frame_cycle = env.vif.cycle + 1;
  env.frame_pulse();
  env.wait_cycles(1);
  check(env.last_frame_cycle == frame_cycle && env.last_outcome == FS_IGNORED,
        $sformatf("model outcome %0d for a frame start with CTRL.ENABLE clear", env.last_outcome));
  env.reg_check(ADDR_STATUS);
  env.wait_until_cycle(frame_cycle + longint'(env.frame_period));
  check(maps_checked == maps_before, "a map was read after a frame start with CTRL.ENABLE clear");
endtask

// A CTRL write of value landing offset cycles from a frame start. A write in
// the frame start cycle counts as accepted before it.
task automatic enable_at_frame(input bit value, input int offset);
  int maps_before;
  bit built;
  longint frame_cycle;
  logic [31:0] maps;
  logic [31:0] overruns;
  logic [31:0] skipped;
  logic [31:0] data;

  doing = $sformatf("CTRL.ENABLE %0b written %0d cycles from a frame start", value, offset);
  env.enable(!value);
  env.wait_cycles(8);
  counters_now(maps, overruns, skipped);
  maps_before = maps_checked;
  frame_cycle = env.vif.cycle + 16;

  // The write lands three edges after it is asked for
  env.wait_until_cycle(frame_cycle + longint'(offset) - 3);
  fork
    env.enable(value);
  join_none
  env.wait_until_cycle(frame_cycle - 1);
  env.frame_pulse();
  env.wait_cycles(4);
  check(env.last_frame_cycle == frame_cycle, "frame start not in the aimed cycle");
  check(env.apb_write_cycle == frame_cycle + longint'(offset),
        $sformatf("CTRL write %0d cycles from the frame start, aimed at %0d", env.apb_write_cycle - frame_cycle,
                  offset));
  built = offset <= 0 ? value : !value;
  check(env.last_outcome == (built ? FS_BUILT : FS_IGNORED),
        $sformatf("model outcome %0d, the interface's order wants %s", env.last_outcome, built ? "a build" :
                  "none"));

  env.wait_until_cycle(frame_cycle + longint'(env.frame_period));
  check(maps_checked == maps_before + int'(built), $sformatf("%0d maps read, expected %0d",
                                                             maps_checked - maps_before, int'(built)));
  env.counter_read(CNT_MAPS, data);
  check(data == maps + 32'(built), $sformatf("CNT_MAPS %0d, %0d before", data, maps));
  env.counter_read(CNT_OVERRUNS, data);
  check(data == overruns, $sformatf("CNT_OVERRUNS %0d, %0d before", data, overruns));
  env.counter_read(CNT_SKIPPED, data);
  check(data == skipped, $sformatf("CNT_SKIPPED %0d, %0d before", data, skipped));
  env.reg_check(ADDR_STATUS);
  metric($sformatf("enable_at_frame value %0b offset %0d built %0b", value, offset, built));
  doing = "";
endtask

// CTRL.ENABLE written a cycle before and after the frame start cycle, each
// value in random order, then in the frame start cycle
task automatic test_enable_at_frame();
  bit values[$] = '{1'b0, 1'b1, 1'b0, 1'b1};
  int offsets[$] = '{-1, -1, 1, 1};
  int order[$] = '{0, 1, 2, 3};
  bit last;

  env.start();
  frame_gate_irq_enable();
  small_traffic(8);
  env.vif.upstream_on = 1'b1;
  env.enable();
  env.run_frames(3);

  order.shuffle();
  foreach (order[i]) enable_at_frame(values[order[i]], offsets[order[i]]);
  last = 1'($urandom % 2);
  enable_at_frame(!last, 0);
  enable_at_frame(last, 0);

  env.enable();
  env.run_frames(2);
  env.vif.upstream_on = 1'b0;
  env.settle();
  env.check_registers();
endtask

// ----------------------------------------------------------------------------

task automatic test_frame_disabled();
  int outcome;
  int maps_before;
  longint frame_cycle;
  longint delay;
  logic [31:0] maps;
  logic [31:0] overruns;
  logic [31:0] skipped;
  logic [31:0] data;

  env.start();
  frame_gate_irq_enable();
  small_traffic(8);
  env.vif.upstream_on = 1'b1;
  env.enable();
  env.run_frames(3);

  // Idle block, builds off
  doing = "frame starts with CTRL.ENABLE clear";
  env.enable(1'b0);
  counters_now(maps, overruns, skipped);
  repeat (4) disabled_frame();
  env.counter_read(CNT_MAPS, data);
  check(data == maps, $sformatf("CNT_MAPS %0d after ignored frame starts, %0d before", data, maps));
  env.counter_read(CNT_OVERRUNS, data);
  check(data == overruns, "CNT_OVERRUNS changed by ignored frame starts");
  env.counter_read(CNT_SKIPPED, data);
  check(data == skipped, "CNT_SKIPPED changed by ignored frame starts");
  env.reg_check(ADDR_IRQ_STATUS);

  // Builds on again: the map numbers go on from the last build
  env.enable();
  env.run_frame(outcome);
  check(outcome == FS_BUILT, "frame start after CTRL.ENABLE was set again did not build");
  doing = "";

  // CTRL.ENABLE cleared while a build runs: the build publishes its map, and
  // a frame start later in it is ignored rather than an overrun
  doing = "frame start in a build with CTRL.ENABLE cleared";
  env.enable();
  counters_now(maps, overruns, skipped);
  for (int round = 0; round < 4; round++) begin
    maps_before = maps_checked;
    env.frame_pulse();
    frame_cycle = env.vif.cycle;
    env.wait_cycles(1);
    check(env.last_outcome == FS_BUILT, "build before the enable was cleared did not start");
    env.enable(1'b0);
    delay = env.vif.cycle - frame_cycle + 1 + longint'($urandom % 32);
    env.wait_until_cycle(frame_cycle + delay - 1);
    env.frame_pulse();
    env.wait_cycles(1);
    check(env.last_outcome == FS_IGNORED && env.build_in_flight,
          $sformatf("frame start %0d cycles into a build with CTRL.ENABLE clear: model outcome %0d", delay,
                    env.last_outcome));
    env.wait_until_cycle(frame_cycle + longint'(env.frame_period));
    check(maps_checked == maps_before + 1, "map of the build in flight not read after CTRL.ENABLE was cleared");
    env.enable();
  end
  env.counter_read(CNT_OVERRUNS, data);
  check(data == overruns, $sformatf("CNT_OVERRUNS %0d after frame starts in builds with CTRL.ENABLE clear, %0d before",
                                    data, overruns));
  env.counter_read(CNT_MAPS, data);
  check(data == maps + 4, $sformatf("CNT_MAPS %0d, %0d before four builds", data, maps));
  env.reg_check(ADDR_IRQ_STATUS);

  // Both buffers full with CTRL.ENABLE clear: ignored, not skipped
  doing = "frame starts with both buffers full and CTRL.ENABLE clear";
  env.vif.framer_hold = 1'b1;
  env.wait_cycles(2);
  maps_before = maps_checked;
  env.run_frame(outcome);
  check(outcome == FS_BUILT, "first map with the framer stopped not built");
  env.run_frame(outcome);
  check(outcome == FS_BUILT, "second map with the framer stopped not built");
  env.enable(1'b0);
  counters_now(maps, overruns, skipped);
  repeat (2) disabled_frame();
  env.counter_read(CNT_SKIPPED, data);
  check(data == skipped, $sformatf("CNT_SKIPPED %0d with both buffers full and CTRL.ENABLE clear, %0d before", data,
                                   skipped));
  release_framer();
  check(maps_checked == maps_before + 2, $sformatf("%0d maps read after the framer resumed, expected 2",
                                                   maps_checked - maps_before));
  env.enable();
  env.run_frames(2);
  doing = "";

  env.vif.upstream_on = 1'b0;
  env.settle();
  env.check_registers();
  env.counter_read(CNT_OVERRUNS, data);
  check(data == 0, $sformatf("CNT_OVERRUNS %0d, no overrun was sent", data));
  env.counter_read(CNT_SKIPPED, data);
  check(data == 0, $sformatf("CNT_SKIPPED %0d, no skipped map was sent", data));
  env.counter_read(CNT_MAPS, data);
  check(data == 32'(env.outcome_count[FS_BUILT]), $sformatf("CNT_MAPS %0d, %0d builds started", data,
                                                            env.outcome_count[FS_BUILT]));
endtask

// ----------------------------------------------------------------------------

// The framer holds one map back and a build of the same tables and parity as
// the probes runs into the other buffer. A frame start offset cycles from
// its publish cycle finds no free buffer: an overrun up to and including the
// publish cycle, a skipped map after it.
task automatic no_buffer_round(input int parity, input int offset, input int publish_delay, input int build_cycles);
  bit overrun;
  int maps_before;
  longint frame_cycle;
  longint aimed;
  logic [31:0] maps;
  logic [31:0] overruns;
  logic [31:0] skipped;
  logic [31:0] data;

  doing = $sformatf("parity %0d, frame start at publish offset %0d with the older map unread", parity, offset);
  env.reg_write(ADDR_IRQ_STATUS, 32'hFF);
  counters_now(maps, overruns, skipped);
  maps_before = maps_checked;
  env.vif.framer_hold = 1'b1;
  env.wait_cycles(2);
  env.frame_pulse();
  env.wait_cycles(1);
  check(env.last_outcome == FS_BUILT, "map held by the framer not built");
  env.wait_cycles(env.frame_period);

  frame_pulse_parity(parity);
  frame_cycle = env.vif.cycle;
  env.wait_cycles(1);
  check(env.last_outcome == FS_BUILT && env.built_cycle == frame_cycle, "aimed build did not start");
  check(rbl_dba_model_stat(model, STAT_MAPS_UNREAD, 0) == 2, "model does not hold two maps");
  env.publish_cycle = frame_cycle + longint'(publish_delay);
  aimed = env.publish_cycle + longint'(offset);
  env.wait_until_cycle(aimed - 1);
  env.frame_pulse();
  env.wait_cycles(1);
  check(env.last_frame_cycle == aimed, $sformatf("frame start at cycle %0d, aimed at %0d", env.last_frame_cycle,
                                                 aimed));
  overrun = offset <= 0;
  check(env.last_outcome == (overrun ? FS_OVERRUN : FS_SKIPPED), $sformatf("model outcome %0d", env.last_outcome));

  env.wait_until_cycle(frame_cycle + longint'(env.frame_period));
  env.reg_read_raw(ADDR_BUILD_LAST, data);
  metric($sformatf("overrun_no_buffer parity %0d offset %0d publish_delay %0d build_cycles %0d", parity, offset,
                   publish_delay, data));
  check(int'(data) == build_cycles, $sformatf("aimed build took %0d cycles, the probes %0d", data, build_cycles));
  env.counter_read(CNT_OVERRUNS, data);
  check(data == overruns + 32'(overrun), $sformatf("CNT_OVERRUNS %0d, %0d before", data, overruns));
  env.counter_read(CNT_SKIPPED, data);
  check(data == skipped + 32'(!overrun), $sformatf("CNT_SKIPPED %0d, %0d before", data, skipped));
  env.counter_read(CNT_MAPS, data);
  check(data == maps + 2, $sformatf("CNT_MAPS %0d, %0d before two builds", data, maps));
  env.reg_read(ADDR_IRQ_STATUS, data);
  check(data[IRQ_OVERRUN] == overrun && data[IRQ_SKIPPED] == !overrun, $sformatf("IRQ_STATUS 0x%02h", data));
  env.reg_check(ADDR_STATUS);

  release_framer();
  check(maps_checked == maps_before + 2, $sformatf("%0d maps read after the framer resumed, expected 2",
                                                   maps_checked - maps_before));
  env.reg_write(ADDR_IRQ_STATUS, 32'hFF);
  doing = "";
endtask

task automatic test_overrun_no_buffer();
  int offsets[$] = '{-1, 0, 1};
  int publish_delay;
  int build_cycles;
  int maps_before;
  int outcome;
  longint delay;
  logic [31:0] data;

  env.start();
  frame_gate_irq_enable();
  env.enable();
  small_traffic(8);
  env.run_frames(3);

  // Without reports every build of the tables takes the same time, so the
  // publish cycle found with the framer running holds with it stopped
  for (int parity = 0; parity < 2; parity++) begin
    measure_publish("no free buffer", parity, publish_delay, build_cycles);
    offsets.push_back(-(2 + int'($urandom % (publish_delay - 4))));
    offsets.shuffle();
    foreach (offsets[i]) no_buffer_round(parity, offsets[i], publish_delay, build_cycles);
    offsets = '{-1, 0, 1};
  end

  // With reports, frame starts in the first half of a build
  doing = "frame starts early in a build with the older map unread";
  env.vif.upstream_on = 1'b1;
  env.run_frames(4);
  for (int round = 0; round < 4; round++) begin
    maps_before = maps_checked;
    env.vif.framer_hold = 1'b1;
    env.wait_cycles(2);
    env.run_frame(outcome);
    check(outcome == FS_BUILT, "first map with the framer stopped not built");
    env.frame_pulse();
    env.wait_cycles(1);
    check(env.last_outcome == FS_BUILT, "second map with the framer stopped not built");
    delay = 1 + longint'($urandom % (publish_delay / 2));
    env.wait_cycles(delay - 1);
    env.frame_pulse();
    env.wait_cycles(1);
    check(env.last_outcome == FS_OVERRUN, $sformatf("frame start %0d cycles into a build: model outcome %0d", delay,
                                                    env.last_outcome));
    env.wait_cycles(env.frame_period);
    release_framer();
    check(maps_checked == maps_before + 2, $sformatf("%0d maps read after the framer resumed, expected 2",
                                                     maps_checked - maps_before));
    env.run_frames(1);
  end
  doing = "";

  env.vif.upstream_on = 1'b0;
  env.settle();
  env.check_registers();
  env.counter_read(CNT_OVERRUNS, data);
  check(data == 32'(env.outcome_count[FS_OVERRUN]), $sformatf("CNT_OVERRUNS %0d, %0d overruns sent", data,
                                                              env.outcome_count[FS_OVERRUN]));
  env.counter_read(CNT_SKIPPED, data);
  check(data == 32'(env.outcome_count[FS_SKIPPED]), $sformatf("CNT_SKIPPED %0d, %0d skipped maps sent", data,
                                                              env.outcome_count[FS_SKIPPED]));
endtask
