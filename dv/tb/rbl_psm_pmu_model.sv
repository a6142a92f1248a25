`timescale 1ps / 1fs

// PMU and optics model: one power state per domain, acknowledged asynchronously
module rbl_psm_pmu_model #(
    parameter int NUM_DOMAINS = 6
) (
    input  logic                   i_clk,
    input  logic [NUM_DOMAINS-1:0] i_pwr_req,
    output logic [NUM_DOMAINS-1:0] o_pwr_ack
);

  localparam real CLK_PS = 1.0e12 / 622.08e6;

  // Transition times per domain in main cycles, with a random part of up to
  // jitter_cycles, so acknowledgments land anywhere inside a cycle.
  int unsigned up_cycles[NUM_DOMAINS];
  int unsigned down_cycles[NUM_DOMAINS];
  real jitter_cycles = 1.0;

  // Faults: a stuck transition never ends until released
  bit stuck_up[NUM_DOMAINS];
  bit stuck_down[NUM_DOMAINS];
  event stuck_changed;

  // Observation. A domain is truly up from the end of its power-up until the
  // edge at which the PMU takes a request to lower it, or until it drops on
  // its own. The start of a transition is written nonblocking, so a process
  // that samples powered at that same edge still sees the domain up.
  bit powered[NUM_DOMAINS];
  bit busy[NUM_DOMAINS];
  int busy_count = 0;
  int unsigned transitions[NUM_DOMAINS];
  int unsigned reversals_seen[NUM_DOMAINS];

  task automatic set_times(input int domain, input int unsigned up, input int unsigned down);
    up_cycles[domain]   = up;
    down_cycles[domain] = down;
  endtask

  task automatic set_all_times(input int unsigned up, input int unsigned down);
    for (int d = 0; d < NUM_DOMAINS; d++) set_times(d, up, down);
  endtask

  task automatic set_stuck(input int domain, input bit up, input bit down);
    stuck_up[domain]   = up;
    stuck_down[domain] = down;
    ->stuck_changed;
  endtask

  // The domain loses power on its own: the acknowledgment falls now, and the
  // PMU raises it again only if the request is still high afterwards.
  task automatic drop_ack(input int domain);
    o_pwr_ack[domain] = 1'b0;
    powered[domain] = 1'b0;
  endtask

  // True power state: a domain is up only while idle with its acknowledgment
  // high, so a domain still finishing a power-down after a reversal is not up.
  function automatic bit up(input int domain);
    return o_pwr_ack[domain] === 1'b1 && !busy[domain];
  endfunction

  function automatic logic [NUM_DOMAINS-1:0] up_mask();
    logic [NUM_DOMAINS-1:0] mask;
    for (int d = 0; d < NUM_DOMAINS; d++) mask[d] = up(d);
    return mask;
  endfunction

  function automatic bit idle();
    for (int d = 0; d < NUM_DOMAINS; d++) if (busy[d]) return 1'b0;
    return 1'b1;
  endfunction

  initial begin
    o_pwr_ack = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      up_cycles[d] = 200;
      down_cycles[d] = 120;
      stuck_up[d] = 1'b0;
      stuck_down[d] = 1'b0;
      busy[d] = 1'b0;
      powered[d] = 1'b0;
      transitions[d] = 0;
      reversals_seen[d] = 0;
    end
  end

  // The PMU samples each request on the main clock and finishes every
  // transition it starts, whatever the request does meanwhile. Sampling is a
  // plain clocked block and only a transition in progress is a waiting
  // process, which keeps the simulation fast.
  task automatic finish_transition(input int domain, input logic level, input real wait_ps);
    fork
      begin
        #(wait_ps);
        while ((level && stuck_up[domain]) || (!level && stuck_down[domain])) @(stuck_changed);
        o_pwr_ack[domain] = level;
        powered[domain] = level;
        if (i_pwr_req[domain] !== level) reversals_seen[domain]++;
        busy[domain] = 1'b0;
        busy_count--;
      end
    join_none
  endtask

  // Nothing to start while every request matches its acknowledgment
  always @(posedge i_clk) begin
    for (int d = 0; d < NUM_DOMAINS && i_pwr_req !== o_pwr_ack; d++) begin
      logic level;
      level = i_pwr_req[d];
      if (busy[d] || (level !== 1'b0 && level !== 1'b1) || level == o_pwr_ack[d]) continue;
      busy[d] = 1'b1;
      busy_count++;
      powered[d] <= 1'b0;
      transitions[d]++;
      finish_transition(d, level, CLK_PS * ((level ? up_cycles[d] : down_cycles[d]) +
                                            jitter_cycles * ($urandom % 1000) / 1000.0));
    end
  end

endmodule
