// Control-path tests: engine, negotiation, sequencer and registers

// Wait for the first rise on o_pwr_req at or after a cause cycle
task automatic wait_rise(input longint cause_cycle, input string cause, input int expected);
  longint start;
  int latency;
  start = cyc;
  while (!(last_rise_cycle >= cause_cycle)) begin
    @(posedge clk);
    if (cyc - start > 2000) tb_fail($sformatf("%s: no power request rose after the cause", cause));
  end
  latency = int'(last_rise_cycle - cause_cycle);
  if (!wake_worst.exists(cause) || latency > wake_worst[cause]) wake_worst[cause] = latency;
  wake_count[cause] = wake_count.exists(cause) ? wake_count[cause] + 1 : 1;
  wake_expect[cause] = expected;
  if (latency > 6) tb_fail($sformatf("%s: wake latency %0d cycles, the requirement is 6", cause, latency));
  if (expected > 0 && latency != expected)
    tb_fail($sformatf("%s: wake latency %0d cycles, the specification gives %0d", cause, latency, expected));
endtask

function automatic void print_wake_metrics();
  foreach (wake_worst[cause]) begin
    metric($sformatf("wake_latency_%s", cause), $sformatf("%0d", wake_worst[cause]));
    $display("wake latency %-16s worst %0d cycles over %0d wakes (specification %0d)", cause, wake_worst[cause],
             wake_count[cause], wake_expect[cause]);
  end
endfunction

