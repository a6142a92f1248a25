// Per-ONU state: enabled, low power, forced wake and PLOAMu pending, and the
// burst profile, held in flops and changed by one event a cycle. The event
// port closes during a build, so the passes and layout read a stable state
// through their own read ports. Layout clears PLOAMu pending once it has
// placed the flag.
module rbl_dba_onu
  import rbl_dba_pkg::*;
#(
    parameter int NUM_ONU   = 64,
    parameter int ONU_IDX_W = $clog2(NUM_ONU)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,
    input logic i_build_busy,

    // Event port
    input  logic                       i_onu_valid,
    output logic                       o_onu_ready,
    input  logic       [    ONU_W-1:0] i_onu_index,
    input  onu_event_e                 i_onu_event,
    input  logic       [PROFILE_W-1:0] i_onu_profile,

    // Read ports
    input  logic       [ONU_IDX_W-1:0] i_pass_index,
    output onu_state_t                 o_pass_state,
    input  logic       [ONU_IDX_W-1:0] i_layout_index,
    output onu_state_t                 o_layout_state,

    // PLOAMu placed
    input logic                 i_ploamu_clear,
    input logic [ONU_IDX_W-1:0] i_ploamu_clear_index
);

  onu_state_t [NUM_ONU-1:0] state_r;

  logic event_take;
  logic index_in_range;
  logic [ONU_IDX_W-1:0] event_index;

  assign o_onu_ready = i_rst_n && i_init_done && !i_build_busy;
  assign event_take  = i_onu_valid && o_onu_ready;

  // Index range
  if (ONU_IDX_W < ONU_W) begin : g_index_check
    assign index_in_range = i_onu_index[ONU_W-1:ONU_IDX_W] == '0;
  end else begin : g_index_full
    assign index_in_range = 1'b1;
  end

  assign event_index = i_onu_index[ONU_IDX_W-1:0];

  // State update. A PLOAMu request taken in the cycle of a clear is newer, so
  // it stays set.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '0;
    end else begin
      if (i_ploamu_clear) begin
        state_r[i_ploamu_clear_index].ploamu <= 1'b0;
      end

      if (event_take && index_in_range) begin
        unique case (i_onu_event)
          ONU_ENABLE:        state_r[event_index].enabled <= 1'b1;
          ONU_DISABLE:       state_r[event_index].enabled <= 1'b0;
          ONU_SET_PROFILE:   state_r[event_index].profile <= i_onu_profile;
          ONU_LOW_POWER_IN:  state_r[event_index].low_power <= 1'b1;
          ONU_LOW_POWER_OUT: state_r[event_index].low_power <= 1'b0;
          ONU_FWI_ON:        state_r[event_index].fwi <= 1'b1;
          ONU_FWI_OFF:       state_r[event_index].fwi <= 1'b0;
          ONU_PLOAMU:        state_r[event_index].ploamu <= 1'b1;
        endcase
      end
    end
  end

  // Read ports
  assign o_pass_state   = state_r[i_pass_index];
  assign o_layout_state = state_r[i_layout_index];

`ifndef SYNTHESIS
  // Assertions

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_onu_ready)
  else $error("event port ready in reset");

  a_ready_low_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_build_busy || !i_init_done |-> !o_onu_ready)
  else $error("event port ready during a build or the init walk");

  // The source holds an offered event until it is taken
  a_event_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_onu_valid && !o_onu_ready |=> i_onu_valid && $stable(
      i_onu_index
  ) && $stable(
      i_onu_event
  ) && $stable(
      i_onu_profile
  ))
  else $error("ONU event changed before it was taken");

  // Clears come from layout, so only during a build
  a_clear_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ploamu_clear |-> i_build_busy)
  else $error("PLOAMu cleared outside a build");

  // An event for an ONU past NUM_ONU changes nothing
  a_ignored_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event_take && !index_in_range && !i_ploamu_clear |=> $stable(
      state_r
  ))
  else $error("event past NUM_ONU changed a state");
`endif

endmodule
