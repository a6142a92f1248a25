// Grant model and monitors of the grant tests, at module scope

// ---------------------------------------------------------------------------
// Grant model

import "DPI-C" function chandle rbl_psm_grant_model_new(input int grant_depth, input int tx_domains);
import "DPI-C" function int rbl_psm_grant_model_step(input chandle handle, input int in_words[19]);
import "DPI-C" function string rbl_psm_grant_model_message(input chandle handle);
import "DPI-C" function longint rbl_psm_grant_model_now(input chandle handle);
import "DPI-C" function void rbl_psm_grant_model_status_read(input chandle handle, input longint first,
                                                             input longint last, input int demand, input int burst);
import "DPI-C" function int rbl_psm_grant_model_outcome(input chandle handle, input int tag);
import "DPI-C" function longint rbl_psm_grant_model_accept_step(input chandle handle, input int tag);
import "DPI-C" function int rbl_psm_grant_model_lead(input chandle handle, input int tag);
import "DPI-C" function int rbl_psm_grant_model_stat(input chandle handle, input int which);
import "DPI-C" function int rbl_psm_grant_model_config(input chandle handle, input int which);
import "DPI-C" function void rbl_psm_grant_model_warmup_floor(input chandle handle, input int cycles);
import "DPI-C" function string rbl_psm_grant_model_first_unserved(input chandle handle);
import "DPI-C" function int rbl_psm_grant_model_finish(input chandle handle);
import "DPI-C" function void rbl_psm_grant_model_dump(input chandle handle);

// Step input words and statistics, as in the grant model's header
localparam int GM_IN_RST_N = 0;
localparam int GM_IN_LOCAL_TIME = 1;
localparam int GM_IN_ACCEPT = 2;
localparam int GM_IN_START = 3;
localparam int GM_IN_SIZE = 4;
localparam int GM_IN_TAG = 5;
localparam int GM_IN_READY = 6;
localparam int GM_IN_TX_ACKED = 7;
localparam int GM_IN_TX_PORT = 8;
localparam int GM_IN_TX_REQ = 9;
localparam int GM_IN_STATE = 10;
localparam int GM_IN_RX_SYNC = 11;
localparam int GM_IN_MISS_VALID = 12;
localparam int GM_IN_MISS_TAG = 13;
localparam int GM_IN_MISS_REASON = 14;
localparam int GM_IN_APB_WRITE = 15;
localparam int GM_IN_APB_ADDR = 16;
localparam int GM_IN_APB_WDATA = 17;
localparam int GM_IN_APB_STRB = 18;
localparam int GM_IN_WORDS = 19;

localparam int GM_SERVED = 6;
localparam int GM_PENDING = 7;

localparam int GM_ST_ACCEPTED = 0;
localparam int GM_ST_SERVED = 1;
localparam int GM_ST_MISSED = 2;
localparam int GM_ST_REACHABLE = 3;
localparam int GM_ST_REACH_NOT_SERVED = 4;
localparam int GM_ST_REACH_MISS = 5;
localparam int GM_ST_REACH_PORT_OFF = 6;
localparam int GM_ST_GUARD_CHECKED = 7;
localparam int GM_ST_GUARD_MISSED = 8;
localparam int GM_ST_DROPPED = 9;
localparam int GM_ST_OPEN = 10;
localparam int GM_ST_MISS_BASE = 11;

// The block's fixed latency from acceptance to o_pwr_req, and what we allow
// each power transition beyond the PMU's own time: a cycle for the PMU to
// sample the request, three for the acknowledgment synchronizer and two for
// the sequencer to issue the next request.
localparam int GRANT_FIXED_LATENCY = 3;
localparam int GRANT_STEP_CYCLES = 6;

chandle gm;
int gm_in[GM_IN_WORDS];
logic [NUM_DOMAINS-1:0] gm_up_d1 = '0;
logic [NUM_DOMAINS-1:0] gm_up_d2 = '0;
logic [NUM_DOMAINS-1:0] gm_req_prev = '0;
psm_state_e gm_state_prev = ST_ACTIVE_HELD;

// Cycles of the latest events at the ports, in the testbench's numbering:
// the cycle that ends at the edge where a value is sampled
longint gm_pwr_change_cycle = -1;
longint gm_tx_rise_cycle = -1;
longint gm_tx_fall_cycle = -1;
longint gm_accept_cycle = -1;
logic [TAG_W-1:0] gm_accept_tag = '0;
longint gm_entered[16];

