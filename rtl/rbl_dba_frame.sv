// Build control. A frame start begins a build when the init walk is done, the
// block is enabled, no build runs and a map buffer is free; otherwise it counts
// an overrun or a skipped map. The build then steps through the directed
// requests and the report drain, pass 1, the surplus classes and layout, and we
// time it from the frame start to the publish cycle. The unit also runs the
// table slot phase and the map numbers that the other units share.
module rbl_dba_frame
  import rbl_dba_pkg::*;
#(
    parameter int NUM_ALLOC = 256
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_frame_start,
    input logic             i_enable,
    input logic             i_init_done,
    input logic       [1:0] i_buffer_free,
    input build_cfg_t       i_regs_cfg,
    input logic             i_directed_done,
    input logic             i_drain_done,
    input logic             i_sw_idle,
    input logic             i_pass1_done,
    input logic             i_surplus_done,
    input logic             i_layout_done,

    output logic                         o_slot,
    output logic                         o_build_start,
    output logic                         o_build_busy,
    output logic                         o_hold,
    output build_cfg_t                   o_build_cfg,
    output logic       [    ENTRY_W-1:0] o_build_count,
    output logic       [      SEQ_W-1:0] o_next_map,
    output logic       [            3:0] o_builds_seen,
    output logic                         o_build_buffer,
    output logic                         o_pass1_start,
    output logic                         o_surplus_start,
    output logic                         o_layout_start,
    output logic                         o_overrun,
    output logic                         o_skipped,
    output logic       [BUILD_CYC_W-1:0] o_build_last,
    output logic       [BUILD_CYC_W-1:0] o_build_worst,
    output logic       [      SEQ_W-1:0] o_last_seq,
    output logic                         o_published
);

  localparam logic [3:0] SEEN_MAX = 4'(SNAP_SLOTS);
  localparam logic [BUILD_CYC_W-1:0] CYCLES_MAX = '1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PREPARE,
    ST_PASS1,
    ST_SURPLUS,
    ST_LAYOUT
  } build_state_e;

  // Slot phase
  logic slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= 1'b0;
    end else begin
      slot_r <= !slot_r;
    end
  end

  // Start decision at the frame start
  build_state_e state_r;
  logic busy;
  logic frame_taken;
  logic any_free;
  logic start;
  logic start_buffer;
  logic last_buffer_r;

  assign busy = state_r != ST_IDLE;
  assign frame_taken = i_frame_start && i_init_done && i_enable;
  assign any_free = |i_buffer_free;
  assign start = frame_taken && !busy && any_free;

  // Refused frame starts go out in the frame start cycle, unregistered, because
  // a counter or cause clear written in that cycle must meet them there. The
  // other terms come from flops, or for the enable from a flop through the
  // register block's access-cycle mux, so the path stays a few gates long.
  logic overrun;
  logic skipped;

  assign overrun = frame_taken && busy;
  assign skipped = frame_taken && !busy && !any_free;

  // With both buffers free we take the one that was not published last
  always_comb begin
    if (&i_buffer_free) begin
      start_buffer = !last_buffer_r;
    end else begin
      start_buffer = i_buffer_free[1];
    end
  end

  // Map numbers. A transfer accepted in the frame start cycle belongs to the
  // build that this frame start begins, so the count moves on at the decision.
  logic [ENTRY_W-1:0] started_r;
  logic [ENTRY_W-1:0] build_count_r;
  logic [3:0] seen_r;
  logic build_buffer_r;
  logic build_start_r;
  logic hold_r;
  build_cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= '0;
      build_count_r <= '0;
      seen_r <= '0;
      build_buffer_r <= 1'b0;
      build_start_r <= 1'b0;
      hold_r <= 1'b0;
    end else begin
      build_start_r <= start;
      if (start) begin
        started_r <= started_r + 1'b1;
        build_count_r <= started_r;
        build_buffer_r <= start_buffer;
        if (seen_r != SEEN_MAX) begin
          seen_r <= seen_r + 1'b1;
        end
      end
      if (start) begin
        hold_r <= 1'b1;
      end else if (i_pass1_done) begin
        hold_r <= 1'b0;
      end
    end
  end

  // Register values for the build. Writes up to the frame start cycle land by
  // the build start cycle, so that cycle passes the live values through.
  always_ff @(posedge i_clk) begin
    if (build_start_r) begin
      cfg_r <= i_regs_cfg;
    end
  end

  assign o_build_cfg = build_start_r ? i_regs_cfg : cfg_r;

  // Pass sequence
  logic directed_seen_r;
  logic drain_seen_r;
  logic prepared;
  logic pass1_start_r;
  logic surplus_start_r;
  logic layout_start_r;

  assign prepared = (directed_seen_r || i_directed_done) && (drain_seen_r || i_drain_done)
      && i_sw_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      directed_seen_r <= 1'b0;
      drain_seen_r <= 1'b0;
      pass1_start_r <= 1'b0;
      surplus_start_r <= 1'b0;
      layout_start_r <= 1'b0;
    end else begin
      pass1_start_r   <= 1'b0;
      surplus_start_r <= 1'b0;
      layout_start_r  <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (start) begin
            state_r <= ST_PREPARE;
            directed_seen_r <= 1'b0;
            drain_seen_r <= 1'b0;
          end
        end
        ST_PREPARE: begin
          if (i_directed_done) begin
            directed_seen_r <= 1'b1;
          end
          if (i_drain_done) begin
            drain_seen_r <= 1'b1;
          end
          if (prepared) begin
            state_r <= ST_PASS1;
            pass1_start_r <= 1'b1;
          end
        end
        ST_PASS1: begin
          if (i_pass1_done) begin
            state_r <= ST_SURPLUS;
            surplus_start_r <= 1'b1;
          end
        end
        ST_SURPLUS: begin
          if (i_surplus_done) begin
            state_r <= ST_LAYOUT;
            layout_start_r <= 1'b1;
          end
        end
        ST_LAYOUT: begin
          if (i_layout_done) begin
            state_r <= ST_IDLE;
          end
        end
        default: begin
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  // Build time, counting the frame start cycle and the publish cycle
  logic [BUILD_CYC_W-1:0] cycles_r;
  logic [BUILD_CYC_W-1:0] build_last_r;
  logic [BUILD_CYC_W-1:0] build_worst_r;
  logic [SEQ_W-1:0] last_seq_r;
  logic published_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycles_r <= '0;
      build_last_r <= '0;
      build_worst_r <= '0;
      last_seq_r <= '0;
      published_r <= 1'b0;
      last_buffer_r <= 1'b1;
    end else begin
      if (start) begin
        cycles_r <= BUILD_CYC_W'(2);
      end else if (busy && cycles_r != CYCLES_MAX) begin
        cycles_r <= cycles_r + 1'b1;
      end
      if (state_r == ST_LAYOUT && i_layout_done) begin
        build_last_r <= cycles_r;
        if (cycles_r > build_worst_r) begin
          build_worst_r <= cycles_r;
        end
        last_seq_r <= build_count_r[SEQ_W-1:0];
        published_r <= 1'b1;
        last_buffer_r <= build_buffer_r;
      end
    end
  end

  // Outputs
  assign o_slot = slot_r;
  assign o_build_start = build_start_r;
  assign o_build_busy = busy;
  assign o_hold = hold_r;
  assign o_build_count = build_count_r;
  assign o_next_map = started_r[SEQ_W-1:0];
  assign o_builds_seen = seen_r;
  assign o_build_buffer = build_buffer_r;
  assign o_pass1_start = pass1_start_r;
  assign o_surplus_start = surplus_start_r;
  assign o_layout_start = layout_start_r;
  assign o_overrun = overrun;
  assign o_skipped = skipped;
  assign o_build_last = build_last_r;
  assign o_build_worst = build_worst_r;
  assign o_last_seq = last_seq_r;
  assign o_published = published_r;

