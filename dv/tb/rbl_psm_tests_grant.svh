// Grant scheduling tests

function automatic int grant_tx_req_count();
  return $countones(pwr_req & GRANT_TX_MASK);
endfunction

function automatic void grant_check_later(input bit ok, input string what);
  if (ok) return;
  $display("CHECK FAILED at cycle %0d: %s", cyc, what);
  if (grant_deferred == "") grant_deferred = what;
endfunction

// Limit on a long wait, by the testbench's clocked check, so the waiting
// process can sleep on the signal itself
function automatic void grant_limit(input longint limit, input string what);
  wait_deadline = cyc + limit;
  wait_what = what;
endfunction

function automatic void grant_unlimit();
  wait_deadline = 0;
endfunction

// ---------------------------------------------------------------------------
// Settings

// Warm-up by the specification's rule, from the PMU model's times: the
// worst remaining power-down of one TX domain, the power-up of every TX
// domain in turn, the handshaking of each of those transitions and the fixed
// latency.
function automatic int grant_warmup_rule();
  int down_worst = 0;
  int up_total = 0;
  int transitions = 1;
  int jitter;
  jitter = int'($ceil(u_pmu.jitter_cycles));
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    if (DOMAIN_KIND[d] == DK_TX) begin
      up_total += int'(u_pmu.up_cycles[d]) + jitter;
      if (int'(u_pmu.down_cycles[d]) + jitter > down_worst) down_worst = int'(u_pmu.down_cycles[d]) + jitter;
      transitions++;
    end
  end
  return GRANT_FIXED_LATENCY + down_worst + up_total + transitions * GRANT_STEP_CYCLES;
endfunction

function automatic int grant_gap();
  return rbl_psm_grant_model_config(gm, 2);
endfunction

// Program guard, gap and the warm-up by its rule
task automatic grant_configure(input int guard, input int gap);
  reg_write(ADDR_GUARD, 32'(guard));
  reg_write(ADDR_WARMUP, 32'(grant_warmup_rule()));
  reg_write(ADDR_GAP, 32'(gap));
  wait_cycles(4);
  @(negedge clk);
  check(grant_guard() == guard && grant_warmup() == grant_warmup_rule() && grant_gap() == gap,
        "grant model follows the GUARD, WARMUP and GAP writes");
endtask

// TX power-up and power-down times, with timeouts well clear of them
task automatic grant_tx_times(input int up, input int down);
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    if (DOMAIN_KIND[d] == DK_TX) begin
      u_pmu.set_times(d, up, down);
      reg_write(ADDR_TIMEOUT_BASE + 12'(4 * d), 32'(2 * (up + down) + 1000));
    end
  end
endtask

// ---------------------------------------------------------------------------
// Sequences

function automatic logic [TAG_W-1:0] grant_new_tag();
  return TAG_W'(grant_tag_next++);
endfunction

function automatic bit grant_tx_all_off();
  return (pwr_req & GRANT_TX_MASK) == '0 && (pwr_ack & GRANT_TX_MASK) == '0;
endfunction

task automatic grant_wait_tx(input bit on, input longint limit, input string what);
  logic [NUM_DOMAINS-1:0] want;
  want = on ? GRANT_TX_MASK : '0;
  grant_limit(limit, {what, on ? ": transmitter on" : ": transmitter off"});
  wait ((pwr_req & GRANT_TX_MASK) == want && (pwr_ack & GRANT_TX_MASK) == want && u_pmu.busy_count == 0);
  grant_unlimit();
  @(negedge clk);
endtask

// Polls sleep on simulation time: a process woken at every edge costs more
// than the design in the open simulator
task automatic grant_pause(input int cycles);
  #(real'(cycles) * MAIN_PERIOD_PS);
  @(negedge clk);
endtask

// To the falling edge of the cycle whose local time is t
task automatic grant_wait_time(input logic [TIME_W-1:0] t);
  @(negedge clk);
  if (signed'(t - local_time) > 0) wait_cycles(longint'(signed'(t - local_time)));
  @(negedge clk);
endtask

// Offer a record so that it is accepted with exactly this lead: with the
// source idle and the queue open it is offered in the next cycle.
task automatic grant_send_lead(input int lead, input int size, input logic [TAG_W-1:0] tag, input bit forced = 1'b0);
  @(negedge clk);
  check(u_grant.quiet() && grant_ready === 1'b1, "stimulus: source idle and queue open before a timed record");
  grant_send(local_time + 32'd1 + 32'(lead), SIZE_W'(size), forced, tag);
endtask

task automatic grant_wait_accept(input logic [TAG_W-1:0] tag, input longint limit = 400_000);
  grant_limit(limit, $sformatf("acceptance of record 0x%04h", tag));
  while (rbl_psm_grant_model_accept_step(gm, int'(tag)) < 0) @(gm_accept_cycle);
  grant_unlimit();
  @(negedge clk);
endtask

task automatic grant_expect_lead(input logic [TAG_W-1:0] tag, input int lead);
  grant_wait_accept(tag);
  check(rbl_psm_grant_model_lead(gm, int'(tag)) == lead,
        $sformatf("stimulus: record 0x%04h accepted with lead %0d, wanted %0d", tag,
                  rbl_psm_grant_model_lead(gm, int'(tag)), lead));
endtask

// Wait for a record's outcome and compare it with the one the test aims at
task automatic grant_expect_outcome(input logic [TAG_W-1:0] tag, input int outcome, input string what,
                                    input longint limit = 2_000_000);
  int seen;
  string names[8];
  names = '{"order", "past", "lead", "state", "late", "sync", "served", "pending"};
  grant_limit(limit, $sformatf("%s: outcome of record 0x%04h", what, tag));
  forever begin
    seen = rbl_psm_grant_model_outcome(gm, int'(tag));
    if (seen >= 0 && seen != GM_PENDING) break;
    grant_pause(200);
  end
  grant_unlimit();
  if (seen != outcome)
    tb_fail($sformatf("%s: record 0x%04h came out %s, the specification gives %s", what, tag, names[seen],
                      names[outcome]));
endtask

task automatic grant_drain(input longint limit = 4_000_000);
  grant_limit(limit, "every grant record to end");
  while (!u_grant.quiet() || rbl_psm_grant_model_stat(gm, GM_ST_OPEN) != 0) grant_pause(500);
  grant_unlimit();
  @(negedge clk);
endtask

// STATUS straight from the bus: the grant tests judge only its grant and lock
// bits, which the engine model cannot know while records are open
task automatic grant_read_status(output logic [31:0] data);
  bit error;
  string protocol;
  u_apb.access(1'b0, ADDR_STATUS, 32'h0, 4'h0, data, error, protocol);
  if (protocol != "") tb_fail({"APB: ", protocol});
  if (error) tb_fail("APB: PSLVERR on a STATUS read");
endtask

// Read STATUS and have the model judge its DEMAND and BURST bits
task automatic grant_status_check();
  longint first;
  logic [31:0] data;
  @(negedge clk);
  first = rbl_psm_grant_model_now(gm);
  grant_read_status(data);
  @(negedge clk);
  rbl_psm_grant_model_status_read(gm, first, rbl_psm_grant_model_now(gm), int'(data[14]), int'(data[13]));
endtask

// Full power: power saving off sends any low-power state to active-held
task automatic grant_full_power();
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
  grant_limit(8, "active state after power saving is switched off");
  wait (state == ST_ACTIVE_HELD || state == ST_ACTIVE_FREE);
  grant_unlimit();
  wait_sync(400_000);
  grant_wait_tx(1'b1, 100_000, "full power");
endtask

task automatic grant_enter(input int mode, input psm_state_e want, input longint limit = 1_000_000);
  reg_write(ADDR_CTRL, ctrl_value(1'b1, mode));
  wait_state(want, limit, "grant test mode entry");
  @(negedge clk);
endtask

function automatic psm_state_e grant_aware_of(input int mode);
  return mode == 0 ? ST_DOZE_AWARE : mode == 1 ? ST_SLEEP_AWARE : ST_WATCH_AWARE;
endfunction

function automatic psm_state_e grant_low_of(input int mode);
  return mode == 0 ? ST_DOZE : mode == 1 ? ST_ASLEEP : ST_WATCH_OFF;
endfunction

// Start-up for grant tests: timers, the OLT's sleep-allow, and the grant
// registers by the rule
task automatic grant_bring_up(input int t_hold = 0, input int t_aware = 1, input int t_lowpower = 2,
                              input int guard = 64, input int gap = 2000);
  start_up(.t_hold(t_hold), .t_aware(t_aware), .t_lowpower(t_lowpower));
  grant_configure(guard, gap);
  olt_allow(3'b111);
endtask

// Cyclic and watchful sleep wait for the estimator's lock
task automatic grant_wait_lock(input longint limit = 3_000_000);
  logic [31:0] data;
  grant_limit(limit, "estimator lock before cyclic or watchful sleep");
  forever begin
    grant_read_status(data);
    if (data[9]) break;
    wait_cycles(20_000);
  end
  grant_unlimit();
endtask

// End of test: every record has its outcome, the counters agree with the
// model, and the target's figures are printed
task automatic grant_finish();
  logic [31:0] served;
  logic [31:0] missed;
  grant_drain();
  if (rbl_psm_grant_model_finish(gm) != 0) tb_fail({"grant model: ", rbl_psm_grant_model_message(gm)});
  counter_read(CNT_GRANT_SERVED, served);
  counter_read(CNT_GRANT_MISS, missed);
  metric("records", $sformatf("%0d", rbl_psm_grant_model_stat(gm, GM_ST_ACCEPTED)));
  metric("served", $sformatf("%0d", rbl_psm_grant_model_stat(gm, GM_ST_SERVED)));
  metric("missed", $sformatf("%0d", rbl_psm_grant_model_stat(gm, GM_ST_MISSED)));
  metric("grants_checked", $sformatf("%0d", rbl_psm_grant_model_stat(gm, GM_ST_REACHABLE)));
  metric("reachable_not_served", $sformatf("%0d", rbl_psm_grant_model_stat(gm, GM_ST_REACH_NOT_SERVED)));
  metric("guard_checked", $sformatf("%0d", rbl_psm_grant_model_stat(gm, GM_ST_GUARD_CHECKED)));
  metric("guard_missed", $sformatf("%0d", rbl_psm_grant_model_stat(gm, GM_ST_GUARD_MISSED)));
  $display("misses by reason: order %0d, past %0d, lead %0d, state %0d, late %0d, sync %0d; %0d lost to a reset",
           rbl_psm_grant_model_stat(gm, GM_ST_MISS_BASE + 0), rbl_psm_grant_model_stat(gm, GM_ST_MISS_BASE + 1),
           rbl_psm_grant_model_stat(gm, GM_ST_MISS_BASE + 2), rbl_psm_grant_model_stat(gm, GM_ST_MISS_BASE + 3),
           rbl_psm_grant_model_stat(gm, GM_ST_MISS_BASE + 4), rbl_psm_grant_model_stat(gm, GM_ST_MISS_BASE + 5),
           rbl_psm_grant_model_stat(gm, GM_ST_DROPPED));
  if (int'(served) != rbl_psm_grant_model_stat(gm, GM_ST_SERVED))
    tb_fail($sformatf("served counter %0d, the model counts %0d grants without a miss", served,
                      rbl_psm_grant_model_stat(gm, GM_ST_SERVED)));
  if (int'(missed) != rbl_psm_grant_model_stat(gm, GM_ST_MISSED))
    tb_fail($sformatf("miss counter %0d, %0d miss reports seen", missed, rbl_psm_grant_model_stat(gm, GM_ST_MISSED)));
  if (rbl_psm_grant_model_stat(gm, GM_ST_REACH_NOT_SERVED) != 0)
    tb_fail($sformatf({"%0d reachable grants not served (%0d reported missed, %0d without the transmitter at ",
                       "start); first: %s"}, rbl_psm_grant_model_stat(gm, GM_ST_REACH_NOT_SERVED),
                      rbl_psm_grant_model_stat(gm, GM_ST_REACH_MISS), rbl_psm_grant_model_stat(gm, GM_ST_REACH_PORT_OFF),
                      rbl_psm_grant_model_first_unserved(gm)));
  if (rbl_psm_grant_model_stat(gm, GM_ST_GUARD_MISSED) != 0)
    tb_fail($sformatf("%0d grants with a lead of warm-up plus guard were not acknowledged by start minus guard",
                      rbl_psm_grant_model_stat(gm, GM_ST_GUARD_MISSED)));
  if (grant_deferred != "") tb_fail(grant_deferred);
endtask

function automatic int grant_pick_lead();
  int warmup = grant_warmup();
  int guard = grant_guard();
  int gap = grant_gap();
  int roll = int'($urandom % 100);
  if (roll < 50) return warmup + int'($urandom % (guard + 2 * gap));
  if (roll < 65) return (roll < 58 ? warmup : warmup + guard) + int'($urandom % 5) - 2;
  if (roll < 80) return 10 + int'($urandom % (warmup - 10));
  return warmup + guard + int'($urandom % (3 * gap));
endfunction

function automatic int grant_pick_size();
  if ($urandom % 10 == 0) return 1 + int'($urandom % 30_000);
  return 1 + int'($urandom % 3000);
endfunction

function automatic int grant_pick_gap();
  int gap = grant_gap();
  int roll = int'($urandom % 100);
  if (roll < 40) return int'($urandom % (gap / 2));
  if (roll < 60) return gap + int'($urandom % 41) - 20;
  return gap + int'($urandom % (3 * gap));
endfunction

task automatic grant_train_wait_source();
  while (grant_train_run && !u_grant.quiet()) grant_pause(16);
endtask

// One batch at the local time wrap: a burst across it, an overlapping
// record that is out of order across it, and a record whose turn-on time
// lies before the wrap and its start after it
task automatic grant_train_at_wrap(inout logic [TIME_W-1:0] next_start, inout logic [TIME_W-1:0] last_start,
                                   inout int last_size);
  logic [TIME_W-1:0] start;
  logic [TIME_W-1:0] after;
  int size;
  int after_size;
  int lead;
  size = 200 + int'($urandom % (grant_warmup() / 2));
  start = 32'd0 - 32'(size / 2);
  if (signed'(start - next_start) < 0) begin
    $display("grant wrap: the train passed the wrap before its batch, next start 0x%08h", next_start);
    return;
  end
  after = start + 32'(size) + 32'd1 + 32'($urandom % (grant_warmup() / 2));
  after_size = 1 + int'($urandom % 3000);
  lead = grant_warmup() + grant_guard() + int'($urandom % 2000);
  if (signed'(start - local_time) > lead) grant_wait_time(start - 32'(lead));
  grant_send(start, SIZE_W'(size), 1'b0, grant_new_tag());
  grant_send(start + 32'(size / 4), 17'd100, 1'b0, grant_new_tag());
  grant_send(after, SIZE_W'(after_size), 1'b0, grant_new_tag());
  grant_train_records += 3;
  last_start = after;
  last_size = after_size;
  next_start = after + 32'(after_size);
  grant_train_wait_source();
endtask

// Records in start order with random gaps, leads and sizes; now and then a
// batch that queues up, a record that lands while the transmitter powers
// down, an overlapping record or one already past
task automatic grant_train_source();
  logic [TIME_W-1:0] next_start;
  logic [TIME_W-1:0] last_start;
  int last_size;
  next_start = local_time + 32'(grant_warmup() + grant_guard() + 1000);
  last_start = next_start;
  last_size = 1;
  while (grant_train_run) begin
    int batch;
    int lead;
    int roll;
    logic [TIME_W-1:0] start;

    if ($urandom % 8 == 0) begin
      longint fall_seen;
      longint give_up;
      fall_seen = gm_tx_fall_cycle;
      give_up = cyc + 20_000;
      while (grant_train_run && gm_tx_fall_cycle == fall_seen && cyc < give_up) grant_pause(32);
      if (gm_tx_fall_cycle != fall_seen && cyc < gm_tx_fall_cycle + u_pmu.down_cycles[NUM_DOMAINS-1]) begin
        wait_cycles($urandom % (u_pmu.down_cycles[NUM_DOMAINS-1] / 2 + 1));
        start = local_time + 32'(grant_warmup() + int'($urandom % (grant_guard() + 1)));
        if (signed'(start - next_start) >= 0) begin
          last_size = grant_pick_size();
          last_start = start;
          next_start = start + 32'(last_size);
          grant_send(start, SIZE_W'(last_size), 1'b0, grant_new_tag());
          grant_train_records++;
          grant_train_wait_source();
        end
      end
    end

    if (grant_train_wrap_aim && signed'(32'd0 - next_start) < 200_000) begin
      grant_train_at_wrap(next_start, last_start, last_size);
      grant_train_wrap_aim = 1'b0;
      continue;
    end

    batch = ($urandom % 8 == 0) ? 2 + int'($urandom % (GRANT_DEPTH + 2)) : 1;
    lead = grant_pick_lead();
    start = next_start + 32'(grant_pick_gap());
    if (signed'(start - local_time) > lead) grant_wait_time(start - 32'(lead));
    if (signed'(start - local_time) < lead) start = local_time + 32'(lead);
    for (int i = 0; i < batch && grant_train_run; i++) begin
      int size;
      size = grant_pick_size();
      roll = int'($urandom % 100);
      if (roll < 3) begin
        grant_send(last_start + 32'($urandom % last_size), SIZE_W'(size), 1'b0, grant_new_tag());
      end else if (roll < 5) begin
        grant_send(local_time - 32'(1 + $urandom % 2000), SIZE_W'(size), 1'b0, grant_new_tag());
      end else begin
        grant_send(start, SIZE_W'(size), 1'b0, grant_new_tag());
        last_start = start;
        last_size = size;
        next_start = start + 32'(size);
        start = next_start + 32'(grant_pick_gap());
      end
      grant_train_records++;
    end
    grant_train_wait_source();
  end
endtask

task automatic grant_train_for(input longint cycles);
  longint stop_cycle;
  stop_cycle = cyc + cycles;
  while (cyc < stop_cycle) begin
    wait_cycles(2000 + $urandom % 4000);
    grant_status_check();
    if (grant_train_busy_ports) begin
      if ($urandom % 4 == 0) u_olt.ready_percent = 20 + $urandom % 81;
      if ($urandom % 4 == 0) olt_allow(3'b001);
    end
  end
endtask

task automatic test_grant_train();
  int rounds;
  int up;
  int down;
  rounds = BUILD == 1 ? 3 : 2;
  up = 200 + int'($urandom % 2800);
  down = 100 + int'($urandom % 1400);
  start_up(.t_hold(1), .t_aware(1), .t_lowpower(3));
  grant_tx_times(up, down);
  grant_configure(64, 200 + int'($urandom % 3000));
  olt_allow(3'b001);
  $display("grant train: TX up %0d down %0d cycles, warm-up %0d, guard %0d, gap %0d", up, down, grant_warmup(),
           grant_guard(), grant_gap());
  u_grant.gap_percent = 30;
  u_olt.gap_percent = 50;
  u_olt.ready_percent = 20 + $urandom % 81;
  grant_train_busy_ports = 1'b1;

  // doze, which comes back to doze-aware at every low-power timer, then full power
  grant_train_run = 1'b1;
  fork
    grant_train_source();
  join_none
  for (int round = 0; round < rounds; round++) begin
    reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
    grant_train_for(4 * FRAME_CYCLES);
    reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
    grant_train_for(FRAME_CYCLES);
  end
  grant_train_run = 1'b0;
  grant_train_busy_ports = 1'b0;
  u_olt.ready_percent = 100;
  grant_finish();
  metric("train_records_sent", $sformatf("%0d", grant_train_records));
  metric("train_cycles", $sformatf("%0d", cyc));
endtask

// ---------------------------------------------------------------------------
// A grant inside the warm-up window: leads of warm-up - 1, warm-up and
// warm-up + guard, with the transmitter off in doze and on at full power

task automatic test_grant_warmup_window();
  int warmup;
  int guard;
  logic [TAG_W-1:0] tag;
  longint accept_cycle;
  int latency;
  grant_bring_up(.t_aware(1), .t_lowpower(40));
  warmup = grant_warmup();
  guard = grant_guard();
  grant_enter(0, ST_DOZE);
  grant_wait_tx(1'b0, 20_000, "doze");

  // warm-up - 1 with the transmitter off: a lead miss
  tag = grant_new_tag();
  grant_send_lead(warmup - 1, 500, tag);
  grant_expect_lead(tag, warmup - 1);
  grant_expect_outcome(tag, MISS_LEAD, "lead of warm-up - 1 in doze");
  grant_drain();
  grant_wait_tx(1'b0, 40_000, "after the lead miss");

  // warm-up: accepted after its turn-on time, demand at once, 3 cycles to o_pwr_req
  tag = grant_new_tag();
  grant_send_lead(warmup, 500, tag);
  grant_expect_lead(tag, warmup);
  accept_cycle = gm_accept_cycle;
  check(gm_accept_tag == tag, "stimulus: acceptance cycle of the warm-up record");
  while (gm_tx_rise_cycle < accept_cycle && cyc - accept_cycle < 64) @(posedge clk);
  latency = int'(gm_tx_rise_cycle - accept_cycle);
  metric("accept_to_pwr_req", $sformatf("%0d", latency));
  grant_check_later(gm_tx_rise_cycle >= accept_cycle && latency == GRANT_FIXED_LATENCY,
        $sformatf("acceptance to o_pwr_req took %0d cycles, the specification gives %0d", latency,
                  GRANT_FIXED_LATENCY));
  grant_expect_outcome(tag, GM_SERVED, "lead of warm-up in doze");
  grant_drain();
  grant_wait_tx(1'b0, 40_000, "after the warm-up grant");

  // warm-up + guard: accepted at its turn-on time, acknowledged by start - guard
  tag = grant_new_tag();
  grant_send_lead(warmup + guard, 500, tag);
  grant_expect_lead(tag, warmup + guard);
  grant_expect_outcome(tag, GM_SERVED, "lead of warm-up + guard in doze");
  grant_drain();
  grant_wait_tx(1'b0, 40_000, "after the warm-up + guard grant");

  // well ahead: demand from the turn-on time
  tag = grant_new_tag();
  grant_send_lead(warmup + guard + 5000, 500, tag);
  grant_expect_lead(tag, warmup + guard + 5000);
  accept_cycle = gm_accept_cycle;
  wait_cycles(accept_cycle + 5000 + 64 - cyc);
  latency = int'(gm_tx_rise_cycle - (accept_cycle + 5000));
  metric("turn_on_to_pwr_req", $sformatf("%0d", latency));
  grant_check_later(latency >= 0 && latency <= GRANT_FIXED_LATENCY,
        $sformatf("turn-on time to o_pwr_req took %0d cycles, more than the fixed latency of %0d", latency,
                  GRANT_FIXED_LATENCY));
  grant_expect_outcome(tag, GM_SERVED, "lead well over warm-up + guard in doze");
  grant_drain();

  // full power: warm-up - 1 with the transmitter acknowledged is served
  grant_full_power();
  tag = grant_new_tag();
  grant_send_lead(warmup - 1, 500, tag);
  grant_expect_lead(tag, warmup - 1);
  grant_expect_outcome(tag, GM_SERVED, "lead of warm-up - 1 at full power");
  grant_drain();
  tag = grant_new_tag();
  grant_send_lead(warmup, 500, tag);
  grant_expect_outcome(tag, GM_SERVED, "lead of warm-up at full power");
  grant_drain();
  tag = grant_new_tag();
  grant_send_lead(warmup + guard, 500, tag);
  grant_expect_outcome(tag, GM_SERVED, "lead of warm-up + guard at full power");
  grant_finish();
endtask

// ---------------------------------------------------------------------------
// Forced wake with the queue full: the flag acts whatever ready is

task automatic test_grant_forced_full();
  logic [TIME_W-1:0] first_start;
  logic [TAG_W-1:0] tags[$];
  logic [TAG_W-1:0] forced_tag;
  int base;
  longint offer_cycle;
  int latency;
  grant_bring_up(.t_hold(1), .t_aware(1), .t_lowpower(40));
  grant_enter(0, ST_DOZE);
  grant_wait_tx(1'b0, 40_000, "doze");

  // fill the queue, head 50 us away
  base = rbl_psm_grant_model_stat(gm, GM_ST_ACCEPTED);
  @(negedge clk);
  first_start = local_time + 32'd31_104;
  for (int i = 0; i < GRANT_DEPTH; i++) begin
    tags.push_back(grant_new_tag());
    grant_send(first_start + 32'(2000 * i), 17'd1000, 1'b0, tags[i]);
  end
  while (rbl_psm_grant_model_stat(gm, GM_ST_ACCEPTED) - base < GRANT_DEPTH || !u_grant.quiet()) @(negedge clk);
  wait_cycles(4);
  check(grant_ready === 1'b0, $sformatf("o_grant_ready low with %0d records queued", GRANT_DEPTH));
  check(grant_tx_all_off(), "transmitter still off in doze before the forced wake");

  // the forced record waits behind the full queue
  forced_tag = grant_new_tag();
  @(negedge clk);
  grant_send(first_start + 32'(2000 * GRANT_DEPTH), 17'd500, 1'b1, forced_tag);
  @(posedge clk iff grant_valid === 1'b1);
  offer_cycle = cyc - 1;
  check(grant_ready !== 1'b1, "queue full when the forced record is offered");
  while (gm_pwr_change_cycle < offer_cycle && cyc - offer_cycle < 64) @(posedge clk);
  latency = int'(gm_pwr_change_cycle - offer_cycle);
  metric("forced_wake_latency", $sformatf("%0d", latency));
  check(gm_pwr_change_cycle >= offer_cycle && latency <= 6,
        $sformatf("forced wake with the queue full took %0d cycles to o_pwr_req, the requirement is 6", latency));
  grant_check_later(latency == 3, $sformatf("forced wake took %0d cycles, the specification gives 3", latency));
  wait_state(ST_ACTIVE_HELD, 4, "forced wake with the queue full");

  foreach (tags[i]) grant_expect_outcome(tags[i], GM_SERVED, "record of the full queue");
  grant_expect_outcome(forced_tag, GM_SERVED, "forced record taken once the queue drained");
  grant_finish();
endtask

// ---------------------------------------------------------------------------
// Backpressure: ready falls with exactly GRANT_DEPTH records queued, and
// every record offered while it is low is taken later and served

task automatic grant_fill_over(input int extra, input string what);
  logic [TIME_W-1:0] first_start;
  logic [TAG_W-1:0] tags[$];
  int base;
  int taken;
  base = rbl_psm_grant_model_stat(gm, GM_ST_ACCEPTED);
  @(negedge clk);
  first_start = local_time + 32'(grant_warmup() + grant_guard() + 3000);
  for (int i = 0; i < GRANT_DEPTH + extra; i++) begin
    tags.push_back(grant_new_tag());
    grant_send(first_start + 32'(600 * i), 17'd400, 1'b0, tags[i]);
  end
  grant_wait_time(first_start - 32'd200);
  taken = rbl_psm_grant_model_stat(gm, GM_ST_ACCEPTED) - base;
  metric({what, "_accepted_when_full"}, $sformatf("%0d", taken));
  check(taken == GRANT_DEPTH, $sformatf("%s: %0d records taken before the first start, the depth is %0d", what, taken,
                                        GRANT_DEPTH));
  check(grant_ready === 1'b0 && grant_valid === 1'b1, $sformatf("%s: ready low with a record waiting", what));
  foreach (tags[i]) grant_expect_outcome(tags[i], GM_SERVED, {what, ": record offered under backpressure"});
  grant_drain();
endtask

task automatic test_grant_backpressure();
  grant_bring_up(.t_hold(1), .t_aware(1), .t_lowpower(40));
  grant_full_power();
  grant_fill_over(6, "full_power");
  grant_enter(0, ST_DOZE);
  grant_wait_tx(1'b0, 40_000, "doze");
  grant_fill_over(4, "doze");
  grant_finish();
endtask

// ---------------------------------------------------------------------------
// Records out of order, overlapping, and already past

task automatic test_grant_order();
  logic [TIME_W-1:0] s;
  logic [TAG_W-1:0] tag[8];
  int expect_outcome[8];
  grant_bring_up(.t_hold(1));
  grant_full_power();
  for (int i = 0; i < 8; i++) tag[i] = grant_new_tag();
  @(negedge clk);
  s = local_time + 32'(grant_warmup() + grant_guard() + 8000);
  grant_send(s, 17'd1000, 1'b0, tag[0]);  // in order
  grant_send(s + 500, 17'd1000, 1'b0, tag[1]);  // overlaps the one before
  grant_send(s + 1400, 17'd1000, 1'b0, tag[2]);  // before the end of the overlapping one
  grant_send(s - 5000, 17'd100, 1'b0, tag[3]);  // out of order
  grant_send(s + 20_000, 17'd1000, 1'b0, tag[4]);  // after the out-of-order one ends
  grant_send(s + 20_000, 17'd500, 1'b0, tag[5]);  // same start
  grant_send(s + 21_000, 17'd1000, 1'b0, tag[6]);  // right at the end of the one before the last
  grant_send(s + 22_000, 17'd1000, 1'b0, tag[7]);  // back to back
  expect_outcome = '{GM_SERVED, MISS_ORDER, MISS_ORDER, MISS_ORDER, GM_SERVED, MISS_ORDER, GM_SERVED, GM_SERVED};
  for (int i = 0; i < 8; i++) grant_expect_outcome(tag[i], expect_outcome[i], $sformatf("order case %0d", i));
  grant_drain();

  // past: a start at acceptance, and before it
  tag[0] = grant_new_tag();
  grant_send_lead(0, 100, tag[0]);
  grant_expect_lead(tag[0], 0);
  grant_expect_outcome(tag[0], MISS_PAST, "start at acceptance");
  grant_drain();
  tag[1] = grant_new_tag();
  grant_send_lead(-10, 100, tag[1]);
  grant_expect_outcome(tag[1], MISS_PAST, "start before acceptance");
  grant_drain();
  tag[2] = grant_new_tag();
  grant_send_lead(1, 100, tag[2]);
  grant_expect_outcome(tag[2], GM_SERVED, "lead of one cycle with the transmitter on");
  grant_drain();

  // The order rule also looks at the last record that went into the queue,
  // so a record overlapping it is out of order even after a past or an
  // out-of-order record.
  for (int i = 0; i < 6; i++) tag[i] = grant_new_tag();
  @(negedge clk);
  s = local_time + 32'(grant_warmup() + grant_guard() + 8000);
  grant_send(s, 17'd1000, 1'b0, tag[0]);
  grant_send(local_time - 32'd100, 17'd10, 1'b0, tag[1]);
  grant_send(s + 500, 17'd200, 1'b0, tag[2]);
  grant_send(s + 20_000, 17'd1000, 1'b0, tag[3]);
  grant_send(s + 17_000, 17'd100, 1'b0, tag[4]);
  grant_send(s + 20_500, 17'd200, 1'b0, tag[5]);
  expect_outcome = '{GM_SERVED, MISS_ORDER, MISS_ORDER, GM_SERVED, MISS_ORDER, MISS_ORDER, 0, 0};
  for (int i = 0; i < 6; i++) grant_expect_outcome(tag[i], expect_outcome[i], $sformatf("order after a miss, case %0d", i));
  grant_finish();
endtask

// ---------------------------------------------------------------------------
// Doze gap gating on both sides of the threshold

task automatic test_grant_gap();
  int warmup;
  int guard;
  int gap;
  logic [TIME_W-1:0] start[5];
  logic [TIME_W-1:0] finish[5];
  logic [TAG_W-1:0] tag[5];
  int space[5];
  longint fall_before;
  longint end_cycle;
  grant_bring_up(.t_hold(1), .t_aware(1), .t_lowpower(40), .gap(2000));
  warmup = grant_warmup();
  guard = grant_guard();
  gap = grant_gap();
  grant_enter(0, ST_DOZE);
  grant_wait_tx(1'b0, 40_000, "doze");

  // turn-on of each record after the end of the one before
  space = '{0, gap - 16, gap + 16, 100, 3 * gap};
  @(negedge clk);
  for (int i = 0; i < 5; i++) begin
    tag[i] = grant_new_tag();
    if (i == 0) start[i] = local_time + 32'(warmup + guard + 1000);
    else start[i] = finish[i-1] + 32'(space[i] + guard + warmup);
    finish[i] = start[i] + 32'd1000;
    grant_send(start[i], 17'd1000, 1'b0, tag[i]);
  end

  // just under the threshold: the transmitter stays on across the gap
  grant_wait_time(finish[0]);
  fall_before = gm_tx_fall_cycle;
  grant_wait_time(finish[0] + 32'(gap / 2));
  grant_status_check();
  grant_wait_time(start[1]);
  check(gm_tx_fall_cycle == fall_before, $sformatf("gap %0d cycles, threshold %0d: TX request fell in the gap",
                                                   space[1], gap));

  // just over it: the request falls at the end of the burst and rises at the next turn-on
  grant_wait_time(finish[1]);
  end_cycle = cyc;
  grant_wait_time(finish[1] + 32'd16);
  check(gm_tx_fall_cycle >= end_cycle, $sformatf("gap %0d cycles, threshold %0d: TX request did not fall", space[2], gap));
  grant_wait_time(finish[1] + 32'(gap / 2));
  grant_status_check();
  grant_expect_outcome(tag[2], GM_SERVED, "record after a gap over the threshold");

  // a short gap and a long one
  grant_wait_time(finish[2]);
  fall_before = gm_tx_fall_cycle;
  grant_wait_time(start[3]);
  check(gm_tx_fall_cycle == fall_before, "short gap: TX request fell in the gap");
  grant_wait_time(finish[3] + 32'd16);
  check(gm_tx_fall_cycle > fall_before, "long gap: TX request did not fall");
  for (int i = 0; i < 5; i++) grant_expect_outcome(tag[i], GM_SERVED, $sformatf("gap case %0d", i));
  grant_finish();
endtask

// ---------------------------------------------------------------------------
// Receiver sync lost mid-burst, at full power and in doze

task automatic grant_sync_loss_round(input string what);
  int warmup;
  int guard;
  logic [TIME_W-1:0] start_a;
  logic [TIME_W-1:0] start_b;
  logic [TAG_W-1:0] tag_a;
  logic [TAG_W-1:0] tag_b;
  logic [TAG_W-1:0] tag_c;
  warmup = grant_warmup();
  guard = grant_guard();
  tag_a = grant_new_tag();
  tag_b = grant_new_tag();
  tag_c = grant_new_tag();
  @(negedge clk);
  start_a = local_time + 32'(warmup + guard + 1000);
  start_b = start_a + 32'd21_000;
  grant_send(start_a, 17'd20_000, 1'b0, tag_a);
  grant_send(start_b, 17'd500, 1'b0, tag_b);
  grant_expect_outcome(tag_a, GM_SERVED, {what, ": record before the loss"});

  // sync drops halfway through the burst and returns after the next record's start
  grant_wait_time(start_a + 32'd5000);
  u_framer.force_loss = 1'b1;
  wait_cycles(4);
  check(grant_tx_req_count() == 0, {what, ": TX requests low once sync is lost"});
  grant_expect_outcome(tag_b, MISS_SYNC, {what, ": record starting without sync"});
  wait_cycles(2000);
  u_framer.force_loss = 1'b0;
  wait_sync(200_000);
  if (state != ST_DOZE) grant_wait_tx(1'b1, 100_000, {what, ": transmitter back after sync"});
  grant_send_lead(warmup + guard + 1000, 500, tag_c);
  grant_expect_outcome(tag_c, GM_SERVED, {what, ": record after sync returned"});
  grant_drain();
endtask

task automatic test_grant_sync_loss();
  grant_bring_up(.t_hold(1), .t_aware(1), .t_lowpower(40));
  grant_full_power();
  grant_sync_loss_round("full power");
  grant_enter(0, ST_DOZE);
  grant_sync_loss_round("doze");
  grant_finish();
endtask

// ---------------------------------------------------------------------------
// The aware timer expires during a burst, in each mode

task automatic grant_sleep_timers();
  reg_write(ADDR_T_LISTEN, 32'd3);
  reg_write(ADDR_T_SLEEP, 32'd2);
endtask

task automatic test_grant_burst_aware();
  int warmup;
  int guard;
  logic [TAG_W-1:0] tag;
  longint accept_cycle;
  longint expiry_cycle;
  longint end_cycle;
  int lead;
  grant_bring_up(.t_hold(0), .t_aware(2), .t_lowpower(3));
  grant_sleep_timers();
  warmup = grant_warmup();
  guard = grant_guard();
  lead = warmup + guard + 1000;
  grant_wait_lock();
  for (int mode = 0; mode < 3; mode++) begin
    grant_full_power();
    wait_state(ST_ACTIVE_FREE, 400_000, "active-free before the mode");
    grant_enter(mode, grant_aware_of(mode), 400_000);

    // the aware timer counts two frame strobes: a burst spans the second
    wait_frame(2);
    tag = grant_new_tag();
    grant_send_lead(lead, 100_000, tag);
    grant_expect_lead(tag, lead);
    accept_cycle = gm_accept_cycle;
    end_cycle = accept_cycle + lead + 100_000;
    wait_frame(0);
    expiry_cycle = cyc;
    check(expiry_cycle > accept_cycle + 1000 && expiry_cycle < end_cycle,
          $sformatf("mode %0d: stimulus: the aware timer expired outside the burst", mode));
    wait_cycles(64);
    check(state == grant_aware_of(mode), $sformatf("mode %0d: low-power entry at the aware expiry during a burst (%s)",
                                                   mode, state.name()));
    grant_expect_outcome(tag, GM_SERVED, $sformatf("mode %0d: burst across the aware expiry", mode));
    wait_state(grant_low_of(mode), 8 * FRAME_CYCLES, $sformatf("mode %0d: entry after the burst", mode));
    @(negedge clk);
    check(gm_entered[grant_low_of(mode)] >= end_cycle, $sformatf("mode %0d: low-power entry %0d cycles before the burst ended",
                                                              mode, end_cycle - gm_entered[grant_low_of(mode)]));
    metric($sformatf("mode%0d_entry_after_burst", mode), $sformatf("%0d", gm_entered[grant_low_of(mode)] - end_cycle));
  end
  grant_full_power();
  grant_finish();
endtask

// ---------------------------------------------------------------------------
// A grant queued in an aware or listening state holds the receiver-off entry
// until it is served

task automatic grant_queued_round(input psm_state_e where, input psm_state_e off, input string what);
  logic [TAG_W-1:0] tag;
  longint end_cycle;
  int lead;
  wait_state(where, 8 * FRAME_CYCLES, {what, ": state reached"});
  if (where == ST_LISTEN || where == ST_WATCH_ON) begin
    wait (rx_sync === 1'b1 || state != where);
    wait_cycles(1000);
    check(state == where && rx_sync === 1'b1, {what, ": stimulus: sync regained in the listen window"});
  end
  // the aware timer (one frame) runs out long before the turn-on
  tag = grant_new_tag();
  lead = FRAME_CYCLES + 20_000;
  grant_send_lead(lead, 2000, tag);
  grant_expect_lead(tag, lead);
  end_cycle = gm_accept_cycle + lead + 2000;
  wait_cycles(end_cycle - cyc);
  @(negedge clk);
  check(gm_entered[off] < gm_accept_cycle, $sformatf("%s: %s entered at cycle %0d with a grant queued", what,
                                                     off.name(), gm_entered[off]));
  grant_expect_outcome(tag, GM_SERVED, {what, ": queued grant"});
  wait_state(off, 6 * FRAME_CYCLES, {what, ": receiver-off entry after the grant"});
endtask

task automatic test_grant_aware_queued();
  grant_bring_up(.t_hold(0), .t_aware(1), .t_lowpower(2));
  grant_sleep_timers();
  grant_wait_lock();
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 1));
  grant_queued_round(ST_SLEEP_AWARE, ST_ASLEEP, "sleep-aware");
  grant_queued_round(ST_LISTEN, ST_ASLEEP, "listen");

  // watch-on lasts only while the low-power timer runs
  grant_full_power();
  reg_write(ADDR_T_LOWPOWER, 32'd40);
  wait_state(ST_ACTIVE_FREE, 400_000, "active-free before watchful sleep");
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 2));
  wait_state(ST_WATCH_OFF, 8 * FRAME_CYCLES, "watch-off");
  grant_queued_round(ST_WATCH_ON, ST_WATCH_OFF, "watch-on");
  grant_full_power();
  grant_finish();
endtask

// ---------------------------------------------------------------------------
// A grant accepted while the transmitter powers down: the warm-up covers
// the power-down that must finish first

task automatic test_grant_tx_reversal();
  int warmup;
  int guard;
  logic [TAG_W-1:0] tag;
  longint fall_cycle;
  longint aware_cycle;
  longint entry_cycle;
  int lead;
  grant_bring_up(.t_hold(0), .t_aware(1), .t_lowpower(2), .gap(1000));
  grant_tx_times(31_104, 12_442);  // lock 50 us, power-down 20 us
  grant_configure(64, 1000);
  warmup = grant_warmup();
  guard = grant_guard();
  metric("warmup", $sformatf("%0d", warmup));
  grant_enter(0, ST_DOZE);
  grant_wait_tx(1'b0, 100_000, "doze");

  // a burst ends with nothing queued; 1 us into the power-down a grant comes
  tag = grant_new_tag();
  grant_send_lead(warmup + guard + 100, 2000, tag);
  grant_expect_outcome(tag, GM_SERVED, "burst before the power-down");
  grant_limit(100_000, "TX request falling after the burst");
  wait (gm_tx_fall_cycle > gm_accept_cycle);
  grant_unlimit();
  fall_cycle = gm_tx_fall_cycle;
  wait_cycles(fall_cycle + 622 - cyc);
  @(negedge clk);
  check(!u_pmu.idle(), "stimulus: the transmitter is still powering down");
  tag = grant_new_tag();
  grant_send_lead(warmup, 1000, tag);
  grant_expect_lead(tag, warmup);
  grant_expect_outcome(tag, GM_SERVED, "lead of warm-up, 1 us into the power-down");
  grant_drain();

  // doze entered shortly before a queued grant's turn-on
  wait_state(ST_DOZE_AWARE, 4 * FRAME_CYCLES, "low-power timer");
  @(negedge clk);
  aware_cycle = gm_entered[ST_DOZE_AWARE];
  wait_cycles(aware_cycle + FRAME_CYCLES - 5000 - cyc);
  tag = grant_new_tag();
  lead = 5000 + 622 + guard + warmup;
  grant_send_lead(lead, 1000, tag);
  grant_expect_lead(tag, lead);
  wait_state(ST_DOZE, 10_000, "doze entry before the turn-on");
  @(negedge clk);
  entry_cycle = gm_entered[ST_DOZE];
  wait_cycles(gm_accept_cycle + lead - cyc);
  check(gm_tx_fall_cycle >= entry_cycle - 8 && gm_tx_fall_cycle < gm_accept_cycle + lead - guard - warmup,
        "stimulus: the TX request fell at doze entry, before the turn-on");
  grant_expect_outcome(tag, GM_SERVED, "doze entered 1 us before the turn-on");
  grant_finish();
endtask

// ---------------------------------------------------------------------------
// Transmitter ready across a reversal. In doze the TX domains walk down after
// a burst; a grant or a wake in mid power-down reverses them, and the old high
// acknowledgment must not count as ready until the new rising leg is back.

function automatic logic [NUM_DOMAINS-1:0] grant_tx_up();
  return u_pmu.up_mask() & GRANT_TX_MASK;
endfunction

function automatic int grant_tx_down_total();
  int total = 0;
  for (int d = 0; d < NUM_DOMAINS; d++) if (DOMAIN_KIND[d] == DK_TX) total += int'(u_pmu.down_cycles[d]);
  return total;
endfunction

// A served burst in doze, then the cycle its TX request falls
task automatic grant_burst_then_fall(input string what, output longint fall_cycle);
  logic [TAG_W-1:0] tag;
  longint fall_before;
  fall_before = gm_tx_fall_cycle;
  tag = grant_new_tag();
  grant_send_lead(grant_warmup() + grant_guard() + 100, 500, tag);
  grant_expect_outcome(tag, GM_SERVED, {what, ": burst before the power-down"});
  grant_limit(20_000, {what, ": TX request falling after the burst"});
  wait (gm_tx_fall_cycle > fall_before && gm_tx_fall_cycle > gm_accept_cycle);
  grant_unlimit();
  fall_cycle = gm_tx_fall_cycle;
endtask

// Wait for a record's start and sample the PMU's true TX state there; the
// record must come out as the specification gives it, and a served record
// must have every TX domain up from its start to its end.
task automatic grant_judge_start(input logic [TAG_W-1:0] tag, input int outcome, input string what);
  longint start_cycle;
  longint end_cycle;
  logic [NUM_DOMAINS-1:0] up_at_start;
  bit down_in_burst;
  grant_wait_accept(tag);
  start_cycle = gm_accept_cycle + rbl_psm_grant_model_lead(gm, int'(tag));
  end_cycle = start_cycle + 1000;
  wait_cycles(start_cycle - cyc);
  @(negedge clk);
  up_at_start = grant_tx_up();
  down_in_burst = 1'b0;
  while (cyc < end_cycle) begin
    @(negedge clk);
    if (grant_tx_up() != GRANT_TX_MASK && rx_sync === 1'b1) down_in_burst = 1'b1;
  end
  grant_expect_outcome(tag, outcome, what);
  if (outcome == GM_SERVED) begin
    check(up_at_start == GRANT_TX_MASK, $sformatf("%s: served with TX domains %b of %b up at its start", what,
                                                  up_at_start, GRANT_TX_MASK));
    check(!down_in_burst, $sformatf("%s: served with a TX domain not up during the burst", what));
  end
endtask

task automatic test_grant_tx_ready_reversal();
  int warmup;
  int guard;
  int down;
  int down_total;
  int points[$];
  int reversals;
  logic [TAG_W-1:0] tag;
  longint fall_cycle;
  grant_bring_up(.t_hold(0), .t_aware(1), .t_lowpower(80), .gap(1000));
  grant_tx_times(2_000, 3_000);
  grant_configure(64, 1000);
  warmup = grant_warmup();
  guard = grant_guard();
  down = 3_000;
  down_total = grant_tx_down_total();
  metric("warmup", $sformatf("%0d", warmup));
  grant_enter(0, ST_DOZE);
  grant_wait_tx(1'b0, 100_000, "doze");

  // Points in the walk down, measured from the first TX request falling. In
  // the maximum build the later points fall in the second TX domain's
  // power-down.
  points = '{40, down / 2, down - 300};
  if (grant_tx_domains() > 1) points = '{40, down / 2, down + 200, down + down / 2, down_total - 300};
  reversals = 0;

  // A grant whose lead is the warm-up, or the warm-up and half the guard,
  // reverses the walk; it must be served with the transmitter really up.
  foreach (points[i]) begin
    string what;
    int lead;
    what = $sformatf("grant reversal %0d cycles into the power-down", points[i]);
    grant_burst_then_fall(what, fall_cycle);
    wait_cycles(fall_cycle + points[i] - cyc);
    @(negedge clk);
    check(grant_tx_up() != GRANT_TX_MASK && !u_pmu.idle(), {what, ": stimulus: a TX domain is powering down"});
    lead = i % 2 == 0 ? warmup : warmup + guard / 2;
    tag = grant_new_tag();
    grant_send_lead(lead, 1000, tag);
    grant_expect_lead(tag, lead);
    grant_judge_start(tag, GM_SERVED, what);
    grant_drain();
    grant_wait_tx(1'b0, 100_000, {what, ": walk down after the grant"});
  end

  // A software wake reverses the walk; a grant with a short lead right after
  // the reversal finds the transmitter not acknowledged, because the domain
  // still has to finish its power-down and rise again.
  foreach (points[i]) begin
    string what;
    longint rise_before;
    int lead;
    what = $sformatf("wake reversal %0d cycles into the power-down", points[i]);
    grant_burst_then_fall(what, fall_cycle);
    wait_cycles(fall_cycle + points[i] - 3 - cyc);
    rise_before = gm_tx_rise_cycle;
    reg_write(ADDR_CTRL, ctrl_value(1'b1, 0, 1'b1));
    grant_limit(32, {what, ": TX request reversal after the wake"});
    wait (gm_tx_rise_cycle > rise_before);
    grant_unlimit();
    reversals++;
    lead = 200;
    @(negedge clk);
    check(grant_tx_up() != GRANT_TX_MASK && !u_pmu.idle(), {what, ": stimulus: a TX domain still powering down"});
    tag = grant_new_tag();
    grant_send_lead(lead, 500, tag);
    grant_expect_lead(tag, lead);
    check(grant_tx_up() != GRANT_TX_MASK, {what, ": stimulus: TX domain still down at acceptance"});
    grant_judge_start(tag, MISS_LEAD, what);
    grant_drain();
    wait_state(ST_DOZE, 4 * FRAME_CYCLES, {what, ": back to doze"});
    grant_wait_tx(1'b0, 100_000, {what, ": walk down in doze"});
  end
  metric("wake_reversals", $sformatf("%0d", reversals));
  grant_finish();
endtask

task automatic test_grant_time_wrap();
  longint to_wrap;
  logic [TAG_W-1:0] tag[2];
  int served;
  int up;
  int down;
  to_wrap = (64'd1 << 32) - longint'(LOCAL_TIME_START);
  if (to_wrap > 30_000_000)
    tb_fail($sformatf("the local time starts at 0x%08h, %0d cycles before its wrap: run this test in the wrap build",
                      LOCAL_TIME_START, to_wrap));
  max_cycles = to_wrap + 10_000_000;

  // Straight out of reset: records half the range ahead and just behind are past
  boot();
  grant_limit(64, "grant port ready after reset");
  wait (grant_ready === 1'b1);
  grant_unlimit();
  for (int i = 0; i < 2; i++) tag[i] = grant_new_tag();
  @(negedge clk);
  grant_send(local_time + 32'h8000_0010, 17'd100, 1'b0, tag[0]);
  grant_send(local_time - 32'd256, 17'd100, 1'b0, tag[1]);
  grant_expect_outcome(tag[0], MISS_PAST, "start half the time range ahead");
  grant_expect_outcome(tag[1], MISS_PAST, "start just behind the local time");
  wait_sync(400_000);
  grant_drain();

  up = 1000 + int'($urandom % 2000);
  down = 500 + int'($urandom % 1000);
  reg_write(ADDR_T_HOLD, 32'd1);
  reg_write(ADDR_T_AWARE, 32'd1);
  reg_write(ADDR_T_LOWPOWER, 32'd3);
  grant_tx_times(up, down);
  grant_configure(64, 200 + int'($urandom % 3000));
  restart_hold();
  olt_allow(3'b001);
  $display("grant wrap: TX up %0d down %0d cycles, warm-up %0d, guard %0d, gap %0d", up, down, grant_warmup(),
           grant_guard(), grant_gap());

  // The train starts half a million cycles before the wrap and aims one
  // batch at it: a burst across the wrap, an overlapping record, and a record
  // whose turn-on time lies before the wrap and its start after it.
  grant_wait_time(32'd0 - 32'd500_000);
  metric("cycles_to_train", $sformatf("%0d", cyc));
  grant_train_wrap_aim = 1'b1;
  grant_train_run = 1'b1;
  fork
    grant_train_source();
  join_none
  for (int round = 0; round < 3; round++) begin
    reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
    grant_train_for(3 * FRAME_CYCLES);
    reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
    grant_train_for(FRAME_CYCLES);
  end
  grant_train_run = 1'b0;
  check(local_time < 32'h8000_0000 && local_expect >= (64'd1 << 32), "stimulus: the train crossed the wrap");
  grant_finish();

  served = 0;
  foreach (grant_wrap_tags[i]) if (rbl_psm_grant_model_outcome(gm, int'(grant_wrap_tags[i])) == GM_SERVED) served++;
  metric("records_across_wrap", $sformatf("%0d", grant_wrap_across));
  metric("records_turn_on_before_wrap", $sformatf("%0d", grant_wrap_turn_on_before));
  metric("records_accepted_before_wrap", $sformatf("%0d", grant_wrap_accept_before));
  metric("wrap_records_served", $sformatf("%0d", served));
  metric("train_records_sent", $sformatf("%0d", grant_train_records));
  check(grant_wrap_across > 0 && grant_wrap_turn_on_before > 0 && grant_wrap_accept_before > 0,
        "stimulus: records across the wrap, with a turn-on before it, and accepted before it");
  check(served > 0, "stimulus: a record at the wrap was served");
endtask

function automatic logic [TIME_W-1:0] grant_start_of(input logic [TAG_W-1:0] tag);
  return grant_accepted_start[int'(tag)];
endfunction

task automatic grant_misses_now(output int counter, output int reports);
  logic [31:0] data;
  counter_read(CNT_GRANT_MISS, data);
  counter = int'(data);
  reports = rbl_psm_grant_model_stat(gm, GM_ST_MISSED);
endtask

task automatic grant_clear_miss_irq();
  reg_write(ADDR_IRQ_STATUS, 32'(1) << IRQ_GRANT_MISS);
endtask

// One miss report: reason at the port, the cycle it lands in, the interrupt
// and the MISSES counter. A start miss lands in its start cycle exactly.
task automatic grant_expect_start_miss(input logic [TAG_W-1:0] tag, input logic [TIME_W-1:0] start, input int reason,
                                       input string what);
  grant_expect_outcome(tag, reason, what);
  check(grant_miss_reason_seen.exists(int'(tag)), $sformatf("%s: no miss report for record 0x%04h", what, tag));
  check(grant_miss_reason_seen[int'(tag)] == reason,
        $sformatf("%s: o_miss_reason %0d, the specification gives %0d", what, grant_miss_reason_seen[int'(tag)],
                  reason));
  check(TIME_W'(grant_miss_time[int'(tag)]) == start,
        $sformatf("%s: miss report at local time 0x%08h, start 0x%08h", what, TIME_W'(grant_miss_time[int'(tag)]),
                  start));
endtask

task automatic grant_expect_miss_count(input int counter_before, input int reports_before, input int added,
                                       input string what);
  int counter;
  int reports;
  logic [31:0] irq;
  grant_misses_now(counter, reports);
  check(reports - reports_before == added,
        $sformatf("%s: %0d miss reports, the test expects %0d", what, reports - reports_before, added));
  check(counter - counter_before == added,
        $sformatf("%s: MISSES counter rose by %0d for %0d reports", what, counter - counter_before, added));
  reg_read(ADDR_IRQ_STATUS, irq);
  check(irq[IRQ_GRANT_MISS] == 1'b1, {what, ": grant-miss interrupt cause not set"});
endtask

// Sync lost after a record was queued and back a few hundred cycles before
// its start: transmission is allowed and sync is high at start minus 1, but
// the transmitter is still powering up.
task automatic grant_late_after_sync_round(input string what);
  logic [TIME_W-1:0] start;
  logic [TIME_W-1:0] frame_time;
  logic [TAG_W-1:0] tag;
  int counter;
  int reports;
  grant_clear_miss_irq();
  grant_misses_now(counter, reports);

  // sync returns at the first frame start 2,000 cycles after the release
  wait_frame(0);
  @(negedge clk);
  frame_time = local_time;
  start = frame_time + 32'(FRAME_CYCLES) + 32'd400;
  tag = grant_new_tag();
  grant_send(start, 17'd500, 1'b0, tag);
  grant_wait_accept(tag);
  wait_cycles(1000);
  u_framer.force_loss = 1'b1;
  grant_wait_tx(1'b0, 40_000, {what, ": transmitter off without sync"});
  grant_wait_time(frame_time + 32'd40_000);
  u_framer.force_loss = 1'b0;

  grant_wait_time(start);
  check(grant_sync_rise_cycle > cyc - 600 && grant_sync_rise_cycle < cyc - 8,
        $sformatf("%s: stimulus: sync back %0d cycles before the start", what, cyc - grant_sync_rise_cycle));
  check(grant_tx_up() != GRANT_TX_MASK, {what, ": stimulus: transmitter still powering up at the start"});
  grant_expect_start_miss(tag, start, MISS_LATE, what);
  grant_drain();
  grant_expect_miss_count(counter, reports, 1, what);
endtask

// WARMUP written below the transmitter's power-up: the record is taken with
// a lead over that warm-up, and its turn-on comes too late.
task automatic grant_late_short_warmup_round(input int warmup, input string what);
  logic [TIME_W-1:0] start;
  logic [TAG_W-1:0] tag;
  int lead;
  int counter;
  int reports;
  reg_write(ADDR_WARMUP, 32'(warmup));
  wait_cycles(4);
  check(grant_warmup() == warmup, {what, ": grant model follows the WARMUP write"});
  grant_clear_miss_irq();
  grant_misses_now(counter, reports);
  check(grant_tx_all_off(), {what, ": stimulus: transmitter off before the record"});

  tag = grant_new_tag();
  lead = warmup + grant_guard() + 1000;
  grant_send_lead(lead, 500, tag);
  grant_expect_lead(tag, lead);
  start = grant_start_of(tag);
  grant_wait_time(start);
  check(grant_tx_up() != GRANT_TX_MASK, {what, ": stimulus: transmitter still powering up at the start"});
  grant_expect_start_miss(tag, start, MISS_LATE, what);
  grant_drain();
  grant_expect_miss_count(counter, reports, 1, what);
  reg_write(ADDR_WARMUP, 32'(grant_warmup_rule()));
  wait_cycles(4);
endtask

task automatic test_grant_miss_late();
  grant_bring_up(.t_hold(1), .t_aware(1), .t_lowpower(40));
  grant_tx_times(2000, 1000);
  grant_configure(64, 1000);
  rbl_psm_grant_model_warmup_floor(gm, grant_warmup_rule());
  grant_full_power();
  grant_late_after_sync_round("sync back before the start");
  wait_sync(200_000);
  grant_wait_tx(1'b1, 100_000, "transmitter back after sync");

  grant_enter(0, ST_DOZE);
  grant_wait_tx(1'b0, 40_000, "doze");
  grant_late_short_warmup_round(200, "warm-up of 200 cycles in doze");
  grant_finish();
endtask

// A record accepted in asleep or watch-off wakes nothing. With its start
// before the timed wake, transmission is not allowed at start minus 1.
// A past record accepted 2 cycles before that start has its report due in
// the same cycle, so it gives way to the start miss and leaves one cycle
// later. Its start lies before the end of the record ahead of it, so its
// reason is order.
task automatic grant_state_round(input int mode, input string what);
  psm_state_e low;
  logic [TIME_W-1:0] start;
  logic [TAG_W-1:0] tag;
  logic [TAG_W-1:0] past_tag;
  longint accept_cycle;
  int lead;
  int counter;
  int reports;
  low = grant_low_of(mode);
  grant_full_power();
  wait_state(ST_ACTIVE_FREE, 400_000, {what, ": active-free before the mode"});
  grant_clear_miss_irq();
  grant_misses_now(counter, reports);
  reg_write(ADDR_CTRL, ctrl_value(1'b1, mode));
  wait_state(low, 8 * FRAME_CYCLES, {what, ": receiver-off state"});
  @(negedge clk);

  tag = grant_new_tag();
  lead = grant_warmup() + grant_guard() + 20_000;
  grant_send_lead(lead, 500, tag);
  grant_expect_lead(tag, lead);
  accept_cycle = gm_accept_cycle;
  start = grant_start_of(tag);

  past_tag = grant_new_tag();
  grant_wait_time(start - 32'd3);
  grant_send(local_time - 32'd100, 17'd10, 1'b0, past_tag);
  grant_wait_accept(past_tag);
  check(grant_accepted_time[int'(past_tag)] == start - 32'd2,
        {what, ": stimulus: past record accepted 2 cycles before the start"});

  grant_wait_time(start);
  check(state == low && gm_entered[low] < accept_cycle,
        {what, ": stimulus: still in the receiver-off state at the start"});
  check(grant_tx_req_count() == 0, {what, ": TX requested in a receiver-off state"});
  grant_expect_start_miss(tag, start, MISS_STATE, what);
  grant_expect_outcome(past_tag, MISS_ORDER, {what, ": past record beside the start miss"});
  check(TIME_W'(grant_miss_time[int'(past_tag)]) == start + 32'd1,
        $sformatf("%s: order miss reported %0d cycles after the start, not in the next cycle", what,
                  signed'(TIME_W'(grant_miss_time[int'(past_tag)]) - start)));
  grant_drain();
  grant_expect_miss_count(counter, reports, 2, what);
endtask

task automatic test_grant_miss_state();
  grant_bring_up(.t_hold(0), .t_aware(1), .t_lowpower(3));
  grant_sleep_timers();
  grant_wait_lock();
  grant_state_round(1, "asleep");
  grant_state_round(2, "watch-off");
  grant_full_power();
  grant_finish();
endtask

// ---------------------------------------------------------------------------
// A GUARD or WARMUP write meeting an acceptance. A record accepted up to two
// cycles after the write's access cycle keeps the old values, and one
// accepted three or more cycles after it takes the new ones.

// Write and offer so the record is accepted offset cycles after the write
task automatic grant_write_with_record(input logic [ADDR_W-1:0] addr, input int value, input int offset,
                                       input int lead, input logic [TAG_W-1:0] tag, input string what);
  logic [TIME_W-1:0] start;
  @(negedge clk);
  check(u_grant.quiet() && grant_ready === 1'b1, {what, ": stimulus: source idle and queue open"});

  // The write's access cycle is 2 cycles after the call, an offer is taken 1 cycle after its own.
  fork
    reg_write(addr, 32'(value));
    begin
      repeat (offset + 1) @(negedge clk);
      grant_send(local_time + 32'd1 + 32'(lead), 17'd500, 1'b0, tag);
    end
  join
  grant_wait_accept(tag);
  check(gm_accept_cycle - grant_config_write_cycle == offset && grant_config_write_addr == addr,
        $sformatf("%s: stimulus: record accepted %0d cycles after the write, aimed at %0d", what,
                  gm_accept_cycle - grant_config_write_cycle, offset));
  check(rbl_psm_grant_model_lead(gm, int'(tag)) == lead, {what, ": stimulus: lead at acceptance"});
endtask

task automatic test_grant_config_write();
  int rule;
  int high;
  int guard;
  int offsets[4];
  logic [TAG_W-1:0] tag;
  longint rise_before;
  longint turn_on;
  grant_bring_up(.t_hold(1), .t_aware(1), .t_lowpower(40));
  grant_tx_times(2000, 1000);
  grant_configure(64, 1000);
  rule = grant_warmup_rule();
  high = rule + 4000;
  guard = grant_guard();
  offsets = '{0, 1, 2, 3};
  grant_enter(0, ST_DOZE);
  grant_wait_tx(1'b0, 40_000, "doze");

  // GUARD raised by 5,000: the turn-on time, and so the TX request, moves with it
  foreach (offsets[i]) begin
    string what;
    int taken;
    int lead;
    what = $sformatf("GUARD raised, record %0d cycles after the write", offsets[i]);
    taken = offsets[i] >= 3 ? guard + 5000 : guard;
    lead = rule + guard + 5000 + 3000;
    reg_write(ADDR_GUARD, 32'(guard));
    wait_cycles(4);
    rise_before = gm_tx_rise_cycle;
    tag = grant_new_tag();
    grant_write_with_record(ADDR_GUARD, guard + 5000, offsets[i], lead, tag, what);
    turn_on = gm_accept_cycle + lead - taken - rule;
    grant_limit(lead, {what, ": TX request at the turn-on"});
    while (gm_tx_rise_cycle == rise_before) @(gm_tx_rise_cycle);
    grant_unlimit();
    grant_check_later(gm_tx_rise_cycle >= turn_on && gm_tx_rise_cycle <= turn_on + GRANT_FIXED_LATENCY,
                      $sformatf("%s: TX request rose %0d cycles after the turn-on for a guard of %0d", what,
                                gm_tx_rise_cycle - turn_on, taken));
    grant_expect_outcome(tag, GM_SERVED, what);
    grant_drain();
    grant_wait_tx(1'b0, 40_000, {what, ": transmitter off again"});
  end
  reg_write(ADDR_GUARD, 32'(guard));

  // WARMUP raised: a lead between the two values is a lead miss only with the new one
  foreach (offsets[i]) begin
    string what;
    bit takes_new;
    what = $sformatf("WARMUP raised, record %0d cycles after the write", offsets[i]);
    takes_new = offsets[i] >= 3;
    reg_write(ADDR_WARMUP, 32'(rule));
    wait_cycles(4);
    tag = grant_new_tag();
    grant_write_with_record(ADDR_WARMUP, high, offsets[i], rule + 1000, tag, what);
    grant_expect_outcome(tag, takes_new ? MISS_LEAD : GM_SERVED, what);
    grant_drain();
    grant_wait_tx(1'b0, 40_000, {what, ": transmitter off again"});
  end

  // WARMUP lowered: the same lead is a lead miss only with the old one
  foreach (offsets[i]) begin
    string what;
    bit takes_new;
    what = $sformatf("WARMUP lowered, record %0d cycles after the write", offsets[i]);
    takes_new = offsets[i] >= 3;
    reg_write(ADDR_WARMUP, 32'(high));
    wait_cycles(4);
    tag = grant_new_tag();
    grant_write_with_record(ADDR_WARMUP, rule, offsets[i], rule + 1000, tag, what);
    grant_expect_outcome(tag, takes_new ? GM_SERVED : MISS_LEAD, what);
    grant_drain();
    grant_wait_tx(1'b0, 40_000, {what, ": transmitter off again"});
  end
  reg_write(ADDR_WARMUP, 32'(rule));
  grant_finish();
endtask

// ---------------------------------------------------------------------------
// Full queue: a waiting record is taken in the head's start cycle, and an
// acceptance miss that fills the queue drops ready for its check cycle only

task automatic grant_fill(input int count, input logic [TIME_W-1:0] first_start, input int spacing,
                          ref logic [TAG_W-1:0] tags[$]);
  for (int i = 0; i < count; i++) begin
    tags.push_back(grant_new_tag());
    grant_send(first_start + 32'(spacing * i), 17'd400, 1'b0, tags[tags.size()-1]);
  end
endtask

task automatic test_grant_full_head();
  logic [TIME_W-1:0] first_start;
  logic [TAG_W-1:0] tags[$];
  logic [TAG_W-1:0] waiting;
  logic [TAG_W-1:0] on_time;
  logic [TAG_W-1:0] order_tag;
  logic [TAG_W-1:0] after_tag;
  grant_bring_up(.t_hold(1), .t_aware(1), .t_lowpower(40));
  grant_full_power();

  // one record waits behind a full queue
  @(negedge clk);
  first_start = local_time + 32'(grant_warmup() + grant_guard() + 3000);
  grant_fill(GRANT_DEPTH, first_start, 600, tags);
  waiting = grant_new_tag();
  grant_send(first_start + 32'(600 * GRANT_DEPTH), 17'd400, 1'b0, waiting);
  grant_wait_time(first_start - 32'd100);
  check(grant_ready === 1'b0 && grant_valid === 1'b1 && grant_tag == waiting,
        "stimulus: a record waits on the full queue");
  grant_wait_accept(waiting);
  check(grant_accepted_time[int'(waiting)] == first_start,
        $sformatf("record waiting on the full queue taken %0d cycles after the head's start",
                  signed'(grant_accepted_time[int'(waiting)] - first_start)));

  // a record offered in the next head's start cycle is taken in it
  on_time = grant_new_tag();
  grant_wait_time(first_start + 32'd599);
  check(grant_ready === 1'b0, "stimulus: queue full again before the second head's start");
  grant_send(first_start + 32'(600 * (GRANT_DEPTH + 1)), 17'd400, 1'b0, on_time);
  grant_wait_accept(on_time);
  check(grant_accepted_time[int'(on_time)] == first_start + 32'd600,
        $sformatf("record offered in the head's start cycle taken %0d cycles after it",
                  signed'(grant_accepted_time[int'(on_time)] - first_start - 32'd600)));
  foreach (tags[i]) grant_expect_outcome(tags[i], GM_SERVED, "record of the full queue");
  grant_expect_outcome(waiting, GM_SERVED, "record taken at the head's start");
  grant_expect_outcome(on_time, GM_SERVED, "record offered in the head's start cycle");
  grant_drain();

  // GRANT_DEPTH - 1 records queued, then an order miss and a record right behind it
  tags.delete();
  @(negedge clk);
  first_start = local_time + 32'(grant_warmup() + grant_guard() + 3000);
  grant_fill(GRANT_DEPTH - 1, first_start, 600, tags);
  order_tag = grant_new_tag();
  after_tag = grant_new_tag();
  grant_send(first_start + 32'd100, 17'd100, 1'b0, order_tag);
  grant_send(first_start + 32'(600 * GRANT_DEPTH), 17'd400, 1'b0, after_tag);
  grant_wait_accept(after_tag);
  check(grant_accepted_time[int'(after_tag)] == grant_accepted_time[int'(order_tag)] + 32'd2,
        $sformatf("record behind an acceptance miss on a full queue taken %0d cycles after it, not 2",
                  signed'(grant_accepted_time[int'(after_tag)] - grant_accepted_time[int'(order_tag)])));
  grant_expect_outcome(order_tag, MISS_ORDER, "record overlapping the one before, filling the queue");
  foreach (tags[i]) grant_expect_outcome(tags[i], GM_SERVED, "record ahead of the acceptance miss");
  grant_expect_outcome(after_tag, GM_SERVED, "record behind the acceptance miss");
  grant_finish();
endtask

task automatic grant_forced_entry_round(input int before_entry, input string what);
  logic [TIME_W-1:0] frame_time;
  longint frame_cycle;
  logic [TAG_W-1:0] tag;
  logic [31:0] forced_before;
  logic [31:0] entries_before;
  logic [31:0] forced_after;
  logic [31:0] entries_after;
  logic [31:0] cause;

  // doze-aware entered from doze on a frame strobe, two cycles after the frame sync
  wait_state(ST_DOZE, 4 * FRAME_CYCLES, {what, ": doze"});
  wait_state(ST_DOZE_AWARE, 4 * FRAME_CYCLES, {what, ": doze-aware after the low-power timer"});
  @(negedge clk);
  check(gm_entered[ST_DOZE_AWARE] == grant_frame_cycle + 3,
        $sformatf("%s: doze-aware entered %0d cycles after the frame sync, not 3", what,
                  gm_entered[ST_DOZE_AWARE] - grant_frame_cycle));
  frame_time = grant_frame_time + 32'(FRAME_CYCLES);
  frame_cycle = grant_frame_cycle + FRAME_CYCLES;
  counter_read(CNT_WAKE_FORCED, forced_before);
  counter_read(CNT_ENTRY_DOZE, entries_before);

  // the flag at E - before_entry, where E is 3 cycles after the next frame sync
  tag = grant_new_tag();
  grant_wait_time(frame_time + 32'(2 - before_entry));
  grant_send(local_time + 32'(grant_warmup() + grant_guard() + 5000), 17'd500, 1'b1, tag);
  grant_wait_accept(tag);
  check(grant_frame_cycle == frame_cycle && gm_accept_cycle == frame_cycle + 3 - before_entry,
        $sformatf("%s: stimulus: forced flag %0d cycles after the frame sync, aimed at %0d", what,
                  gm_accept_cycle - grant_frame_cycle, 3 - before_entry));
  wait_state(ST_ACTIVE_HELD, 16, {what, ": forced wake"});
  @(negedge clk);

  counter_read(CNT_WAKE_FORCED, forced_after);
  counter_read(CNT_ENTRY_DOZE, entries_after);
  reg_read(ADDR_CAUSE, cause);
  check(forced_after - forced_before == 1, $sformatf("%s: %0d forced wakes counted", what, forced_after - forced_before));
  check(cause[2:0] == CAUSE_FORCED, $sformatf("%s: CAUSE %0d after a forced wake", what, cause[2:0]));
  if (before_entry >= 2) begin
    check(gm_entered[ST_ACTIVE_HELD] == frame_cycle + 3 && gm_entered[ST_DOZE] < frame_cycle,
          $sformatf("%s: doze-aware should go to active-held at the strobe; active-held at %0d, doze at %0d, frame %0d",
                    what, gm_entered[ST_ACTIVE_HELD], gm_entered[ST_DOZE], frame_cycle));
    check(entries_after == entries_before, {what, ": doze entry counted although the wake won"});
  end else begin
    check(gm_entered[ST_DOZE] == frame_cycle + 3 && gm_entered[ST_ACTIVE_HELD] == frame_cycle + 4,
          $sformatf("%s: doze should be entered at the strobe and left a cycle later; doze at %0d, active-held at %0d, frame %0d",
                    what, gm_entered[ST_DOZE], gm_entered[ST_ACTIVE_HELD], frame_cycle));
    check(entries_after - entries_before == 1, {what, ": doze entry not counted before the wake"});
  end
  grant_expect_outcome(tag, GM_SERVED, {what, ": the forced record itself"});
endtask

task automatic test_grant_forced_entry();
  grant_bring_up(.t_hold(1), .t_aware(1), .t_lowpower(1));
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
  grant_forced_entry_round(2, "forced flag 2 cycles before doze entry");
  grant_forced_entry_round(1, "forced flag 1 cycle before doze entry");
  grant_full_power();
  grant_finish();
endtask

// ---------------------------------------------------------------------------
// A GAP write meeting an acceptance. GAP is read continuously, so a record
// accepted with the write is bridged to the burst ahead of it by the new
// value when that burst ends long after the write.

task automatic grant_gap_write_round(input int old_gap, input int new_gap, input string what);
  logic [TIME_W-1:0] start_ahead;
  logic [TIME_W-1:0] end_ahead;
  logic [TIME_W-1:0] start_next;
  logic [TAG_W-1:0] tag_ahead;
  logic [TAG_W-1:0] tag_next;
  longint fall_before;
  int space;
  bit bridged;
  reg_write(ADDR_GAP, 32'(old_gap));
  wait_cycles(8);
  check(grant_gap() == old_gap, {what, ": grant model follows the GAP write"});

  // the next turn-on lies halfway between the two gaps after the burst ahead
  space = (old_gap + new_gap) / 2;
  bridged = space <= new_gap;
  tag_ahead = grant_new_tag();
  tag_next = grant_new_tag();
  @(negedge clk);
  start_ahead = local_time + 32'(grant_warmup() + grant_guard() + 1000);
  end_ahead = start_ahead + 32'd6000;
  start_next = end_ahead + 32'(space + grant_guard() + grant_warmup());
  grant_send(start_ahead, 17'd6000, 1'b0, tag_ahead);
  grant_wait_time(start_ahead + 32'd1000);

  // the write's access cycle is 2 cycles after the call, the record is taken 2 cycles after its offer call
  fork
    reg_write(ADDR_GAP, 32'(new_gap));
    grant_send(start_next, 17'd500, 1'b0, tag_next);
  join
  grant_wait_accept(tag_next);
  check(gm_accept_cycle - grant_config_write_cycle == -1 && grant_config_write_addr == ADDR_GAP,
        $sformatf("%s: stimulus: record accepted %0d cycles after the GAP write", what,
                  gm_accept_cycle - grant_config_write_cycle));

  grant_wait_time(end_ahead);
  fall_before = gm_tx_fall_cycle;
  grant_wait_time(end_ahead + 32'(space / 2));
  grant_status_check();
  grant_wait_time(start_next - 32'(grant_guard() + grant_warmup()));
  if (bridged)
    check(gm_tx_fall_cycle == fall_before, $sformatf("%s: TX request fell in a gap of %0d cycles, GAP now %0d", what,
                                                     space, new_gap));
  else
    check(gm_tx_fall_cycle > fall_before, $sformatf("%s: TX request held over a gap of %0d cycles, GAP now %0d", what,
                                                    space, new_gap));
  grant_expect_outcome(tag_ahead, GM_SERVED, {what, ": burst ahead"});
  grant_expect_outcome(tag_next, GM_SERVED, {what, ": record taken with the write"});
  grant_drain();
  grant_wait_tx(1'b0, 40_000, {what, ": transmitter off again"});
endtask

task automatic test_grant_gap_write();
  grant_bring_up(.t_hold(1), .t_aware(1), .t_lowpower(40), .gap(2000));
  grant_enter(0, ST_DOZE);
  grant_wait_tx(1'b0, 40_000, "doze");
  grant_gap_write_round(2000, 6000, "GAP raised");
  grant_gap_write_round(6000, 2000, "GAP lowered");
  grant_finish();
endtask

// ---------------------------------------------------------------------------
// A record accepted in the cycle the operational state is lost. The loss is a
// remote wake and the record is queued as any other: in doze it is served,
// and in asleep its start comes before receiver sync is back.

task automatic grant_os_lost_meeting(input int lead, input string what, output logic [TAG_W-1:0] tag);
  logic [31:0] remote_before;
  logic [31:0] remote_after;
  logic [31:0] cause;
  longint event_cycle;
  psm_state_e state_before;
  counter_read(CNT_WAKE_REMOTE, remote_before);
  state_before = state;
  tag = grant_new_tag();
  @(negedge clk);
  u_olt.send(OLT_OS_LOST);
  grant_send(local_time + 32'd1 + 32'(lead), 17'd500, 1'b0, tag);
  @(posedge clk iff olt_valid === 1'b1);
  event_cycle = cyc - 1;
  grant_wait_accept(tag);
  check(gm_accept_cycle == event_cycle, $sformatf("%s: stimulus: record accepted %0d cycles after the loss", what,
                                                  gm_accept_cycle - event_cycle));
  wait_cycles(8);
  check(state_before == ST_DOZE || state_before == ST_ASLEEP, {what, ": stimulus: low-power state before the loss"});
  check(gm_entered[ST_ACTIVE_HELD] > event_cycle && gm_entered[ST_ACTIVE_HELD] <= event_cycle + 4,
        $sformatf("%s: active-held %0d cycles after the loss", what, gm_entered[ST_ACTIVE_HELD] - event_cycle));
  counter_read(CNT_WAKE_REMOTE, remote_after);
  reg_read(ADDR_CAUSE, cause);
  check(remote_after - remote_before == 1, $sformatf("%s: %0d remote wakes counted", what, remote_after - remote_before));
  check(cause[2:0] == CAUSE_REMOTE, $sformatf("%s: CAUSE %0d after the loss", what, cause[2:0]));
  check(rbl_psm_grant_model_lead(gm, int'(tag)) == lead, {what, ": stimulus: lead at acceptance"});
endtask

task automatic test_grant_os_lost();
  logic [TAG_W-1:0] tag;
  logic [TIME_W-1:0] start;
  logic [TIME_W-1:0] next_frame;
  grant_bring_up(.t_hold(0), .t_aware(1), .t_lowpower(3));
  grant_sleep_timers();

  // doze with the transmitter off
  grant_enter(0, ST_DOZE);
  grant_wait_tx(1'b0, 40_000, "doze");
  grant_os_lost_meeting(grant_warmup() + grant_guard() + 2000, "doze", tag);
  grant_expect_outcome(tag, GM_SERVED, "doze: record accepted with the loss");
  grant_drain();
  olt_allow(3'b111);

  // asleep, a few thousand cycles after a frame start: sync needs the next one
  grant_wait_lock();
  grant_full_power();
  wait_state(ST_ACTIVE_FREE, 400_000, "active-free before cyclic sleep");
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 1));
  wait_state(ST_ASLEEP, 8 * FRAME_CYCLES, "asleep");
  next_frame = grant_frame_time;
  while (signed'(next_frame - local_time) < 0) next_frame += 32'(FRAME_CYCLES);
  grant_wait_time(next_frame + 32'd100);
  check(state == ST_ASLEEP, "stimulus: still asleep at the frame start");
  grant_os_lost_meeting(grant_warmup() + grant_guard() + 2000, "asleep", tag);
  start = grant_start_of(tag);
  grant_wait_time(start);
  check(rx_sync !== 1'b1, "stimulus: receiver sync still low at the start");
  grant_expect_start_miss(tag, start, MISS_SYNC, "asleep: record accepted with the loss");
  olt_allow(3'b111);
  grant_full_power();
  grant_finish();
endtask

// Drop sync at the port from local time start - port_low_before onwards
task automatic grant_sync_decision_round(input int port_low_before, input int outcome, input string what);
  logic [TIME_W-1:0] start;
  logic [TAG_W-1:0] tag;
  int counter;
  int reports;
  grant_clear_miss_irq();
  grant_misses_now(counter, reports);

  tag = grant_new_tag();
  grant_send_lead(grant_warmup() + grant_guard() + 2000, 500, tag);
  grant_wait_accept(tag);
  start = grant_start_of(tag);
  grant_wait_time(start - 32'(port_low_before + 1));
  check(rx_sync === 1'b1 && grant_tx_up() == GRANT_TX_MASK, {what, ": stimulus: sync and transmitter up"});
  u_framer.force_loss = 1'b1;

  grant_wait_time(start);
  check(grant_sync_fall_time == start - 32'(port_low_before),
        $sformatf("%s: stimulus: sync low at the port %0d cycles before the start", what,
                  signed'(start - grant_sync_fall_time)));
  if (outcome == GM_SERVED) begin
    grant_expect_outcome(tag, GM_SERVED, what);
    check(!grant_miss_reason_seen.exists(int'(tag)), {what, ": miss report for a record decided with sync"});
  end else begin
    grant_expect_start_miss(tag, start, outcome, what);
  end
  u_framer.force_loss = 1'b0;
  grant_drain();
  if (outcome != GM_SERVED) grant_expect_miss_count(counter, reports, 1, what);
  wait_sync(400_000);
  grant_wait_tx(1'b1, 100_000, {what, ": transmitter back with sync"});
endtask

task automatic test_grant_sync_decision();
  grant_bring_up(.t_hold(1), .t_aware(1), .t_lowpower(40));
  grant_full_power();
  grant_sync_decision_round(2, MISS_SYNC, "sync low at the port from start - 2");
  grant_sync_decision_round(1, GM_SERVED, "sync low at the port from start - 1");
  grant_finish();
endtask

// ---------------------------------------------------------------------------
// Two records with the same start, the first of size 0. The second is decided
// in its own start cycle, so its outcome lands one cycle after the start.

task automatic grant_same_start_round(input bit sync_lost, input string what);
  logic [TIME_W-1:0] start;
  logic [TAG_W-1:0] empty_tag;
  logic [TAG_W-1:0] second_tag;
  int counter;
  int reports;
  grant_clear_miss_irq();
  grant_misses_now(counter, reports);

  @(negedge clk);
  start = local_time + 32'(grant_warmup() + grant_guard() + 4000);
  empty_tag = grant_new_tag();
  second_tag = grant_new_tag();
  grant_send(start, 17'd0, 1'b0, empty_tag);
  grant_send(start, 17'd500, 1'b0, second_tag);
  grant_wait_accept(second_tag);
  if (sync_lost) begin
    grant_wait_time(start - 32'd600);
    u_framer.force_loss = 1'b1;
  end

  grant_wait_time(start + 32'd2);
  if (sync_lost) begin
    grant_expect_start_miss(empty_tag, start, MISS_SYNC, {what, ": record of size 0"});
    grant_expect_start_miss(second_tag, start + 32'd1, MISS_SYNC, {what, ": record behind it"});
    u_framer.force_loss = 1'b0;
    grant_drain();
    grant_expect_miss_count(counter, reports, 2, what);
    wait_sync(400_000);
    grant_wait_tx(1'b1, 100_000, {what, ": transmitter back with sync"});
  end else begin
    grant_expect_outcome(empty_tag, GM_SERVED, {what, ": record of size 0"});
    grant_expect_outcome(second_tag, GM_SERVED, {what, ": record behind it"});
    grant_drain();
    check(!grant_miss_reason_seen.exists(int'(empty_tag)) && !grant_miss_reason_seen.exists(int'(second_tag)),
          {what, ": miss report for a served record"});
  end
endtask

task automatic test_grant_same_start();
  grant_bring_up(.t_hold(1), .t_aware(1), .t_lowpower(40));
  grant_full_power();
  grant_same_start_round(1'b0, "same start, sync present");
  grant_same_start_round(1'b1, "same start, sync lost before it");
  grant_finish();
endtask

// ---------------------------------------------------------------------------
// Main reset with a full queue and an acceptance miss waiting to be reported

task automatic test_grant_reset_queued();
  logic [TIME_W-1:0] first_start;
  logic [TAG_W-1:0] old_tags[$];
  logic [TAG_W-1:0] new_tags[$];
  logic [TAG_W-1:0] past_tag;
  longint first_offer;
  grant_bring_up(.t_hold(1), .t_aware(1), .t_lowpower(40));
  grant_full_power();

  // a full queue whose last record is already past
  @(negedge clk);
  first_start = local_time + 32'(grant_warmup() + grant_guard() + 20_000);
  grant_fill(GRANT_DEPTH - 1, first_start, 600, old_tags);
  past_tag = grant_new_tag();
  grant_send(local_time - 32'd100, 17'd10, 1'b0, past_tag);
  old_tags.push_back(past_tag);

  // The reset is sampled one cycle after the acceptance, so the report due
  // two cycles after it never leaves.
  @(posedge clk iff grant_valid === 1'b1 && grant_ready === 1'b1 && grant_tag == past_tag);
  rst_n <= 1'b0;
  repeat (6) begin
    @(negedge clk);
    check(grant_ready === 1'b0, "ready high during the main reset");
  end
  @(posedge clk);
  rst_n <= 1'b1;
  configure(.t_hold(1), .t_aware(1), .t_lowpower(40));
  grant_configure(64, 2000);
  olt_allow(3'b111);
  grant_full_power();

  // the queue takes GRANT_DEPTH new records one a cycle
  @(negedge clk);
  check(grant_ready === 1'b1, "queue not open after the main reset");
  first_offer = cyc;
  first_start = local_time + 32'(grant_warmup() + grant_guard() + 3000);
  for (int i = 0; i < GRANT_DEPTH; i++) begin
    new_tags.push_back(grant_new_tag());
    grant_send(first_start + 32'(600 * i), 17'd200, 1'b0, new_tags[i]);
  end
  grant_wait_accept(new_tags[GRANT_DEPTH-1]);
  check(gm_accept_cycle - first_offer <= GRANT_DEPTH + 2,
        $sformatf("%0d new records took %0d cycles after the reset", GRANT_DEPTH, gm_accept_cycle - first_offer));

  foreach (new_tags[i]) grant_expect_outcome(new_tags[i], GM_SERVED, "record queued after the reset");
  foreach (old_tags[i]) begin
    if (grant_miss_reason_seen.exists(int'(old_tags[i])))
      tb_fail($sformatf("record 0x%04h queued before the reset was reported", old_tags[i]));
  end
  grant_finish();
endtask

task automatic grant_arm_wait_aware();
  wait_state(ST_SLEEP_AWARE, 16 * FRAME_CYCLES, "sleep-aware");
  @(negedge clk);
endtask

task automatic grant_arm_measure(output int frames, output int edges, output longint delta);
  int frame_count = 0;
  int edge_count = 0;
  int edges_seen;
  grant_arm_wait_aware();
  edges_seen = grant_sleep_edges;
  while (state == ST_SLEEP_AWARE) begin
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
  check(state == ST_ASLEEP, $sformatf("left sleep-aware for %s", state.name()));
  frames = frame_count;
  edges = edge_count;
  delta = cyc - grant_sleep_edge_cycle;
endtask

// Aim an acceptance at the cycle entry - before_entry of this round
task automatic grant_arm_aim(input int frames, input int edges, input longint delta, input int before_entry,
                             input bit forced, output logic [TAG_W-1:0] tag, output longint entry_due);
  longint target;
  int frame_count = 0;
  int edge_count = 0;
  int edges_seen;
  grant_arm_wait_aware();
  edges_seen = grant_sleep_edges;
  while (frame_count < frames || edge_count < edges) begin
    @(negedge clk);
    check(state == ST_SLEEP_AWARE, {"stimulus: left sleep-aware before the aimed cycle, in ", state.name()});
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
  grant_send(local_time + 32'd1 + 32'(grant_warmup() + grant_guard() + 2000), 17'd500, forced, tag);
  grant_wait_accept(tag);
  check(gm_accept_cycle == target, $sformatf("stimulus: record accepted %0d cycles from the aimed cycle",
                                             gm_accept_cycle - target));
endtask

task automatic test_grant_arm_accept();
  int frames;
  int edges;
  longint delta;
  logic [TAG_W-1:0] tag;
  longint entry_due;
  longint end_cycle;
  grant_bring_up(.t_hold(0), .t_aware(1), .t_lowpower(3));
  grant_sleep_timers();
  grant_wait_lock();
  grant_full_power();
  wait_state(ST_ACTIVE_FREE, 400_000, "active-free before cyclic sleep");
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 1));

  // first pass through sleep-aware and asleep sets the aim
  grant_arm_measure(frames, edges, delta);
  check(edges >= 1 && delta >= 3, $sformatf("stimulus: entry %0d cycles after sleep-clock edge %0d", delta, edges));
  metric("entry_after_sleep_edge", $sformatf("%0d", delta));

  // accepted in the entry cycle: entry happens and the record meets asleep
  grant_arm_aim(frames, edges, delta, 0, 1'b0, tag, entry_due);
  check(gm_entered[ST_ASLEEP] == entry_due,
        $sformatf("stimulus: asleep entered %0d cycles from the measured cycle", gm_entered[ST_ASLEEP] - entry_due));
  grant_expect_start_miss(tag, grant_start_of(tag), MISS_STATE, "record accepted in the cycle asleep is entered");

  // accepted one cycle earlier: the hold covers the acceptance cycle and the arm is given up
  grant_arm_aim(frames, edges, delta, 1, 1'b0, tag, entry_due);
  end_cycle = gm_accept_cycle + grant_warmup() + grant_guard() + 2000 + 500;
  @(negedge clk);
  check(state == ST_SLEEP_AWARE, $sformatf("%s entered with a record accepted in the deciding cycle", state.name()));
  grant_expect_outcome(tag, GM_SERVED, "record accepted in the cycle before entry");
  wait_state(ST_ASLEEP, 8 * FRAME_CYCLES, "asleep after the record");
  @(negedge clk);
  check(gm_entered[ST_ASLEEP] > end_cycle, $sformatf("asleep entered %0d cycles before the record ended",
                                                     end_cycle - gm_entered[ST_ASLEEP]));
  grant_full_power();
  grant_finish();
endtask

// A forced-wake record aimed at asleep entry. A flag at the port in cycle X
// shows active-held in X + 2. Accepted in the entry cycle E, the entry happens
// and the wake follows in E + 2. Accepted in E - 1, the record's hold blocks
// the entry, so the engine wakes from sleep-aware in E + 1.
task automatic grant_forced_asleep_round(input int before_entry, input string what);
  int frames;
  int edges;
  longint delta;
  logic [TAG_W-1:0] tag;
  longint entry_due;
  longint asleep_before;
  logic [31:0] forced_before;
  logic [31:0] entries_before;
  logic [31:0] forced_after;
  logic [31:0] entries_after;
  logic [31:0] cause;
  grant_full_power();
  wait_state(ST_ACTIVE_FREE, 400_000, {what, ": active-free before cyclic sleep"});
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 1));
  wait_state(ST_ASLEEP, 16 * FRAME_CYCLES, {what, ": first entry"});
  grant_arm_measure(frames, edges, delta);
  check(edges >= 1 && delta >= 3, $sformatf("%s: stimulus: entry %0d cycles after sleep-clock edge %0d", what,
                                            delta, edges));
  counter_read(CNT_WAKE_FORCED, forced_before);
  counter_read(CNT_ENTRY_CYCLIC, entries_before);
  asleep_before = gm_entered[ST_ASLEEP];

  grant_arm_aim(frames, edges, delta, before_entry, 1'b1, tag, entry_due);
  wait_state(ST_ACTIVE_HELD, 16, {what, ": forced wake"});
  @(negedge clk);
  counter_read(CNT_WAKE_FORCED, forced_after);
  counter_read(CNT_ENTRY_CYCLIC, entries_after);
  reg_read(ADDR_CAUSE, cause);
  check(forced_after - forced_before == 1, $sformatf("%s: %0d forced wakes counted", what, forced_after - forced_before));
  check(cause[2:0] == CAUSE_FORCED, $sformatf("%s: CAUSE %0d after a forced wake", what, cause[2:0]));
  if (before_entry == 0) begin
    check(gm_entered[ST_ASLEEP] == entry_due && gm_entered[ST_ACTIVE_HELD] == entry_due + 2,
          $sformatf("%s: asleep at %0d and active-held at %0d, entry due at %0d", what, gm_entered[ST_ASLEEP],
                    gm_entered[ST_ACTIVE_HELD], entry_due));
    check(entries_after - entries_before == 1, {what, ": entry to asleep not counted before the wake"});
  end else begin
    check(gm_entered[ST_ASLEEP] == asleep_before,
          $sformatf("%s: asleep entered at %0d with a forced record accepted before it", what, gm_entered[ST_ASLEEP]));
    check(gm_entered[ST_ACTIVE_HELD] == entry_due - before_entry + 2,
          $sformatf("%s: active-held %0d cycles after the acceptance, not 2", what,
                    gm_entered[ST_ACTIVE_HELD] - (entry_due - before_entry)));
    check(entries_after == entries_before, {what, ": entry to asleep counted although the record blocked it"});
  end
endtask

task automatic test_grant_forced_asleep();
  grant_bring_up(.t_hold(0), .t_aware(1), .t_lowpower(3));
  grant_sleep_timers();
  grant_wait_lock();
  grant_forced_asleep_round(0, "forced record accepted in the asleep entry cycle");
  grant_forced_asleep_round(1, "forced record accepted one cycle before asleep entry");
  grant_full_power();
  grant_finish();
endtask

// ---------------------------------------------------------------------------
// Far starts. A start 2^31 cycles or more after the acceptance reads as
// before it in modular time, so the record is past. A start 2^31 - 1 cycles
// away is a future record, and its end lies 2^31 + 9 cycles after its
// acceptance, so every record that follows starts before that end.

// Acceptance misses leave 2 cycles after the acceptance, later only behind
// other reports
task automatic grant_far_report(input logic [TAG_W-1:0] tag, input int reason, input int latest, input string what);
  longint delay;
  grant_expect_outcome(tag, reason, what);
  check(grant_miss_time.exists(int'(tag)), $sformatf("%s: no miss report for record 0x%04h", what, tag));
  delay = longint'(TIME_W'(TIME_W'(grant_miss_time[int'(tag)]) - grant_accepted_time[int'(tag)]));
  check(delay >= 2 && delay <= latest,
        $sformatf("%s: record 0x%04h reported %0d cycles after its acceptance, the specification gives 2 to %0d", what,
                  tag, delay, latest));
endtask

task automatic grant_far_round(input logic [TIME_W-1:0] distance, input string what);
  logic [TAG_W-1:0] first;
  logic [TAG_W-1:0] far;
  logic [TAG_W-1:0] behind;
  logic [TAG_W-1:0] later[$];
  bit future;
  int follow;
  future = signed'(distance) > 0;
  follow = future ? MISS_ORDER : GM_SERVED;
  grant_wait_tx(1'b1, 100_000, what);

  // A, B and C one a cycle
  first = grant_new_tag();
  far = grant_new_tag();
  behind = grant_new_tag();
  @(negedge clk);
  grant_send(local_time + 32'd4001, 17'd100, 1'b0, first);
  grant_send(local_time + 32'd2 + distance, 17'd10, 1'b0, far);
  grant_send(local_time + 32'd6003, 17'd10, 1'b0, behind);
  grant_wait_accept(behind);
  check(TIME_W'(grant_accepted_start[int'(far)] - grant_accepted_time[int'(far)]) == distance,
        $sformatf("%s: stimulus: record B accepted %0d cycles before its start", what,
                  grant_accepted_start[int'(far)] - grant_accepted_time[int'(far)]));
  if (future) begin
    grant_far_report(behind, MISS_ORDER, GRANT_DEPTH + 1, {what, ": record C behind the far one"});
  end else begin
    grant_far_report(far, MISS_PAST, 2, {what, ": record B"});
    grant_expect_outcome(behind, GM_SERVED, {what, ": record C"});
  end
  grant_expect_outcome(first, GM_SERVED, {what, ": record A"});

  // E and F well after, then more than a queue's worth
  grant_pause(10_000);
  @(negedge clk);
  later.push_back(grant_new_tag());
  later.push_back(grant_new_tag());
  grant_send(local_time + 32'd4001, 17'd100, 1'b0, later[0]);
  grant_send(local_time + 32'd8002, 17'd100, 1'b0, later[1]);
  grant_pause(100);
  @(negedge clk);
  for (int i = 0; i < 14; i++) begin
    later.push_back(grant_new_tag());
    grant_send(local_time + 32'(9000 + 300 * i), 17'd100, 1'b0, later[later.size()-1]);
  end
  foreach (later[i]) begin
    string which;
    which = $sformatf("%s: record %0d after C", what, i);
    if (follow == MISS_ORDER) grant_far_report(later[i], MISS_ORDER, GRANT_DEPTH + 1, which);
    else grant_expect_outcome(later[i], GM_SERVED, which);
  end

  if (future) begin
    logic [TAG_W-1:0] second;
    logic [TAG_W-1:0] near;

    // A second far record is after the first one's end, so it is queued. The
    // record a cycle after it, with a lead of 4, starts before its end,
    // although the 32-bit difference alone would put it after.
    second = grant_new_tag();
    near = grant_new_tag();
    @(negedge clk);
    grant_send(local_time + 32'd1 + distance, 17'd10, 1'b0, second);
    grant_send(local_time + 32'd6, 17'd10, 1'b0, near);
    grant_far_report(near, MISS_ORDER, 4, {what, ": record with a lead of 4 behind the second far one"});
    grant_pause(100);
    check(rbl_psm_grant_model_outcome(gm, int'(far)) == GM_PENDING && !grant_miss_time.exists(int'(far)),
          {what, ": record B has an outcome 2^31 cycles before its start"});
    check(rbl_psm_grant_model_outcome(gm, int'(second)) == GM_PENDING && !grant_miss_time.exists(int'(second)),
          {what, ": second far record has an outcome 2^31 cycles before its start"});
  end else begin
    grant_drain();
  end
endtask

// The far future records can only leave by a main reset, so that round comes last
task automatic test_grant_far_start();
  grant_bring_up(.t_hold(0), .t_aware(1), .t_lowpower(40));
  reg_write(ADDR_GUARD, 32'd20);
  reg_write(ADDR_WARMUP, 32'd200);
  reg_write(ADDR_GAP, 32'd100);
  wait_cycles(4);
  grant_full_power();
  grant_far_round(32'h8000_0000, "start 2^31 after acceptance");
  grant_far_round(32'h8000_0001, "start 2^31 + 1 after acceptance");
  grant_far_round(32'h7FFF_FFFF, "start 2^31 - 1 after acceptance");

  metric("order_misses", $sformatf("%0d", rbl_psm_grant_model_stat(gm, GM_ST_MISS_BASE + MISS_ORDER)));
  metric("past_misses", $sformatf("%0d", rbl_psm_grant_model_stat(gm, GM_ST_MISS_BASE + MISS_PAST)));
  metric("served_before_reset", $sformatf("%0d", rbl_psm_grant_model_stat(gm, GM_ST_SERVED)));
  main_reset(8);
  configure(.t_hold(0), .t_aware(1), .t_lowpower(40));
  olt_allow(3'b111);
  grant_full_power();
  check(rbl_psm_grant_model_stat(gm, GM_ST_DROPPED) == 2,
        $sformatf("%0d records dropped by the main reset, expected the two far ones",
                  rbl_psm_grant_model_stat(gm, GM_ST_DROPPED)));
  grant_finish();
endtask

// ---------------------------------------------------------------------------
// Dispatcher

task automatic run_grant_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "grant_train": test_grant_train();
    "grant_warmup_window": test_grant_warmup_window();
    "grant_forced_full": test_grant_forced_full();
    "grant_backpressure": test_grant_backpressure();
    "grant_order": test_grant_order();
    "grant_gap": test_grant_gap();
    "grant_sync_loss": test_grant_sync_loss();
    "grant_burst_aware": test_grant_burst_aware();
    "grant_aware_queued": test_grant_aware_queued();
    "grant_tx_reversal": test_grant_tx_reversal();
    "grant_tx_ready_reversal": test_grant_tx_ready_reversal();
    "grant_time_wrap": test_grant_time_wrap();
    "grant_miss_late": test_grant_miss_late();
    "grant_miss_state": test_grant_miss_state();
    "grant_config_write": test_grant_config_write();
    "grant_full_head": test_grant_full_head();
    "grant_forced_entry": test_grant_forced_entry();
    "grant_gap_write": test_grant_gap_write();
    "grant_os_lost": test_grant_os_lost();
    "grant_sync_decision": test_grant_sync_decision();
    "grant_same_start": test_grant_same_start();
    "grant_reset_queued": test_grant_reset_queued();
    "grant_arm_accept": test_grant_arm_accept();
    "grant_forced_asleep": test_grant_forced_asleep();
    "grant_far_start": test_grant_far_start();
    default: known = 1'b0;
  endcase
endtask
