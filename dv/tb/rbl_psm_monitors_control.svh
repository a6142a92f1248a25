// Monitors of the control tests, at module scope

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

// ---------------------------------------------------------------------------
// Resets with traffic on every port, and an access at each port in the first
// cycle after the reset ends

localparam longint PORT_TICK_CYCLES = 18_985;

bit port_traffic_on = 1'b0;
bit port_apb_on = 1'b0;
bit port_occ_on = 1'b1;
bit port_grants_on = 1'b1;
logic [TIME_W-1:0] port_next_start = '0;

// o_pred_valid seen low while watched
bit port_watch_pred = 1'b0;
bit port_pred_dropped = 1'b0;

always @(posedge clk) if (port_watch_pred && pred_valid === 1'b0) port_pred_dropped = 1'b1;

// Cycle of the first OLT event taken since port_olt_first was cleared
longint port_olt_first = -1;

always @(posedge clk) if (port_olt_first < 0 && olt_valid === 1'b1 && olt_ready === 1'b1) port_olt_first = cyc - 1;

// Grants in start order, OLT events, occupancy and register reads, until
// port_traffic_on falls; APB reads stop while port_apb_on is low
bit port_traffic_running = 1'b0;

logic [TAG_W-1:0] port_offer_tag;
logic [TAG_W-1:0] port_miss_tag;

// ---------------------------------------------------------------------------
// Negotiation: requests that meet on the PLOAM port

// Every request the PLOAM engine takes, in order
req_type_e neg_taken[$];

always @(posedge clk)
  if (rst_n && req_valid === 1'b1 && req_ready === 1'b1) neg_taken.push_back(req_type);

localparam int NEG_COUNTERS[4] = '{CNT_REQ_RETRY, CNT_REQ_SUPERSEDE, CNT_REQ_FAIL, CNT_ACK_MISMATCH};
localparam string NEG_COUNTER_NAMES[4] = '{"retries", "supersedes", "failures", "mismatched acknowledgments"};

int neg_taken_mark = 0;
logic [31:0] neg_count_mark[4];