`ifndef SYNTHESIS
  // Assertions

  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Step pulses come only in their own step
  assert property (i_pass1_done |-> state_r == ST_PASS1)
  else $error("pass 1 done outside pass 1");

  assert property (i_surplus_done |-> state_r == ST_SURPLUS)
  else $error("surplus done outside surplus");

  assert property (i_layout_done |-> state_r == ST_LAYOUT)
  else $error("layout done outside layout");

  assert property ((i_directed_done || i_drain_done) |-> state_r == ST_PREPARE)
  else $error("directed or drain done outside the build start");

  // A build starts only into a free buffer
  logic chosen_free_r;

  always_ff @(posedge i_clk) begin
    chosen_free_r <= i_buffer_free[start_buffer];
  end

  assert property (o_build_start |-> chosen_free_r)
  else $error("build started into a buffer that is not free");

  // The build keeps to its bound. The drain adds two cycles a waiting report,
  // so the check allows for a full report FIFO of the largest build.
  localparam int BUILD_BOUND = 24 * NUM_ALLOC + 512 + 2 * (2 * MAX_RECORDS + 64);

  assert property (busy |-> 32'(cycles_r) <= BUILD_BOUND)
  else $error("build over %0d cycles", BUILD_BOUND);

  // Hold covers the build start up to the end of pass 1
  assert property (o_build_start |-> o_hold)
  else $error("hold low at build start");

  assert property (state_r == ST_SURPLUS || state_r == ST_LAYOUT |-> !o_hold)
  else $error("hold high after pass 1");
`endif

endmodule
