// Monitors of the tests of requests that meet on the timebase, the power
// domains, the grant queue and the status registers, at module scope

// ---------------------------------------------------------------------------
// Port history for reads that meet a change. The state and the requests are
// kept per cycle, and the acknowledgments as sampled at each edge, which is
// what the first synchronizer flop takes.

localparam int MEET_HISTORY = 256;

psm_state_e meet_state_at[MEET_HISTORY];
logic [NUM_DOMAINS-1:0] meet_req_at[MEET_HISTORY];
logic [NUM_DOMAINS-1:0] meet_ack_edge[MEET_HISTORY];

always @(posedge clk) begin
  meet_state_at[(cyc-1)%MEET_HISTORY] = state;
  meet_req_at[(cyc-1)%MEET_HISTORY] = pwr_req;
  meet_ack_edge[cyc%MEET_HISTORY] = pwr_ack;
end

// ---------------------------------------------------------------------------
// First cycles of o_pwr_req changes per domain, and a TX request raised in a
// receiver-off state

longint meet_rise_cycle[NUM_DOMAINS];
longint meet_fall_cycle[NUM_DOMAINS];
logic [NUM_DOMAINS-1:0] meet_req_prev = '0;
psm_state_e meet_state_prev = ST_ACTIVE_HELD;
int meet_tx_raised_off = 0;

initial
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    meet_rise_cycle[d] = -1;
    meet_fall_cycle[d] = -1;
  end

always @(posedge clk) begin
  for (int d = 0; d < NUM_DOMAINS && pwr_req !== meet_req_prev; d++) begin
    if (pwr_req[d] === 1'b1 && meet_req_prev[d] !== 1'b1) meet_rise_cycle[d] = cyc - 1;
    if (pwr_req[d] === 1'b0 && meet_req_prev[d] === 1'b1) meet_fall_cycle[d] = cyc - 1;
    if (DOMAIN_KIND[d] == DK_TX && pwr_req[d] === 1'b1 && meet_req_prev[d] !== 1'b1 &&
        (meet_state_prev == ST_ASLEEP || meet_state_prev == ST_WATCH_OFF))
      meet_tx_raised_off++;
  end
  meet_req_prev = pwr_req;
  meet_state_prev = state;
end

// ---------------------------------------------------------------------------
// Predicted frame starts while the receiver is out of sync, with their SFC
// and true time, and the frame syncs seen in sync

bit meet_pred_collect = 1'b0;
longint meet_pred_cycle[$];
longint unsigned meet_pred_sfc[$];
real meet_pred_ps[$];
longint meet_sync_cycle[$];

always @(posedge clk) begin
  if (meet_pred_collect && pred_frame_start === 1'b1 && pred_valid === 1'b1) begin
    meet_pred_cycle.push_back(cyc - 1);
    meet_pred_sfc.push_back(longint'(pred_sfc));
    meet_pred_ps.push_back($realtime);
  end
  if (meet_pred_collect && frame_sync === 1'b1 && rx_sync === 1'b1) meet_sync_cycle.push_back(cyc - 1);
end

// ---------------------------------------------------------------------------
// Prediction valid seen after a main reset, before the framer is back in sync

bit meet_pred_watch = 1'b0;
longint meet_pred_valid_seen = -1;

always @(posedge clk)
  if (meet_pred_watch && rst_n === 1'b1 && pred_valid === 1'b1 && meet_pred_valid_seen < 0)
    meet_pred_valid_seen = cyc - 1;

// ---------------------------------------------------------------------------
// Requests taken by the PLOAM engine, by cycle

longint meet_req_taken_cycle = -1;
int meet_req_taken = 0;

always @(posedge clk)
  if (rst_n === 1'b1 && req_valid === 1'b1 && req_ready === 1'b1) begin
    meet_req_taken_cycle = cyc - 1;
    meet_req_taken++;
  end

// ---------------------------------------------------------------------------
// Checks that should not stop a sweep: every failure is kept for the result

string meet_errors = "";

// ---------------------------------------------------------------------------
// True times of the last main and sleep-clock rising edges, to place a cause
// ahead of a sleep-clock edge

real meet_clk_ps = 0.0;
real meet_sleep_ps = 0.0;
longint meet_sleep_cycle = -1;

always @(posedge clk) meet_clk_ps = $realtime;

always @(posedge sleep_clk) begin
  meet_sleep_ps = $realtime;
  meet_sleep_cycle = cyc;
end
