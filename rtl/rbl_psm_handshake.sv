// Multi-bit transfer between clock domains by a toggling request and acknowledgment.
// The source registers the value and flips its request; the destination sees
// the synchronized request differ from its acknowledgment, takes the value at
// that edge and flips the acknowledgment back. Each side works only while its
// link input is high and clears its toggle while it is low, so both toggles
// restart from zero after a reset of either side.
module rbl_psm_handshake #(
    parameter int WIDTH = 8,
    parameter int LINK_STAGES = 2
) (
    // Source side
    input logic i_src_clk,
    input logic i_src_rst_n,  // synchronous, active low
    input logic i_src_link,  // both sides up as seen here, low clears the request
    input logic i_src_valid,  // value offered
    output logic o_src_ready,  // idle: link up and the last request acknowledged
    input logic [WIDTH-1:0] i_src_data,  // taken with valid and ready, held until acknowledged

    // Destination side
    input logic i_dst_clk,
    input logic i_dst_rst_n,  // synchronous, active low
    input logic i_dst_link,  // both sides up as seen here, low clears the acknowledgment
    output logic o_dst_valid,  // one cycle per transfer, take the value at its edge
    output logic [WIDTH-1:0] o_dst_data  // value, stable while valid
);

  // A reset of one side clears its toggle in the same edge as its out-of-reset
  // flag. The toggles cross with one stage more than the flags, so the other
  // side's link input falls no later than the cleared toggle arrives, and the
  // clear is never taken as a transfer or an acknowledgment.
  localparam int TOGGLE_STAGES = LINK_STAGES + 1;

  logic req_r;
  logic ack_sync;
  logic [WIDTH-1:0] data_r;
  logic take;

  logic ack_r;
  logic req_sync;

  // Source
  rbl_psm_sync_bit #(
      .STAGES(TOGGLE_STAGES)
  ) u_ack_sync (
      .i_clk  (i_src_clk),
      .i_rst_n(i_src_rst_n),
      .i_d    (ack_r),
      .o_q    (ack_sync)
  );

  assign o_src_ready = i_src_rst_n && i_src_link && (req_r == ack_sync);
  assign take = i_src_valid && o_src_ready;

  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n || !i_src_link) begin
      req_r <= 1'b0;
    end else if (take) begin
      req_r <= !req_r;
    end
  end

  // The value is data, not control. Keeping it through a reset means a
  // destination that still sees an old request reads the value it was sent.
  always_ff @(posedge i_src_clk) begin
    if (take) begin
      data_r <= i_src_data;
    end
  end

  // Destination
  rbl_psm_sync_bit #(
      .STAGES(TOGGLE_STAGES)
  ) u_req_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(i_dst_rst_n),
      .i_d    (req_r),
      .o_q    (req_sync)
  );

  assign o_dst_valid = i_dst_rst_n && i_dst_link && (req_sync != ack_r);

  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n || !i_dst_link) begin
      ack_r <= 1'b0;
    end else begin
      ack_r <= req_sync;
    end
  end

  assign o_dst_data = data_r;

  // Assertions
`ifndef SYNTHESIS
  // Request held until acknowledged
  a_req_held :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n)
    (i_src_link && req_r != ack_sync) ##1 i_src_link |-> req_r == $past(
      req_r
  ));

  // Value stable while requested
  a_data_stable :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) req_r != ack_sync |=> $stable(
      data_r
  ));

  // No acknowledgment without a request
  a_ack_needs_req :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n)
    (i_dst_link && req_sync == ack_r) |=> $stable(
      ack_r
  ));

  // One valid cycle per transfer
  a_valid_one_cycle :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) o_dst_valid |=> !o_dst_valid);

  // Ready and valid low in reset
  a_ready_reset :
  assert property (@(posedge i_src_clk) !i_src_rst_n |-> !o_src_ready);

  a_valid_reset :
  assert property (@(posedge i_dst_clk) !i_dst_rst_n |-> !o_dst_valid);
`endif

endmodule
