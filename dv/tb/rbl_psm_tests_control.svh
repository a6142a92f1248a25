// Control-path tests of the top-level testbench: engine, negotiation,
// sequencer and registers

// ---------------------------------------------------------------------------
// Observers

// Cycle of the last rise on o_pwr_req and of the last sleep-clock edge
longint last_rise_cycle = -1;
longint last_state_change_cycle = -1;
longint last_sleep_edge_cycle = -1;
logic [NUM_DOMAINS-1:0] pwr_sample_prev = '0;
psm_state_e state_sample_prev = ST_ACTIVE_HELD;
int unsigned state_visits[16];

always @(posedge clk) begin
  if ((pwr_req & ~pwr_sample_prev) != 0) last_rise_cycle = cyc - 1;
  pwr_sample_prev = pwr_req;
  if (state != state_sample_prev) begin
    last_state_change_cycle = cyc - 1;
    state_visits[state]++;
  end
  state_sample_prev = state;
end

always @(posedge sleep_clk) last_sleep_edge_cycle = cyc;

// Worst wake latency per cause, printed at the end of a test
int wake_worst[string];
int wake_count[string];
int wake_expect[string];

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

// Queue an OLT event so that it is offered in the next cycle exactly
task automatic olt_offer_next(input olt_event_e kind, input logic [NUM_MODES-1:0] mask = '0,
                              input req_type_e ack_type = REQ_AWAKE);
  @(negedge clk);
  u_olt.send(kind, mask, ack_type);
  @(posedge clk iff olt_valid === 1'b1);
endtask

function automatic logic [31:0] ctrl_value(input bit ps_en, input int mode, input bit sw_wake = 1'b0);
  return 32'(ps_en) | (32'(mode) << 1) | (32'(sw_wake) << 8);
endfunction

// Read every mapped register and every counter; the model checks each value
task automatic check_all_registers();
  logic [31:0] data;
  for (int a = 0; a < 12'h148; a += 4) begin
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
// Dispatcher

task automatic run_control_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "control_smoke", "ctl_doze_cycle": test_doze_cycle();
    "ctl_wake_doze": test_wake_doze();
    default: known = 1'b0;
  endcase
endtask
