// Monitors of the tests of requests that meet, at module scope

// ---------------------------------------------------------------------------
// Port observers

typedef struct {
  longint cycle;
  psm_state_e state;
} pair_step_t;

longint pair_setup_cycle = -1;
longint pair_frame_cycle = -1;
psm_state_e pair_state_prev = ST_ACTIVE_HELD;
pair_step_t pair_path[$];
longint pair_irq_edges[$];
logic pair_irq_prev = 1'b0;

always @(posedge clk) begin
  if (psel && !penable) pair_setup_cycle = cyc - 1;
  if (frame_sync === 1'b1) pair_frame_cycle = cyc - 1;
  if (state !== pair_state_prev) pair_path.push_back('{cyc - 1, state});
  pair_state_prev = state;
  if ((irq === 1'b1) != pair_irq_prev) pair_irq_edges.push_back(cyc - 1);
  pair_irq_prev = irq === 1'b1;
end

// ---------------------------------------------------------------------------
// A counter written in the cycle it increments. An event counts at the end of
// its pulse cycle, and a write whose access cycle is the pulse cycle or
// earlier keeps the increment. An access one cycle later loses it, which pins
// the meeting.

string pair_errors = "";
