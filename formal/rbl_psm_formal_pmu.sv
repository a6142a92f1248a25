// PMU environment for the formal harnesses.
// Each domain follows the PMU contract in the Power sequencer section of the
// Rubellite-PSM specification. An idle domain whose sampled request differs
// from its state starts a transition, and the transition ends when the harness
// says so, whatever the request does meanwhile. The acknowledgment is the
// state and moves only at the end of a transition, or when the harness drops a
// domain that is high and requested high (a dropped acknowledgment). The model
// has no reset and starts in any state, like a PMU that outlives the main reset.
module rbl_psm_formal_pmu #(
    parameter int NUM_DOMAINS = 4
) (
    input logic i_clk,

    input  logic [NUM_DOMAINS-1:0] i_req,
    input  logic [NUM_DOMAINS-1:0] i_finish,
    input  logic [NUM_DOMAINS-1:0] i_drop,
    output logic [NUM_DOMAINS-1:0] o_ack,
    output logic [NUM_DOMAINS-1:0] o_busy
);

  logic [NUM_DOMAINS-1:0] state_r;
  logic [NUM_DOMAINS-1:0] busy_r;

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (busy_r[d]) begin
        if (i_finish[d]) begin
          state_r[d] <= !state_r[d];
          busy_r[d]  <= 1'b0;
        end
      end else if (i_drop[d] && state_r[d] && i_req[d]) begin
        state_r[d] <= 1'b0;
      end else if (i_req[d] != state_r[d]) begin
        busy_r[d] <= 1'b1;
      end
    end
  end

  assign o_ack  = state_r;
  assign o_busy = busy_r;

endmodule
