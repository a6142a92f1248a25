// Tests of requests that meet on the timebase, the power domains, the grant
// queue and the status registers

// ---------------------------------------------------------------------------
// Common steps

function automatic int meet_slot(input longint cycle);
  return int'(cycle % MEET_HISTORY);
endfunction

function automatic int meet_tx_lowest();
  for (int d = 0; d < NUM_DOMAINS; d++) if (DOMAIN_KIND[d] == DK_TX) return d;
  return -1;
endfunction

// A read whose setup is in setup_cycle, outside the model's checks
task automatic meet_read_at(input longint setup_cycle, input logic [ADDR_W-1:0] addr, output logic [31:0] data);
  pair_access_at(setup_cycle, 1'b0, addr, 32'h0, data);
  rbl_psm_model_note_read(model, int'(addr));
endtask

// Frame sync expected at the port in the cycle after this one's frame, with
// the receiver in sync and the main clock on the OLT's time
function automatic longint meet_next_frame_cycle();
  return pair_frame_cycle + FRAME_CYCLES * ((cyc - pair_frame_cycle) / FRAME_CYCLES + 1);
endfunction

// Offer a forced-wake record that is already past, so that the flag is at the
// port in offer_cycle
task automatic meet_forced_at(input longint offer_cycle);
  if (cyc > offer_cycle - 1) tb_fail($sformatf("forced flag at %0d asked for in cycle %0d", offer_cycle, cyc));
  wait_cycles(offer_cycle - 1 - cyc);
  @(negedge clk);
  grant_send(local_time - 32'd16, 17'd1, 1'b1, TAG_W'(grant_tag_next++));
  @(posedge clk iff (grant_valid === 1'b1 && grant_forced === 1'b1));
  if (cyc - 1 != offer_cycle) tb_fail($sformatf("forced flag offered in %0d, wanted %0d", cyc - 1, offer_cycle));
endtask

// ---------------------------------------------------------------------------
// Status reads across the cycle hardware changes the field. A read returns
// what the field holds in its first access cycle, the cycle after the setup.
// STATE is o_state and REQ is o_pwr_req in that cycle, and ACK is the
// acknowledgment the first synchronizer flop took at the edge before it. A
// traffic wake from doze moves the state three cycles after the occupancy and
// raises the first TX request a cycle later, and the TX acknowledgment follows
// the PMU's power-up. EST_ERR takes a new value 2 cycles after the frame
// strobe, which is one cycle after the frame sync at the port. The cycle in
// which PHASE_ERR is written at a relock is not given, so there a train of
// reads across the relock must see the old value and then the new one.

function automatic void meet_note(input bit ok, input string what);
  if (ok) return;
  $display("CHECK FAILED at cycle %0d: %s", cyc, what);
  meet_errors = {meet_errors, "; ", what};
endfunction

task automatic meet_status_wake(input int offset, inout bit [1:0] seen_state, inout bit [1:0] seen_req,
                                inout int ack_offsets[int]);
  longint expiry;
  longint occ_cycle;
  longint first;
  longint ack_change;
  logic [31:0] data;
  int tx;
  string what;
  what = $sformatf("status reads at offset %0d", offset);
  tx = meet_tx_lowest();
  pair_enter_doze_aware(expiry);
  wait_state(ST_DOZE, 2 * FRAME_CYCLES, "doze");
  wait_pwr_settled(40_000);
  occ_cycle = cyc + 10;

  // STATE switches at the read set up 2 cycles after the occupancy
  fork
    pair_occ_at(occ_cycle, 200);
    meet_read_at(occ_cycle + offset, ADDR_STATUS, data);
  join
  first = occ_cycle + offset + 1;
  meet_note(psm_state_e'(data[3:0]) == meet_state_at[meet_slot(first)],
            $sformatf("%s: STATE read %0d, o_state %0d in its first access cycle", what, data[3:0],
                      meet_state_at[meet_slot(first)]));
  if (meet_state_at[meet_slot(first)] == ST_DOZE) seen_state[0] = 1'b1;
  if (meet_state_at[meet_slot(first)] == ST_ACTIVE_HELD) seen_state[1] = 1'b1;

  // REQ switches 4 cycles after the occupancy, the TX request's rise
  meet_read_at(occ_cycle + offset + 4, ADDR_PWR_STATUS, data);
  first = occ_cycle + offset + 5;
  meet_note(data[NUM_DOMAINS-1:0] == meet_req_at[meet_slot(first)],
            $sformatf("%s: REQ read %b, o_pwr_req %b in its first access cycle", what, data[NUM_DOMAINS-1:0],
                      meet_req_at[meet_slot(first)]));
  if (!meet_req_at[meet_slot(first)][tx]) seen_req[0] = 1'b1;
  else seen_req[1] = 1'b1;
  meet_note(meet_rise_cycle[tx] == occ_cycle + 4, $sformatf("%s: TX request rose %0d cycles after the occupancy",
                                                            what, meet_rise_cycle[tx] - occ_cycle));

  // ACK: the power-up takes 200 cycles and a random part of one, and the
  // synchronizer two more
  meet_read_at(meet_rise_cycle[tx] + 202 + offset, ADDR_PWR_STATUS, data);
  first = meet_rise_cycle[tx] + 203 + offset;
  wait_cycles(8);
  meet_note(data[8+:NUM_DOMAINS] == meet_ack_edge[meet_slot(first-1)],
            $sformatf("%s: ACK read %b, the first synchronizer flop held %b", what, data[8+:NUM_DOMAINS],
                      meet_ack_edge[meet_slot(first-1)]));
  ack_change = -1;
  for (longint c = meet_rise_cycle[tx] + 190; c < cyc; c++)
    if (ack_change < 0 && meet_ack_edge[meet_slot(c)][tx]) ack_change = c + 1;
  if (ack_change >= 0) ack_offsets[int'(first - ack_change)] = 1;
  $display("%s: ACK read %b in cycle %0d, synchronized rise in %0d", what, data[8+:NUM_DOMAINS], first, ack_change);
  clear_occ();
endtask

task automatic meet_est_err_frame(input int offset, inout bit [1:0] seen);
  longint frame;
  logic [31:0] earlier;
  logic [31:0] meeting;
  logic [31:0] after;
  string what;
  what = $sformatf("EST_ERR read set up %0d cycles after the frame sync", offset);
  frame = meet_next_frame_cycle();
  meet_read_at(frame - 200, ADDR_EST_ERR, earlier);
  meet_read_at(frame + offset, ADDR_EST_ERR, meeting);
  meet_read_at(frame + 200, ADDR_EST_ERR, after);
  meet_note(pair_frame_cycle == frame, $sformatf("%s: frame sync at %0d, expected %0d", what, pair_frame_cycle, frame));
  $display("%s: %0d earlier, %0d in the sweep, %0d after", what, $signed(earlier), $signed(meeting), $signed(after));
  if (earlier == after) return;
  meet_note(meeting == (offset <= 1 ? earlier : after), $sformatf("%s: read %0d, before %0d, after %0d", what,
                                                                  $signed(meeting), $signed(earlier), $signed(after)));
  seen[offset <= 1 ? 0 : 1] = 1'b1;
endtask

// A train of reads across the relock after a cyclic sleep
task automatic meet_phase_err_relock(inout int switched);
  logic [31:0] earlier;
  logic [31:0] after;
  logic [31:0] data;
  logic [31:0] values[$];
  real frame_ps;
  int changes;
  sleep_peek(ADDR_PHASE_ERR, earlier);
  sleep_wait_wake(40 * FRAME_CYCLES, "timed wake");
  reg_write(ADDR_CTRL, sleep_ctrl(1'b0, MODE_CYCLIC));
  // the relock is at the first frame start once the receive path is up, so
  // the train starts 60 cycles ahead of each frame start until sync is back
  while (rx_sync !== 1'b1) begin
    frame_ps = u_framer.frame0_ps + FRAME_PS * real'(u_framer.index_at($realtime + 100.0 * MAIN_PERIOD_PS) + 1);
    #(frame_ps - $realtime - 60.0 * MAIN_PERIOD_PS);
    values.delete();
    repeat (30) begin
      sleep_peek(ADDR_PHASE_ERR, data);
      values.push_back(data);
    end
  end
  wait_cycles(200);
  sleep_peek(ADDR_PHASE_ERR, after);
  changes = 0;
  foreach (values[i]) begin
    meet_note(values[i] == earlier || values[i] == after,
              $sformatf("PHASE_ERR read %0d across the relock, before %0d, after %0d", $signed(values[i]),
                        $signed(earlier), $signed(after)));
    if (i > 0 && values[i] != values[i-1]) changes++;
  end
  meet_note(changes <= 1 && values[values.size()-1] == after, $sformatf("PHASE_ERR changed %0d times across the relock",
                                                                         changes));
  $display("PHASE_ERR across the relock: %0d earlier, %0d after, %0d change in %0d reads", $signed(earlier),
           $signed(after), changes, values.size());
  if (changes == 1) switched++;
endtask

task automatic test_meet_status_read();
  bit [1:0] seen_state;
  bit [1:0] seen_req;
  bit [1:0] seen_err;
  int ack_offsets[int];
  int switched;
  longint base;
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400));
  reg_write(ADDR_THRESH_BASE, 32'd100);
  olt_allow(3'b001);
  seen_state = '0;
  seen_req = '0;
  for (int offset = -2; offset <= 2; offset++) meet_status_wake(offset, seen_state, seen_req, ack_offsets);
  for (int pass = 0; pass < 12 && !(ack_offsets.exists(-1) && ack_offsets.exists(0)); pass++)
    meet_status_wake(pass % 5 - 1, seen_state, seen_req, ack_offsets);
  meet_note(seen_state == 2'b11, "STATE reads did not straddle the change");
  meet_note(seen_req == 2'b11, "REQ reads did not straddle the change");
  meet_note(ack_offsets.exists(-1) && ack_offsets.exists(0), "ACK reads did not straddle the change");
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));

  // EST_ERR, with the ratio detuned so that the error moves every frame
  seen_err = '0;
  pair_detune_ratio(base);
  for (int pass = 0; pass < 24 && seen_err != 2'b11; pass++) meet_est_err_frame(pass % 4 - 1, seen_err);
  meet_note(seen_err == 2'b11, "EST_ERR reads did not straddle a change");

  // PHASE_ERR across two relocks, once the estimator has locked again
  reg_write(ADDR_T_LOWPOWER, 32'd8);
  reg_write(ADDR_T_LISTEN, 32'd4);
  olt_allow(3'b010);
  switched = 0;
  for (int pass = 0; pass < 2; pass++) begin
    port_wait_lock(4_000_000, "estimator lock");
    reg_write(ADDR_CTRL, sleep_ctrl(1'b1, MODE_CYCLIC));
    wait_state(ST_ASLEEP, 8 * FRAME_CYCLES, "cyclic entry");
    meet_phase_err_relock(switched);
  end
  meet_note(switched > 0, "PHASE_ERR never changed across a relock");
  if (meet_errors != "") tb_fail(meet_errors.substr(2, meet_errors.len() - 1));
endtask

// ---------------------------------------------------------------------------
// Timed wake and a wake cause in one cycle, in asleep and in watch-off. An
// interval of 0 frames gives an early-wake point below zero, so the core
// fires at the first tick after the arm lands, which is the first sleep-clock
// edge after the entry, and we predict its cycle from the edge before. The
// cycles from that edge to the engine's move to
// listen or watch-on are taken from a first interval without a cause. A
// cause reaches the engine two cycles after the occupancy at the port and
// one cycle after the forced flag. At the meeting the cause wins and the
// engine skips listen or watch-on; a cycle later it passes through them.

// Cycle in which the next sleep-clock edge will fall, from the last one and
// the oscillator's offset, with the main clock on time
function automatic longint meet_edge_cycle_ahead(input int ahead);
  real period_ps;
  real edge_ps;
  period_ps = 1.0e12 / (SLEEP_HZ_NOMINAL * (1.0 + 1.0e-6 * rbl_drift_osc_ppm(meet_sleep_ps)));
  edge_ps = meet_sleep_ps + period_ps;
  while (edge_ps < $realtime) edge_ps += period_ps;
  edge_ps += real'(ahead - 1) * period_ps;
  return cyc + longint'($floor((edge_ps - meet_clk_ps) / MAIN_PERIOD_PS));
endfunction

function automatic longint meet_next_edge_cycle();
  return meet_edge_cycle_ahead(1);
endfunction

task automatic meet_wait_low_edge(input psm_state_e low, input string what, output longint tick_edge);
  wait_state(low, 16 * FRAME_CYCLES, what);
  @(negedge clk);
  pair_path.delete();
  tick_edge = meet_next_edge_cycle();
endtask

task automatic meet_check_edge(input longint tick_edge, input psm_state_e low, input string what);
  check(meet_sleep_cycle == tick_edge, $sformatf("%s: sleep-clock edge in cycle %0d, predicted %0d", what,
                                                 meet_sleep_cycle, tick_edge));
  check(pair_path.size() == 0 || pair_path[0].cycle > tick_edge, $sformatf("%s: left %s before the sleep-clock edge",
                                                                         what, low.name()));
endtask

task automatic meet_timed_wake_mode(input int mode);
  psm_state_e low;
  psm_state_e woken;
  longint tick_edge;
  longint decide;
  int latency;
  string names[2];
  names = '{"traffic", "forced"};
  low = mode == MODE_CYCLIC ? ST_ASLEEP : ST_WATCH_OFF;
  woken = mode == MODE_CYCLIC ? ST_LISTEN : ST_WATCH_ON;
  reg_write(ADDR_CTRL, ctrl_value(1'b1, mode));

  // the timed wake alone
  meet_wait_low_edge(low, "first interval", tick_edge);
  wait_state(woken, 40_000, "timed wake");
  @(negedge clk);
  meet_check_edge(tick_edge, low, "first interval");
  $display("first interval: sleep edge at %0d, path %s", tick_edge, pair_path_text(4));
  latency = int'(pair_path[0].cycle - tick_edge);
  metric($sformatf("timed_wake_%s_cycles_from_edge", woken.name()), $sformatf("%0d", latency));
  check(latency >= 3 && latency <= 8,
        $sformatf("%s %0d cycles after the first sleep-clock edge", woken.name(), latency));

  for (int cause = 0; cause < 2; cause++) begin
    for (int offset = -1; offset <= 1; offset++) begin
      logic [31:0] data;
      logic [31:0] wakes;
      int index;
      string what;
      string want;
      what = $sformatf("%s, %s at offset %0d", low.name(), names[cause], offset);
      index = cause == 0 ? CNT_WAKE_TRAFFIC : CNT_WAKE_FORCED;
      counter_read(index, wakes);
      meet_wait_low_edge(low, what, tick_edge);
      decide = tick_edge + latency - 1;
      if (cause == 0) pair_occ_at(decide - 2 + offset, 200);
      else meet_forced_at(decide - 1 + offset);
      wait_cycles(decide + 10 - cyc);
      clear_occ();
      meet_check_edge(tick_edge, low, what);
      if (offset > 0) want = $sformatf("%s@%0d ST_ACTIVE_HELD@%0d", woken.name(), decide + 1, decide + 2);
      else want = $sformatf("ST_ACTIVE_HELD@%0d", decide + 1 + offset);
      pair_check_path(want, offset > 0 ? 2 : 1, what);
      expect_counter(index, longint'(wakes) + 1, {what, ": wakes"});
      reg_read(ADDR_CAUSE, data);
      check(data[2:0] == (cause == 0 ? CAUSE_TRAFFIC : CAUSE_FORCED), $sformatf("%s: CAUSE %0d", what, data[2:0]));
    end
  end
  reg_write(ADDR_CTRL, ctrl_value(1'b0, mode));
  wait_state(ST_ACTIVE_FREE, 16 * FRAME_CYCLES, "active-free at the end");
endtask

task automatic test_meet_timed_wake_cause();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(0));
  sleep_model_frames();
  reg_write(ADDR_T_LISTEN, 32'd2);
  reg_write(ADDR_T_SLEEP, 32'd0);
  reg_write(ADDR_THRESH_BASE, 32'd100);
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  olt_allow(3'b110);
  port_wait_lock(4_000_000, "estimator lock");
  meet_timed_wake_mode(MODE_CYCLIC);
  reg_write(ADDR_T_LOWPOWER, 32'd1000);
  meet_timed_wake_mode(MODE_WATCH);
endtask

// ---------------------------------------------------------------------------
// A power-down timeout in the cycle the wanted level flips. The highest TX
// domain is held in its power-down in doze. Its timeout is decided TIMEOUT
// cycles after the request change shows on o_pwr_req, and the fault pulses a
// cycle later. A traffic wake flips the wanted level in the cycle the state
// shows active-held, three cycles after the occupancy, and the request
// changes a cycle after the flip. A cycle before the timeout the flip is a
// reversal, which reloads the timeout, so nothing is counted. At the meeting
// and a cycle later the timeout is counted and the request rises as a new
// transition.

task automatic test_meet_timeout_flip();
  int domain;
  domain = NUM_DOMAINS - 1;
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400));
  reg_write(ADDR_TIMEOUT_BASE + 12'(4 * domain), 32'd3000);
  reg_write(ADDR_THRESH_BASE, 32'd100);
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  olt_allow(3'b001);
  for (int offset = -1; offset <= 1; offset++) begin
    longint expiry;
    longint fall_cycle;
    longint decide;
    logic [31:0] timeouts;
    logic [31:0] data;
    string what;
    what = $sformatf("wanted level flipped at timeout offset %0d", offset);
    reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
    wait_state(ST_ACTIVE_FREE, 4 * FRAME_CYCLES, "active-free");
    wait_pwr_settled(40_000);
    reg_write(ADDR_PWR_FAULT, 32'hFF);
    counter_read(CNT_PWR_TIMEOUT, timeouts);
    u_pmu.set_stuck(domain, 1'b0, 1'b1);
    pair_enter_doze_aware(expiry);
    @(posedge clk iff pwr_req[domain] === 1'b0);
    fall_cycle = cyc - 1;

    // the model places a timeout only within a window of cycles
    rbl_psm_model_irq_unknown(model, IRQ_PWR_FAULT);
    rbl_psm_model_counter_unknown(model, CNT_PWR_TIMEOUT);
    decide = fall_cycle + 3000;
    pair_occ_at(decide - 3 + offset, 200);
    wait_cycles(decide + 200 - cyc);
    u_pmu.set_stuck(domain, 1'b0, 1'b0);
    clear_occ();
    check(meet_rise_cycle[domain] == decide + offset + 1,
          $sformatf("%s: request rose %0d cycles after the timeout decision", what, meet_rise_cycle[domain] - decide));
    wait_cycles(20);
    pair_access_at(cyc + 5, 1'b0, ADDR_PWR_FAULT, 32'h0, data);
    $display("%s: request rose %0d cycles after the timeout decision, PWR_FAULT 0x%02h", what,
             meet_rise_cycle[domain] - decide, data[7:0]);
    check(data[domain] == (offset >= 0), $sformatf("%s: PWR_FAULT bit %0d is %0b", what, domain, data[domain]));
    pair_access_at(cyc + 5, 1'b0, ADDR_COUNTER_BASE + 12'(4 * CNT_PWR_TIMEOUT), 32'h0, data);
    check(data == timeouts + (offset >= 0 ? 1 : 0), $sformatf("%s: %0d timeouts counted", what, data - timeouts));
    wait_pwr_settled(40_000);
    check(pwr_ack[domain] === 1'b1, {what, ": domain back up"});
    reg_write(ADDR_PWR_FAULT, 32'hFF);
  end
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
  wait_pwr_settled(40_000);
  reg_write(ADDR_PWR_FAULT, 32'hFF);
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// A dropped acknowledgment in the cycle the walk lowers that domain. On doze
// entry the walk lowers the highest TX domain first, deciding in the first
// cycle of doze, so its request shows low a cycle later, in R. A drop at the
// port in cycle c reaches the sequencer through two flops in c + 2. At the
// meeting (c + 2 = R - 1) and a cycle earlier the drop is counted and the
// fall goes ahead. A cycle later the request is already low, so the falling
// acknowledgment ends the power-down and nothing is counted.

task automatic test_meet_drop_at_lower();
  int domain;
  domain = NUM_DOMAINS - 1;
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400));
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  olt_allow(3'b001);
  for (int offset = -1; offset <= 1; offset++) begin
    longint expiry;
    longint lower;
    logic [31:0] drops;
    logic [31:0] data;
    string what;
    what = $sformatf("acknowledgment dropped at lowering offset %0d", offset);
    reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
    wait_state(ST_ACTIVE_FREE, 4 * FRAME_CYCLES, "active-free");
    wait_pwr_settled(40_000);
    reg_write(ADDR_PWR_FAULT, 32'hFF);
    counter_read(CNT_PWR_DROP, drops);
    pair_enter_doze_aware(expiry);
    rbl_psm_model_irq_unknown(model, IRQ_PWR_FAULT);
    rbl_psm_model_counter_unknown(model, CNT_PWR_DROP);
    lower = expiry + 2;
    wait_cycles(lower - 3 + offset - cyc);
    @(negedge clk);
    u_pmu.drop_ack(domain);
    wait_cycles(lower + 20 - cyc);
    pair_check_frame(expiry);
    check(meet_fall_cycle[domain] == lower, $sformatf("%s: request fell %0d cycles after doze entry", what,
                                                      meet_fall_cycle[domain] - expiry - 1));
    pair_access_at(cyc + 5, 1'b0, ADDR_PWR_FAULT, 32'h0, data);
    $display("%s: PWR_FAULT 0x%02h", what, data[7:0]);
    check(data[domain] == (offset <= 0), $sformatf("%s: PWR_FAULT bit %0d is %0b", what, domain, data[domain]));
    pair_access_at(cyc + 5, 1'b0, ADDR_COUNTER_BASE + 12'(4 * CNT_PWR_DROP), 32'h0, data);
    check(data == drops + (offset <= 0 ? 1 : 0), $sformatf("%s: %0d drops counted", what, data - drops));
    wait_pwr_settled(40_000);
    check(pwr_req[domain] === 1'b0 && pwr_ack[domain] === 1'b0, {what, ": domain down in doze"});
  end
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
  wait_pwr_settled(40_000);
  reg_write(ADDR_PWR_FAULT, 32'hFF);
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// An acknowledgment in the cycle the PLOAM engine takes a resend. The first
// doze request and its resend go unanswered by the OLT model, and the resend
// waits on the stalled port. Ready is raised so the resend is taken in cycle
// t, and an acknowledgment at the OLT port acts a cycle after it. Whether it
// acts before, in or after t, the request is acknowledged once and nothing
// further is sent, retried or failed.

task automatic test_meet_ack_at_resend();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400), .retry_interval(1), .retry_limit(3));
  olt_allow(3'b001);
  for (int offset = -1; offset <= 1; offset++) begin
    longint take;
    int unsigned sent;
    logic [31:0] retries;
    logic [31:0] mismatches;
    logic [31:0] failures;
    string what;
    what = $sformatf("acknowledgment at resend offset %0d", offset);
    reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
    wait_state(ST_ACTIVE_FREE, 4 * FRAME_CYCLES, "active-free");
    wait_pwr_settled(40_000);
    while (!u_olt.quiet()) @(posedge clk);
    wait_cycles(2000);
    counter_read(CNT_REQ_RETRY, retries);
    counter_read(CNT_ACK_MISMATCH, mismatches);
    counter_read(CNT_REQ_FAIL, failures);
    sent = u_olt.sent_count[REQ_DOZE];
    u_olt.ignore_next[REQ_DOZE] = 2;
    reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
    while (u_olt.sent_count[REQ_DOZE] != sent + 1) @(u_olt.request_sent);
    @(negedge clk);
    u_olt.ready_percent = 0;
    wait (req_valid !== 1'b1);
    wait (req_valid === 1'b1 && req_type == REQ_DOZE);
    wait_cycles(20);

    take = cyc + 20;
    fork
      begin
        wait_cycles(take - 1 - cyc);
        @(negedge clk);
        u_olt.ready_percent = 100;
      end
      pair_event_at(take - 1 + offset, OLT_ACK, REQ_DOZE);
    join
    wait_cycles(take + 10 - cyc);
    check(meet_req_taken_cycle == take, $sformatf("%s: resend taken in %0d, aimed at %0d", what, meet_req_taken_cycle,
                                                  take));
    wait_state(ST_DOZE, 2 * FRAME_CYCLES, {what, ": doze"});
    wait_cycles(4 * FRAME_CYCLES);
    check(u_olt.sent_count[REQ_DOZE] == sent + 2, $sformatf("%s: %0d doze requests sent", what,
                                                            u_olt.sent_count[REQ_DOZE] - sent));
    expect_counter(CNT_REQ_RETRY, longint'(retries) + 1, {what, ": retries"});
    expect_counter(CNT_ACK_MISMATCH, longint'(mismatches), {what, ": mismatched acknowledgments"});
    expect_counter(CNT_REQ_FAIL, longint'(failures), {what, ": failures"});
    check(state == ST_DOZE, $sformatf("%s: in %s, not doze", what, state.name()));
    u_olt.ignore_next[REQ_DOZE] = 0;
  end
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// Receiver sync against the TX walk. The framer drops sync at the port in the
// cycle after force_loss is set, and the TX requests are ANDed with sync
// registered once at the output flop, so a TX request is low from two cycles
// after sync falls at the port. First sync falls around the cycle a traffic
// wake from doze raises the lowest TX domain: the request rises in R when
// sync is still high at the port in R - 1, and never rises when it fell
// earlier. Then sync returns while every TX domain is still powering down:
// the lowest reverses up two cycles after sync returns at the port, and a
// higher one waits until the one below it has settled.

task automatic meet_sync_fall_at(input longint sync_low);
  wait_cycles(sync_low - 1 - cyc);
  @(negedge clk);
  u_framer.force_loss = 1'b1;
endtask

task automatic meet_sync_rise_round(input int offset);
  longint expiry;
  longint occ_cycle;
  longint raise;
  longint sync_low;
  logic [31:0] data;
  int tx;
  string what;
  tx = meet_tx_lowest();
  what = offset > 50 ? "sync lost with the TX domain in flight up" :
      $sformatf("sync lost at raise offset %0d", offset);
  pair_enter_doze_aware(expiry);
  wait_state(ST_DOZE, 2 * FRAME_CYCLES, "doze");
  wait_pwr_settled(40_000);
  occ_cycle = cyc + 10;
  raise = occ_cycle + 4;
  sync_low = raise - 2 + offset;
  $display("%s: traffic at %0d, sync low at the port from %0d", what, occ_cycle, sync_low);
  fork
    pair_occ_at(occ_cycle, 200);
    meet_sync_fall_at(sync_low);
  join
  wait_cycles(sync_low + 20 - cyc);
  if (offset <= 0)
    check(meet_rise_cycle[tx] < occ_cycle, $sformatf("%s: TX request rose in %0d with sync low at the port from %0d",
                                                     what, meet_rise_cycle[tx], sync_low));
  else
    check(meet_rise_cycle[tx] == raise && meet_fall_cycle[tx] == sync_low + 2,
          $sformatf("%s: TX request high from %0d to %0d, expected from %0d to %0d", what, meet_rise_cycle[tx],
                    meet_fall_cycle[tx] - 1, raise, sync_low + 1));
  for (int d = 0; d < NUM_DOMAINS; d++)
    if (DOMAIN_KIND[d] == DK_TX) check(pwr_req[d] === 1'b0, $sformatf("%s: TX domain %0d requested", what, d));
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
  wait_cycles(3000);
  u_framer.force_loss = 1'b0;
  clear_occ();
  wait_sync(4 * FRAME_CYCLES);
  wait_pwr_settled(100_000);
  check((pwr_ack & GRANT_TX_MASK) == GRANT_TX_MASK, {what, ": transmitter up after sync returned"});
  reg_read(ADDR_PWR_FAULT, data);
  check(data == 0, $sformatf("%s: PWR_FAULT 0x%02h", what, data[7:0]));
endtask

task automatic meet_sync_back_round();
  longint frame;
  longint sync_low;
  int tx;
  int unsigned slow;
  logic [31:0] data;
  tx = meet_tx_lowest();
  slow = 30_000;
  for (int d = 0; d < NUM_DOMAINS; d++)
    if (DOMAIN_KIND[d] == DK_TX) begin
      u_pmu.set_times(d, 200, slow);
      reg_write(ADDR_TIMEOUT_BASE + 12'(4 * d), 32'(3 * slow));
    end
  wait_pwr_settled(40_000);
  wait_frame(20);
  frame = pair_frame_cycle + FRAME_CYCLES;
  sync_low = frame - 2300;
  meet_sync_fall_at(sync_low);
  wait_cycles(frame - 2101 - cyc);
  @(negedge clk);
  u_framer.force_loss = 1'b0;
  wait_cycles(frame + 10 - cyc);
  check(pair_frame_cycle == frame && rx_sync === 1'b1, $sformatf("sync back at the frame sync in %0d (frame %0d)",
                                                                 pair_frame_cycle, frame));
  for (int d = 0; d < NUM_DOMAINS; d++)
    if (DOMAIN_KIND[d] == DK_TX) begin
      check(meet_fall_cycle[d] == sync_low + 2, $sformatf("TX domain %0d fell %0d cycles after sync at the port", d,
                                                          meet_fall_cycle[d] - sync_low));
      check(u_pmu.busy[d], $sformatf("TX domain %0d no longer powering down when sync returned", d));
    end
  check(meet_rise_cycle[tx] == frame + 2, $sformatf("lowest TX domain reversed %0d cycles after sync returned",
                                                    meet_rise_cycle[tx] - frame));
  for (int d = tx + 1; d < NUM_DOMAINS; d++)
    check(pwr_req[d] === 1'b0, $sformatf("TX domain %0d rose with %0d", d, tx));
  wait_pwr_settled(4 * slow);
  for (int d = tx + 1; d < NUM_DOMAINS; d++)
    check(meet_rise_cycle[d] > meet_rise_cycle[d-1], $sformatf("TX domain %0d rose before %0d", d, d - 1));
  check((pwr_ack & GRANT_TX_MASK) == GRANT_TX_MASK, "transmitter up after sync returned");
  reg_read(ADDR_PWR_FAULT, data);
  check(data == 0, $sformatf("sync back in a power-down: PWR_FAULT 0x%02h", data[7:0]));
  for (int d = 0; d < NUM_DOMAINS; d++)
    if (DOMAIN_KIND[d] == DK_TX) begin
      u_pmu.set_times(d, 200, 120);
      reg_write(ADDR_TIMEOUT_BASE + 12'(4 * d), 32'd20_000);
    end
endtask

task automatic test_meet_sync_tx();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400));
  reg_write(ADDR_THRESH_BASE, 32'd100);
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  olt_allow(3'b001);
  for (int offset = -1; offset <= 2; offset++) meet_sync_rise_round(offset);
  meet_sync_rise_round(100);
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
  wait_state(ST_ACTIVE_FREE, 4 * FRAME_CYCLES, "active-free");
  meet_sync_back_round();
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// Transmitter demand while transmission is not allowed. A record accepted in
// asleep or watch-off has its turn-on and start there. From the turn-on to
// the start STATUS must read DEMAND low and BURST high, no TX request may
// rise, and the record is missed with reason state at its start. The grant
// model judges every STATUS read as well.

task automatic meet_demand_round(input int mode, input string what);
  psm_state_e low;
  logic [TAG_W-1:0] tag;
  logic [TIME_W-1:0] start;
  logic [TIME_W-1:0] turn_on;
  logic [31:0] data;
  int lead;
  int reads;
  int raised;
  low = grant_low_of(mode);
  grant_full_power();
  wait_state(ST_ACTIVE_FREE, 400_000, {what, ": active-free before the mode"});
  reg_write(ADDR_CTRL, ctrl_value(1'b1, mode));
  wait_state(low, 8 * FRAME_CYCLES, {what, ": receiver-off state"});
  wait_pwr_settled(40_000);
  @(negedge clk);
  raised = meet_tx_raised_off;

  tag = grant_new_tag();
  lead = grant_warmup() + grant_guard() + 10_000;
  grant_send_lead(lead, 500, tag);
  grant_expect_lead(tag, lead);
  start = grant_start_of(tag);
  turn_on = start - 32'(grant_warmup() + grant_guard());
  grant_wait_time(turn_on + 32'd4);
  reads = 0;
  while (signed'(start - 32'd40 - local_time) > 0) begin
    grant_status_check();
    grant_read_status(data);
    check(!data[14], $sformatf("%s: DEMAND read 1 %0d cycles after the turn-on", what, signed'(local_time - turn_on)));
    check(data[13], $sformatf("%s: BURST read 0 %0d cycles after the turn-on", what, signed'(local_time - turn_on)));
    reads++;
    grant_pause(2000);
  end
  check(state == low, $sformatf("%s: stimulus: left %s before the start", what, low.name()));
  grant_expect_start_miss(tag, start, MISS_STATE, what);
  check(meet_tx_raised_off == raised, $sformatf("%s: %0d TX requests raised in %s", what, meet_tx_raised_off - raised,
                                                low.name()));
  check(grant_tx_req_count() == 0, {what, ": TX requested in a receiver-off state"});
  metric($sformatf("%s_status_reads", low.name()), $sformatf("%0d", reads));
  grant_drain();
endtask

task automatic test_meet_demand_not_allowed();
  grant_bring_up(.t_hold(0), .t_aware(1), .t_lowpower(3), .guard(20_000));
  grant_sleep_timers();
  grant_wait_lock();
  meet_demand_round(1, "asleep");
  meet_demand_round(2, "watch-off");
  grant_full_power();
  grant_finish();
endtask

// ---------------------------------------------------------------------------
// GAP written while demand bridges the time to the next record, to the
// cycle. Demand from a record lasts until its end minus 1, and after that
// the bridge to the next turn-on is decided against GAP, which reaches the
// decision in the third cycle after the write's access cycle. The TX request
// follows the demand a cycle later. With the old GAP bridging and the new one
// not, demand is low from max(end, W + 3) for a write with access cycle W,
// where end is the cycle whose local time is the end of the burst ahead, and
// the request falls a cycle later. That formula holds only while the new GAP
// no longer covers the distance left to the next turn-on, which the offsets
// used here keep true.

task automatic meet_gap_round(input int offset, input string what);
  logic [TIME_W-1:0] start_ahead;
  logic [TIME_W-1:0] end_ahead;
  logic [TIME_W-1:0] start_next;
  logic [TAG_W-1:0] tag_ahead;
  logic [TAG_W-1:0] tag_next;
  logic [31:0] data;
  longint end_cycle;
  longint write_cycle;
  longint decide;
  longint fall_before;
  reg_write(ADDR_GAP, 32'd2000);
  wait_cycles(8);
  tag_ahead = grant_new_tag();
  tag_next = grant_new_tag();
  @(negedge clk);
  start_ahead = local_time + 32'(grant_warmup() + grant_guard() + 1000);
  end_ahead = start_ahead + 32'd6000;
  start_next = end_ahead + 32'(1500 + grant_guard() + grant_warmup());
  grant_send(start_ahead, 17'd6000, 1'b0, tag_ahead);
  grant_send(start_next, 17'd500, 1'b0, tag_next);
  grant_wait_time(start_ahead);
  fall_before = gm_tx_fall_cycle;
  end_cycle = cyc + longint'(signed'(end_ahead - local_time));
  write_cycle = end_cycle - 3 + offset;
  decide = end_cycle > write_cycle + 3 ? end_cycle : write_cycle + 3;

  // DEMAND in the last cycle of the burst, where no write is near, and in the
  // cycle the new GAP decides
  pair_write_at(write_cycle, ADDR_GAP, 32'd1000);
  if (write_cycle < end_cycle - 8) begin
    meet_read_at(end_cycle - 2, ADDR_STATUS, data);
    meet_note(data[14], $sformatf("%s: DEMAND read 0 in the last cycle of the burst", what));
  end
  meet_read_at(write_cycle < end_cycle - 8 ? end_cycle + 2 : decide - 1, ADDR_STATUS, data);
  meet_note(!data[14], $sformatf("%s: DEMAND read 1 %0d cycles after the end, where the new GAP decides", what,
                                 pair_setup_cycle + 1 - end_cycle));
  wait_cycles(decide + 40 - cyc);
  $display("%s: GAP written %0d cycles from the end, TX request fell %0d cycles from it", what, write_cycle - end_cycle,
           gm_tx_fall_cycle - end_cycle);
  meet_note(gm_tx_fall_cycle > fall_before && gm_tx_fall_cycle == decide + 1,
            $sformatf("%s: TX request fell %0d cycles from the end, expected %0d", what, gm_tx_fall_cycle - end_cycle,
                      decide + 1 - end_cycle));
  grant_expect_outcome(tag_ahead, GM_SERVED, {what, ": burst ahead"});
  grant_expect_outcome(tag_next, GM_SERVED, {what, ": next record"});
  grant_drain();
  grant_wait_tx(1'b0, 40_000, {what, ": transmitter off again"});
endtask

task automatic test_meet_gap_cycle();
  grant_bring_up(.t_hold(1), .t_aware(1), .t_lowpower(40), .gap(2000));
  grant_enter(0, ST_DOZE);
  grant_wait_tx(1'b0, 40_000, "doze");
  meet_gap_round(-200, "GAP lowered long before the end");
  for (int offset = -2; offset <= 5; offset++) meet_gap_round(offset, $sformatf("GAP lowered at offset %0d", offset));
  grant_full_power();
  grant_finish();
  if (meet_errors != "") tb_fail(meet_errors.substr(2, meet_errors.len() - 1));
endtask

// ---------------------------------------------------------------------------
// A grant accepted in the cycle the engine would enter watch-off from
// watch-aware. As for asleep, a first pass measures where the entry falls
// after the frame sync that ends the aware timer, and later passes aim an
// acceptance at the entry cycle E and at E - 1. Accepted in E the entry
// stands and the record is missed with reason state at its start; accepted
// in E - 1 the record holds the engine in watch-aware until it is served.

task automatic meet_watch_measure(output int frames, output int edges, output longint delta);
  int frame_count = 0;
  int edge_count = 0;
  int edges_seen;
  wait_state(ST_WATCH_AWARE, 16 * FRAME_CYCLES, "watch-aware");
  @(negedge clk);
  edges_seen = grant_sleep_edges;
  while (state == ST_WATCH_AWARE) begin
    @(negedge clk);
    if (frame_sync === 1'b1) begin
      frame_count++;
      edge_count = 0;
    end
    if (grant_sleep_edges != edges_seen) begin
      edge_count++;
      edges_seen = grant_sleep_edges;
    end
  end
  check(state == ST_WATCH_OFF, $sformatf("left watch-aware for %s", state.name()));
  frames = frame_count;
  edges = edge_count;
  delta = cyc - grant_sleep_edge_cycle;
endtask

task automatic meet_watch_aim(input int frames, input int edges, input longint delta, input int before_entry,
                              output logic [TAG_W-1:0] tag, output longint entry_due);
  longint target;
  int frame_count = 0;
  int edge_count = 0;
  int edges_seen;
  wait_state(ST_WATCH_AWARE, 16 * FRAME_CYCLES, "watch-aware");
  @(negedge clk);
  edges_seen = grant_sleep_edges;
  while (frame_count < frames || edge_count < edges) begin
    @(negedge clk);
    check(state == ST_WATCH_AWARE, {"stimulus: left watch-aware before the aimed cycle, in ", state.name()});
    if (frame_sync === 1'b1) begin
      frame_count++;
      edge_count = 0;
    end
    if (grant_sleep_edges != edges_seen) begin
      if (frame_count == frames) edge_count++;
      edges_seen = grant_sleep_edges;
    end
  end
  entry_due = grant_sleep_edge_cycle + delta;
  target = entry_due - before_entry;
  check(target - 1 >= cyc, "stimulus: aimed acceptance already past");
  while (cyc < target - 1) @(negedge clk);
  tag = grant_new_tag();
  grant_send(local_time + 32'd1 + 32'(grant_warmup() + grant_guard() + 2000), 17'd500, 1'b0, tag);
  grant_wait_accept(tag);
  check(gm_accept_cycle == target, $sformatf("stimulus: record accepted %0d cycles from the aimed cycle",
                                             gm_accept_cycle - target));
endtask

task automatic meet_watch_restart();
  grant_full_power();
  wait_state(ST_ACTIVE_FREE, 400_000, "active-free before watchful sleep");
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 2));
endtask

task automatic test_meet_watch_off_accept();
  int frames;
  int edges;
  longint delta;
  logic [TAG_W-1:0] tag;
  longint entry_due;
  longint end_cycle;
  grant_bring_up(.t_hold(0), .t_aware(1), .t_lowpower(40));
  grant_sleep_timers();
  grant_wait_lock();
  meet_watch_restart();
  meet_watch_measure(frames, edges, delta);
  check(edges >= 1 && delta >= 3, $sformatf("stimulus: entry %0d cycles after sleep-clock edge %0d", delta, edges));
  metric("entry_after_sleep_edge", $sformatf("%0d", delta));

  // accepted in the entry cycle: the entry stands and the record meets watch-off
  meet_watch_restart();
  meet_watch_aim(frames, edges, delta, 0, tag, entry_due);
  check(gm_entered[ST_WATCH_OFF] == entry_due,
        $sformatf("stimulus: watch-off entered %0d cycles from the measured cycle",
                  gm_entered[ST_WATCH_OFF] - entry_due));
  grant_expect_start_miss(tag, grant_start_of(tag), MISS_STATE, "record accepted in the cycle watch-off is entered");

  // accepted one cycle earlier: the hold covers the acceptance cycle
  meet_watch_restart();
  meet_watch_aim(frames, edges, delta, 1, tag, entry_due);
  end_cycle = gm_accept_cycle + grant_warmup() + grant_guard() + 2000 + 500;
  @(negedge clk);
  check(state == ST_WATCH_AWARE, $sformatf("%s entered with a record accepted in the deciding cycle", state.name()));
  grant_expect_outcome(tag, GM_SERVED, "record accepted in the cycle before watch-off entry");
  wait_state(ST_WATCH_OFF, 8 * FRAME_CYCLES, "watch-off after the record");
  @(negedge clk);
  check(gm_entered[ST_WATCH_OFF] > end_cycle, $sformatf("watch-off entered %0d cycles before the record ended",
                                                        end_cycle - gm_entered[ST_WATCH_OFF]));
  grant_full_power();
  grant_finish();
endtask

// ---------------------------------------------------------------------------
// Frame strobe rules. There is one strobe per frame. At a relock a frame
// sync within half a frame after a flywheel strobe joins that strobe's frame,
// and a flywheel strobe due within half a frame after a frame sync is
// dropped. The listen timer counts T_LISTEN strobes from the timed wake, so
// the engine leaves listen at the strobe we count from the ports: each
// predicted frame start while out of sync, then each frame sync two cycles
// on, less a frame sync that joins the predicted start before it. The
// oscillator runs 100 ppm fast or slow during the interval, so the
// prediction is early or late by about 120 cycles at the relock and both
// orders are met. Snapshot loads that cross a frame boundary are met by
// running the main clock far off while the receiver is off. Fast, the frame
// timer runs ahead and some loads jump back across a boundary; slow, it lags
// and some loads jump forward across one. At 30 % a load moves the timer by
// about 23,000 cycles, so about a third of the loads cross, and every jump
// stays within half a frame. Every predicted frame start must then carry the
// superframe count after the one before.

task automatic meet_relock_round(input real osc_ppm, input int listen, input string what);
  longint wake;
  longint strobes[$];
  longint last_pred;
  longint want;
  longint exit_cycle;
  wait_state(ST_ASLEEP, 16 * FRAME_CYCLES, {what, ": cyclic entry"});
  u_osc.set_offset_ppm(osc_ppm);
  meet_pred_cycle.delete();
  meet_pred_sfc.delete();
  meet_pred_ps.delete();
  meet_sync_cycle.delete();
  meet_pred_collect = 1'b1;
  wait_state(ST_LISTEN, 40 * FRAME_CYCLES, {what, ": timed wake"});
  @(negedge clk);
  wake = gm_entered[ST_LISTEN];
  wait_state(ST_SLEEP_AWARE, longint'(listen + 4) * FRAME_CYCLES, {what, ": end of listen"});
  @(negedge clk);
  exit_cycle = gm_entered[ST_SLEEP_AWARE];
  meet_pred_collect = 1'b0;
  u_osc.set_offset_ppm(0.0);

  last_pred = -1;
  foreach (meet_pred_cycle[i])
    if (meet_pred_cycle[i] >= wake) begin
      strobes.push_back(meet_pred_cycle[i]);
      last_pred = meet_pred_cycle[i];
    end
  foreach (meet_sync_cycle[i])
    if (meet_sync_cycle[i] >= wake && !(last_pred >= 0 && meet_sync_cycle[i] - last_pred < FRAME_CYCLES / 2 &&
                                        meet_sync_cycle[i] > last_pred))
      strobes.push_back(meet_sync_cycle[i] + 2);
  strobes.sort();
  check(strobes.size() >= listen, $sformatf("%s: %0d strobes seen in listen", what, strobes.size()));
  want = strobes[listen-1] + 1;
  $display({"%s: timed wake at %0d, last predicted start %0d, first frame sync %0d, listen left at %0d, ",
            "the %0d-th strobe gives %0d"},
           what, wake, last_pred, meet_sync_cycle.size() > 0 ? meet_sync_cycle[0] : -1, exit_cycle, listen, want);
  meet_note(exit_cycle >= want - 2 && exit_cycle <= want + 2,
            $sformatf("%s: listen left %0d cycles from the %0d-th frame strobe after the timed wake (%s the relock)",
                      what, exit_cycle - want, listen, last_pred >= 0 && meet_sync_cycle.size() > 0 &&
                      meet_sync_cycle[0] > last_pred ? "predicted start before" : "frame sync before"));
endtask

task automatic meet_snapshot_round(input real main_ppm, input string what);
  int frames;
  int jumps;
  frames = 80;
  wait_state(ST_ASLEEP, 16 * FRAME_CYCLES, {what, ": cyclic entry"});
  meet_pred_cycle.delete();
  meet_pred_sfc.delete();
  meet_pred_ps.delete();
  meet_pred_collect = 1'b1;
  main_ppm_oos = main_ppm;
  wait_state(ST_LISTEN, longint'(2 * frames) * FRAME_CYCLES, {what, ": timed wake"});
  wait_sync(4 * FRAME_CYCLES);
  meet_pred_collect = 1'b0;
  main_ppm_oos = 0.0;
  jumps = 0;
  for (int i = 1; i < meet_pred_sfc.size(); i++)
    if (meet_pred_sfc[i] != meet_pred_sfc[i-1] + 1) begin
      jumps++;
      meet_note(1'b0, $sformatf("%s: predicted frame start at %0d carries SFC %0d after %0d", what, meet_pred_cycle[i],
                                meet_pred_sfc[i], meet_pred_sfc[i-1]));
    end
  $display("%s: %0d predicted frame starts, %0d out of order", what, meet_pred_sfc.size(), jumps);
  meet_note(meet_pred_sfc.size() >= frames - 4, $sformatf("%s: %0d predicted frame starts in %0d frames", what,
                                                         meet_pred_sfc.size(), frames));
endtask

task automatic meet_strobe_start(input int frames);
  max_cycles = 100_000_000;
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(frames));
  sleep_model_frames();
  reg_write(ADDR_T_LISTEN, 32'd4);
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  olt_allow(3'b010);
  port_wait_lock(4_000_000, "estimator lock");
  reg_write(ADDR_CTRL, ctrl_value(1'b1, MODE_CYCLIC));
endtask

task automatic test_meet_strobe_relock();
  meet_strobe_start(16);
  meet_relock_round(100.0, 4, "prediction early");
  meet_relock_round(-100.0, 4, "prediction late");
  meet_relock_round(0.0, 4, "prediction on time");
  reg_write(ADDR_CTRL, ctrl_value(1'b0, MODE_CYCLIC));
  if (meet_errors != "") tb_fail(meet_errors.substr(2, meet_errors.len() - 1));
endtask

task automatic test_meet_snapshot_crossing();
  meet_strobe_start(80);
  meet_snapshot_round(300_000.0, "main clock 30 % fast");
  meet_snapshot_round(-300_000.0, "main clock 30 % slow");
  meet_snapshot_round(50_000.0, "main clock 5 % fast");
  meet_snapshot_round(-50_000.0, "main clock 5 % slow");
  reg_write(ADDR_CTRL, ctrl_value(1'b0, MODE_CYCLIC));
  if (meet_errors != "") tb_fail(meet_errors.substr(2, meet_errors.len() - 1));
endtask

// ---------------------------------------------------------------------------
// A snapshot taken in the sleep-clock edges before the core sees the main
// flag fall. A short main reset in asleep, a hundred cycles after a sleep
// edge, lets the core take at most two more edges before it sees the flag
// low. The core publishes a snapshot every 4 ticks, so six passes, each
// resetting one tick later after the entry, meet a snapshot in those edges.
// Such a snapshot is dropped on both sides, so nothing may make the
// prediction valid after the reset before the framer is back in sync, and
// the next sleep wakes on time with its phase in target.

task automatic meet_snapshot_reset_settings();
  reg_write(ADDR_T_LISTEN, 32'd4);
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  olt_allow(3'b010);
  port_wait_lock(4_000_000, "estimator lock");
endtask

task automatic test_meet_snapshot_reset();
  sleep_set_osc(-60.0, 0.0);
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(40));
  sleep_model_frames();
  for (int pass = 0; pass < 6; pass++) begin
    string what;
    what = $sformatf("main reset %0d ticks into asleep", 40 + pass);
    meet_snapshot_reset_settings();
    reg_write(ADDR_CTRL, ctrl_value(1'b1, MODE_CYCLIC));
    wait_state(ST_ASLEEP, 16 * FRAME_CYCLES, {what, ": cyclic entry"});
    sleep_slow_ticks(40 + pass);
    check(state == ST_ASLEEP && pred_valid === 1'b1, {what, ": asleep with the prediction valid"});
    wait_cycles(100);
    main_reset(100);
    meet_pred_valid_seen = -1;
    meet_pred_watch = 1'b1;
    configure(.t_hold(0), .t_aware(1), .t_lowpower(40));
    meet_pred_watch = 1'b0;
    $display("%s: prediction valid again at %0d, framer in sync at %0d", what, meet_pred_valid_seen,
             grant_sync_rise_cycle);
    check(meet_pred_valid_seen < 0 || meet_pred_valid_seen >= grant_sync_rise_cycle,
          $sformatf("%s: prediction valid at %0d, before the framer was back in sync at %0d", what,
                    meet_pred_valid_seen, grant_sync_rise_cycle));
  end

  // a checked sleep after the resets
  meet_snapshot_reset_settings();
  sleep_intervals = 0;
  sleep_enter(MODE_CYCLIC, 16 * FRAME_CYCLES, "cyclic entry after the resets");
  sleep_slow_middle(40, main_ppm_oos);
  sleep_one_interval(40, "interval after the resets");
  check(sleep_intervals == 1, "one interval for one arm after the resets");
  reg_write(ADDR_CTRL, ctrl_value(1'b0, MODE_CYCLIC));
endtask

// ---------------------------------------------------------------------------
// Timed wake and a wake cause in one cycle, in sleep-aware and watch-aware.
// With an interval of 0 frames the arm fires at the first tick after it
// lands. A record accepted just after the arm goes out holds the engine in
// the aware state, so the arm is given up, lands anyway and fires there. The
// armed flag shows in STATUS a few cycles after the landing edge, so reads
// after the third and fourth edges tell us which edge the arm landed on, and
// the next edge is the one it fires on. The timed wake reaches the engine as
// in asleep, measured first from a plain interval. In the aware state it is
// ignored, so the cause alone decides: at the meeting and a cycle either
// side the engine goes to active-held when the cause reaches it, and never
// passes through listen, watch-on or a receiver-off state.

task automatic meet_armed_after(input int edges, output bit armed);
  logic [31:0] data;
  repeat (edges) @(posedge sleep_clk);
  wait_cycles(60);
  sleep_peek(ADDR_STATUS, data);
  armed = data[11];
endtask

task automatic meet_aware_round(input int mode, input int latency, input int offset);
  psm_state_e aware;
  logic [TAG_W-1:0] tag;
  logic [31:0] data;
  longint fire_edge;
  longint decide;
  bit armed;
  string what;
  aware = mode == MODE_CYCLIC ? ST_SLEEP_AWARE : ST_WATCH_AWARE;
  what = $sformatf("%s, traffic at offset %0d", aware.name(), offset);
  wait_state(ST_ACTIVE_FREE, 16 * FRAME_CYCLES, {what, ": active-free"});
  reg_write(ADDR_CTRL, ctrl_value(1'b1, mode));
  wait_state(aware, 2000, {what, ": aware state"});
  while (u_olt.acked_count[mode == MODE_CYCLIC ? REQ_SLEEP : REQ_WATCH] == 0 || !u_olt.quiet()) @(posedge clk);

  // the aware timer ends at the next frame strobe, and the arm goes out there
  wait_frame(200);
  tag = grant_new_tag();
  grant_send(local_time + 32'd200_000, 17'd500, 1'b0, tag);
  @(posedge clk iff (grant_valid === 1'b1 && grant_ready === 1'b1));
  meet_armed_after(3, armed);
  if (!armed) meet_armed_after(1, armed);
  check(armed && state == aware, $sformatf("%s: armed flag %0b in %s four edges after the arm", what, armed,
                                           state.name()));
  @(negedge clk);
  pair_path.delete();
  fire_edge = meet_next_edge_cycle();
  decide = fire_edge + latency - 1;
  pair_occ_at(decide - 2 + offset, 200);
  wait_cycles(decide + 10 - cyc);
  clear_occ();
  check(meet_sleep_cycle == fire_edge, $sformatf("%s: sleep-clock edge in %0d, predicted %0d", what, meet_sleep_cycle,
                                                 fire_edge));
  pair_check_path($sformatf("ST_ACTIVE_HELD@%0d", decide + 1 + (offset < 0 ? offset : offset > 0 ? 1 : 0)), 1, what);
  sleep_peek(ADDR_STATUS, data);
  check(!data[11], {what, ": armed flag still set after the timed wake"});
  grant_expect_outcome(tag, GM_SERVED, {what, ": record that held the entry"});
endtask

task automatic test_meet_timed_wake_aware();
  int latency;
  longint tick_edge;
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(0));
  sleep_model_frames();
  reg_write(ADDR_T_LISTEN, 32'd2);
  reg_write(ADDR_T_SLEEP, 32'd0);
  reg_write(ADDR_THRESH_BASE, 32'd100);
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  u_olt.ack_delay_max = 100;
  olt_allow(3'b110);
  port_wait_lock(4_000_000, "estimator lock");
  for (int mode = MODE_CYCLIC; mode <= MODE_WATCH; mode++) begin
    psm_state_e low;
    low = mode == MODE_CYCLIC ? ST_ASLEEP : ST_WATCH_OFF;
    if (mode == MODE_WATCH) reg_write(ADDR_T_LOWPOWER, 32'd1000);
    reg_write(ADDR_CTRL, ctrl_value(1'b1, mode));
    meet_wait_low_edge(low, "plain interval", tick_edge);
    wait_state(mode == MODE_CYCLIC ? ST_LISTEN : ST_WATCH_ON, 40_000, "timed wake");
    @(negedge clk);
    meet_check_edge(tick_edge, low, "plain interval");
    latency = int'(pair_path[0].cycle - tick_edge);
    reg_write(ADDR_CTRL, ctrl_value(1'b0, mode));
    for (int offset = -1; offset <= 1; offset++) begin
      meet_aware_round(mode, latency, offset);
      reg_write(ADDR_CTRL, ctrl_value(1'b0, mode));
    end
  end
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// An arm given up while its transfer runs, and a fresh arm once the entry
// conditions hold again. The engine asks for an arm at the frame strobe that
// ends the aware timer, and a record accepted just after it holds the entry.
// In the first round the record ends about a tick and a half later, while the
// first transfer is still crossing, so the conditions hold again during it;
// in the second the record's burst runs from before the arm is ready until
// after it. Either way the entry must wait for an arm asked for no earlier
// than the end of the record, which shows in the timed wake: it falls an
// interval less its lead after that arm, give or take a tick.

task automatic meet_given_up_round(input int hold_ticks, input int burst_ticks, input string what);
  logic [TAG_W-1:0] tag;
  longint arm;
  longint hold_end;
  longint entry;
  longint wake;
  longint earliest;
  real tick_cycles;
  bit armed;
  tick_cycles = SLEEP_TICK_CYCLES;
  wait_state(ST_ACTIVE_FREE, 16 * FRAME_CYCLES, {what, ": active-free"});
  reg_write(ADDR_CTRL, ctrl_value(1'b1, MODE_CYCLIC));
  wait_state(ST_SLEEP_AWARE, 2000, {what, ": sleep-aware"});
  while (u_olt.acked_count[REQ_SLEEP] == 0 || !u_olt.quiet()) @(posedge clk);
  wait_frame(100);
  arm = pair_frame_cycle + 2;

  tag = grant_new_tag();
  hold_end = arm + longint'(real'(hold_ticks) * tick_cycles);
  grant_send(local_time + 32'(hold_end - cyc - burst_ticks * int'(tick_cycles)), 17'(burst_ticks * int'(tick_cycles)),
             1'b0, tag);
  if (burst_ticks > 1) begin
    meet_armed_after(4, armed);
    check(armed && state == ST_SLEEP_AWARE, $sformatf("%s: armed flag %0b in %s during the burst", what, armed,
                                                      state.name()));
  end
  wait_state(ST_ASLEEP, 16 * FRAME_CYCLES, {what, ": entry on a fresh arm"});
  @(negedge clk);
  entry = gm_entered[ST_ASLEEP];
  grant_expect_outcome(tag, GM_SERVED, {what, ": record that held the entry"});
  sleep_wait_wake(16 * FRAME_CYCLES, {what, ": timed wake"});
  wake = sleep_wake_cycle;
  earliest = hold_end + 8 * FRAME_CYCLES - longint'(sleep_wake_lead(8)) - longint'(tick_cycles);
  $display("%s: arm asked for at %0d, record ended at %0d, entry at %0d, timed wake at %0d", what, arm, hold_end,
           entry, wake);
  metric($sformatf("entry_after_hold_%0d_ticks", hold_ticks), $sformatf("%.2f", real'(entry - hold_end) / tick_cycles));
  check(entry - hold_end >= longint'(SLEEP_ARM_TICKS_MIN * tick_cycles),
        $sformatf("%s: asleep %0d cycles after the record ended, sooner than a fresh arm", what, entry - hold_end));
  check(wake >= earliest, $sformatf("%s: timed wake %0d cycles before the earliest for an arm after the record", what,
                                    earliest - wake));
  reg_write(ADDR_CTRL, ctrl_value(1'b0, MODE_CYCLIC));
endtask

task automatic test_meet_arm_given_up();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(8));
  sleep_model_frames();
  reg_write(ADDR_T_LISTEN, 32'd2);
  reg_write(ADDR_WARMUP, 32'd2000);
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  u_olt.ack_delay_max = 100;
  olt_allow(3'b010);
  port_wait_lock(4_000_000, "estimator lock");
  meet_given_up_round(2, 1, "record ended while the first arm crossed");
  meet_given_up_round(6, 4, "burst across the arm becoming ready");
  grant_drain();
  if (rbl_psm_grant_model_finish(gm) != 0) tb_fail({"grant model: ", rbl_psm_grant_model_message(gm)});
endtask

// ---------------------------------------------------------------------------
// An arm request while the sleep domain is down. A record holds the arm in
// sleep-aware until its burst ends in a cycle we place a few cycles after a
// sleep-clock edge, and the sleep reset is applied on that edge. The main
// side sees the core's flag fall two cycles after the edge, and the passes
// move the record's end across that cycle, so the arm is asked for just
// before, in and just after the cycle the link goes down. The transfer
// ends, the armed flag stays low, and the timebase fault wakes the engine.
// The ports cannot tell an arm ended at once from one dropped in flight, so
// we check the outcome both share, and a checked sleep once the core is back.

task automatic meet_sleep_down_round(input int offset);
  logic [TAG_W-1:0] tag;
  logic [31:0] data;
  longint tick_edge;
  longint hold_end;
  int intervals;
  int unsigned held;
  string what;
  what = $sformatf("arm at sleep reset offset %0d", offset);
  wait_state(ST_ACTIVE_FREE, 16 * FRAME_CYCLES, {what, ": active-free"});
  port_wait_lock(4_000_000, {what, ": estimator lock"});
  reg_write(ADDR_CTRL, ctrl_value(1'b1, MODE_CYCLIC));
  wait_state(ST_SLEEP_AWARE, 2000, {what, ": sleep-aware"});
  @(negedge clk);
  tick_edge = meet_edge_cycle_ahead(4);
  hold_end = tick_edge + 2 + offset;
  tag = grant_new_tag();
  grant_send(local_time + 32'(hold_end - cyc - 500), 17'd500, 1'b0, tag);
  intervals = sleep_intervals;
  held = state_visits[ST_ACTIVE_HELD];
  timebase_disturbed();
  repeat (3) @(posedge sleep_clk);
  check(state == ST_SLEEP_AWARE, $sformatf("%s: in %s before the sleep reset", what, state.name()));
  #1 sleep_rst_n = 1'b0;
  @(posedge sleep_clk);
  check(cyc == tick_edge, $sformatf("%s: sleep-clock edge in %0d, predicted %0d", what, cyc, tick_edge));
  @(posedge sleep_clk);
  #1 sleep_rst_n = 1'b1;
  wait_deadline = cyc + 200_000;
  wait_what = {what, ": timebase wake"};
  while (state_visits[ST_ACTIVE_HELD] == held) @(posedge clk);
  wait_deadline = 0;
  wait_cycles(64);
  check(sleep_intervals == intervals, $sformatf("%s: receiver-off state entered on the lost arm", what));
  sleep_peek(ADDR_STATUS, data);
  check(!data[11], {what, ": armed flag set after the sleep reset"});
  sleep_peek(ADDR_CAUSE, data);
  check(data[2:0] == CAUSE_TIMEBASE, $sformatf("%s: wake cause %0d, expected timebase", what, data[2:0]));
  grant_expect_outcome(tag, GM_SERVED, {what, ": record that held the arm"});
  reg_write(ADDR_CTRL, ctrl_value(1'b0, MODE_CYCLIC));
  wait_sync(4 * FRAME_CYCLES);
  wait_frame(200);
  sleep_peek(ADDR_STATUS, data);
  check(!data[12], {what, ": timebase fault still set with the core back and the receiver in sync"});
endtask

task automatic test_meet_arm_sleep_down();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(40));
  sleep_model_frames();
  reg_write(ADDR_T_LISTEN, 32'd4);
  reg_write(ADDR_WARMUP, 32'd2000);
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  u_olt.ack_delay_max = 100;
  olt_allow(3'b010);
  for (int offset = -2; offset <= 2; offset++) meet_sleep_down_round(offset);
  port_wait_lock(4_000_000, "estimator lock");
  sleep_intervals = 0;
  sleep_enter(MODE_CYCLIC, 16 * FRAME_CYCLES, "cyclic entry after the sleep resets");
  sleep_one_interval(40, "interval after the sleep resets");
  check(sleep_intervals == 1, "one interval for one arm after the sleep resets");
  reg_write(ADDR_CTRL, ctrl_value(1'b0, MODE_CYCLIC));
  grant_drain();
endtask

// ---------------------------------------------------------------------------
// Low-power timer expiry in watch-on in the cycle the next arm is ready. With
// an interval of 0 frames each watch-off lasts a tick, and records hold the
// engine in watch-on until their burst ends, which is when it asks for the
// next arm. The expiry is the T_LOWPOWER-th frame strobe after the first
// watch-off entry, two cycles after that frame's sync in watch-on. The arm
// becomes ready a fixed number of sleep-clock edges after the request and a
// few cycles after the edge it lands on; a first watch-on in each period
// measures both, with the record ending 100 cycles after an edge. For the
// meeting the oscillator is stopped for under a tick and restarted, so that
// the landing edge falls where the arm becomes ready in the expiry cycle
// (and a cycle before or after it), and the record ends 100 cycles after the
// edge that lies that many edges earlier. The expiry wins at the meeting:
// the engine goes to watch-aware and gives the arm up. A cycle earlier the
// arm wins and the engine enters watch-off.

task automatic meet_hold_until(input longint hold_end, output logic [TAG_W-1:0] tag);
  tag = grant_new_tag();
  grant_send(local_time + 32'(hold_end - cyc - 500), 17'd500, 1'b0, tag);
  @(posedge clk iff (grant_valid === 1'b1 && grant_ready === 1'b1));
endtask

task automatic meet_expiry_round(input int frames, input int offset);
  logic [TAG_W-1:0] tag;
  longint first_index;
  longint sync_cycle;
  longint expiry;
  longint start_edge;
  longint entry;
  longint landing;
  longint ready_after;
  longint land_cycle;
  int edges;
  real period_ps;
  real land_ps;
  real restart_ps;
  string what;
  string want;
  what = $sformatf("arm ready at expiry offset %0d", offset);
  period_ps = 1.0e12 / SLEEP_HZ_NOMINAL;

  // first watch-off entry of the period, and the expiry strobe
  wait_state(ST_WATCH_AWARE, 16 * FRAME_CYCLES, {what, ": watch-aware"});
  wait_state(ST_WATCH_OFF, 16 * FRAME_CYCLES, {what, ": first watch-off"});
  @(negedge clk);
  first_index = u_framer.index_at($realtime);
  wait_state(ST_WATCH_ON, 40_000, {what, ": watch-on"});
  wait_sync(4 * FRAME_CYCLES);
  @(negedge clk);
  sync_cycle = pair_frame_cycle;
  expiry = sync_cycle + (first_index + frames - u_framer.index_at($realtime)) * FRAME_CYCLES + 2;

  // the arm held by a record that ends 100 cycles after an edge
  @(negedge clk);
  start_edge = meet_edge_cycle_ahead(6);
  meet_hold_until(start_edge + 100, tag);
  wait_state(ST_WATCH_OFF, 16 * FRAME_CYCLES, {what, ": watch-off on the measured arm"});
  @(negedge clk);
  entry = gm_entered[ST_WATCH_OFF];
  landing = meet_sleep_cycle;
  edges = int'($floor(real'(landing - start_edge) / SLEEP_TICK_CYCLES + 0.5));
  ready_after = entry - 1 - landing;
  $display("%s: arm asked for 100 cycles after an edge lands %0d edges later, ready %0d cycles after that edge", what,
           edges, ready_after);
  check(edges >= 2 && edges <= 4 && ready_after >= 1 && ready_after < 40,
        $sformatf("%s: arm landed %0d edges on and was ready %0d cycles after it", what, edges, ready_after));

  // back in watch-on, held until the re-phased edges
  wait_state(ST_WATCH_ON, 40_000, {what, ": watch-on before the expiry"});
  @(negedge clk);
  land_cycle = expiry + offset - ready_after;
  land_ps = meet_clk_ps + (real'(land_cycle - cyc) + 0.5) * MAIN_PERIOD_PS;
  restart_ps = land_ps - real'(edges) * period_ps - period_ps / 2.0;
  check(restart_ps > $realtime + 2.0 * period_ps, $sformatf("%s: stimulus: expiry at %0d too close", what, expiry));
  start_edge = land_cycle - longint'($floor(real'(edges) * period_ps / MAIN_PERIOD_PS + 0.5));
  meet_hold_until(start_edge + 100, tag);
  timebase_disturbed();

  // stop at the last falling edge before the restart, so no tick gap reaches the watchdog
  forever begin
    @(posedge sleep_clk);
    if ($realtime + period_ps / 2.0 <= restart_ps && restart_ps < $realtime + 1.5 * period_ps) break;
  end
  u_osc.stop();
  #(restart_ps - $realtime);
  u_osc.restart();
  repeat (edges + 1) @(posedge sleep_clk);
  check(cyc == land_cycle, $sformatf("%s: landing edge in %0d, placed at %0d", what, cyc, land_cycle));
  pair_path.delete();
  wait_cycles(expiry + 10 - cyc);
  check(pair_frame_cycle == expiry - 2, $sformatf("%s: frame sync at %0d, the expiry assumed %0d", what,
                                                  pair_frame_cycle, expiry - 2));
  if (offset < 0) want = $sformatf("ST_WATCH_OFF@%0d", expiry + offset + 1);
  else want = $sformatf("ST_WATCH_AWARE@%0d", expiry + 1);
  $display("%s: expiry strobe in %0d, states %s", what, expiry, pair_path_text(3));
  meet_note(pair_path_text(1) == want, $sformatf("%s: states %s, expected %s", what, pair_path_text(1), want));
  grant_expect_outcome(tag, GM_SERVED, {what, ": record that held the arm"});
endtask

task automatic test_meet_watch_expiry_arm();
  int frames;
  frames = 10;
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(frames));
  sleep_model_frames();
  reg_write(ADDR_T_LISTEN, 32'd1);
  reg_write(ADDR_T_SLEEP, 32'd0);
  reg_write(ADDR_WARMUP, 32'd2000);
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  olt_allow(3'b100);
  port_wait_lock(4_000_000, "estimator lock");
  reg_write(ADDR_CTRL, ctrl_value(1'b1, MODE_WATCH));
  for (int offset = -1; offset <= 1; offset++) meet_expiry_round(frames, offset);
  reg_write(ADDR_CTRL, ctrl_value(1'b0, MODE_WATCH));
  grant_drain();
  if (meet_errors != "") tb_fail(meet_errors.substr(2, meet_errors.len() - 1));
endtask

// ---------------------------------------------------------------------------
// Dispatcher

task automatic run_meet_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "pair_status_read": test_meet_status_read();
    "pair_timed_wake_cause": test_meet_timed_wake_cause();
    "pair_timeout_flip": test_meet_timeout_flip();
    "pair_drop_at_lower": test_meet_drop_at_lower();
    "pair_ack_at_resend": test_meet_ack_at_resend();
    "pair_sync_tx": test_meet_sync_tx();
    "grant_demand_not_allowed": test_meet_demand_not_allowed();
    "grant_gap_cycle": test_meet_gap_cycle();
    "grant_watch_off_accept": test_meet_watch_off_accept();
    "pair_strobe_relock": test_meet_strobe_relock();
    "pair_snapshot_crossing": test_meet_snapshot_crossing();
    "pair_snapshot_reset": test_meet_snapshot_reset();
    "pair_timed_wake_aware": test_meet_timed_wake_aware();
    "pair_arm_given_up": test_meet_arm_given_up();
    "pair_arm_sleep_down": test_meet_arm_sleep_down();
    "pair_watch_expiry_arm": test_meet_watch_expiry_arm();
    default: known = 1'b0;
  endcase
endtask