// Queue an OLT event for the next cycle and return after the edge that takes it.
// An acknowledgment that the OLT model has already queued goes out first, so we
// wait for the cycle that carries this event rather than for any valid.
task automatic olt_offer_next(input olt_event_e kind, input logic [NUM_MODES-1:0] mask = '0,
                              input req_type_e ack_type = REQ_AWAKE);
  @(negedge clk);
  u_olt.send(kind, mask, ack_type);
  @(posedge clk iff olt_valid === 1'b1 && olt_event === kind && olt_mask === mask);
endtask

function automatic logic [31:0] ctrl_value(input bit ps_en, input int mode, input bit sw_wake = 1'b0);
  return 32'(ps_en) | (32'(mode) << 1) | (32'(sw_wake) << 8);
endfunction

// Read every mapped register and every counter; the model checks each value
task automatic check_all_registers();
  logic [31:0] data;
  for (int a = 0; a < 32'h148; a += 4) begin
    if (rbl_psm_model_mapped(model, a)) reg_read(ADDR_W'(a), data);
  end
endtask

task automatic expect_counter(input int index, input longint value, input string what);
  logic [31:0] data;
  counter_read(index, data);
  if (longint'(data) != value) tb_fail($sformatf("%s: counter %0d is %0d, expected %0d", what, index, data, value));
endtask

// From active-free, enter a mode and wait for its low-power state
task automatic enter_mode(input int mode, input longint limit = 2_000_000);
  psm_state_e low;
  low = mode == 0 ? ST_DOZE : mode == 1 ? ST_ASLEEP : ST_WATCH_OFF;
  reg_write(ADDR_CTRL, ctrl_value(1'b1, mode));
  wait_state(low, limit, "enter mode");
endtask

task automatic finish_control_test();
  clear_occ();
  wait_cycles(200);
  check_all_registers();
  print_wake_metrics();
endtask

// ---------------------------------------------------------------------------
// Doze end to end: entry, the low-power timer and re-entry without a new
// request, the transmitter following demand, and a traffic wake

task automatic test_doze_cycle();
  int unsigned doze_sent;
  start_up(.t_hold(1), .t_aware(1), .t_lowpower(2));
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  reg_write(ADDR_THRESH_BASE, 32'd100);
  olt_allow(3'b001);
  enter_mode(0);
  doze_sent = u_olt.sent_count[REQ_DOZE];
  check(doze_sent == 1, "one doze request sent");
  wait_pwr_settled(20_000);
  for (int d = 0; d < NUM_DOMAINS; d++)
    check(pwr_req[d] == (DOMAIN_KIND[d] != DK_TX), $sformatf("doze: domain %0d request", d));

  // two rounds of the low-power timer
  for (int round = 0; round < 2; round++) begin
    wait_state(ST_DOZE_AWARE, 4 * FRAME_CYCLES, "low-power timer");
    wait_state(ST_DOZE, 4 * FRAME_CYCLES, "doze re-entry");
  end
  check(u_olt.sent_count[REQ_DOZE] == doze_sent, "doze re-entry sent no new request");
  reg_check(ADDR_STATUS);
  reg_check(ADDR_IRQ_STATUS);

  // traffic wakes the engine
  wait_cycles(1000);
  set_occ(0, 101);
  wait_cycles(8);
  check(state_visits[ST_ACTIVE_HELD] > 0 && state != ST_DOZE, "traffic wake");
  wait_pwr_settled(20_000);
  reg_check(ADDR_CAUSE);
  check(rbl_psm_model_cause(model) == CAUSE_TRAFFIC, "cause recorded as traffic");
  expect_counter(CNT_ENTRY_DOZE, 3, "doze entries");
  expect_counter(CNT_WAKE_TRAFFIC, 1, "traffic wakes");
  clear_occ();
  wait_state(ST_DOZE, 4 * FRAME_CYCLES, "doze after the wake");
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// Wake latency from doze for every cause that reaches doze

task automatic apply_doze_cause(input string cause, output longint cause_cycle);
  logic [TAG_W-1:0] tag;
  case (cause)
    "traffic": begin
      @(posedge clk);
      set_occ(0, 16'd200);
      cause_cycle = cyc;
    end
    "urgent": begin
      @(posedge clk);
      set_occ(NUM_CLASSES - 1, 16'd1);
      cause_cycle = cyc;
    end
    "allow_off": begin
      olt_offer_next(OLT_ALLOW_OFF);
      cause_cycle = cyc - 1;
    end
    "mode_withdrawn": begin
      olt_offer_next(OLT_ALLOW_ON, 3'b110);
      cause_cycle = cyc - 1;
    end
    "os_lost": begin
      olt_offer_next(OLT_OS_LOST);
      cause_cycle = cyc - 1;
    end
    "forced": begin
      tag = TAG_W'(grant_tag_next++);
      @(negedge clk);
      grant_send(local_time - 32'd16, 17'd1, 1'b1, tag);
      @(posedge clk iff grant_valid === 1'b1);
      cause_cycle = cyc - 1;
    end
    "software": begin
      reg_write(ADDR_CTRL, ctrl_value(1'b1, 0, 1'b1));
      cause_cycle = cyc - 1;
    end
    "ps_en_low": begin
      reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
      cause_cycle = cyc - 1;
    end
    default: tb_fail({"unknown cause ", cause});
  endcase
endtask

task automatic clear_doze_cause(input string cause);
  case (cause)
    "traffic", "urgent": clear_occ();
    "allow_off", "mode_withdrawn", "os_lost": olt_allow(3'b111);
    "ps_en_low": reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
    default: ;
  endcase
endtask

task automatic test_wake_doze();
  string causes[$];
  int expected[string];
  causes = '{"traffic", "urgent", "allow_off", "mode_withdrawn", "os_lost", "forced", "software", "ps_en_low"};
  // expected counts at the ports: two stages before the engine for traffic and
  // OLT events, one for the forced flag, and the register write itself for
  // software causes
  expected["traffic"] = 4;
  expected["urgent"] = 4;
  expected["allow_off"] = 4;
  expected["mode_withdrawn"] = 4;
  expected["os_lost"] = 4;
  expected["forced"] = 3;
  expected["software"] = 3;
  expected["ps_en_low"] = 3;

  start_up(.t_hold(0), .t_aware(0), .t_lowpower(400));
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  reg_write(ADDR_THRESH_BASE, 32'd100);
  reg_write(ADDR_URGENT, 32'h100 | 32'(NUM_CLASSES - 1));
  u_olt.ready_percent = 70;
  olt_allow(3'b111);
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));

  for (int round = 0; round < 3; round++) begin
    foreach (causes[i]) begin
      longint cause_cycle;
      int unsigned held;
      wait_state(ST_DOZE, 400_000, {"doze before ", causes[i]});
      // round 0 lands inside the transmitter power-down, later rounds after it
      if (round == 0) wait_cycles(1 + $urandom % 120);
      else wait_pwr_settled(20_000);
      held = state_visits[ST_ACTIVE_HELD];
      apply_doze_cause(causes[i], cause_cycle);
      wait_rise(cause_cycle, causes[i], expected[causes[i]]);
      wait_cycles(2);
      check(state_visits[ST_ACTIVE_HELD] == held + 1, {causes[i], ": engine went to active-held once"});
      clear_doze_cause(causes[i]);
      wait_pwr_settled(20_000);
    end
  end
  u_olt.ready_percent = 100;
  wait_state(ST_DOZE, 400_000, "final doze");
  finish_control_test();
endtask


// ---------------------------------------------------------------------------
// Sleep-allow revoked around the cycle the aware timer expires, in doze. The
// offset 0 is the revoke that reaches the engine in the expiry cycle.

task automatic test_revoke_at_expiry();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400));
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  for (int offset = -3; offset <= 3; offset++) begin
    longint frame_cycle;
    longint expiry_frame;
    int unsigned entries;
    int unsigned doze_visits;
    reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
    olt_allow(3'b001);
    wait_cycles(20);
    wait_frame();
    frame_cycle = cyc - 1;
    reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
    wait_state(ST_DOZE_AWARE, 100, "doze-aware");
    entries = rbl_psm_model_counter_lo(model, CNT_ENTRY_DOZE);
    doze_visits = state_visits[ST_DOZE];
    // the aware timer counts the next frame strobe and expires the cycle after
    expiry_frame = frame_cycle + FRAME_CYCLES;
    wait_cycles(expiry_frame + offset - 1 - cyc);
    olt_offer_next(OLT_ALLOW_OFF);
    check(cyc - 1 == expiry_frame + offset, $sformatf("revoke offered at offset %0d", offset));
    wait_cycles(12);
    check(state != ST_DOZE && state != ST_DOZE_AWARE, $sformatf("offset %0d: engine woke", offset));
    if (offset <= 0) begin
      check(state_visits[ST_DOZE] == doze_visits, $sformatf("offset %0d: the revoke won, no doze", offset));
      check(rbl_psm_model_counter_lo(model, CNT_ENTRY_DOZE) == entries, "model agrees the revoke won");
    end else begin
      check(state_visits[ST_DOZE] == doze_visits + 1, $sformatf("offset %0d: doze entered first", offset));
    end
    wait_pwr_settled(20_000);
  end
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// A mode request revoked while in flight and before it is taken, with the
// allowance given back inside the old request's retry window

task automatic test_revoke_request();
  start_up(.t_hold(0), .t_aware(0), .t_lowpower(400), .retry_interval(1), .retry_limit(1));
  reg_write(ADDR_T_LISTEN, 32'd1);
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  for (int mode = 0; mode < 2; mode++) begin
    req_type_e type_of_mode;
    int unsigned held;
    psm_state_e low;
    type_of_mode = req_type_e'(mode + 1);
    low = mode == 0 ? ST_DOZE : ST_ASLEEP;

    // in flight: the OLT drops the first request
    reg_write(ADDR_CTRL, ctrl_value(1'b0, mode));
    olt_allow(3'b111);
    wait_cycles(20);
    u_olt.ignore_next[type_of_mode] = 1;
    reg_write(ADDR_CTRL, ctrl_value(1'b1, mode));
    wait (u_olt.sent_count[type_of_mode] > 0 && u_olt.ignore_next[type_of_mode] == 0);
    wait_cycles(200);
    olt_revoke();
    wait_state(ST_ACTIVE_FREE, 2_000, "revoke while in flight");
    olt_allow(3'b111);
    wait_state(low, 8 * FRAME_CYCLES, "re-entry after the revoke");
    held = state_visits[ST_ACTIVE_HELD];
    // past the point where the dropped request would have failed
    wait_cycles(3 * FRAME_CYCLES);
    check(state_visits[ST_ACTIVE_HELD] == held, "no stale failure pulled the engine out");
    check(rbl_psm_model_counter_lo(model, CNT_REQ_FAIL) == 0, "no request failed");

    // before it is taken: the PLOAM engine holds ready low
    set_occ(0, 16'hFFFF);
    reg_write(ADDR_THRESH_BASE, 32'd100);
    wait_state(ST_ACTIVE_FREE, 10_000, "traffic wake");
    u_olt.ready_percent = 0;
    clear_occ();
    wait (req_valid === 1'b1 && req_type == type_of_mode);
    wait_cycles(50);
    olt_revoke();
    wait_state(ST_ACTIVE_FREE, 2_000, "revoke before the request is taken");
    wait_cycles(100);
    u_olt.ready_percent = 100;
    wait_cycles(300);
    olt_allow(3'b111);
    wait_state(low, 8 * FRAME_CYCLES, "re-entry after the second revoke");
    held = state_visits[ST_ACTIVE_HELD];
    wait_cycles(3 * FRAME_CYCLES);
    check(state_visits[ST_ACTIVE_HELD] == held, "no stale failure after the second revoke");
    set_occ(0, 16'hFFFF);
    wait_state(ST_ACTIVE_FREE, 4 * FRAME_CYCLES, "wake before the next mode");
    clear_occ();
  end
  check(rbl_psm_model_counter_lo(model, CNT_REQ_FAIL) == 0, "no request failed");
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// Traffic at every point of a power-down, with the PMU finishing each
// transition it has started, and a main reset in the middle of one

task automatic test_powerdown_traffic();
  start_up(.t_hold(0), .t_aware(0), .t_lowpower(2));
  reg_write(ADDR_T_LISTEN, 32'd1);
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  reg_write(ADDR_THRESH_BASE, 32'd100);
  u_pmu.set_all_times(200, 300);
  olt_allow(3'b111);
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 1));
  for (int d = NUM_DOMAINS - 1; d >= 0; d--) begin
    for (int point = 0; point < 3; point += 2) begin
      longint cause_cycle;
      wait_state(ST_ASLEEP, 40 * FRAME_CYCLES, "asleep");
      wait (pwr_req[d] === 1'b0);
      @(posedge clk);
      case (point)
        0: wait_cycles(2);
        1: wait_cycles(280);
        default: begin
          wait (pwr_ack[d] === 1'b0);
          @(posedge clk);
          wait_cycles(1);
        end
      endcase
      set_occ(0, 16'd200);
      cause_cycle = cyc;
      wait_rise(cause_cycle, "traffic_powerdown", 4);
      wait_cycles(4);
      clear_occ();
      wait_pwr_settled(40_000);
    end
  end
  check(rbl_psm_model_pwr_fault(model) == 0, "no power fault on the round trips");
  expect_counter(CNT_PWR_TIMEOUT, 0, "timeouts");
  expect_counter(CNT_PWR_DROP, 0, "dropped acknowledgments");
  reg_check(ADDR_PWR_FAULT);

  // main reset alone in mid power-down, then a read in the first cycle out
  wait_state(ST_ASLEEP, 40 * FRAME_CYCLES, "asleep before reset");
  wait (pwr_req[NUM_DOMAINS/2] === 1'b0);
  wait_cycles(20);
  @(posedge clk);
  rst_n <= 1'b0;
  wait_cycles(8);
  @(negedge clk);
  u_apb.queue.push_back('{1'b0, ADDR_ID, 32'h0, 4'h0});
  u_apb.issued++;
  @(posedge clk);
  rst_n <= 1'b1;
  begin
    logic [31:0] data;
    wait (u_apb.completed >= u_apb.issued);
    @(posedge clk);
    check(u_apb.result_protocol[u_apb.completed] == "", {"first access after reset: ",
                                                         u_apb.result_protocol[u_apb.completed]});
    check(u_apb.result_data[u_apb.completed] == ID_VALUE, "ID read in the first cycle after reset");
  end
  wait_sync(400_000);
  wait_pwr_settled(40_000);
  check_all_registers();
  print_wake_metrics();
endtask

// ---------------------------------------------------------------------------
// Acknowledgment timeout on the way up and down, and a dropped
// acknowledgment, on one domain of each kind

task automatic test_ack_faults();
  int picked[$];
  bit seen_kind[8];
  start_up(.t_hold(0), .t_aware(0), .t_lowpower(2));
  reg_write(ADDR_T_LISTEN, 32'd1);
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  reg_write(ADDR_THRESH_BASE, 32'd100);
  for (int d = 0; d < NUM_DOMAINS; d++) reg_write(ADDR_TIMEOUT_BASE + 12'(4 * d), 32'd3_000);
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    if (!seen_kind[DOMAIN_KIND[d]]) picked.push_back(d);
    seen_kind[DOMAIN_KIND[d]] = 1'b1;
  end
  olt_allow(3'b111);

  foreach (picked[i]) begin
    int d;
    d = picked[i];
    $display("faults on domain %0d, kind %0d", d, DOMAIN_KIND[d]);

    // dropped acknowledgment at full power
    reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
    wait_pwr_settled(40_000);
    wait_sync(400_000);
    wait_pwr_settled(40_000);
    u_pmu.drop_ack(d);
    wait_cycles(20);
    wait_sync(400_000);
    wait_pwr_settled(40_000);

    // timeout down and up: doze cycles a TX domain, cyclic sleep the others
    if (DOMAIN_KIND[d] == DK_TX) begin
      reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
      wait_state(ST_DOZE_AWARE, 20_000, "doze-aware");
      u_pmu.set_stuck(d, 1'b0, 1'b1);
      wait_state(ST_DOZE, 4 * FRAME_CYCLES, "doze");
      wait_cycles(4_000);
      u_pmu.set_stuck(d, 1'b1, 1'b0);
      wait_cycles(600);
      set_occ(0, 16'd200);
      wait_cycles(4_000);
      u_pmu.set_stuck(d, 1'b0, 1'b0);
      clear_occ();
    end else begin
      reg_write(ADDR_CTRL, ctrl_value(1'b1, 1));
      wait_state(ST_SLEEP_AWARE, 8 * FRAME_CYCLES, "sleep-aware");
      u_pmu.set_stuck(d, 1'b0, 1'b1);
      wait_state(ST_ASLEEP, 8 * FRAME_CYCLES, "asleep");
      wait_cycles(6_000);
      u_pmu.set_stuck(d, 1'b1, 1'b0);
      wait_cycles(600);
      set_occ(0, 16'd200);
      wait_cycles(8_000);
      u_pmu.set_stuck(d, 1'b0, 1'b0);
      clear_occ();
    end
    wait_pwr_settled(60_000);
    reg_check(ADDR_PWR_FAULT);
    reg_check(ADDR_IRQ_STATUS);
    check(((rbl_psm_model_pwr_fault(model) >> d) & 1) == 1, $sformatf("domain %0d fault recorded", d));
    reg_write(ADDR_PWR_FAULT, 32'hFF);
    reg_write(ADDR_IRQ_STATUS, 32'h04);
    reg_check(ADDR_PWR_FAULT);
  end
  expect_counter(CNT_PWR_TIMEOUT, 2 * picked.size(), "timeouts, one down and one up per domain");
  expect_counter(CNT_PWR_DROP, picked.size(), "dropped acknowledgments");
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// Retries run out: a doze request moves the engine out of doze-aware, an
// awake request fails with the engine left where it is

task automatic test_retry_exhausted();
  start_up(.t_hold(0), .t_aware(0), .t_lowpower(400), .retry_interval(1), .retry_limit(2));
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  reg_write(ADDR_THRESH_BASE, 32'd100);
  u_olt.ignore_next[REQ_DOZE] = 3;
  olt_allow(3'b001);
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
  wait_state(ST_DOZE_AWARE, 2_000, "doze-aware");
  wait (u_olt.ignore_next[REQ_DOZE] == 0);
  wait_cycles(2 * FRAME_CYCLES);
  check(rbl_psm_model_cause(model) == CAUSE_REQ_FAIL, "the failed doze request is the recorded cause");
  check(u_olt.sent_count[REQ_DOZE] >= 3, "doze request sent once and retried twice");
  reg_check(ADDR_CAUSE);
  expect_counter(CNT_REQ_RETRY, 2, "retries");
  expect_counter(CNT_REQ_FAIL, 1, "failures");
  wait_state(ST_DOZE, 4 * FRAME_CYCLES, "doze after the failure");

  // awake request failure with the engine held
  reg_write(ADDR_T_HOLD, 32'd200);
  u_olt.ignore_next[REQ_AWAKE] = 3;
  set_occ(0, 16'd200);
  wait_cycles(10);
  clear_occ();
  wait (u_olt.ignore_next[REQ_AWAKE] == 0);
  wait_cycles(2 * FRAME_CYCLES);
  check(state == ST_ACTIVE_HELD, "an awake failure leaves the engine held");
  expect_counter(CNT_REQ_RETRY, 4, "retries");
  expect_counter(CNT_REQ_FAIL, 2, "failures");
  reg_check(ADDR_IRQ_STATUS);

  // watch request failure in watch-aware
  reg_write(ADDR_T_HOLD, 32'd0);
  u_olt.ignore_next[REQ_WATCH] = 3;
  olt_allow(3'b100);
  reg_write(ADDR_CTRL, ctrl_value(1'b1, MODE_WATCH));
  restart_hold();
  wait_state(ST_WATCH_AWARE, 4 * FRAME_CYCLES, "watch-aware");
  wait (u_olt.ignore_next[REQ_WATCH] == 0);
  wait_cycles(2 * FRAME_CYCLES);
  check(rbl_psm_model_cause(model) == CAUSE_REQ_FAIL, "the failed watch request is the recorded cause");
  check(u_olt.sent_count[REQ_WATCH] >= 3, "watch request sent once and retried twice");
  reg_check(ADDR_CAUSE);
  expect_counter(CNT_REQ_RETRY, 6, "retries");
  expect_counter(CNT_REQ_FAIL, 3, "failures");
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// Registers: reset values, access types, byte strobes, side effects and
// unmapped offsets

task automatic test_apb_registers();
  logic [31:0] data;
  int rw_addrs[$];
  boot();
  wait_cycles(4);
  check_all_registers();
  for (int a = 0; a < 32'h1000; a += 4) begin
    if (a >= 12'h200 && a < 12'hFF0 && (a % 64) != 0) continue;
    if (!rbl_psm_model_mapped(model, a)) begin
      reg_read(ADDR_W'(a), data);
      check(data == 0, $sformatf("unmapped 0x%03h reads 0", a));
      reg_write(ADDR_W'(a), $urandom);
    end
  end
  reg_read(12'h002, data);
  reg_read(12'h007, data);
  check_all_registers();

  // read-write registers: random, all ones, zero, and each byte lane alone
  rw_addrs = '{ADDR_IRQ_ENABLE, ADDR_T_HOLD, ADDR_T_AWARE, ADDR_T_LOWPOWER, ADDR_T_SLEEP, ADDR_T_LISTEN,
               ADDR_RETRY, ADDR_GUARD, ADDR_WARMUP, ADDR_GAP, ADDR_URGENT, ADDR_DRIFT_GUARD};
  for (int c = 0; c < NUM_CLASSES; c++) rw_addrs.push_back(ADDR_THRESH_BASE + 4 * c);
  for (int d = 0; d < NUM_DOMAINS; d++) rw_addrs.push_back(ADDR_TIMEOUT_BASE + 4 * d);
  for (int d = 0; d < NUM_DOMAINS; d++) rw_addrs.push_back(ADDR_LOCK_TIME_BASE + 4 * d);
  for (int i = 0; i < NUM_COUNTERS; i++) rw_addrs.push_back(ADDR_COUNTER_BASE + 4 * i);
  foreach (rw_addrs[i]) begin
    logic [11:0] a;
    a = 12'(rw_addrs[i]);
    reg_write(a, $urandom);
    reg_check(a);
    reg_write(a, 32'hFFFF_FFFF);
    reg_check(a);
    for (int b = 0; b < 4; b++) begin
      reg_write(a, $urandom, 4'(1 << b));
      reg_check(a);
    end
    reg_write(a, 32'h0, 4'h0);
    reg_check(a);
    reg_write(a, 32'h0);
    reg_check(a);
  end
  // estimator and watchdog settings, kept where they cannot fire a fault
  rbl_psm_model_counter_unknown(model, CNT_EST_OUTLIER);
  rbl_psm_model_irq_unknown(model, IRQ_EST_REINIT);
  reg_write(ADDR_EST_GAIN, $urandom);
  reg_check(ADDR_EST_GAIN);
  reg_write(ADDR_EST_OUTLIER, $urandom);
  reg_check(ADDR_EST_OUTLIER);
  reg_write(ADDR_EST_LOCK, $urandom);
  reg_check(ADDR_EST_LOCK);
  reg_write(ADDR_WDOG, ($urandom & 32'hFF00_0000) | 32'd70_000);
  reg_check(ADDR_WDOG);
  reg_write(ADDR_WDOG, 32'h0100_0000 | 32'd90_000, 4'b0011);
  reg_check(ADDR_WDOG);

  // read-only registers ignore writes without an error
  reg_write(ADDR_ID, 32'hFFFF_FFFF);
  reg_write(ADDR_STATUS, 32'hFFFF_FFFF);
  reg_write(ADDR_CAUSE, 32'hFFFF_FFFF);
  reg_write(ADDR_PWR_STATUS, 32'hFFFF_FFFF);
  reg_write(ADDR_PHASE_ERR, 32'hFFFF_FFFF);
  reg_write(ADDR_EST_ERR, 32'hFFFF_FFFF);
  check_all_registers();

  // control: the software wake bit reads 0
  reg_write(ADDR_CTRL, 32'h0000_0107);
  reg_check(ADDR_CTRL);
  reg_write(ADDR_CTRL, 32'h0000_0000);
  reg_check(ADDR_CTRL);

  // ratio load: the staged value replaces the ratio at once
  reg_write(ADDR_RATIO_INT, 32'd18_000);
  reg_write(ADDR_RATIO_FRAC, 32'h1234_5678);
  reg_check(ADDR_RATIO_INT);
  reg_write(ADDR_RATIO_LOAD, 32'h1);
  reg_check(ADDR_RATIO_INT);
  reg_check(ADDR_RATIO_FRAC);
  reg_check(ADDR_RATIO_LOAD);
  reg_write(ADDR_RATIO_INT, 32'd18_984);
  reg_write(ADDR_RATIO_FRAC, 32'h6000_0000);
  reg_write(ADDR_RATIO_LOAD, 32'h1, 4'b0001);
  reg_check(ADDR_RATIO_INT);
  reg_check(ADDR_RATIO_FRAC);

  // sticky bits: a grant miss and a dropped acknowledgment set them, a write
  // of 0 keeps them and a write of 1 clears them
  wait_sync(400_000);
  wait_pwr_settled(40_000);
  grant_send(local_time - 32'd16, 17'd1, 1'b0, 16'h55);
  u_pmu.drop_ack(0);
  wait_cycles(40);
  wait_sync(400_000);
  wait_pwr_settled(40_000);
  reg_check(ADDR_IRQ_STATUS);
  reg_check(ADDR_PWR_FAULT);
  reg_write(ADDR_IRQ_STATUS, 32'h0);
  reg_write(ADDR_PWR_FAULT, 32'h0);
  reg_check(ADDR_IRQ_STATUS);
  reg_check(ADDR_PWR_FAULT);
  reg_write(ADDR_IRQ_STATUS, 32'hFF, 4'b1110);
  reg_check(ADDR_IRQ_STATUS);
  reg_write(ADDR_IRQ_STATUS, 32'hFF);
  reg_write(ADDR_PWR_FAULT, 32'hFF);
  reg_check(ADDR_IRQ_STATUS);
  reg_check(ADDR_PWR_FAULT);
  check_all_registers();
endtask

// ---------------------------------------------------------------------------
// A register write meeting a hardware update of the same register. We sweep
// the write across the update, because the cycle of the update inside the
// block is not visible. Every outcome must be either the written value or the
// written value plus the update, and the outcomes must switch once, from
// "update added" for early writes to "update lost" for late ones.

task automatic test_apb_races();
  int outcome[$];
  start_up(.t_hold(0), .t_aware(0), .t_lowpower(400));
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  reg_write(ADDR_THRESH_BASE, 32'd100);

  // counter: a mismatched acknowledgment counts in negotiation
  for (int offset = -4; offset <= 5; offset++) begin
    logic [31:0] written;
    logic [31:0] data;
    longint event_cycle;
    written = 32'd1000 + 32'(offset + 4) * 10;
    wait_cycles(10);
    @(negedge clk);
    event_cycle = cyc + 1;
    u_olt.send(OLT_ACK, '0, REQ_WATCH);
    // the write's access cycle lands at event_cycle + 2 + offset
    wait_cycles(event_cycle + 2 + offset - 2 - cyc);
    @(negedge clk);
    u_apb.queue.push_back('{1'b1, ADDR_COUNTER_BASE + 12'(4 * CNT_ACK_MISMATCH), written, 4'hF});
    u_apb.issued++;
    wait (u_apb.completed >= u_apb.issued);
    wait_cycles(10);
    counter_read(CNT_ACK_MISMATCH, data);
    check(data == written || data == written + 1, $sformatf("counter at offset %0d reads %0d after writing %0d",
                                                           offset, data, written));
    outcome.push_back(int'(data - written));
  end
  check_switch(outcome, "counter write against its increment");

  // sticky wake interrupt bit cleared around the cycle a wake sets it
  outcome.delete();
  olt_allow(3'b001);
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
  for (int offset = -3; offset <= 4; offset++) begin
    logic [31:0] data;
    longint cause_cycle;
    wait_state(ST_DOZE, 400_000, "doze");
    wait_pwr_settled(20_000);
    @(posedge clk);
    set_occ(0, 16'd200);
    cause_cycle = cyc;
    // the engine changes state three cycles after the occupancy does
    wait_cycles(cause_cycle + 3 + offset - 2 - cyc);
    @(negedge clk);
    u_apb.queue.push_back('{1'b1, ADDR_IRQ_STATUS, 32'h1, 4'hF});
    u_apb.issued++;
    wait (u_apb.completed >= u_apb.issued);
    clear_occ();
    wait_cycles(10);
    reg_read(ADDR_IRQ_STATUS, data);
    outcome.push_back(int'(data[IRQ_WAKE]));
    reg_write(ADDR_IRQ_STATUS, 32'h1);
  end
  check_switch(outcome, "interrupt clear against its set");
  finish_control_test();
endtask

function automatic void check_switch(input int outcome[$], input string what);
  int switches;
  string text;
  switches = 0;
  text = "";
  foreach (outcome[i]) begin
    text = {text, $sformatf(" %0d", outcome[i])};
    if (i > 0 && outcome[i] != outcome[i-1]) switches++;
  end
  $display("%s: outcomes by offset%s", what, text);
  if (outcome[0] != 1 || outcome[outcome.size()-1] != 0 || switches != 1)
    tb_fail($sformatf("%s: outcomes%s, expected 1 for early and 0 for late with one switch", what, text));
endfunction

// ---------------------------------------------------------------------------
// Main reset alone in mid-traffic, then a transfer on each port in the first
// cycle after it

task automatic test_main_reset();
  bit stop;
  start_up(.t_hold(0), .t_aware(0), .t_lowpower(2));
  reg_write(ADDR_THRESH_BASE, 32'd100);
  u_olt.ready_percent = 60;
  u_olt.ack_delay_min = 10;
  u_olt.ack_delay_max = 300;
  olt_allow(3'b011);
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
  for (int round = 0; round < 3; round++) begin
    stop = 1'b0;
    fork
      begin
        while (!stop) begin
          wait_cycles(50 + $urandom % 400);
          if (stop) break;
          case ($urandom % 4)
            0: set_occ(0, $urandom % 2 ? 16'd200 : 16'd0);
            1: u_olt.send(OLT_ALLOW_ON, 3'b011);
            2: u_olt.send(OLT_ACK, '0, req_type_e'($urandom % 4));
            default: set_occ(0, 16'd0);
          endcase
        end
      end
      begin
        wait_cycles(2_000 + $urandom % 20_000);
        stop = 1'b1;
      end
    join
    // reset for a few cycles while events and occupancy keep changing
    @(posedge clk);
    rst_n <= 1'b0;
    u_olt.send(OLT_ALLOW_ON, 3'b011);
    set_occ(0, 16'd0);
    wait_cycles(4 + $urandom % 30);
    // queue an APB read, an OLT event and a grant so that each is offered in
    // the first cycle after reset
    @(negedge clk);
    u_apb.queue.push_back('{1'b0, ADDR_CTRL, 32'h0, 4'h0});
    u_apb.issued++;
    @(posedge clk);
    rst_n <= 1'b1;
    begin
      logic [31:0] data;
      wait (u_apb.completed >= u_apb.issued);
      check(u_apb.result_protocol[u_apb.completed] == "", {"access after reset: ",
                                                           u_apb.result_protocol[u_apb.completed]});
      check(u_apb.result_data[u_apb.completed] == 32'h0, "CTRL reads its reset value after reset");
    end
    wait_sync(400_000);
    restart_hold();
    reg_write(ADDR_T_HOLD, 32'd0);
    reg_write(ADDR_T_AWARE, 32'd0);
    reg_write(ADDR_THRESH_BASE, 32'd100);
    for (int d = 0; d < NUM_DOMAINS; d++) reg_write(ADDR_TIMEOUT_BASE + 12'(4 * d), 32'd20_000);
    restart_hold();
    check_all_registers();
    olt_allow(3'b011);
    reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
    wait_state(ST_DOZE, 4 * FRAME_CYCLES, "doze after reset");
  end
  u_olt.ready_percent = 100;
  finish_control_test();
endtask

task automatic port_traffic();
  port_traffic_running = 1'b1;
  port_next_start = local_time + 32'd40_000;
  while (port_traffic_on) begin
    if (signed'(port_next_start - local_time) > 200_000 || signed'(port_next_start - local_time) < 0)
      port_next_start = local_time + 32'd40_000;
    wait_cycles(20 + $urandom % 400);
    if (!port_traffic_on) break;
    case ($urandom % 6)
      // Two queue entries stay free for the offers across a reset
      0, 1: if (port_grants_on && u_grant.quiet() && signed'(port_next_start - local_time) < 60_000 &&
                rbl_psm_grant_model_stat(gm, GM_ST_OPEN) < GRANT_DEPTH - 2) begin
        logic [TIME_W-1:0] start;
        start = port_next_start;
        if (signed'(start - local_time) < 2_000) start = local_time + 32'(2_000 + $urandom % 40_000);
        grant_send(start, 17'(1 + $urandom % 2_000), 1'b0, TAG_W'(grant_tag_next++));
        port_next_start = start + 32'(3_000 + $urandom % 20_000);
      end
      2: u_olt.send(OLT_ALLOW_ON, 3'b011);
      3: u_olt.send(OLT_ACK, '0, req_type_e'($urandom % 4));
      4: if (port_apb_on) reg_check(ADDR_T_AWARE);
      default: if (port_occ_on) begin
        set_occ(1, 16'($urandom % 200));
        if ($urandom % 2) set_occ(1, 16'd0);
      end
    endcase
  end
  port_traffic_running = 1'b0;
endtask

// One traffic process at a time: the one of the round before ends first
task automatic port_traffic_start();
  wait (!port_traffic_running);
  port_traffic_on = 1'b1;
  port_apb_on = 1'b1;
  fork
    port_traffic();
  join_none
endtask

// Offers at every input port from the cycle after the next edge: an APB read
// of T_AWARE, a grant record and an OLT event. The grant and the event wait
// on their ports until they are taken, so the sources leave no gap here.
task automatic port_offer_all(output int unsigned apb_ticket);
  @(negedge clk);
  u_apb.queue.push_back('{1'b0, ADDR_T_AWARE, 32'h0, 4'h0});
  u_apb.issued++;
  apb_ticket = u_apb.issued;
  port_offer_records();
endtask

function automatic longint port_accept_cycle(input logic [TAG_W-1:0] tag, input int from);
  for (int i = from; i < u_grant.accepted.size(); i++) if (u_grant.accepted[i].tag == tag) return u_grant.accepted_cycle[i];
  return -1;
endfunction

task automatic port_offer_records();
  u_grant.gap_percent = 0;
  u_grant.gap_left = 0;
  u_olt.gap_percent = 0;
  u_olt.gap_left = 0;
  u_grant.queue.delete();
  port_offer_tag = TAG_W'(grant_tag_next++);
  port_miss_tag = TAG_W'(grant_tag_next++);
  grant_send(local_time + 32'd60_000, 17'd500, 1'b0, port_offer_tag);
  grant_send(local_time - 32'd100, 17'd10, 1'b0, port_miss_tag);
  u_olt.queue.push_front('{OLT_ALLOW_ON, 3'b011, REQ_AWAKE, 0});
  port_olt_first = -1;
endtask

// The offers of port_offer_all are taken at the first edges the ports are
// ready; the APB read completes with one wait state and the model's value
task automatic port_check_first(input string what, input int unsigned apb_ticket, input longint release_cycle,
                                input int unsigned olt_before, input int grants_before);
  logic [31:0] data;
  longint taken;
  grant_limit(64, {what, ": offers taken after the reset"});
  while (!(u_apb.completed >= apb_ticket && u_olt.events_accepted > olt_before &&
           port_accept_cycle(port_offer_tag, grants_before) >= 0))
    @(posedge clk);
  grant_unlimit();
  taken = port_accept_cycle(port_offer_tag, grants_before) - release_cycle;
  check(taken <= 1, $sformatf("%s: grant offered across the reset taken %0d cycles after it", what, taken));
  taken = port_olt_first - release_cycle;
  check(taken <= 1, $sformatf("%s: OLT event offered across the reset taken %0d cycles after it", what, taken));

  // the record right behind it is out of order and already past: one miss
  // report, with the order reason, on the miss port right after the reset
  grant_expect_outcome(port_miss_tag, MISS_ORDER, {what, ": record behind the first one"}, 2_000);
  check(u_apb.result_protocol[apb_ticket] == "", {what, ": first APB access: ", u_apb.result_protocol[apb_ticket]});
  data = u_apb.result_data[apb_ticket];
  check(u_apb.result_error[apb_ticket] == 1'b0, {what, ": PSLVERR on the first access"});
  check(rbl_psm_model_read_check(model, int'(ADDR_T_AWARE), int'(data)),
        $sformatf("%s: T_AWARE reads 0x%08h in the first access, model expects 0x%08h", what, data,
                  rbl_psm_model_expected(model, int'(ADDR_T_AWARE))));
endtask

task automatic test_reset_ports_main();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(2));
  reg_write(ADDR_THRESH_BASE + 12'd4, 32'd150);
  u_olt.ready_percent = 50;
  u_olt.gap_percent = 30;
  u_grant.gap_percent = 30;
  olt_allow(3'b011);
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
  for (int round = 0; round < 4; round++) begin
    string what;
    int unsigned ticket;
    int unsigned olt_before;
    int grants_before;
    int unsigned olt_in_reset;
    int grants_in_reset;
    longint release_cycle;
    what = $sformatf("main reset %0d", round);

    // traffic, then the reset lands at a random point or inside a power transition
    port_traffic_start();
    wait_cycles(5_000 + $urandom % 60_000);
    if (round % 2 == 1) begin
      // the reset lands in the TX power-up for a grant of our own
      port_occ_on = 1'b0;
      port_grants_on = 1'b0;
      set_occ(1, 16'd0);
      wait_state(ST_DOZE, 8 * FRAME_CYCLES, {what, ": doze before the grant"});
      grant_drain();
      grant_wait_tx(1'b0, 100_000, {what, ": doze before the grant"});
      grant_send(local_time + 32'(grant_warmup() + grant_guard() + 2_000), 17'd500, 1'b0,
                 TAG_W'(grant_tag_next++));
      grant_limit(40_000, {what, ": TX power-up for the grant"});
      wait (u_pmu.busy_count != 0);
      grant_unlimit();
      wait_cycles(1 + $urandom % 100);
      port_occ_on = 1'b1;
      port_grants_on = 1'b1;
    end
    port_apb_on = 1'b0;
    wait (u_apb.completed == u_apb.issued);
    u_grant.queue.delete();
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    olt_in_reset = u_olt.events_accepted;
    grants_in_reset = u_grant.accepted.size();
    set_occ(1, 16'd0);
    wait_cycles(2 + $urandom % 30);
    check(u_olt.events_accepted == olt_in_reset && u_grant.accepted.size() == grants_in_reset,
          {what, ": a transfer was taken in reset"});

    // every port offered in the first cycle out of reset
    olt_before = u_olt.events_accepted;
    grants_before = u_grant.accepted.size();
    port_offer_all(ticket);
    @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cyc;
    port_check_first(what, ticket, release_cycle, olt_before, grants_before);
    port_traffic_on = 1'b0;
    clear_occ();
    u_olt.ready_percent = 100;
    u_olt.gap_percent = 30;
    u_grant.gap_percent = 30;

    // settings again, and the engine back in doze with the model in step
    wait_sync(400_000);
    restart_hold();
    reg_write(ADDR_T_HOLD, 32'd0);
    reg_write(ADDR_T_AWARE, 32'd1);
    reg_write(ADDR_T_LOWPOWER, 32'd2);
    reg_write(ADDR_THRESH_BASE + 12'd4, 32'd150);
    for (int d = 0; d < NUM_DOMAINS; d++) reg_write(ADDR_TIMEOUT_BASE + 12'(4 * d), 32'd20_000);
    restart_hold();
    check_all_registers();
    u_olt.ready_percent = 50;
    olt_allow(3'b011);
    reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
    wait_state(ST_DOZE, 8 * FRAME_CYCLES, {what, ": doze after the reset"});
  end
  u_olt.ready_percent = 100;
  clear_occ();
  grant_drain();
  finish_control_test();
endtask

// Registers as read, outside the model's checks
task automatic port_peek(input logic [ADDR_W-1:0] addr, output logic [31:0] data);
  bit error;
  string protocol;
  u_apb.access(1'b0, addr, 32'h0, 4'h0, data, error, protocol);
  if (protocol != "") tb_fail({"APB: ", protocol});
  if (error) tb_fail($sformatf("APB: PSLVERR on a read of 0x%03h", addr));
endtask

task automatic port_status(output logic [31:0] data);
  port_peek(ADDR_STATUS, data);
endtask

task automatic port_wait_lock(input longint limit, input string what);
  logic [31:0] data;
  wait_deadline = cyc + limit;
  wait_what = what;
  forever begin
    port_status(data);
    if (data[9]) break;
    wait_cycles(20_000);
  end
  wait_deadline = 0;
endtask

task automatic test_reset_ports_sleep();
  logic [31:0] faults_before;
  logic [31:0] faults_after;
  logic [31:0] data;
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(2));
  reg_write(ADDR_THRESH_BASE + 12'd4, 32'd150);
  u_olt.ready_percent = 50;
  u_olt.gap_percent = 30;
  u_grant.gap_percent = 30;
  olt_allow(3'b011);
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
  port_wait_lock(4_000_000, "estimator lock before the sleep resets");
  for (int round = 0; round < 2; round++) begin
    string what;
    int unsigned ticket;
    int unsigned olt_before;
    int grants_before;
    longint reset_cycle;
    longint release_cycle;
    longint fault_clear_cycle;
    what = $sformatf("sleep reset %0d", round);
    counter_read(CNT_OSC_FAULT, faults_before);

    // the sleep domain resets under traffic; the APB reads go on through it
    port_traffic_start();
    wait_cycles(5_000 + $urandom % 40_000);
    timebase_disturbed();
    port_pred_dropped = 1'b0;
    port_watch_pred = 1'b1;
    @(posedge sleep_clk);
    #1 sleep_rst_n = 1'b0;
    reset_cycle = cyc;
    repeat (2) @(posedge sleep_clk);
    olt_before = u_olt.events_accepted;
    grants_before = u_grant.accepted.size();
    port_apb_on = 1'b0;
    wait (u_apb.completed == u_apb.issued);
    @(posedge sleep_clk);
    #1 sleep_rst_n = 1'b1;
    release_cycle = cyc + 1;
    port_offer_all(ticket);
    port_check_first(what, ticket, release_cycle, olt_before, grants_before);
    port_apb_on = 1'b1;
    u_olt.gap_percent = 30;
    u_grant.gap_percent = 30;

    // the main side took the reset as a timebase fault and dropped its
    // prediction, arm and lock
    port_watch_pred = 1'b0;
    check(port_pred_dropped, {what, ": o_pred_valid never fell in the sleep reset"});
    port_status(data);
    check(data[12], {what, ": no timebase fault after the sleep reset"});
    check(!data[9] && !data[11], $sformatf("%s: STATUS 0x%08h, lock or arm survived the sleep reset", what, data));

    // the core comes back: the fault clears after the link and WDOG.RUN good
    // ticks, and the estimator locks again
    wait_deadline = cyc + 40 * PORT_TICK_CYCLES;
    wait_what = {what, ": timebase fault to clear"};
    forever begin
      port_status(data);
      if (!data[12]) break;
      wait_cycles(2_000);
    end
    wait_deadline = 0;
    fault_clear_cycle = cyc;
    metric($sformatf("sleep_reset%0d_fault_ticks", round),
           $sformatf("%0d", (fault_clear_cycle - release_cycle) / PORT_TICK_CYCLES));
    port_wait_lock(4_000_000, {what, ": estimator lock after the sleep reset"});
    port_traffic_on = 1'b0;
    clear_occ();
    counter_read(CNT_OSC_FAULT, faults_after);
    check(faults_after == faults_before + 1, $sformatf("%s: oscillator fault counter went from %0d to %0d", what,
                                                       faults_before, faults_after));
  end
  u_olt.ready_percent = 100;
  clear_occ();
  grant_drain();
  finish_control_test();

  // Cyclic sleep after the resets: the core re-anchored and the timed wake
  // comes
  reg_write(ADDR_T_LISTEN, 32'd4);
  olt_allow(3'b111);
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 1));
  wait_state(ST_ACTIVE_FREE, 2 * FRAME_CYCLES, "active-free before cyclic sleep");
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 1));
  wait_state(ST_ASLEEP, 8 * FRAME_CYCLES, "cyclic sleep after the sleep resets");
  wait_state(ST_LISTEN, 4 * FRAME_CYCLES, "timed wake after the sleep resets");
  port_status(data);
  check(!data[12], "no timebase fault at the timed wake");
endtask

// Power-up in each release order. The main side sees no fault from a core it
// has not yet seen out of reset, every port works from the first cycle after
// the main reset, and the timebase comes up so that cyclic sleep opens.
task automatic test_powerup_order(input release_order_e order);
  int unsigned ticket;
  int unsigned olt_before;
  int grants_before;
  longint release_cycle;
  longint sleep_release_cycle;
  logic [31:0] data;
  string what;
  what = order.name();
  main_first_sleep_edges = 18 + $urandom % 6;

  // The grant and the OLT event wait on their ports through the reset, and
  // the APB read is set up in the last cycle of it
  olt_before = u_olt.events_accepted;
  grants_before = u_grant.accepted.size();
  fork
    boot(order);
  join_none
  repeat (4) @(posedge clk);
  port_offer_records();
  @(main_release_soon);
  u_apb.queue.push_back('{1'b0, ADDR_T_AWARE, 32'h0, 4'h0});
  u_apb.issued++;
  ticket = u_apb.issued;
  @(posedge clk);
  #1;
  check(rst_n === 1'b1, "stimulus: main reset released at the announced edge");
  release_cycle = cyc;
  port_check_first(what, ticket, release_cycle, olt_before, grants_before);

  // the estimator starts from the reset ratio, 18,984.375
  port_peek(ADDR_RATIO_INT, data);
  check(data == 32'd18_984, $sformatf("%s: RATIO_INT %0d after power-up", what, data));
  port_peek(ADDR_RATIO_FRAC, data);
  check(data == 32'h6000_0000, $sformatf("%s: RATIO_FRAC 0x%08h after power-up", what, data));

  // Main first: the main side works with the core still in reset. Settings,
  // negotiation, doze and a grant go through, while cyclic sleep stays closed
  // and no timebase fault is raised.
  if (order == MAIN_FIRST) begin
    logic [TAG_W-1:0] tag;
    configure(.t_hold(0), .t_aware(1), .t_lowpower(40));
    olt_allow(3'b111);
    reg_write(ADDR_CTRL, ctrl_value(1'b1, 1));
    wait_cycles(FRAME_CYCLES);
    check(state == ST_ACTIVE_FREE, $sformatf("main first: %s with cyclic sleep asked for and the core in reset",
                                             state.name()));
    port_status(data);
    check(!data[12] && !data[9], $sformatf("main first: STATUS 0x%08h with the core in reset", data));
    reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
    wait_state(ST_DOZE, 4 * FRAME_CYCLES, "main first: doze with the core in reset");
    tag = TAG_W'(grant_tag_next++);
    @(negedge clk);
    grant_send(local_time + 32'(RST_WARMUP + RST_GUARD + 1_000), 17'd500, 1'b0, tag);
    grant_expect_outcome(tag, GM_SERVED, "main first: grant in doze with the core in reset");
    reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
    check(sleep_rst_n === 1'b0, "stimulus: the main side was exercised before the sleep reset ended");
  end
  wait (sleep_rst_n === 1'b1);
  sleep_release_cycle = cyc;
  if (order == MAIN_FIRST) metric("sleep_release_after_main", $sformatf("%0d", sleep_release_cycle - release_cycle));
  if (order != MAIN_FIRST) configure(.t_hold(0), .t_aware(1), .t_lowpower(2));
  port_wait_lock(4_000_000, {what, ": estimator lock"});
  metric("lock_after_sleep_release", $sformatf("%0d", cyc - sleep_release_cycle));
  expect_counter(CNT_OSC_FAULT, 0, {what, ": oscillator faults at power-up"});
  reg_read(ADDR_IRQ_STATUS, data);
  check(!data[IRQ_OSC_FAULT], {what, ": oscillator fault interrupt at power-up"});
  port_status(data);
  check(!data[12], {what, ": timebase fault after power-up"});
  grant_drain();
  finish_control_test();

  // Cyclic sleep opens and wakes on its timer
  reg_write(ADDR_T_LOWPOWER, 32'd2);
  reg_write(ADDR_T_LISTEN, 32'd4);
  olt_allow(3'b111);
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 1));
  wait_state(ST_ASLEEP, 8 * FRAME_CYCLES, {what, ": cyclic sleep"});
  wait_state(ST_LISTEN, 4 * FRAME_CYCLES, {what, ": timed wake"});
endtask

// ---------------------------------------------------------------------------
// Random soak: causes, OLT events, dropped and late acknowledgments,
// backpressure and register writes, all against the model

task automatic test_soak();
  longint end_cycle;
  start_up(.t_hold($urandom % 2), .t_aware($urandom % 2), .t_lowpower(1 + $urandom % 3), .retry_interval(1),
           .retry_limit(2));
  reg_write(ADDR_T_LISTEN, 32'd1);
  reg_write(ADDR_IRQ_ENABLE, 32'($urandom));
  reg_write(ADDR_THRESH_BASE, 32'd100);
  reg_write(ADDR_URGENT, 32'h100 | 32'(NUM_CLASSES - 1));
  for (int d = 0; d < NUM_DOMAINS; d++) u_pmu.set_times(d, 100 + $urandom % 300, 80 + $urandom % 300);
  u_olt.ready_percent = 60 + $urandom % 41;
  u_olt.ack_delay_min = 20;
  u_olt.ack_delay_max = 3_000;
  u_olt.gap_percent = 40;
  u_grant.gap_percent = 40;
  olt_allow(3'b111);
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
  end_cycle = cyc + 12 * FRAME_CYCLES;
  while (cyc < end_cycle) begin
    wait_cycles(100 + $urandom % 6_000);
    case ($urandom % 12)
      0: u_olt.send(OLT_ALLOW_ON, 3'($urandom));
      1: u_olt.send(OLT_ALLOW_ON, 3'b111);
      2: u_olt.send(OLT_ALLOW_OFF);
      3: if ($urandom % 4 == 0) u_olt.send(OLT_OS_LOST);
      4: u_olt.send(OLT_ACK, '0, req_type_e'($urandom % 4));
      5: begin
        set_occ(0, 16'd200);
        wait_cycles(20 + $urandom % 500);
        set_occ(0, 16'd0);
      end
      6: begin
        set_occ(NUM_CLASSES - 1, 16'd1);
        wait_cycles(5 + $urandom % 50);
        set_occ(NUM_CLASSES - 1, 16'd0);
      end
      7: reg_write(ADDR_CTRL, ctrl_value(1'b1, $urandom % 4 == 0 ? 1 : 0, $urandom % 3 == 0));
      8: reg_write(ADDR_CTRL, ctrl_value($urandom % 4 != 0, $urandom % 4));
      9: u_olt.ignore_next[$urandom % 4] = 1;
      10: grant_send(local_time - 32'd16, 17'd1, 1'b1, TAG_W'(grant_tag_next++));
      default: u_olt.ready_percent = 30 + $urandom % 71;
    endcase
  end
  u_olt.ready_percent = 100;
  clear_occ();
  wait_cycles(2 * FRAME_CYCLES);
  metric("soak_cycles", $sformatf("%0d", cyc));
  for (int s = 0; s < 10; s++) $display("state %0d visited %0d times", s, state_visits[s]);
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// Review cases at top level

// A grant queued in the aware state, and one accepted while listening, are
// both served: the engine holds asleep until they are done.
task automatic test_review_aware_grant();
  logic [TAG_W-1:0] tag;
  logic [TIME_W-1:0] start;
  int unsigned misses;
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(2));
  reg_write(ADDR_T_LISTEN, 32'd2);
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  reg_write(ADDR_WARMUP, 32'd20_000);
  olt_allow(3'b111);
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 1));
  misses = 0;
  for (int round = 0; round < 2; round++) begin
    longint grant_end;
    if (round == 0) wait_state(ST_SLEEP_AWARE, 8 * FRAME_CYCLES, "sleep-aware");
    else wait_state(ST_LISTEN, 12 * FRAME_CYCLES, "listen");
    wait_cycles(500);
    tag = TAG_W'(16'h7000 + round);
    start = local_time + 32'd160_000;
    grant_send(start, 17'd2_000, 1'b0, tag);
    grant_end = cyc + 162_000;
    while (cyc < grant_end + 200) begin
      @(posedge clk);
      if (miss_valid && miss_tag == tag) tb_fail($sformatf("grant %h reported missed, reason %0d", tag, miss_reason));
      if (state == ST_ASLEEP) tb_fail("asleep with a grant queued");
    end
  end
  wait_state(ST_ASLEEP, 8 * FRAME_CYCLES, "asleep after the grants");
  finish_control_test();
endtask

// Start of a round
task automatic neg_mark();
  neg_taken_mark = neg_taken.size();
  foreach (NEG_COUNTERS[i]) counter_read(NEG_COUNTERS[i], neg_count_mark[i]);
endtask

// End of a round: the types taken since the mark, in order, the counts of the
// negotiation events, and no failure interrupt unless a failure is expected
task automatic neg_check(input string what, input req_type_e taken[$], input int retries, input int supersedes,
                         input int failures, input int mismatches);
  string seen;
  string want;
  int expected[4];
  logic [31:0] data;
  seen = "";
  want = "";
  for (int i = neg_taken_mark; i < neg_taken.size(); i++) seen = {seen, " ", neg_taken[i].name()};
  foreach (taken[i]) want = {want, " ", taken[i].name()};
  if (seen != want) tb_fail($sformatf("%s: the PLOAM engine took%s, expected%s", what, seen, want));
  expected = '{retries, supersedes, failures, mismatches};
  foreach (NEG_COUNTERS[i]) begin
    counter_read(NEG_COUNTERS[i], data);
    if (data - neg_count_mark[i] != 32'(expected[i]))
      tb_fail($sformatf("%s: %0d %s counted, expected %0d", what, data - neg_count_mark[i], NEG_COUNTER_NAMES[i],
                        expected[i]));
  end
  reg_read(ADDR_IRQ_STATUS, data);
  if (failures == 0 && data[IRQ_REQ_FAIL]) tb_fail($sformatf("%s: request failure interrupt set", what));
  $display("%0d %s: took%s, %0d retries, %0d supersedes, %0d failures, %0d mismatched", cyc, what, seen, retries,
           supersedes, failures, mismatches);
endtask

task automatic neg_wait_offer(input req_type_e want, input longint limit, input string what);
  wait_deadline = cyc + limit;
  wait_what = $sformatf("%s: %s offered (%0d cycles)", what, want.name(), limit);
  wait (req_valid === 1'b1 && req_type == want);
  @(posedge clk);
  wait_deadline = 0;
endtask

task automatic neg_wait_taken(input int count, input longint limit, input string what);
  wait_deadline = cyc + limit;
  wait_what = $sformatf("%s: %0d requests taken (%0d cycles)", what, count, limit);
  wait (neg_taken.size() >= neg_taken_mark + count);
  wait_deadline = 0;
endtask

task automatic neg_check_offered(input req_type_e want, input string what);
  check(req_valid === 1'b1 && req_type == want, $sformatf("%s: %s no longer on the port", what, want.name()));
  check(neg_taken.size() == neg_taken_mark, $sformatf("%s: a request was taken from the stalled port", what));
endtask

task automatic neg_stall();
  u_olt.ready_percent = 0;
  wait_cycles(2);
endtask

task automatic neg_expect_cause(input wake_cause_e want, input string what);
  logic [31:0] data;
  reg_read(ADDR_CAUSE, data);
  check(data[2:0] == want, $sformatf("%s: CAUSE reads %0d, expected %0d", what, data[2:0], want));
endtask

function automatic void neg_expect_state(input psm_state_e want, input string what);
  check(state == want, $sformatf("%s: engine in %s, expected %s", what, state.name(), want.name()));
endfunction

// The operational state is lost while a request sits on a stalled port, while
// it waits for its acknowledgment and while its resend waits on the port. A
// request on the port is still sent and then forgotten, so the OLT's answer
// to it is mismatched, and nothing of it is retried or fails later.
task automatic test_neg_os_lost();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400), .retry_interval(1), .retry_limit(2));
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  reg_write(ADDR_THRESH_BASE, 32'd100);

  // doze request offered, the engine wakes on the lost allowance
  neg_mark();
  olt_allow(3'b001);
  wait_cycles(10);
  neg_stall();
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
  wait_state(ST_DOZE_AWARE, 1_000, "doze-aware");
  neg_wait_offer(REQ_DOZE, 100, "doze request");
  wait_cycles(20);
  olt_offer_next(OLT_OS_LOST);
  wait_state(ST_ACTIVE_HELD, 20, "remote wake");
  wait_cycles(100);
  neg_check_offered(REQ_DOZE, "loss while the doze request is offered");
  u_olt.ready_percent = 100;
  wait_cycles(4 * FRAME_CYCLES);
  neg_expect_state(ST_ACTIVE_FREE, "loss while the doze request is offered");
  neg_expect_cause(CAUSE_REMOTE, "loss while the doze request is offered");
  neg_check("loss while the doze request is offered", '{REQ_DOZE, REQ_AWAKE}, 0, 0, 0, 1);

  // doze request in flight, answered after the loss. The interval is two
  // frames here so that the loss lands at least a frame before it runs out.
  neg_mark();
  reg_write(ADDR_RETRY, 32'h0002_0002);
  u_olt.ack_delay_min = 20_000;
  u_olt.ack_delay_max = 20_000;
  olt_allow(3'b001);
  wait_state(ST_DOZE_AWARE, 1_000, "doze-aware");
  neg_wait_taken(1, 1_000, "doze request");
  wait_cycles(1_000);
  olt_offer_next(OLT_OS_LOST);
  wait_state(ST_ACTIVE_HELD, 20, "remote wake");
  wait_cycles(5 * FRAME_CYCLES);
  u_olt.ack_delay_min = 40;
  u_olt.ack_delay_max = 400;
  reg_write(ADDR_RETRY, 32'h0002_0001);
  neg_expect_state(ST_ACTIVE_FREE, "loss while the doze request is in flight");
  neg_expect_cause(CAUSE_REMOTE, "loss while the doze request is in flight");
  neg_check("loss while the doze request is in flight", '{REQ_DOZE, REQ_AWAKE}, 0, 0, 0, 1);

  // awake request offered, the engine already active
  olt_allow(3'b001);
  enter_mode(0);
  neg_mark();
  neg_stall();
  set_occ(0, 200);
  wait_state(ST_ACTIVE_HELD, 100, "traffic wake");
  neg_wait_offer(REQ_AWAKE, 100, "awake after the wake");
  wait_cycles(20);
  olt_offer_next(OLT_OS_LOST);
  wait_cycles(4);
  clear_occ();
  wait_state(ST_ACTIVE_FREE, 2 * FRAME_CYCLES, "hold after the loss");
  wait_cycles(200);
  neg_check_offered(REQ_AWAKE, "loss while offered");
  u_olt.ready_percent = 100;
  wait_cycles(4 * FRAME_CYCLES);
  neg_expect_state(ST_ACTIVE_FREE, "loss while offered");
  neg_expect_cause(CAUSE_TRAFFIC, "loss while offered");
  neg_check("loss while offered", '{REQ_AWAKE}, 0, 0, 0, 1);

  // doze resend waiting, the engine wakes on the lost allowance
  neg_mark();
  u_olt.ignore_next[REQ_DOZE] = 1;
  olt_allow(3'b001);
  wait_state(ST_DOZE_AWARE, 1_000, "doze-aware");
  neg_wait_taken(1, 1_000, "first doze request");
  neg_stall();
  neg_wait_offer(REQ_DOZE, 2 * FRAME_CYCLES, "doze resend");
  wait_cycles(20);
  neg_expect_state(ST_DOZE_AWARE, "resend waiting");
  olt_offer_next(OLT_OS_LOST);
  wait_state(ST_ACTIVE_HELD, 20, "remote wake");
  wait_cycles(100);
  check(req_valid === 1'b1 && req_type == REQ_DOZE, "loss while the doze resend waits: resend withdrawn");
  check(neg_taken.size() == neg_taken_mark + 1, "loss while the doze resend waits: taken from the stalled port");
  u_olt.ready_percent = 100;
  wait_cycles(4 * FRAME_CYCLES);
  neg_expect_state(ST_ACTIVE_FREE, "loss while the doze resend waits");
  neg_expect_cause(CAUSE_REMOTE, "loss while the doze resend waits");
  neg_check("loss while the doze resend waits", '{REQ_DOZE, REQ_DOZE, REQ_AWAKE}, 1, 0, 0, 1);

  // awake resend waiting with the engine held in active-free by traffic
  neg_mark();
  olt_allow(3'b001);
  wait_state(ST_DOZE, 2 * FRAME_CYCLES, "doze");
  u_olt.ignore_next[REQ_AWAKE] = 1;
  set_occ(0, 200);
  wait_state(ST_ACTIVE_HELD, 100, "traffic wake");
  neg_wait_taken(2, 1_000, "first awake request");
  neg_stall();
  neg_wait_offer(REQ_AWAKE, 2 * FRAME_CYCLES, "awake resend");
  wait_cycles(20);
  neg_expect_state(ST_ACTIVE_FREE, "awake resend waiting");
  olt_offer_next(OLT_OS_LOST);
  wait_cycles(100);
  check(req_valid === 1'b1 && req_type == REQ_AWAKE, "loss while the awake resend waits: resend withdrawn");
  u_olt.ready_percent = 100;
  wait_cycles(4 * FRAME_CYCLES);
  neg_expect_state(ST_ACTIVE_FREE, "loss while the awake resend waits");
  neg_check("loss while the awake resend waits", '{REQ_DOZE, REQ_AWAKE, REQ_AWAKE}, 1, 0, 0, 1);
  clear_occ();
  finish_control_test();
endtask

// A wake arrives while the doze request is being resent: on a stalled port
// with the resend offered, and after the resend is taken but before the OLT
// answers it. The awake request supersedes the doze request either way. Last,
// the OLT answers the first send while the resend is still on the port.
task automatic test_neg_resend_request();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400), .retry_interval(1), .retry_limit(2));
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  reg_write(ADDR_THRESH_BASE, 32'd100);

  // resend offered on a stalled port
  neg_mark();
  u_olt.ignore_next[REQ_DOZE] = 1;
  olt_allow(3'b001);
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
  wait_state(ST_DOZE_AWARE, 1_000, "doze-aware");
  neg_wait_taken(1, 1_000, "first doze request");
  neg_stall();
  neg_wait_offer(REQ_DOZE, 2 * FRAME_CYCLES, "doze resend");
  wait_cycles(20);
  set_occ(0, 200);
  wait_state(ST_ACTIVE_HELD, 20, "traffic wake");
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 3));
  wait_cycles(100);
  check(req_valid === 1'b1 && req_type == REQ_DOZE, "wake during the offered resend: resend withdrawn");
  check(neg_taken.size() == neg_taken_mark + 1, "wake during the offered resend: taken from the stalled port");
  u_olt.ready_percent = 100;
  wait_cycles(1_000);
  clear_occ();
  wait_cycles(4 * FRAME_CYCLES);
  neg_expect_state(ST_ACTIVE_FREE, "wake during the offered resend");
  neg_expect_cause(CAUSE_TRAFFIC, "wake during the offered resend");
  neg_check("wake during the offered resend", '{REQ_DOZE, REQ_DOZE, REQ_AWAKE}, 1, 1, 0, 1);

  // resend taken, the OLT slow to answer
  neg_mark();
  u_olt.ack_delay_min = 30_000;
  u_olt.ack_delay_max = 30_000;
  u_olt.ignore_next[REQ_DOZE] = 1;
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
  wait_state(ST_DOZE_AWARE, 1_000, "doze-aware");
  neg_wait_taken(2, 2 * FRAME_CYCLES, "doze resend");
  wait_cycles(100);
  set_occ(0, 200);
  wait_state(ST_ACTIVE_HELD, 20, "traffic wake");
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 3));
  wait_cycles(1_000);
  clear_occ();
  wait_cycles(4 * FRAME_CYCLES);
  u_olt.ack_delay_min = 40;
  u_olt.ack_delay_max = 400;
  neg_expect_state(ST_ACTIVE_FREE, "wake after the resend");
  neg_check("wake after the resend", '{REQ_DOZE, REQ_DOZE, REQ_AWAKE}, 1, 1, 0, 1);

  // the OLT answers the first send while the resend is offered
  neg_mark();
  u_olt.ignore_next[REQ_DOZE] = 1;
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
  wait_state(ST_DOZE_AWARE, 1_000, "doze-aware");
  neg_wait_taken(1, 1_000, "first doze request");
  neg_stall();
  neg_wait_offer(REQ_DOZE, 2 * FRAME_CYCLES, "doze resend");
  wait_cycles(20);
  olt_offer_next(OLT_ACK, '0, REQ_DOZE);
  wait_state(ST_DOZE, 2 * FRAME_CYCLES, "doze after the acknowledgment");
  wait_cycles(100);
  check(req_valid === 1'b1 && req_type == REQ_DOZE, "acknowledgment during the offered resend: resend withdrawn");
  u_olt.ready_percent = 100;
  wait_cycles(4 * FRAME_CYCLES);
  neg_expect_state(ST_DOZE, "acknowledgment during the offered resend");
  neg_check("acknowledgment during the offered resend", '{REQ_DOZE, REQ_DOZE}, 1, 0, 0, 1);
  finish_control_test();
endtask

// Three hand-overs while the port is stalled: the first request stays on the
// port and is sent and forgotten, the second is replaced before it is ever
// offered, and only the third goes in flight. Both orders are run, doze then
// awake then doze, and awake then doze then awake.
task automatic test_neg_replace_stalled();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400), .retry_interval(2), .retry_limit(2));
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  reg_write(ADDR_THRESH_BASE, 32'd100);

  // doze, awake, doze
  neg_mark();
  olt_allow(3'b001);
  wait_cycles(10);
  neg_stall();
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
  wait_state(ST_DOZE_AWARE, 1_000, "doze-aware");
  neg_wait_offer(REQ_DOZE, 100, "first doze request");
  set_occ(0, 200);
  wait_state(ST_ACTIVE_HELD, 20, "traffic wake");
  wait_state(ST_ACTIVE_FREE, 2 * FRAME_CYCLES, "hold");
  clear_occ();
  wait_state(ST_DOZE_AWARE, 100, "doze-aware again");
  wait_cycles(50);
  neg_check_offered(REQ_DOZE, "doze, awake, doze");
  u_olt.ready_percent = 100;
  wait_state(ST_DOZE, 2 * FRAME_CYCLES, "doze");
  wait_cycles(5 * FRAME_CYCLES);
  neg_expect_state(ST_DOZE, "doze, awake, doze");
  neg_check("doze, awake, doze", '{REQ_DOZE, REQ_DOZE}, 0, 0, 0, 1);

  // awake, doze, awake
  neg_mark();
  neg_stall();
  set_occ(0, 200);
  wait_state(ST_ACTIVE_HELD, 20, "traffic wake");
  neg_wait_offer(REQ_AWAKE, 100, "first awake request");
  wait_state(ST_ACTIVE_FREE, 2 * FRAME_CYCLES, "hold");
  clear_occ();
  wait_state(ST_DOZE_AWARE, 100, "doze-aware");
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 3));
  set_occ(0, 200);
  wait_state(ST_ACTIVE_HELD, 20, "second traffic wake");
  wait_cycles(10);
  clear_occ();
  wait_state(ST_ACTIVE_FREE, 2 * FRAME_CYCLES, "hold");
  wait_cycles(50);
  neg_check_offered(REQ_AWAKE, "awake, doze, awake");
  u_olt.ready_percent = 100;
  wait_cycles(5 * FRAME_CYCLES);
  neg_expect_state(ST_ACTIVE_FREE, "awake, doze, awake");
  neg_expect_cause(CAUSE_TRAFFIC, "awake, doze, awake");
  neg_check("awake, doze, awake", '{REQ_AWAKE, REQ_AWAKE}, 0, 0, 0, 1);
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// First frame sync after power-up. Its strobe is the first the hold timer
// counts, so with the reset T_HOLD of 8 the engine is in active-free one
// cycle after the strobe of the eighth frame sync, two cycles after that sync.

task automatic test_first_strobe();
  longint first_sync;
  longint expect_free;
  longint seen;
  logic [31:0] data;
  first_sync = 20_000;
  expect_free = first_sync + 7 * longint'(FRAME_CYCLES) + 2 + 1;

  // Both resets, the sleep side released first
  rst_n <= 1'b0;
  sleep_rst_n = 1'b0;
  repeat (2) @(posedge sleep_clk);
  #1 sleep_rst_n = 1'b1;
  repeat (16) @(posedge clk);
  rst_n <= 1'b1;

  // Frame start half a cycle before the edge that opens local time 20,000
  @(posedge clk iff (rst_n === 1'b1 && local_time - LOCAL_TIME_START == 32'd100));
  u_framer.frame0_ps = $realtime + (real'(first_sync - 101) - 0.5) * MAIN_PERIOD_PS;
  @(posedge clk iff frame_sync === 1'b1);
  check(local_time - LOCAL_TIME_START == 32'(first_sync) && rx_sync === 1'b1,
        $sformatf("stimulus: first frame sync at local time %0d with sync %b", local_time - LOCAL_TIME_START,
                  rx_sync));
  check(state == ST_ACTIVE_HELD, $sformatf("%s at the first frame sync", state.name()));

  wait_deadline = cyc + 10 * longint'(FRAME_CYCLES);
  wait_what = "active-free after the hold timer";
  do @(posedge clk); while (state !== ST_ACTIVE_FREE);
  wait_deadline = 0;
  seen = longint'(local_time - LOCAL_TIME_START);
  metric("active_free_local_time", $sformatf("%0d", seen));
  check(seen == expect_free, $sformatf("active-free from local time %0d, expected %0d (%0d frames late)", seen,
                                       expect_free, (seen - expect_free) / FRAME_CYCLES));
  reg_read(ADDR_T_HOLD, data);
  check(data == 32'd8, $sformatf("T_HOLD %0d after reset", data));
endtask

// ---------------------------------------------------------------------------
// Dispatcher

task automatic run_control_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "control_smoke", "ctl_doze_cycle": test_doze_cycle();
    "ctl_wake_doze": test_wake_doze();
    "ctl_wake_sleep": test_wake_sleep();
    "ctl_revoke_at_expiry": test_revoke_at_expiry();
    "ctl_revoke_request": test_revoke_request();
    "ctl_powerdown_traffic": test_powerdown_traffic();
    "ctl_ack_faults": test_ack_faults();
    "ctl_retry_exhausted": test_retry_exhausted();
    "ctl_apb_registers": test_apb_registers();
    "ctl_apb_races": test_apb_races();
    "ctl_main_reset": test_main_reset();
    "ctl_reset_ports_main": test_reset_ports_main();
    "ctl_reset_ports_sleep": test_reset_ports_sleep();
    "ctl_powerup_sleep_first": test_powerup_order(SLEEP_FIRST);
    "ctl_powerup_main_first": test_powerup_order(MAIN_FIRST);
    "ctl_powerup_together": test_powerup_order(BOTH_TOGETHER);
    "ctl_soak": test_soak();
    "ctl_first_strobe": test_first_strobe();
    "ctl_review_late_ack": test_review_late_ack();
    "ctl_review_aware_grant": test_review_aware_grant();
    "ctl_neg_os_lost": test_neg_os_lost();
    "ctl_neg_resend_request": test_neg_resend_request();
    "ctl_neg_replace_stalled": test_neg_replace_stalled();
    default: known = 1'b0;
  endcase
endtask
