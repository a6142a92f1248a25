// Tests of requests that meet on one register, field or request slot

// First state changes seen since the path was cleared, as "STATE@cycle"
function automatic string pair_path_text(input int count);
  string text;
  text = "";
  for (int i = 0; i < count && i < pair_path.size(); i++)
    text = {text, i > 0 ? " " : "", $sformatf("%s@%0d", pair_path[i].state.name(), pair_path[i].cycle)};
  return text;
endfunction

// ---------------------------------------------------------------------------
// Stimulus at a given cycle

// An APB access whose setup phase is in setup_cycle; a write takes effect in
// the cycle after setup, its access cycle
task automatic pair_access_at(input longint setup_cycle, input bit write, input logic [ADDR_W-1:0] addr,
                              input logic [31:0] data, output logic [31:0] rdata);
  bit error;
  string protocol;
  if (cyc > setup_cycle - 1) tb_fail($sformatf("access at %0d asked for in cycle %0d", setup_cycle, cyc));
  wait_cycles(setup_cycle - 1 - cyc);
  @(negedge clk);
  if (u_apb.busy || u_apb.queue.size() != 0) tb_fail("APB master busy before a timed access");
  u_apb.access(write, addr, data, 4'hF, rdata, error, protocol);
  if (protocol != "") tb_fail({"APB: ", protocol});
  if (error) tb_fail($sformatf("APB: PSLVERR at 0x%03h", addr));
  if (pair_setup_cycle != setup_cycle)
    tb_fail($sformatf("access at 0x%03h set up in cycle %0d, wanted %0d", addr, pair_setup_cycle, setup_cycle));
endtask

task automatic pair_write_at(input longint access_cycle, input logic [ADDR_W-1:0] addr, input logic [31:0] data);
  logic [31:0] unused;
  pair_access_at(access_cycle - 1, 1'b1, addr, data, unused);
endtask

task automatic pair_event_at(input longint event_cycle, input olt_event_e kind, input req_type_e ack_type);
  if (cyc > event_cycle - 1) tb_fail($sformatf("OLT event at %0d asked for in cycle %0d", event_cycle, cyc));
  wait_cycles(event_cycle - 1 - cyc);
  @(negedge clk);
  if (!u_olt.quiet()) tb_fail("OLT model busy before a timed event");
  u_olt.send(kind, '0, ack_type);
  @(posedge clk iff (olt_valid === 1'b1 && olt_event === kind && olt_ready === 1'b1));
  if (cyc - 1 != event_cycle) tb_fail($sformatf("OLT event taken in cycle %0d, wanted %0d", cyc - 1, event_cycle));
endtask

task automatic pair_occ_at(input longint occ_cycle, input int unsigned value);
  if (cyc > occ_cycle) tb_fail($sformatf("occupancy at %0d asked for in cycle %0d", occ_cycle, cyc));
  wait_cycles(occ_cycle - cyc);
  set_occ(0, value);
endtask

// ---------------------------------------------------------------------------
// Common steps

// Power saving off and every port quiet, then a doze request placed just
// after a frame sync. Returns the cycle in which the aware timer expires,
// which is the strobe of the next frame sync, two cycles after the port.
task automatic pair_enter_doze_aware(output longint expiry);
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
  wait_state(ST_ACTIVE_FREE, 4 * FRAME_CYCLES, "active-free");
  wait_pwr_settled(40_000);
  while (!u_olt.quiet()) @(posedge clk);
  wait_frame(20);
  expiry = pair_frame_cycle + FRAME_CYCLES + 2;
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
  wait_state(ST_DOZE_AWARE, 100, "doze-aware");
  wait_cycles(2);
  pair_path.delete();
endtask

task automatic pair_check_frame(input longint expiry);
  if (pair_frame_cycle != expiry - 2)
    tb_fail($sformatf("frame sync at %0d, the timing assumed %0d", pair_frame_cycle, expiry - 2));
endtask

task automatic pair_check_path(input string want, input int count, input string what);
  string seen;
  seen = pair_path_text(count);
  $display("%s: %s", what, seen);
  if (seen != want) tb_fail($sformatf("%s: states %s, expected %s", what, seen, want));
endtask

// ---------------------------------------------------------------------------
// A wake cause in the cycle the aware timer would move the engine to doze.
// Traffic reaches the engine two cycles after the port, and a software wake
// or a cleared PS_EN one cycle after the write's access cycle. The cause
// wins at the meeting, so doze is seen only when the cause comes a cycle late.

task automatic test_pair_wake_at_entry();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400));
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  reg_write(ADDR_THRESH_BASE, 32'd100);
  olt_allow(3'b001);

  for (int cause = 0; cause < 3; cause++) begin
    for (int offset = -1; offset <= 1; offset++) begin
      longint expiry;
      logic [31:0] entries;
      logic [31:0] wakes;
      logic [31:0] data;
      int wake_index;
      string what;
      string want;
      wake_index = cause == 0 ? CNT_WAKE_TRAFFIC : CNT_WAKE_SOFTWARE;
      what = $sformatf("%s at offset %0d", cause == 0 ? "traffic" : cause == 1 ? "SW_WAKE" : "PS_EN clear",
                       offset);
      pair_enter_doze_aware(expiry);
      counter_read(CNT_ENTRY_DOZE, entries);
      counter_read(wake_index, wakes);

      case (cause)
        0: pair_occ_at(expiry - 2 + offset, 200);
        1: pair_write_at(expiry - 1 + offset, ADDR_CTRL, ctrl_value(1'b1, 0, 1'b1));
        default: pair_write_at(expiry - 1 + offset, ADDR_CTRL, ctrl_value(1'b0, 0));
      endcase
      wait_cycles(expiry + 8 - cyc);
      clear_occ();
      pair_check_frame(expiry);

      if (offset > 0) begin
        want = $sformatf("ST_DOZE@%0d ST_ACTIVE_HELD@%0d", expiry + 1, expiry + 2);
        pair_check_path(want, 2, what);
      end else begin
        want = $sformatf("ST_ACTIVE_HELD@%0d", expiry + 1 + offset);
        pair_check_path(want, 1, what);
      end
      expect_counter(CNT_ENTRY_DOZE, longint'(entries) + (offset > 0 ? 1 : 0), {what, ": doze entries"});
      expect_counter(wake_index, longint'(wakes) + 1, {what, ": wakes"});
      reg_read(ADDR_CAUSE, data);
      check(data[2:0] == (cause == 0 ? CAUSE_TRAFFIC : CAUSE_SOFTWARE), $sformatf("%s: CAUSE reads %0d", what,
                                                                                 data[2:0]));
    end
  end
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
  finish_control_test();
endtask

task automatic pair_counter_sweep_check(input int index, input logic [31:0] written, input int offset,
                                        input string what);
  logic [31:0] data;
  logic [31:0] want;
  wait_cycles(20);
  counter_read(index, data);
  want = offset > 0 || written == 32'hFFFF_FFFF ? written : written + 1;
  $display("%s at offset %0d: wrote 0x%08h, reads 0x%08h", what, offset, written, data);
  if (data != want)
    pair_errors = {pair_errors, $sformatf("; %s at offset %0d: counter reads 0x%08h after writing 0x%08h, expected 0x%08h",
                                          what, offset, data, written, want)};
endtask

task automatic test_pair_counter_write();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400));
  reg_write(ADDR_THRESH_BASE, 32'd100);

  // Mismatched acknowledgment: registered at the port, decided in the next
  // cycle, pulsed in the cycle after. The last pass writes the saturated
  // value at the meeting.
  for (int pass = 0; pass < 4; pass++) begin
    int offset;
    logic [31:0] written;
    longint event_cycle;
    offset = pass == 3 ? 0 : pass - 1;
    written = pass == 3 ? 32'hFFFF_FFFF : 32'd1000 + 32'(pass) * 100;
    wait_cycles(50);
    event_cycle = cyc + 10;
    fork
      pair_event_at(event_cycle, OLT_ACK, REQ_WATCH);
      pair_write_at(event_cycle + 2 + offset, ADDR_COUNTER_BASE + 12'(4 * CNT_ACK_MISMATCH), written);
    join
    pair_counter_sweep_check(CNT_ACK_MISMATCH, written, offset, "mismatched acknowledgment");
  end

  // Doze entry, counted in the first cycle of doze
  olt_allow(3'b001);
  for (int offset = -1; offset <= 1; offset++) begin
    longint expiry;
    logic [31:0] written;
    written = 32'd2000 + 32'(offset + 1) * 100;
    pair_enter_doze_aware(expiry);
    pair_write_at(expiry + 1 + offset, ADDR_COUNTER_BASE + 12'(4 * CNT_ENTRY_DOZE), written);
    wait_cycles(expiry + 8 - cyc);
    pair_check_frame(expiry);
    pair_check_path($sformatf("ST_DOZE@%0d", expiry + 1), 1, "doze entry");
    pair_counter_sweep_check(CNT_ENTRY_DOZE, written, offset, "doze entry");
  end

  // Traffic wake from doze, counted in the first cycle of active-held,
  // three cycles after the occupancy at the port
  for (int offset = -1; offset <= 1; offset++) begin
    longint expiry;
    longint occ_cycle;
    logic [31:0] written;
    written = 32'd3000 + 32'(offset + 1) * 100;
    pair_enter_doze_aware(expiry);
    wait_state(ST_DOZE, 2 * FRAME_CYCLES, "doze");
    wait_cycles(100);
    pair_path.delete();
    occ_cycle = cyc + 10;
    fork
      pair_occ_at(occ_cycle, 200);
      pair_write_at(occ_cycle + 3 + offset, ADDR_COUNTER_BASE + 12'(4 * CNT_WAKE_TRAFFIC), written);
    join
    wait_cycles(10);
    clear_occ();
    pair_check_path($sformatf("ST_ACTIVE_HELD@%0d", occ_cycle + 3), 1, "traffic wake");
    pair_counter_sweep_check(CNT_WAKE_TRAFFIC, written, offset, "traffic wake");
  end
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
  if (pair_errors != "") tb_fail(pair_errors.substr(2, pair_errors.len() - 1));
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// An interrupt bit cleared in the cycle hardware sets it. The clear takes
// effect at the end of its access cycle and the bit stays set when the set
// pulse is in that cycle. o_irq follows, with only that cause enabled.

task automatic pair_irq_check(input int bit_index, input int offset, input string what);
  logic [31:0] data;
  bit want;
  wait_cycles(20);
  reg_read(ADDR_IRQ_STATUS, data);
  want = offset <= 0;
  $display("%s at offset %0d: IRQ_STATUS 0x%02h, o_irq %b", what, offset, data[7:0], irq);
  if (data[bit_index] != want)
    tb_fail($sformatf("%s at offset %0d: IRQ_STATUS bit %0d is %0b, expected %0b", what, offset, bit_index,
                      data[bit_index], want));
  if (irq !== want) tb_fail($sformatf("%s at offset %0d: o_irq %b, expected %0b", what, offset, irq, want));
endtask

task automatic test_pair_irq_clear();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400));
  reg_write(ADDR_THRESH_BASE, 32'd100);
  olt_allow(3'b001);

  // Entry bit, set in the first cycle of doze
  reg_write(ADDR_IRQ_ENABLE, 32'(1) << IRQ_ENTRY);
  for (int offset = -1; offset <= 1; offset++) begin
    longint expiry;
    pair_enter_doze_aware(expiry);
    reg_write(ADDR_IRQ_STATUS, 32'hFF);
    pair_write_at(expiry + 1 + offset, ADDR_IRQ_STATUS, 32'(1) << IRQ_ENTRY);
    wait_cycles(expiry + 8 - cyc);
    pair_check_frame(expiry);
    pair_check_path($sformatf("ST_DOZE@%0d", expiry + 1), 1, "doze entry");
    pair_irq_check(IRQ_ENTRY, offset, "entry interrupt");
  end

  // Wake bit, set in the first cycle of active-held
  reg_write(ADDR_IRQ_ENABLE, 32'(1) << IRQ_WAKE);
  for (int offset = -1; offset <= 1; offset++) begin
    longint expiry;
    longint occ_cycle;
    pair_enter_doze_aware(expiry);
    wait_state(ST_DOZE, 2 * FRAME_CYCLES, "doze");
    reg_write(ADDR_IRQ_STATUS, 32'hFF);
    wait_cycles(100);
    pair_path.delete();
    occ_cycle = cyc + 10;
    fork
      pair_occ_at(occ_cycle, 200);
      pair_write_at(occ_cycle + 3 + offset, ADDR_IRQ_STATUS, 32'(1) << IRQ_WAKE);
    join
    wait_cycles(10);
    clear_occ();
    pair_check_path($sformatf("ST_ACTIVE_HELD@%0d", occ_cycle + 3), 1, "traffic wake");
    pair_irq_check(IRQ_WAKE, offset, "wake interrupt");
  end
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// A doze acknowledgment that acts in the cycle the one-frame retry interval
// expires. The acknowledgment acts one cycle after the port and the interval
// expires at the strobe, two cycles after the frame sync. A retry is counted
// and the request sent again only when the acknowledgment is a cycle late.

task automatic test_pair_ack_at_retry();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400), .retry_interval(1), .retry_limit(3));
  olt_allow(3'b001);
  for (int offset = -1; offset <= 1; offset++) begin
    longint expiry;
    int unsigned sent;
    logic [31:0] retries;
    logic [31:0] mismatches;
    string what;
    what = $sformatf("acknowledgment at retry offset %0d", offset);
    reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
    wait_state(ST_ACTIVE_FREE, 4 * FRAME_CYCLES, "active-free");
    wait_pwr_settled(40_000);
    while (!u_olt.quiet()) @(posedge clk);
    counter_read(CNT_REQ_RETRY, retries);
    counter_read(CNT_ACK_MISMATCH, mismatches);
    sent = u_olt.sent_count[REQ_DOZE];
    u_olt.ignore_next[REQ_DOZE] = 2;
    wait_frame(20);
    expiry = pair_frame_cycle + FRAME_CYCLES + 2;
    reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
    while (u_olt.sent_count[REQ_DOZE] != sent + 1) @(u_olt.request_sent);

    pair_event_at(expiry - 1 + offset, OLT_ACK, REQ_DOZE);
    wait_state(ST_DOZE, 2 * FRAME_CYCLES, {what, ": doze"});
    wait_cycles(1000);
    pair_check_frame(expiry);
    u_olt.ignore_next[REQ_DOZE] = 0;

    expect_counter(CNT_REQ_RETRY, longint'(retries) + (offset > 0 ? 1 : 0), {what, ": retries"});
    expect_counter(CNT_ACK_MISMATCH, longint'(mismatches), {what, ": mismatched acknowledgments"});
    check(u_olt.sent_count[REQ_DOZE] == sent + (offset > 0 ? 2 : 1),
          $sformatf("%s: %0d doze requests sent", what, u_olt.sent_count[REQ_DOZE] - sent));
  end
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// A doze acknowledgment that acts in the cycle a traffic wake hands an awake
// request over while the doze request is in flight. The awake request is
// handed over in the first cycle of active-held, three cycles after the
// occupancy. At the meeting the doze request is acknowledged, not superseded.
// A cycle later it is superseded and the late acknowledgment is mismatched.

task automatic test_pair_ack_at_supersede();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400), .retry_interval(16), .retry_limit(3));
  reg_write(ADDR_THRESH_BASE, 32'd100);
  olt_allow(3'b001);
  for (int offset = -1; offset <= 1; offset++) begin
    longint occ_cycle;
    int unsigned sent;
    logic [31:0] supersedes;
    logic [31:0] mismatches;
    logic [31:0] retries;
    string what;
    what = $sformatf("acknowledgment at supersede offset %0d", offset);
    reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
    wait_state(ST_ACTIVE_FREE, 4 * FRAME_CYCLES, "active-free");
    wait_pwr_settled(40_000);
    while (!u_olt.quiet()) @(posedge clk);
    counter_read(CNT_REQ_SUPERSEDE, supersedes);
    counter_read(CNT_ACK_MISMATCH, mismatches);
    counter_read(CNT_REQ_RETRY, retries);
    sent = u_olt.sent_count[REQ_DOZE];
    u_olt.ignore_next[REQ_DOZE] = 1;
    wait_frame(20);
    reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
    while (u_olt.sent_count[REQ_DOZE] != sent + 1) @(u_olt.request_sent);
    wait_cycles(100);
    pair_path.delete();

    occ_cycle = cyc + 10;
    fork
      pair_occ_at(occ_cycle, 200);
      pair_event_at(occ_cycle + 2 + offset, OLT_ACK, REQ_DOZE);
    join
    wait_cycles(10);
    reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
    clear_occ();
    pair_check_path($sformatf("ST_ACTIVE_HELD@%0d", occ_cycle + 3), 1, what);
    wait_state(ST_ACTIVE_FREE, 4 * FRAME_CYCLES, "active-free");
    wait_pwr_settled(40_000);
    while (!u_olt.quiet()) @(posedge clk);
    wait_cycles(100);

    expect_counter(CNT_REQ_SUPERSEDE, longint'(supersedes) + (offset > 0 ? 1 : 0), {what, ": supersedes"});
    expect_counter(CNT_ACK_MISMATCH, longint'(mismatches) + (offset > 0 ? 1 : 0),
                   {what, ": mismatched acknowledgments"});
    expect_counter(CNT_REQ_RETRY, longint'(retries), {what, ": retries"});
    check(state_visits[ST_DOZE] == 0, {what, ": doze never entered"});
  end
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// Ratio helpers. The ratio is handled as 15.32 in a longint.

function automatic longint pair_ratio(input logic [31:0] int_part, input logic [31:0] frac_part);
  return (longint'(int_part[14:0]) << 32) | longint'(frac_part);
endfunction

function automatic longint pair_frac_mask();
  return (longint'(1) << 47) - (longint'(1) << (32 - FRAC_WIDTH));
endfunction

task automatic pair_read_ratio(output longint ratio);
  logic [31:0] int_part;
  logic [31:0] frac_part;
  reg_read(ADDR_RATIO_INT, int_part);
  reg_read(ADDR_RATIO_FRAC, frac_part);
  ratio = pair_ratio(int_part, frac_part);
endtask

task automatic pair_stage_ratio(input longint ratio);
  reg_write(ADDR_RATIO_INT, 32'(ratio >> 32));
  reg_write(ADDR_RATIO_FRAC, ratio[31:0]);
endtask

// Load a ratio two cycles per tick above the true one, so every accepted
// update that follows carries a phase error of several cycles
task automatic pair_detune_ratio(output longint base);
  longint ratio;
  // past the estimator's first samples after reset, which may be rejected
  repeat (4) wait_frame();
  wait_cycles(200);
  pair_read_ratio(ratio);
  base = ((ratio >> 32) + 2) << 32;
  pair_stage_ratio(base);
  reg_write(ADDR_RATIO_LOAD, 32'h1);
  rbl_psm_model_ratio_unknown(model);
endtask

// ---------------------------------------------------------------------------
// RATIO_LOAD in the cycle the estimator writes an update. The estimator takes
// its strobe one cycle after the frame sync at the port and the ratio changes
// 39 cycles after that, so the update is written at the end of the 39th cycle
// after the port (pair_ratio_read sees it there). The load pulses in the cycle
// after the write's access cycle. The loaded value must stand at every offset,
// because a load also abandons an update that is still running. The value the
// update would have given is printed to show that the update was a real one.

task automatic test_pair_ratio_load();
  longint base;
  logic [31:0] gain;
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400));
  reg_read(ADDR_EST_GAIN, gain);
  pair_detune_ratio(base);

  for (int offset = -2; offset <= 2; offset++) begin
    longint loaded;
    longint want;
    longint kept;
    longint seen;
    longint frame;
    logic [31:0] error;
    string what;
    what = $sformatf("RATIO_LOAD at offset %0d", offset);
    loaded = base + (longint'(offset + 3) << 28);
    pair_stage_ratio(loaded);

    // the first strobe after a load restarts the prediction, the second updates
    wait_frame();
    wait_frame();
    frame = cyc - 1;
    pair_write_at(frame + 38 + offset, ADDR_RATIO_LOAD, 32'h1);
    rbl_psm_model_ratio_unknown(model);
    wait_cycles(frame + 400 - cyc);
    reg_read(ADDR_EST_ERR, error);
    pair_read_ratio(seen);
    check(pair_frame_cycle == frame, {what, ": no frame sync in between"});

    want = loaded & pair_frac_mask();
    kept = want + ((longint'(gain[31:16]) * longint'(signed'(error))) << 16);
    $display("%s: EST_ERR %0d, ratio 0x%012h, loaded 0x%012h, with the update 0x%012h", what, signed'(error), seen,
             want, kept);
    check(signed'(error) != 0 && signed'(error) > -64 && signed'(error) < 64,
          {what, ": the update carries an accepted phase error"});
    if (seen != want)
      tb_fail($sformatf("%s: ratio 0x%012h, expected 0x%012h", what, seen, want));
  end
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// RATIO_INT read across the cycle the estimator changes the ratio. The
// loaded ratio sits just above an integer and the update takes it below, so
// an integer from one cycle and a fraction from another cannot pass. Reads
// at seven setups around the change must each give the old or the new pair,
// and both must be seen.

task automatic test_pair_ratio_read();
  longint base;
  int olds;
  int news;
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400));
  pair_detune_ratio(base);
  olds = 0;
  news = 0;

  for (int offset = -3; offset <= 3; offset++) begin
    longint loaded;
    longint old_ratio;
    longint new_ratio;
    longint snap;
    longint frame;
    logic [31:0] int_part;
    logic [31:0] frac_part;
    string what;
    what = $sformatf("RATIO_INT read at offset %0d", offset);
    loaded = base | 64'h0010_0000;
    wait_frame(200);
    pair_stage_ratio(loaded);
    reg_write(ADDR_RATIO_LOAD, 32'h1);
    rbl_psm_model_ratio_unknown(model);
    wait_frame(200);
    pair_read_ratio(old_ratio);

    wait_frame();
    frame = cyc - 1;
    pair_access_at(frame + 38 + offset, 1'b0, ADDR_RATIO_INT, 32'h0, int_part);
    rbl_psm_model_note_read(model, int'(ADDR_RATIO_INT));
    reg_read(ADDR_RATIO_FRAC, frac_part);
    snap = pair_ratio(int_part, frac_part);
    wait_cycles(frame + 400 - cyc);
    pair_read_ratio(new_ratio);
    check(pair_frame_cycle == frame, {what, ": no frame sync in between"});

    $display("%s: old 0x%012h, read 0x%012h, new 0x%012h", what, old_ratio, snap, new_ratio);
    check((old_ratio >> 32) != (new_ratio >> 32), {what, ": the update crosses an integer"});
    if (snap == old_ratio) olds++;
    else if (snap == new_ratio) news++;
    else tb_fail($sformatf("%s: read 0x%012h, neither the old 0x%012h nor the new 0x%012h", what, snap,
                           old_ratio, new_ratio));
  end
  check(olds > 0 && news > 0, $sformatf("reads saw %0d old and %0d new ratios, the change lay outside them", olds,
                                        news));
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// A counter read set up around the cycle a mismatched acknowledgment bumps it.
// The increment is in the cycle of the outcome pulse, two cycles after the
// event at the port, and a read whose first access cycle is that cycle still
// returns the old count. So reads set up up to one cycle after the event see
// the old count and later ones the new, and the read after always shows it.

task automatic test_pair_counter_read();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400));
  for (int offset = -1; offset <= 3; offset++) begin
    logic [31:0] earlier;
    logic [31:0] meeting;
    logic [31:0] later;
    longint event_cycle;
    counter_read(CNT_ACK_MISMATCH, earlier);
    wait_cycles(50);
    event_cycle = cyc + 10;
    fork
      pair_event_at(event_cycle, OLT_ACK, REQ_WATCH);
      pair_access_at(event_cycle + 1 + offset, 1'b0, ADDR_COUNTER_BASE + 12'(4 * CNT_ACK_MISMATCH), 32'h0, meeting);
    join
    rbl_psm_model_note_read(model, int'(ADDR_COUNTER_BASE + 12'(4 * CNT_ACK_MISMATCH)));
    counter_read(CNT_ACK_MISMATCH, later);
    $display("counter read set up at event + %0d: %0d before, %0d in the sweep, %0d after", 1 + offset, earlier, meeting,
             later);
    check(later == earlier + 1, $sformatf("read after the increment gives %0d, expected %0d", later, earlier + 1));
    if (meeting != (offset <= 0 ? earlier : later))
      tb_fail($sformatf("counter read set up at event + %0d gives %0d, expected %0d", 1 + offset, meeting,
                        offset <= 0 ? earlier : later));
  end
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// Operational state lost, acting in the cycle a traffic wake hands an awake
// request over while the doze request is in flight. The loss drops the doze
// request first, so nothing is superseded. One cycle late, the awake request
// supersedes the doze request earlier the loss.

task automatic test_pair_loss_at_handover();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400), .retry_interval(16), .retry_limit(3));
  reg_write(ADDR_THRESH_BASE, 32'd100);
  for (int offset = -1; offset <= 1; offset++) begin
    longint occ_cycle;
    int unsigned sent;
    int unsigned awake_sent;
    logic [31:0] supersedes;
    logic [31:0] data;
    string what;
    what = $sformatf("loss at hand-over offset %0d", offset);
    reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
    olt_allow(3'b001);
    wait_state(ST_ACTIVE_FREE, 4 * FRAME_CYCLES, "active-free");
    wait_pwr_settled(40_000);
    while (!u_olt.quiet()) @(posedge clk);
    counter_read(CNT_REQ_SUPERSEDE, supersedes);
    sent = u_olt.sent_count[REQ_DOZE];
    awake_sent = u_olt.sent_count[REQ_AWAKE];
    u_olt.ignore_next[REQ_DOZE] = 1;
    wait_frame(20);
    reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
    while (u_olt.sent_count[REQ_DOZE] != sent + 1) @(u_olt.request_sent);
    wait_cycles(100);
    pair_path.delete();

    occ_cycle = cyc + 10;
    fork
      pair_occ_at(occ_cycle, 200);
      pair_event_at(occ_cycle + 2 + offset, OLT_OS_LOST, REQ_AWAKE);
    join
    wait_cycles(10);
    reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
    clear_occ();
    pair_check_path($sformatf("ST_ACTIVE_HELD@%0d", occ_cycle + 3), 1, what);
    wait_state(ST_ACTIVE_FREE, 4 * FRAME_CYCLES, "active-free");
    wait_pwr_settled(40_000);
    while (!u_olt.quiet()) @(posedge clk);
    wait_cycles(100);

    expect_counter(CNT_REQ_SUPERSEDE, longint'(supersedes) + (offset > 0 ? 1 : 0), {what, ": supersedes"});
    reg_read(ADDR_STATUS, data);
    check(data[8:6] == 3'b000, $sformatf("%s: sleep-allow mask %b after the loss", what, data[8:6]));
    check(u_olt.sent_count[REQ_AWAKE] == awake_sent + 1, $sformatf("%s: %0d awake requests sent", what,
                                                                    u_olt.sent_count[REQ_AWAKE] - awake_sent));
  end
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// A traffic wake that hands its awake request over in the cycle the doze
// request's one-frame retry interval expires. The supersede wins, so no retry
// is counted. One cycle late, the retry is counted first.

task automatic test_pair_supersede_at_retry();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400), .retry_interval(1), .retry_limit(3));
  reg_write(ADDR_THRESH_BASE, 32'd100);
  olt_allow(3'b001);
  for (int offset = -1; offset <= 1; offset++) begin
    longint expiry;
    int unsigned sent;
    logic [31:0] retries;
    logic [31:0] supersedes;
    string what;
    what = $sformatf("supersede at retry offset %0d", offset);
    reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
    wait_state(ST_ACTIVE_FREE, 4 * FRAME_CYCLES, "active-free");
    wait_pwr_settled(40_000);
    while (!u_olt.quiet()) @(posedge clk);
    counter_read(CNT_REQ_RETRY, retries);
    counter_read(CNT_REQ_SUPERSEDE, supersedes);
    sent = u_olt.sent_count[REQ_DOZE];
    u_olt.ignore_next[REQ_DOZE] = 2;
    wait_frame(20);
    expiry = pair_frame_cycle + FRAME_CYCLES + 2;
    reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
    while (u_olt.sent_count[REQ_DOZE] != sent + 1) @(u_olt.request_sent);
    pair_path.delete();

    // the awake request is handed over three cycles after the occupancy
    pair_occ_at(expiry - 3 + offset, 200);
    wait_cycles(expiry + 10 - cyc);
    reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
    clear_occ();
    pair_check_frame(expiry);
    pair_check_path($sformatf("ST_ACTIVE_HELD@%0d", expiry + offset), 1, what);
    wait_state(ST_ACTIVE_FREE, 4 * FRAME_CYCLES, "active-free");
    wait_pwr_settled(40_000);
    wait_cycles(2000);
    u_olt.ignore_next[REQ_DOZE] = 0;

    expect_counter(CNT_REQ_RETRY, longint'(retries) + (offset > 0 ? 1 : 0), {what, ": retries"});
    expect_counter(CNT_REQ_SUPERSEDE, longint'(supersedes) + 1, {what, ": supersedes"});
  end
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// CTRL written in the cycle the engine would leave active-free. SW_WAKE in
// the same write as PS_EN pulses in the first cycle entry is possible, which
// blocks entry for that cycle only. For PS_EN and MODE the entry is released
// by clearing the occupancy that held it, so the engine leaves active-free two
// cycles after the port and a write with that access cycle meets it.

task automatic pair_ctrl_ready(input bit traffic);
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
  wait_state(ST_ACTIVE_FREE, 4 * FRAME_CYCLES, "active-free");
  wait_pwr_settled(40_000);
  while (!u_olt.quiet()) @(posedge clk);
  if (traffic) begin
    set_occ(0, 200);
    reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
  end
  wait_cycles(20);
  pair_path.delete();
endtask

task automatic test_pair_ctrl_at_entry();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400));
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  reg_write(ADDR_THRESH_BASE, 32'd100);
  olt_allow(3'b001);

  // SW_WAKE with PS_EN
  for (int wake = 0; wake < 2; wake++) begin
    longint access_cycle;
    logic [31:0] wakes;
    logic [31:0] cause;
    logic [31:0] data;
    string what;
    what = wake ? "PS_EN with SW_WAKE" : "PS_EN alone";
    pair_ctrl_ready(1'b0);
    counter_read(CNT_WAKE_SOFTWARE, wakes);
    reg_read(ADDR_CAUSE, cause);
    access_cycle = cyc + 10;
    pair_write_at(access_cycle, ADDR_CTRL, ctrl_value(1'b1, 0, wake[0]));
    wait_cycles(20);
    pair_check_path($sformatf("ST_DOZE_AWARE@%0d", access_cycle + 2 + wake), 1, what);
    expect_counter(CNT_WAKE_SOFTWARE, longint'(wakes), {what, ": software wakes"});
    reg_read(ADDR_CAUSE, data);
    check(data == cause, $sformatf("%s: CAUSE %0d, was %0d", what, data, cause));
  end

  // PS_EN cleared, then MODE set to none, around the cycle of entry
  for (int kind = 0; kind < 2; kind++) begin
    for (int offset = -1; offset <= 1; offset++) begin
      longint occ_cycle;
      int unsigned sent;
      logic [31:0] wakes;
      logic [31:0] data;
      string what;
      string want;
      what = $sformatf("%s at offset %0d", kind == 0 ? "PS_EN clear" : "MODE none", offset);
      pair_ctrl_ready(1'b1);
      counter_read(CNT_WAKE_SOFTWARE, wakes);
      sent = u_olt.sent_count[REQ_DOZE];
      occ_cycle = cyc + 10;
      fork
        pair_occ_at(occ_cycle, 0);
        pair_write_at(occ_cycle + 2 + offset, ADDR_CTRL, kind == 0 ? ctrl_value(1'b0, 0) : ctrl_value(1'b1, 3));
      join
      wait_cycles(1000);
      if (offset < 0) want = "";
      else if (kind == 0)
        want = $sformatf("ST_DOZE_AWARE@%0d ST_ACTIVE_HELD@%0d", occ_cycle + 3, occ_cycle + 4 + offset);
      else want = $sformatf("ST_DOZE_AWARE@%0d", occ_cycle + 3);
      pair_check_path(want, kind == 0 ? 2 : 1, what);
      expect_counter(CNT_WAKE_SOFTWARE, longint'(wakes) + (kind == 0 && offset >= 0 ? 1 : 0), {what, ": software wakes"});
      check(u_olt.sent_count[REQ_DOZE] == sent + (offset >= 0 ? 1 : 0),
            $sformatf("%s: %0d doze requests sent", what, u_olt.sent_count[REQ_DOZE] - sent));
      if (kind == 0 && offset >= 0) begin
        reg_read(ADDR_CAUSE, data);
        check(data[2:0] == CAUSE_SOFTWARE, $sformatf("%s: CAUSE %0d", what, data[2:0]));
      end
    end
  end
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// PWR_FAULT bit cleared in the cycle a timeout sets it. A transmitter domain
// held in its power-down times out, and the fault pulses TIMEOUT + 1 cycles
// after its request first shows the change on o_pwr_req. The interrupt cause
// is set in every case and is not cleared by the PWR_FAULT write.

task automatic test_pair_fault_clear();
  int domain;
  domain = -1;
  for (int d = NUM_DOMAINS - 1; d >= 0; d--) if (DOMAIN_KIND[d] == DK_TX) domain = d;
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400));
  reg_write(ADDR_IRQ_ENABLE, 32'(1) << IRQ_PWR_FAULT);
  reg_write(ADDR_TIMEOUT_BASE + 12'(4 * domain), 32'd3000);
  olt_allow(3'b001);
  for (int offset = -1; offset <= 1; offset++) begin
    longint expiry;
    longint fall_cycle;
    logic [31:0] timeouts;
    logic [31:0] data;
    string what;
    what = $sformatf("PWR_FAULT clear at offset %0d", offset);
    reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
    wait_state(ST_ACTIVE_FREE, 4 * FRAME_CYCLES, "active-free");
    wait_pwr_settled(40_000);
    reg_write(ADDR_PWR_FAULT, 32'hFF);
    reg_write(ADDR_IRQ_STATUS, 32'hFF);
    counter_read(CNT_PWR_TIMEOUT, timeouts);
    u_pmu.set_stuck(domain, 1'b0, 1'b1);
    pair_enter_doze_aware(expiry);
    @(posedge clk iff pwr_req[domain] === 1'b0);
    fall_cycle = cyc - 1;

    // The model places a timeout only within a window of cycles, so it cannot
    // judge this read or the interrupt line near it; we check both here.
    rbl_psm_model_irq_unknown(model, IRQ_PWR_FAULT);
    pair_write_at(fall_cycle + 3000 + 1 + offset, ADDR_PWR_FAULT, 32'(1) << domain);
    wait_cycles(20);
    pair_access_at(cyc + 5, 1'b0, ADDR_PWR_FAULT, 32'h0, data);
    $display("%s: PWR_FAULT 0x%02h, o_irq %b", what, data[7:0], irq);
    check(data[domain] == (offset <= 0), $sformatf("%s: PWR_FAULT bit %0d is %0b", what, domain, data[domain]));
    reg_read(ADDR_IRQ_STATUS, data);
    check(data[IRQ_PWR_FAULT] == 1'b1, {what, ": power-fault interrupt bit set"});
    check(irq === 1'b1, {what, ": o_irq high"});
    expect_counter(CNT_PWR_TIMEOUT, longint'(timeouts) + 1, {what, ": timeouts"});
    u_pmu.set_stuck(domain, 1'b0, 1'b0);
  end
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
  wait_pwr_settled(40_000);
  reg_write(ADDR_PWR_FAULT, 32'hFF);
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// RATIO_INT staged in the cycle the estimator writes an update. The read-back
// ratio follows the estimator alone, by exactly Ki times EST_ERR, and the
// staged integer reaches the ratio only at the next RATIO_LOAD.

task automatic test_pair_ratio_stage();
  longint base;
  longint staged;
  logic [31:0] gain;
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400));
  reg_read(ADDR_EST_GAIN, gain);
  pair_detune_ratio(base);
  staged = base + (longint'(3) << 32);
  wait_frame(200);
  wait_frame(200);

  for (int offset = -1; offset <= 1; offset++) begin
    longint old_ratio;
    longint new_ratio;
    longint want;
    longint frame;
    logic [31:0] error;
    string what;
    what = $sformatf("RATIO_INT staged at offset %0d", offset);
    pair_read_ratio(old_ratio);
    wait_frame();
    frame = cyc - 1;
    pair_write_at(frame + 39 + offset, ADDR_RATIO_INT, 32'(staged >> 32));
    wait_cycles(frame + 400 - cyc);
    reg_read(ADDR_EST_ERR, error);
    pair_read_ratio(new_ratio);
    want = old_ratio + ((longint'(gain[31:16]) * longint'(signed'(error))) << 16);
    $display("%s: old 0x%012h, EST_ERR %0d, new 0x%012h", what, old_ratio, signed'(error), new_ratio);
    check(signed'(error) != 0 && signed'(error) > -64 && signed'(error) < 64,
          {what, ": the update carries an accepted phase error"});
    if (new_ratio != want) tb_fail($sformatf("%s: ratio 0x%012h, expected 0x%012h", what, new_ratio, want));
  end

  reg_write(ADDR_RATIO_LOAD, 32'h1);
  begin
    longint loaded;
    pair_read_ratio(loaded);
    if (loaded != (staged & pair_frac_mask()))
      tb_fail($sformatf("ratio 0x%012h after the load, expected the staged 0x%012h", loaded, staged));
  end
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// Traffic and a sleep-allow revoke reaching the engine in the same cycle of
// doze. Both take two cycles from the port. The remote cause outranks traffic,
// so only it is recorded and counted; a revoke one cycle late finds the
// engine already woken by traffic.

task automatic test_pair_two_causes();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400));
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  reg_write(ADDR_THRESH_BASE, 32'd100);
  for (int offset = -1; offset <= 1; offset++) begin
    longint expiry;
    longint occ_cycle;
    logic [31:0] remotes;
    logic [31:0] traffics;
    logic [31:0] data;
    string what;
    what = $sformatf("revoke at traffic offset %0d", offset);
    olt_allow(3'b001);
    pair_enter_doze_aware(expiry);
    wait_state(ST_DOZE, 2 * FRAME_CYCLES, "doze");
    while (!u_olt.quiet()) @(posedge clk);
    counter_read(CNT_WAKE_REMOTE, remotes);
    counter_read(CNT_WAKE_TRAFFIC, traffics);
    wait_cycles(100);
    pair_path.delete();

    occ_cycle = cyc + 10;
    fork
      pair_occ_at(occ_cycle, 200);
      pair_event_at(occ_cycle + offset, OLT_ALLOW_OFF, REQ_AWAKE);
    join
    wait_cycles(10);
    clear_occ();
    pair_check_path($sformatf("ST_ACTIVE_HELD@%0d", occ_cycle + 3 + (offset < 0 ? offset : 0)), 1, what);
    expect_counter(CNT_WAKE_REMOTE, longint'(remotes) + (offset <= 0 ? 1 : 0), {what, ": remote wakes"});
    expect_counter(CNT_WAKE_TRAFFIC, longint'(traffics) + (offset > 0 ? 1 : 0), {what, ": traffic wakes"});
    reg_read(ADDR_CAUSE, data);
    check(data[2:0] == (offset <= 0 ? CAUSE_REMOTE : CAUSE_TRAFFIC), $sformatf("%s: CAUSE %0d", what, data[2:0]));
  end
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// IRQ_ENABLE written in the cycle the entry interrupt is set. o_irq is formed
// from the new enable and the new status bit together in the cycle after the
// pulse, as with the enable written well before, and never glitches. With the
// enable one cycle late it rises one cycle later.

task automatic test_pair_irq_enable();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400));
  olt_allow(3'b001);
  for (int offset = -3; offset <= 1; offset++) begin
    longint expiry;
    longint want;
    string what;
    string seen;
    if (offset == -2) continue;
    what = $sformatf("IRQ_ENABLE at offset %0d", offset);
    pair_enter_doze_aware(expiry);
    reg_write(ADDR_IRQ_ENABLE, 32'h0);
    reg_write(ADDR_IRQ_STATUS, 32'hFF);
    wait_cycles(10);
    pair_irq_edges.delete();
    pair_write_at(expiry + 1 + offset, ADDR_IRQ_ENABLE, 32'(1) << IRQ_ENTRY);
    wait_cycles(expiry + 40 - cyc);
    pair_check_frame(expiry);
    pair_check_path($sformatf("ST_DOZE@%0d", expiry + 1), 1, what);
    seen = "";
    foreach (pair_irq_edges[i]) seen = {seen, $sformatf(" %0d", pair_irq_edges[i] - expiry)};
    $display("%s: o_irq edges at expiry +%s", what, seen);
    check(pair_irq_edges.size() == 1, $sformatf("%s: o_irq changed %0d times", what, pair_irq_edges.size()));
    want = 2 + (offset > 0 ? 1 : 0);
    check(pair_irq_edges[0] - expiry == want, $sformatf("%s: o_irq rose at expiry + %0d, expected + %0d", what,
                                                        pair_irq_edges[0] - expiry, want));
  end
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// A forced-wake record that reaches the engine in the cycle the one-frame hold
// timer expires. The flag acts one cycle after the port. At the meeting the
// engine stays in active-held and the hold timer starts again, with nothing
// recorded or counted. One cycle early the restart falls just before the same
// strobe, so the timer still expires there. One cycle late, the engine leaves
// for active-free and the forced wake brings it straight back.

task automatic test_pair_forced_at_hold();
  start_up(.t_hold(1), .t_aware(1), .t_lowpower(400));
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  for (int offset = -1; offset <= 1; offset++) begin
    longint expiry;
    longint offer_cycle;
    logic [31:0] forced;
    logic [31:0] cause;
    logic [31:0] data;
    string what;
    what = $sformatf("forced wake at hold offset %0d", offset);
    wait_cycles(2 * FRAME_CYCLES);
    counter_read(CNT_WAKE_FORCED, forced);
    reg_read(ADDR_CAUSE, cause);
    wait_frame(20);
    expiry = pair_frame_cycle + FRAME_CYCLES + 2;
    restart_hold();
    pair_path.delete();

    offer_cycle = expiry - 1 + offset;
    wait_cycles(offer_cycle - 1 - cyc);
    @(negedge clk);
    grant_send(local_time - 32'd16, 17'd1, 1'b1, TAG_W'(grant_tag_next++));
    @(posedge clk iff (grant_valid === 1'b1 && grant_forced === 1'b1));
    check(cyc - 1 == offer_cycle, $sformatf("%s: record offered in %0d, wanted %0d", what, cyc - 1, offer_cycle));
    wait_cycles(expiry + FRAME_CYCLES + 10 - cyc);
    pair_check_frame(expiry + FRAME_CYCLES);
    if (offset > 0)
      pair_check_path($sformatf("ST_ACTIVE_FREE@%0d ST_ACTIVE_HELD@%0d ST_ACTIVE_FREE@%0d", expiry + 1, expiry + 2,
                                expiry + FRAME_CYCLES + 1), 3, what);
    else if (offset == 0) pair_check_path($sformatf("ST_ACTIVE_FREE@%0d", expiry + FRAME_CYCLES + 1), 1, what);
    else pair_check_path($sformatf("ST_ACTIVE_FREE@%0d", expiry + 1), 1, what);
    expect_counter(CNT_WAKE_FORCED, longint'(forced), {what, ": forced wakes"});
    reg_read(ADDR_CAUSE, data);
    check(data == cause, $sformatf("%s: CAUSE %0d, was %0d", what, data, cause));
  end
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// RETRY written while a doze request is in flight and unanswered. A longer
// interval applies from the resend, not to the interval running. A limit
// lowered to the retries already made fails the request at the next expiry.

task automatic test_pair_retry_write();
  start_up(.t_hold(4), .t_aware(1), .t_lowpower(400), .retry_interval(1), .retry_limit(3));
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  olt_allow(3'b001);
  for (int kind = 0; kind < 2; kind++) begin
    int unsigned sent;
    longint send_cycle[3];
    logic [31:0] retries;
    logic [31:0] failures;
    logic [31:0] data;
    string what;
    what = kind == 0 ? "RETRY interval raised" : "RETRY limit lowered";
    reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
    reg_write(ADDR_RETRY, (32'd3 << 16) | 32'd1);
    wait_state(ST_ACTIVE_FREE, 8 * FRAME_CYCLES, "active-free");
    wait_pwr_settled(40_000);
    while (!u_olt.quiet()) @(posedge clk);
    counter_read(CNT_REQ_RETRY, retries);
    counter_read(CNT_REQ_FAIL, failures);
    sent = u_olt.sent_count[REQ_DOZE];
    u_olt.ignore_next[REQ_DOZE] = 8;
    wait_frame(20);
    reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
    @(u_olt.request_sent);
    send_cycle[0] = cyc;
    wait_cycles(100);

    if (kind == 0) begin
      reg_write(ADDR_RETRY, (32'd3 << 16) | 32'd3);
      for (int i = 1; i < 3; i++) begin
        @(u_olt.request_sent);
        send_cycle[i] = cyc;
      end
      $display("%s: resends %0d and %0d cycles apart", what, send_cycle[1] - send_cycle[0],
               send_cycle[2] - send_cycle[1]);
      check(send_cycle[1] - send_cycle[0] < FRAME_CYCLES + 20, {what, ": running interval kept one frame"});
      check(send_cycle[2] - send_cycle[1] > 2 * FRAME_CYCLES && send_cycle[2] - send_cycle[1] < 3 * FRAME_CYCLES + 20,
            {what, ": next interval three frames"});
      olt_offer_next(OLT_ACK, '0, REQ_DOZE);
      wait_state(ST_DOZE, 2 * FRAME_CYCLES, {what, ": doze"});
      expect_counter(CNT_REQ_RETRY, longint'(retries) + 2, {what, ": retries"});
      expect_counter(CNT_REQ_FAIL, longint'(failures), {what, ": failures"});
    end else begin
      @(u_olt.request_sent);
      wait_cycles(100);
      reg_write(ADDR_RETRY, (32'd1 << 16) | 32'd1);
      wait_state(ST_ACTIVE_HELD, 2 * FRAME_CYCLES, {what, ": request failure"});
      reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
      wait_cycles(2 * FRAME_CYCLES);
      check(u_olt.sent_count[REQ_DOZE] == sent + 2, $sformatf("%s: %0d doze requests sent", what,
                                                              u_olt.sent_count[REQ_DOZE] - sent));
      expect_counter(CNT_REQ_RETRY, longint'(retries) + 1, {what, ": retries"});
      expect_counter(CNT_REQ_FAIL, longint'(failures) + 1, {what, ": failures"});
      reg_read(ADDR_CAUSE, data);
      check(data[2:0] == CAUSE_REQ_FAIL, $sformatf("%s: CAUSE %0d", what, data[2:0]));
    end
    u_olt.ignore_next[REQ_DOZE] = 0;
  end
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// T_AWARE written in the cycle the aware timer starts, which is the cycle the
// engine decides to leave active-free. Entry is released by clearing the
// occupancy that held it, two cycles before that decision. The timer takes
// the old value of one frame at the meeting, and the new value of three
// frames only when the write lands a cycle earlier.

task automatic test_pair_timer_at_start();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400));
  reg_write(ADDR_THRESH_BASE, 32'd100);
  olt_allow(3'b001);
  for (int offset = -1; offset <= 1; offset++) begin
    longint occ_cycle;
    longint strobe;
    string what;
    what = $sformatf("T_AWARE at offset %0d", offset);
    reg_write(ADDR_T_AWARE, 32'd1);
    pair_ctrl_ready(1'b1);
    wait_frame(20);
    strobe = pair_frame_cycle + FRAME_CYCLES + 2;
    pair_path.delete();
    occ_cycle = cyc + 10;
    fork
      pair_occ_at(occ_cycle, 0);
      pair_write_at(occ_cycle + 2 + offset, ADDR_T_AWARE, 32'd3);
    join
    wait_state(ST_DOZE, 4 * FRAME_CYCLES, {what, ": doze"});
    wait_cycles(2);
    pair_check_path($sformatf("ST_DOZE_AWARE@%0d ST_DOZE@%0d", occ_cycle + 3,
                              strobe + 1 + (offset < 0 ? 2 * FRAME_CYCLES : 0)), 2, what);
  end
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// A doze request failure and a traffic wake reaching the engine in the same
// cycle of doze-aware. With a retry limit of 0 the failure is told to the
// engine in the cycle after the strobe that ends the interval. The cause
// wins and hands an awake request, and the failure is still counted. One
// cycle late, the failure moves the engine and no awake request is handed.

task automatic test_pair_fail_and_cause();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400), .retry_interval(1), .retry_limit(0));
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  reg_write(ADDR_THRESH_BASE, 32'd100);
  olt_allow(3'b001);
  for (int offset = -1; offset <= 1; offset++) begin
    longint strobe;
    int unsigned sent;
    int unsigned awake_sent;
    logic [31:0] traffics;
    logic [31:0] failures;
    logic [31:0] data;
    string what;
    what = $sformatf("traffic at failure offset %0d", offset);
    reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
    wait_state(ST_ACTIVE_FREE, 4 * FRAME_CYCLES, "active-free");
    wait_pwr_settled(40_000);
    while (!u_olt.quiet()) @(posedge clk);
    reg_write(ADDR_IRQ_STATUS, 32'hFF);
    counter_read(CNT_WAKE_TRAFFIC, traffics);
    counter_read(CNT_REQ_FAIL, failures);
    sent = u_olt.sent_count[REQ_DOZE];
    awake_sent = u_olt.sent_count[REQ_AWAKE];
    u_olt.ignore_next[REQ_DOZE] = 1;
    wait_frame(20);
    strobe = pair_frame_cycle + FRAME_CYCLES + 2;
    reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
    while (u_olt.sent_count[REQ_DOZE] != sent + 1) @(u_olt.request_sent);
    pair_path.delete();

    pair_occ_at(strobe - 1 + offset, 200);
    wait_cycles(strobe + 10 - cyc);
    reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
    clear_occ();
    pair_check_frame(strobe);
    pair_check_path($sformatf("ST_ACTIVE_HELD@%0d", strobe + 2 + (offset < 0 ? offset : 0)), 1, what);
    wait_state(ST_ACTIVE_FREE, 4 * FRAME_CYCLES, "active-free");
    wait_pwr_settled(40_000);
    while (!u_olt.quiet()) @(posedge clk);

    expect_counter(CNT_REQ_FAIL, longint'(failures) + 1, {what, ": failures"});
    expect_counter(CNT_WAKE_TRAFFIC, longint'(traffics) + (offset <= 0 ? 1 : 0), {what, ": traffic wakes"});
    reg_read(ADDR_CAUSE, data);
    check(data[2:0] == (offset <= 0 ? CAUSE_TRAFFIC : CAUSE_REQ_FAIL), $sformatf("%s: CAUSE %0d", what, data[2:0]));
    reg_read(ADDR_IRQ_STATUS, data);
    check(data[IRQ_REQ_FAIL] == 1'b1, {what, ": request failure interrupt"});
    check(u_olt.sent_count[REQ_AWAKE] == awake_sent + (offset <= 0 ? 1 : 0),
          $sformatf("%s: %0d awake requests sent", what, u_olt.sent_count[REQ_AWAKE] - awake_sent));
  end
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// Main reset while a doze request waits on the port, with the PLOAM engine
// ready in the first reset cycle. o_req_valid must already be low in that
// cycle, so nothing is transferred.

task automatic test_pair_reset_on_port();
  int unsigned sent;
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400));
  olt_allow(3'b001);
  u_olt.ready_percent = 0;
  sent = u_olt.sent_count[REQ_DOZE];
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
  wait (req_valid === 1'b1 && req_type == REQ_DOZE);
  wait_cycles(50);
  check(req_valid === 1'b1, "doze request waits on the port");

  @(negedge clk);
  u_olt.ready_percent = 100;
  @(posedge clk);
  rst_n <= 1'b0;
  @(posedge clk);
  check(req_valid === 1'b0, "o_req_valid low in the first reset cycle");
  check(req_ready === 1'b1, "PLOAM engine ready in the first reset cycle");
  repeat (4) @(posedge clk);
  rst_n <= 1'b1;
  wait_cycles(100);
  check(u_olt.sent_count[REQ_DOZE] == sent, "no doze request transferred");
endtask

// ---------------------------------------------------------------------------
// Requests held on the port by the PLOAM engine while the other side moves.
// First a doze acknowledgment arrives while the resend waits on the port: the
// request is acknowledged at once, the resend still goes out when ready
// rises, and the acknowledgment of that resend is mismatched. Then a traffic
// wake replaces a doze request that waits on the port before it was ever
// taken: the doze request is still sent and forgotten, so its acknowledgment
// is mismatched, nothing is superseded, and the awake request follows.

task automatic test_pair_request_on_port();
  int unsigned sent;
  int unsigned awake_sent;
  logic [31:0] retries;
  logic [31:0] mismatches;
  logic [31:0] supersedes;
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400), .retry_interval(1), .retry_limit(3));
  reg_write(ADDR_THRESH_BASE, 32'd100);
  olt_allow(3'b001);

  // acknowledgment with the resend on the port
  counter_read(CNT_REQ_RETRY, retries);
  counter_read(CNT_ACK_MISMATCH, mismatches);
  sent = u_olt.sent_count[REQ_DOZE];
  u_olt.ignore_next[REQ_DOZE] = 1;
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
  while (u_olt.sent_count[REQ_DOZE] != sent + 1) @(u_olt.request_sent);
  u_olt.ready_percent = 0;
  wait (req_valid !== 1'b1);
  wait (req_valid === 1'b1 && req_type == REQ_DOZE);
  wait_cycles(50);
  olt_offer_next(OLT_ACK, '0, REQ_DOZE);
  wait_state(ST_DOZE, 100, "doze on the acknowledgment");
  check(req_valid === 1'b1 && u_olt.sent_count[REQ_DOZE] == sent + 1, "resend still waits on the port");
  u_olt.ready_percent = 100;
  wait_cycles(2000);
  while (!u_olt.quiet()) @(posedge clk);
  check(u_olt.sent_count[REQ_DOZE] == sent + 2, $sformatf("%0d doze requests sent", u_olt.sent_count[REQ_DOZE] - sent));
  expect_counter(CNT_REQ_RETRY, longint'(retries) + 1, "retries with the resend on the port");
  expect_counter(CNT_ACK_MISMATCH, longint'(mismatches) + 1, "the resend's acknowledgment is mismatched");
  check(state == ST_DOZE, "still in doze");

  // traffic wake with a doze request never taken
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
  wait_state(ST_ACTIVE_FREE, 4 * FRAME_CYCLES, "active-free");
  wait_pwr_settled(40_000);
  while (!u_olt.quiet()) @(posedge clk);
  counter_read(CNT_ACK_MISMATCH, mismatches);
  counter_read(CNT_REQ_SUPERSEDE, supersedes);
  sent = u_olt.sent_count[REQ_DOZE];
  awake_sent = u_olt.sent_count[REQ_AWAKE];
  u_olt.ready_percent = 0;
  reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
  wait (req_valid === 1'b1 && req_type == REQ_DOZE);
  wait_cycles(50);
  set_occ(0, 200);
  wait_state(ST_ACTIVE_HELD, 100, "traffic wake");
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
  clear_occ();
  wait_cycles(50);
  check(req_valid === 1'b1 && req_type == REQ_DOZE, "replaced doze request still on the port");
  u_olt.ready_percent = 100;
  wait_cycles(2000);
  while (!u_olt.quiet()) @(posedge clk);
  check(u_olt.sent_count[REQ_DOZE] == sent + 1, "replaced doze request sent once");
  check(u_olt.sent_count[REQ_AWAKE] == awake_sent + 1, "awake request sent after it");
  check(u_olt.last_sent == REQ_AWAKE, "awake request sent last");
  expect_counter(CNT_ACK_MISMATCH, longint'(mismatches) + 1, "the replaced request's acknowledgment is mismatched");
  expect_counter(CNT_REQ_SUPERSEDE, longint'(supersedes), "nothing superseded");
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// RATIO_LOAD while a stopped oscillator holds the timebase fault, which
// freezes the estimator. The loaded ratio replaces the current one and clears
// the lock flag, and it stays unchanged until the fault clears, after which
// the updates resume on it.

task automatic pair_wait_status(input int bit_index, input bit level, input longint limit, input string what);
  logic [31:0] data;
  longint deadline;
  deadline = cyc + limit;
  do begin
    port_status(data);
    if (cyc > deadline) tb_fail($sformatf("time-out waiting for %s", what));
  end while (data[bit_index] != level);
endtask

task automatic test_pair_load_in_fault();
  longint base;
  longint loaded;
  longint seen;
  logic [31:0] data;
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400));
  port_wait_lock(4_000_000, "estimator lock");
  pair_read_ratio(base);
  loaded = (((base >> 32) + 2) << 32) | 64'h0800_0000;
  pair_stage_ratio(loaded);
  timebase_disturbed();
  u_osc.stop();
  pair_wait_status(12, 1'b1, 2 * longint'(RST_WDOG_THRESH), "the timebase fault");

  reg_write(ADDR_RATIO_LOAD, 32'h1);
  rbl_psm_model_ratio_unknown(model);
  pair_read_ratio(seen);
  if (seen != (loaded & pair_frac_mask()))
    tb_fail($sformatf("ratio 0x%012h after a load in the fault, expected 0x%012h", seen, loaded));
  port_status(data);
  check(!data[9], "lock flag clear after the load");
  repeat (3) wait_frame(200);
  pair_read_ratio(seen);
  if (seen != (loaded & pair_frac_mask()))
    tb_fail($sformatf("ratio 0x%012h three frames into the fault, expected the loaded 0x%012h", seen, loaded));
  port_status(data);
  check(data[12] && !data[9], "fault still present and lock still clear");

  u_osc.restart();
  pair_wait_status(12, 1'b0, 40 * 18_985, "the fault to clear");
  for (int frame = 0; frame < 12 && seen == (loaded & pair_frac_mask()); frame++) begin
    wait_frame(200);
    pair_read_ratio(seen);
  end
  $display("ratio 0x%012h after the fault, loaded 0x%012h", seen, loaded);
  check(seen != (loaded & pair_frac_mask()), "estimator updates resume after the fault");
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// A power-down acknowledgment that reaches the sequencer in the cycle the
// domain's timeout runs out. The fault would pulse TIMEOUT + 1 cycles after
// the request change shows on o_pwr_req, so the timeout is decided one cycle
// before, and the acknowledgment takes two flops from the port. At the
// meeting the acknowledgment wins, and one cycle later the timeout is counted.

task automatic test_pair_ack_at_timeout();
  int domain;
  domain = -1;
  for (int d = NUM_DOMAINS - 1; d >= 0; d--) if (DOMAIN_KIND[d] == DK_TX) domain = d;
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400));
  reg_write(ADDR_TIMEOUT_BASE + 12'(4 * domain), 32'd3000);
  olt_allow(3'b001);
  for (int offset = -1; offset <= 1; offset++) begin
    longint expiry;
    longint fall_cycle;
    longint ack_cycle;
    logic [31:0] timeouts;
    logic [31:0] data;
    string what;
    what = $sformatf("acknowledgment at timeout offset %0d", offset);
    reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
    wait_state(ST_ACTIVE_FREE, 4 * FRAME_CYCLES, "active-free");
    wait_pwr_settled(40_000);
    reg_write(ADDR_PWR_FAULT, 32'hFF);
    counter_read(CNT_PWR_TIMEOUT, timeouts);
    u_pmu.set_stuck(domain, 1'b0, 1'b1);
    pair_enter_doze_aware(expiry);
    @(posedge clk iff pwr_req[domain] === 1'b0);
    fall_cycle = cyc - 1;

    // The model places a timeout only within a window of cycles
    rbl_psm_model_irq_unknown(model, IRQ_PWR_FAULT);
    rbl_psm_model_counter_unknown(model, CNT_PWR_TIMEOUT);
    ack_cycle = fall_cycle + 3000 - 2 + offset;
    wait_cycles(ack_cycle - cyc);
    @(negedge clk);
    u_pmu.set_stuck(domain, 1'b0, 1'b0);
    @(posedge clk);
    check(pwr_ack[domain] === 1'b0 && cyc - 1 == ack_cycle, $sformatf("%s: acknowledgment placed", what));
    wait_cycles(20);
    pair_access_at(cyc + 5, 1'b0, ADDR_PWR_FAULT, 32'h0, data);
    $display("%s: PWR_FAULT 0x%02h", what, data[7:0]);
    check(data[domain] == (offset > 0), $sformatf("%s: PWR_FAULT bit %0d is %0b", what, domain, data[domain]));
    pair_access_at(cyc + 5, 1'b0, ADDR_COUNTER_BASE + 12'(4 * CNT_PWR_TIMEOUT), 32'h0, data);
    check(data == timeouts + (offset > 0 ? 1 : 0), $sformatf("%s: %0d timeouts counted", what, data - timeouts));
    reg_write(ADDR_PWR_FAULT, 32'hFF);
  end
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
  wait_pwr_settled(40_000);
  reg_write(ADDR_PWR_FAULT, 32'hFF);
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// PS_EN set so that entry to cyclic sleep would be decided in the cycle the
// timebase fault rises. The watchdog declares the oscillator stopped in the
// cycle that starts WDOG.THRESH + 4 main edges after the last tick edge, and
// the fault is up from the next cycle. At the meeting entry is blocked. One
// cycle early the engine enters sleep-aware and the fault wakes it at once.
// Doze does not look at the fault, so its entry goes ahead at the meeting.

task automatic test_pair_fault_at_entry();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400));
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  olt_allow(3'b011);
  timebase_disturbed();
  for (int pass = 0; pass < 4; pass++) begin
    int mode;
    int offset;
    longint stop_cycle;
    longint cause_cycle;
    logic [31:0] data;
    string what;
    string want;
    mode = pass < 3 ? MODE_CYCLIC : MODE_DOZE;
    offset = pass < 3 ? pass - 1 : 0;
    what = $sformatf("%s entry at fault offset %0d", mode == MODE_CYCLIC ? "cyclic" : "doze", offset);
    reg_write(ADDR_CTRL, ctrl_value(1'b0, mode));
    wait_state(ST_ACTIVE_FREE, 4 * FRAME_CYCLES, "active-free");
    wait_pwr_settled(40_000);
    while (!u_olt.quiet()) @(posedge clk);
    port_wait_lock(4_000_000, {what, ": estimator lock"});

    @(posedge sleep_clk);
    stop_cycle = cyc;
    u_osc.stop();
    cause_cycle = stop_cycle + 4 + longint'(RST_WDOG_THRESH);
    pair_path.delete();
    pair_write_at(cause_cycle + offset, ADDR_CTRL, ctrl_value(1'b1, mode));
    wait_cycles(cause_cycle + 20 - cyc);
    port_status(data);
    check(data[12], {what, ": timebase fault"});

    if (mode == MODE_DOZE) want = $sformatf("ST_DOZE_AWARE@%0d", cause_cycle + 2);
    else if (offset < 0) want = $sformatf("ST_SLEEP_AWARE@%0d ST_ACTIVE_HELD@%0d", cause_cycle + 1, cause_cycle + 2);
    else want = "";
    pair_check_path(want, 2, what);
    if (mode == MODE_CYCLIC && offset < 0) begin
      reg_read(ADDR_CAUSE, data);
      check(data[2:0] == CAUSE_TIMEBASE, $sformatf("%s: CAUSE %0d", what, data[2:0]));
    end

    reg_write(ADDR_CTRL, ctrl_value(1'b0, mode));
    u_osc.restart();
    pair_wait_status(12, 1'b0, 40 * 18_985, {what, ": fault to clear"});
  end
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// Power faults that meet. First the acknowledgments of every domain drop at
// the port in one cycle at full power: each drop is counted and sets its own
// fault bit. Then TIMEOUT of a transmitter domain is raised while its
// power-down is in flight: the running count keeps the old value, so the
// timeout comes TIMEOUT + 1 cycles after the request change all the same.

task automatic test_pair_domain_faults();
  int domain;
  longint expiry;
  longint fall_cycle;
  logic [31:0] drops;
  logic [31:0] timeouts;
  logic [31:0] data;
  logic [NUM_DOMAINS-1:0] all;
  domain = -1;
  for (int d = NUM_DOMAINS - 1; d >= 0; d--) if (DOMAIN_KIND[d] == DK_TX) domain = d;
  all = '1;
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400));
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);

  // every acknowledgment dropped at once
  wait_pwr_settled(40_000);
  reg_write(ADDR_PWR_FAULT, 32'hFF);
  counter_read(CNT_PWR_DROP, drops);
  rbl_psm_model_counter_unknown(model, CNT_PWR_DROP);
  check(pwr_req === all && pwr_ack === all, "every domain up before the drop");
  @(negedge clk);
  for (int d = 0; d < NUM_DOMAINS; d++) u_pmu.drop_ack(d);
  wait_cycles(50);
  pair_access_at(cyc + 5, 1'b0, ADDR_PWR_FAULT, 32'h0, data);
  $display("drops of every domain: PWR_FAULT 0x%02h", data[7:0]);
  check(data[NUM_DOMAINS-1:0] == all, $sformatf("PWR_FAULT 0x%02h after every domain dropped", data[7:0]));
  pair_access_at(cyc + 5, 1'b0, ADDR_COUNTER_BASE + 12'(4 * CNT_PWR_DROP), 32'h0, data);
  check(data == drops + NUM_DOMAINS, $sformatf("%0d drops counted for %0d domains", data - drops, NUM_DOMAINS));
  wait_sync(400_000);
  wait_pwr_settled(40_000);
  reg_write(ADDR_PWR_FAULT, 32'hFF);

  // TIMEOUT raised while the domain is in flight
  reg_write(ADDR_TIMEOUT_BASE + 12'(4 * domain), 32'd3000);
  olt_allow(3'b001);
  counter_read(CNT_PWR_TIMEOUT, timeouts);
  u_pmu.set_stuck(domain, 1'b0, 1'b1);
  pair_enter_doze_aware(expiry);
  @(posedge clk iff pwr_req[domain] === 1'b0);
  fall_cycle = cyc - 1;
  rbl_psm_model_irq_unknown(model, IRQ_PWR_FAULT);
  rbl_psm_model_counter_unknown(model, CNT_PWR_TIMEOUT);
  pair_write_at(fall_cycle + 1000, ADDR_TIMEOUT_BASE + 12'(4 * domain), 32'd50_000);
  wait_cycles(fall_cycle + 2900 - cyc);
  pair_access_at(cyc + 1, 1'b0, ADDR_PWR_FAULT, 32'h0, data);
  check(!data[domain], "no fault before the old timeout");
  wait_cycles(fall_cycle + 3000 + 20 - cyc);
  pair_access_at(cyc + 1, 1'b0, ADDR_PWR_FAULT, 32'h0, data);
  check(data[domain], "fault at the old timeout");
  pair_access_at(cyc + 5, 1'b0, ADDR_COUNTER_BASE + 12'(4 * CNT_PWR_TIMEOUT), 32'h0, data);
  check(data == timeouts + 1, $sformatf("%0d timeouts counted", data - timeouts));
  u_pmu.set_stuck(domain, 1'b0, 1'b0);
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
  wait_pwr_settled(100_000);
  reg_write(ADDR_PWR_FAULT, 32'hFF);
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// CAUSE read across a traffic wake from doze. CAUSE changes at the end of the
// second cycle after the occupancy at the port, and a read returns the value
// held in its first access cycle, so a read set up one cycle after the
// occupancy still returns the old cause and one set up a cycle later the new.

task automatic test_pair_cause_read();
  start_up(.t_hold(0), .t_aware(1), .t_lowpower(400));
  reg_write(ADDR_THRESH_BASE, 32'd100);
  olt_allow(3'b001);
  for (int offset = -1; offset <= 1; offset++) begin
    longint expiry;
    longint occ_cycle;
    logic [31:0] meeting;
    logic [31:0] later;
    string what;
    what = $sformatf("CAUSE read at offset %0d", offset);
    pair_enter_doze_aware(expiry);
    reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
    wait_state(ST_ACTIVE_HELD, 100, "software wake");
    reg_write(ADDR_CTRL, ctrl_value(1'b1, 0));
    wait_state(ST_DOZE, 2 * FRAME_CYCLES, "doze");
    wait_cycles(100);
    occ_cycle = cyc + 10;
    fork
      pair_occ_at(occ_cycle, 200);
      pair_access_at(occ_cycle + 1 + offset, 1'b0, ADDR_CAUSE, 32'h0, meeting);
    join
    rbl_psm_model_note_read(model, int'(ADDR_CAUSE));
    wait_cycles(10);
    clear_occ();
    reg_read(ADDR_CAUSE, later);
    $display("%s: %0d, then %0d", what, meeting[2:0], later[2:0]);
    check(later[2:0] == CAUSE_TRAFFIC, $sformatf("%s: CAUSE %0d after the wake", what, later[2:0]));
    check(meeting[2:0] == (offset <= 0 ? CAUSE_SOFTWARE : CAUSE_TRAFFIC),
          $sformatf("%s: CAUSE read %0d", what, meeting[2:0]));
  end
  reg_write(ADDR_CTRL, ctrl_value(1'b0, 0));
  finish_control_test();
endtask

// ---------------------------------------------------------------------------
// Dispatcher

task automatic run_pairs_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "pair_wake_at_entry": test_pair_wake_at_entry();
    "pair_counter_write": test_pair_counter_write();
    "pair_irq_clear": test_pair_irq_clear();
    "pair_ack_at_retry": test_pair_ack_at_retry();
    "pair_ack_at_supersede": test_pair_ack_at_supersede();
    "pair_ratio_load": test_pair_ratio_load();
    "pair_ratio_read": test_pair_ratio_read();
    "pair_counter_read": test_pair_counter_read();
    "pair_loss_at_handover": test_pair_loss_at_handover();
    "pair_supersede_at_retry": test_pair_supersede_at_retry();
    "pair_ctrl_at_entry": test_pair_ctrl_at_entry();
    "pair_fault_clear": test_pair_fault_clear();
    "pair_ratio_stage": test_pair_ratio_stage();
    "pair_two_causes": test_pair_two_causes();
    "pair_irq_enable": test_pair_irq_enable();
    "pair_forced_at_hold": test_pair_forced_at_hold();
    "pair_retry_write": test_pair_retry_write();
    "pair_timer_at_start": test_pair_timer_at_start();
    "pair_fail_and_cause": test_pair_fail_and_cause();
    "pair_reset_on_port": test_pair_reset_on_port();
    "pair_request_on_port": test_pair_request_on_port();
    "pair_load_in_fault": test_pair_load_in_fault();
    "pair_ack_at_timeout": test_pair_ack_at_timeout();
    "pair_fault_at_entry": test_pair_fault_at_entry();
    "pair_domain_faults": test_pair_domain_faults();
    "pair_cause_read": test_pair_cause_read();
    default: known = 1'b0;
  endcase
endtask