function automatic logic [NUM_DOMAINS-1:0] grant_tx_mask_of();
  logic [NUM_DOMAINS-1:0] mask;
  for (int d = 0; d < NUM_DOMAINS; d++) mask[d] = DOMAIN_KIND[d] == DK_TX;
  return mask;
endfunction

localparam logic [NUM_DOMAINS-1:0] GRANT_TX_MASK = grant_tx_mask_of();

function automatic int grant_tx_domains();
  return $countones(GRANT_TX_MASK);
endfunction

initial begin
  gm = rbl_psm_grant_model_new(GRANT_DEPTH, grant_tx_domains());
  for (int s = 0; s < 16; s++) gm_entered[s] = -1;
end

always @(posedge clk) begin
  logic [NUM_DOMAINS-1:0] tx_req;
  logic [NUM_DOMAINS-1:0] up_now;
  int rc;
  tx_req = pwr_req & GRANT_TX_MASK;
  up_now = u_pmu.up_mask();

  if (pwr_req !== gm_req_prev) gm_pwr_change_cycle = cyc - 1;
  if ((tx_req & ~gm_req_prev) != 0) gm_tx_rise_cycle = cyc - 1;
  if ((~tx_req & gm_req_prev & GRANT_TX_MASK) != 0) gm_tx_fall_cycle = cyc - 1;
  if (state != gm_state_prev) gm_entered[state] = cyc - 1;
  if (grant_valid === 1'b1 && grant_ready === 1'b1) begin
    gm_accept_cycle = cyc - 1;
    gm_accept_tag = grant_tag;
  end

  // The transmitter as the scheduler must see it: every TX request high and
  // the acknowledgment of its latest rising leg through the synchronizer. A
  // domain still finishing a power-down after a reversal keeps its old high
  // acknowledgment, so we take the PMU's true state rather than the port.
  gm_in[GM_IN_RST_N] = int'(rst_n);
  gm_in[GM_IN_LOCAL_TIME] = int'(local_time);
  gm_in[GM_IN_ACCEPT] = int'(grant_valid === 1'b1 && grant_ready === 1'b1);
  gm_in[GM_IN_START] = int'(grant_start);
  gm_in[GM_IN_SIZE] = int'(grant_size);
  gm_in[GM_IN_TAG] = int'(grant_tag);
  gm_in[GM_IN_READY] = int'(grant_ready === 1'b1);
  gm_in[GM_IN_TX_ACKED] = int'((pwr_req & gm_up_d2 & GRANT_TX_MASK) === GRANT_TX_MASK);
  gm_in[GM_IN_TX_PORT] = int'((pwr_req & up_now & GRANT_TX_MASK) === GRANT_TX_MASK);
  gm_in[GM_IN_TX_REQ] = $countones(tx_req);
  gm_in[GM_IN_STATE] = int'(state);
  gm_in[GM_IN_RX_SYNC] = int'(rx_sync === 1'b1);
  gm_in[GM_IN_MISS_VALID] = int'(miss_valid === 1'b1);
  gm_in[GM_IN_MISS_TAG] = int'(miss_tag);
  gm_in[GM_IN_MISS_REASON] = int'(miss_reason);
  gm_in[GM_IN_APB_WRITE] = int'(psel && penable && pwrite && pready === 1'b1);
  gm_in[GM_IN_APB_ADDR] = int'(paddr);
  gm_in[GM_IN_APB_WDATA] = int'(pwdata);
  gm_in[GM_IN_APB_STRB] = int'(pstrb);
  rc = rbl_psm_grant_model_step(gm, gm_in);
  if (rc != 0) begin
    rbl_psm_grant_model_dump(gm);
    tb_fail({"grant model: ", rbl_psm_grant_model_message(gm)});
  end

  gm_up_d2 = gm_up_d1;
  gm_up_d1 = up_now;
  gm_req_prev = tx_req | (pwr_req & ~GRANT_TX_MASK);
  gm_state_prev = state;
end

// A check that should not stop the test: the first such failure is kept and
// the test fails at its end, so the later checks still run and report.
string grant_deferred = "";

function automatic int grant_guard();
  return rbl_psm_grant_model_config(gm, 0);
endfunction

function automatic int grant_warmup();
  return rbl_psm_grant_model_config(gm, 1);
endfunction

// ---------------------------------------------------------------------------
// Random grant trains in doze and full power: the requirement's target

int unsigned grant_train_records = 0;
bit grant_train_run = 1'b0;

bit grant_train_wrap_aim = 1'b0;

// Backpressure on the request port, and now and then an OLT event that
// changes nothing, so the event port sees traffic with gaps
bit grant_train_busy_ports = 1'b0;

