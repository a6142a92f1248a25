`timescale 1ps / 1fs

// OLT and PLOAM engine model: OLT events in, sleep and awake requests out
module rbl_psm_olt_model
  import rbl_psm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // OLT events to the block
    output logic                 o_olt_valid,
    input  logic                 i_olt_ready,
    output olt_event_e           o_olt_event,
    output logic [NUM_MODES-1:0] o_olt_mask,
    output req_type_e            o_olt_ack_type,

    // Requests from the block
    input  logic      i_req_valid,
    output logic      o_req_ready,
    input  req_type_e i_req_type
);

  typedef struct {
    olt_event_e event_kind;
    logic [NUM_MODES-1:0] mask;
    req_type_e ack_type;
    longint due;
  } olt_item_t;

  // Settings
  bit auto_ack = 1'b1;
  int unsigned ack_delay_min = 40;
  int unsigned ack_delay_max = 400;
  int unsigned ready_percent = 100;
  int unsigned gap_percent = 0;
  int unsigned gap_max = 8;
  int unsigned ignore_next[4];

  // State
  longint cycle = 0;
  olt_item_t queue[$];
  int unsigned sent_count[4];
  int unsigned acked_count[4];
  req_type_e last_sent;
  longint last_sent_cycle = -1;
  int unsigned events_accepted = 0;
  event request_sent;
  event event_accepted;
  logic holding;
  int unsigned gap_left = 0;

  initial begin
    o_olt_valid = 1'b0;
    o_olt_event = OLT_ALLOW_OFF;
    o_olt_mask = '0;
    o_olt_ack_type = REQ_AWAKE;
    o_req_ready = 1'b0;
    holding = 1'b0;
    for (int t = 0; t < 4; t++) begin
      ignore_next[t] = 0;
      sent_count[t]  = 0;
      acked_count[t] = 0;
    end
    last_sent = REQ_AWAKE;
  end

  // Queue an event now, or after a delay in cycles
  task automatic send(input olt_event_e kind, input logic [NUM_MODES-1:0] mask = '0,
                      input req_type_e ack_type = REQ_AWAKE, input int unsigned delay = 0);
    olt_item_t item;
    item.event_kind = kind;
    item.mask = mask;
    item.ack_type = ack_type;
    item.due = cycle + delay;
    queue.push_back(item);
  endtask

  task automatic clear();
    queue.delete();
  endtask

  function automatic bit quiet();
    return queue.size() == 0 && !holding;
  endfunction

  // One event at a time, in due order of arrival
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (o_olt_valid && i_olt_ready) begin
      events_accepted++;
      ->event_accepted;
      holding = 1'b0;
      if (gap_percent > 0 && $urandom % 100 < gap_percent) gap_left = 1 + $urandom % gap_max;
    end
    if (!holding && gap_left > 0) begin
      o_olt_valid <= 1'b0;
      gap_left--;
    end else if (!holding) begin
      int pick;
      pick = -1;
      foreach (queue[i]) begin
        if (queue[i].due <= cycle) begin
          pick = i;
          break;
        end
      end
      if (pick >= 0) begin
        o_olt_valid <= 1'b1;
        o_olt_event <= queue[pick].event_kind;
        o_olt_mask <= queue[pick].mask;
        o_olt_ack_type <= queue[pick].ack_type;
        queue.delete(pick);
        holding = 1'b1;
      end else begin
        o_olt_valid <= 1'b0;
        holding = 1'b0;
      end
    end
  end

  // PLOAM side: backpressure and the OLT's acknowledgment of each request
  always @(posedge i_clk) begin
    if (i_req_valid && o_req_ready && i_rst_n) begin
      int t;
      t = int'(i_req_type);
      sent_count[t]++;
      last_sent = i_req_type;
      last_sent_cycle = cycle;
      ->request_sent;
      if (ignore_next[t] > 0) begin
        ignore_next[t]--;
      end else if (auto_ack) begin
        int unsigned delay;
        delay = ack_delay_min + ((ack_delay_max > ack_delay_min) ? $urandom % (ack_delay_max - ack_delay_min + 1) : 0);
        acked_count[t]++;
        send(OLT_ACK, '0, i_req_type, delay);
      end
    end
    o_req_ready <= ($urandom % 100) < ready_percent;
  end

endmodule