// ---------------------------------------------------------------------------
// Local time wrap: a random train whose records straddle the wrap, in doze
// and at full power. Only the wrap build starts the local time close enough
// to its wrap for a run to reach it.

int grant_wrap_across = 0;
int grant_wrap_turn_on_before = 0;
int grant_wrap_accept_before = 0;
logic [TAG_W-1:0] grant_wrap_tags[$];

// Classify each accepted record against the wrap by its distance from the
// acceptance. A record accepted after the wrap is 2^32 cycles away from the
// next one and falls in no class.
always @(posedge clk) begin
  if (rst_n && grant_valid === 1'b1 && grant_ready === 1'b1) begin
    longint to_wrap;
    longint lead;
    longint turn_on;
    to_wrap = (64'd1 << 32) - longint'(local_time);
    lead = longint'(signed'(grant_start - local_time));
    turn_on = lead - grant_guard() - grant_warmup();
    if (lead > 0) begin
      if (lead >= to_wrap) grant_wrap_accept_before++;
      if (lead < to_wrap && lead + longint'(grant_size) > to_wrap) begin
        grant_wrap_across++;
        grant_wrap_tags.push_back(grant_tag);
      end
      if (turn_on > 0 && turn_on < to_wrap && lead >= to_wrap) begin
        grant_wrap_turn_on_before++;
        grant_wrap_tags.push_back(grant_tag);
      end
    end
  end
end

// ---------------------------------------------------------------------------
// Misses decided at the start: late and state, report by report

longint grant_miss_time[int];
int grant_miss_reason_seen[int];
logic [TIME_W-1:0] grant_accepted_start[int];
logic [TIME_W-1:0] grant_accepted_time[int];
longint grant_sync_rise_cycle = -1;
longint grant_config_write_cycle = -1;
logic [ADDR_W-1:0] grant_config_write_addr = '0;
logic grant_sync_prev = 1'b0;

always @(posedge clk) begin
  if (rst_n === 1'b1 && miss_valid === 1'b1) begin
    grant_miss_time[int'(miss_tag)] = longint'(local_time);
    grant_miss_reason_seen[int'(miss_tag)] = int'(miss_reason);
  end
  if (rst_n === 1'b1 && grant_valid === 1'b1 && grant_ready === 1'b1) begin
    grant_accepted_start[int'(grant_tag)] = grant_start;
    grant_accepted_time[int'(grant_tag)] = local_time;
  end
  if (rx_sync === 1'b1 && !grant_sync_prev) grant_sync_rise_cycle = cyc - 1;
  grant_sync_prev = rx_sync === 1'b1;
  if (psel && penable && pwrite && pready === 1'b1 && (paddr == ADDR_GUARD || paddr == ADDR_WARMUP || paddr == ADDR_GAP))
  begin
    grant_config_write_cycle = cyc - 1;
    grant_config_write_addr = paddr;
  end
end

// ---------------------------------------------------------------------------
// A forced-wake record meeting the entry to doze. With E the first cycle
// o_state would show doze, a flag at the port in E - 2 reaches the deciding
// cycle and wins; a flag in E - 1 comes a cycle late, so the entry happens
// and the wake follows in E + 1.

longint grant_frame_cycle = -1;
logic [TIME_W-1:0] grant_frame_time = '0;

always @(posedge clk) begin
  if (rst_n === 1'b1 && frame_sync === 1'b1) begin
    grant_frame_cycle = cyc - 1;
    grant_frame_time = local_time;
  end
end

// ---------------------------------------------------------------------------
// Receiver sync lost in the decision cycle. The record is decided at start
// minus 1 from the registered sync, which is one cycle behind the port.

logic [TIME_W-1:0] grant_sync_fall_time = '0;
logic grant_sync_was_high = 1'b0;

always @(posedge clk) begin
  if (rst_n === 1'b1 && rx_sync !== 1'b1 && grant_sync_was_high) grant_sync_fall_time = local_time;
  grant_sync_was_high = rx_sync === 1'b1;
end

// ---------------------------------------------------------------------------
// A record accepted in the cycle the engine would enter asleep. The armed
// flag is not visible at the ports, so a first round measures where entry
// falls: the number of sleep-clock edges after the frame sync that ends the
// aware timer, and the cycles from the last edge to entry. In simulation both
// are fixed for a given mode, so later rounds aim an acceptance at the entry
// cycle (confirming the measurement) and at the cycle before it.

longint grant_sleep_edge_cycle = -1;
int grant_sleep_edges = 0;

always @(posedge sleep_clk) begin
  grant_sleep_edge_cycle = cyc;
  grant_sleep_edges++;
end
