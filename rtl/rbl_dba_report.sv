// Report intake. Every report the FIFO has room for is taken, one a cycle, and
// its window verdict is formed at once from the map numbers of that cycle and
// stored with it. The FIFO is emptied one report every two cycles: a slot B
// pop, a slot B snapshot read two cycles later and the report table write in
// the next slot B, or a stale count. At build start we apply exactly the
// reports already queued and then stop until the hold ends.
module rbl_dba_report
  import rbl_dba_pkg::*;
#(
    parameter int NUM_ALLOC   = 256,
    parameter int MAP_RECORDS = 256,
    parameter int ALLOC_W     = $clog2(NUM_ALLOC),
    parameter int SNAP_ADDR_W = ALLOC_W + SNAP_SLOT_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_slot,
    input logic i_init_done,

    // Report port
    input  logic               i_report_valid,
    output logic               o_report_ready,
    input  logic [ENTRY_W-1:0] i_report_entry,
    input  logic [  SEQ_W-1:0] i_report_seq,
    input  logic [  OCC_W-1:0] i_report_occupancy,

    // Map numbers for a report taken in this cycle
    input logic [SEQ_W-1:0] i_next_map,
    input logic [      3:0] i_builds_seen,

    // Build
    input  logic i_build_start,
    input  logic i_hold,
    output logic o_drain_done,

    // Snapshot read, slot B
    output logic                        o_snap_rd_en,
    output logic      [SNAP_ADDR_W-1:0] o_snap_rd_addr,
    input  snapshot_t                   i_snap_rd_data,

    // Report table write, slot B
    output logic                  o_rep_wr_en,
    output logic    [ALLOC_W-1:0] o_rep_wr_addr,
    output report_t               o_rep_wr_data,

    // Events
    output logic o_applied,
    output logic o_stale
);

  localparam int FIFO_DEPTH = 2 * MAP_RECORDS + 64;
  localparam int FIFO_ADDR_W = $clog2(FIFO_DEPTH);
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam logic [FIFO_ADDR_W-1:0] FIFO_LAST = FIFO_ADDR_W'(FIFO_DEPTH - 1);
  localparam logic [FIFO_COUNT_W-1:0] FIFO_FULL = FIFO_COUNT_W'(FIFO_DEPTH);
  localparam logic [OCC_W-1:0] OCC_LIMIT = OCC_W'(OCC_CLAMP);

  typedef struct packed {
    logic               in_window;
    logic [ALLOC_W-1:0] entry;
    logic [SEQ_W-1:0]   seq;
    logic [OCC_W-1:0]   occupancy;
  } queued_t;

  localparam int QUEUED_W = $bits(queued_t);

  // ------------------------------------------------------------------------
  // Intake

  logic fifo_full_r;
  logic push;
  logic entry_in_range;
  logic [SEQ_W-1:0] distance;
  logic in_window;
  queued_t queued_in;

  assign o_report_ready = i_rst_n && i_init_done && !fifo_full_r;
  assign push = i_report_valid && o_report_ready;

  if (ALLOC_W < ENTRY_W) begin : g_entry_check
    assign entry_in_range = i_report_entry[ENTRY_W-1:ALLOC_W] == '0;
  end else begin : g_entry_full
    assign entry_in_range = 1'b1;
  end

  // The window check is a short subtract and compares on values that are
  // registered in the frame unit
  assign distance = i_next_map - i_report_seq;
  assign in_window = entry_in_range
      && distance >= SEQ_W'(WINDOW_MIN)
      && distance <= SEQ_W'(WINDOW_MAX)
      && distance <= SEQ_W'(i_builds_seen);

  assign queued_in = '{
          in_window: in_window,
          entry: i_report_entry[ALLOC_W-1:0],
          seq: i_report_seq,
          occupancy: (i_report_occupancy > OCC_LIMIT) ? OCC_LIMIT : i_report_occupancy
      };

  // ------------------------------------------------------------------------
  // FIFO

  logic [FIFO_ADDR_W-1:0] wr_ptr_r;
  logic [FIFO_ADDR_W-1:0] rd_ptr_r;
  logic [FIFO_COUNT_W-1:0] count_r;
  logic [FIFO_COUNT_W-1:0] count_next;
  logic pop;
  logic [QUEUED_W-1:0] fifo_rd_data;

  // Pops in slot B only, none in the build start cycle, and during the hold
  // only the reports that were queued at build start
  logic [FIFO_COUNT_W-1:0] drain_pops_r;
  logic draining_r;

  assign pop = i_slot && count_r != '0 && !i_build_start && (!i_hold || drain_pops_r != '0);

  assign count_next = count_r + FIFO_COUNT_W'(push) - FIFO_COUNT_W'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r <= '0;
      fifo_full_r <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_r <= (wr_ptr_r == FIFO_LAST) ? '0 : wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= (rd_ptr_r == FIFO_LAST) ? '0 : rd_ptr_r + 1'b1;
      end
      count_r <= count_next;
      fifo_full_r <= count_next == FIFO_FULL;
    end
  end

  rbl_dba_ram_1r1w #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(QUEUED_W)
  ) u_fifo_ram (
      .i_clk    (i_clk),
      .i_wr_en  (push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(queued_in),
      .i_rd_en  (pop),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(fifo_rd_data)
  );

  // ------------------------------------------------------------------------
  // Snapshot lookup and report write

  // One valid bit per cycle after the pop: FIFO data, snapshot read, snapshot
  // data, table write
  logic fifo_data_valid_r;
  logic lookup_valid_r;
  logic snap_wait_r;
  logic write_valid_r;
  queued_t lookup_r;
  queued_t write_r;
  snapshot_t snap_r;
  logic pipe_empty;
  logic apply;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_data_valid_r <= 1'b0;
      lookup_valid_r <= 1'b0;
      snap_wait_r <= 1'b0;
      write_valid_r <= 1'b0;
    end else begin
      fifo_data_valid_r <= pop;
      lookup_valid_r <= fifo_data_valid_r;
      snap_wait_r <= lookup_valid_r;
      write_valid_r <= snap_wait_r;
    end
  end

  // The lookup register holds a report for two cycles, until its snapshot
  // data arrives, and only then takes the next FIFO word
  always_ff @(posedge i_clk) begin
    if (fifo_data_valid_r) begin
      lookup_r <= fifo_rd_data;
    end
    if (snap_wait_r) begin
      write_r <= lookup_r;
      snap_r  <= i_snap_rd_data;
    end
  end

  assign o_snap_rd_en = lookup_valid_r && lookup_r.in_window;
  assign o_snap_rd_addr = o_snap_rd_en ? {lookup_r.entry, lookup_r.seq[SNAP_SLOT_W-1:0]} : '0;

  assign apply = write_valid_r && write_r.in_window && snap_r.valid && snap_r.tag == write_r.seq;

  assign o_rep_wr_en = apply;
  assign o_rep_wr_addr = apply ? write_r.entry : '0;
  assign o_rep_wr_data = apply ?
      '{valid: 1'b1, occupancy: write_r.occupancy, grant_ref: snap_r.grant_count}
      : '0;

  assign o_applied = apply;
  assign o_stale = write_valid_r && !apply;

  assign pipe_empty = !fifo_data_valid_r && !lookup_valid_r && !snap_wait_r && !write_valid_r;

  // ------------------------------------------------------------------------
  // Drain at build start

  assign o_drain_done = draining_r && drain_pops_r == '0 && pipe_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      draining_r   <= 1'b0;
      drain_pops_r <= '0;
    end else if (i_build_start) begin
      draining_r   <= 1'b1;
      drain_pops_r <= count_r;
    end else begin
      if (o_drain_done) begin
        draining_r <= 1'b0;
      end
      if (pop && drain_pops_r != '0) begin
        drain_pops_r <= drain_pops_r - 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions

  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Reports taken and reports ended (applied or stale), counted at the ports
  logic [31:0] taken_total_r;
  logic [31:0] ended_total_r;
  logic [31:0] drain_mark_r;
  logic [31:0] in_flight;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_total_r <= '0;
      ended_total_r <= '0;
      drain_mark_r  <= '0;
    end else begin
      taken_total_r <= taken_total_r + 32'(i_report_valid && o_report_ready);
      ended_total_r <= ended_total_r + 32'(o_applied) + 32'(o_stale);
      if (i_build_start) begin
        drain_mark_r <= taken_total_r;
      end
    end
  end

  assign in_flight = 32'(count_r) + 32'(fifo_data_valid_r) + 32'(lookup_valid_r)
      + 32'(snap_wait_r) + 32'(write_valid_r);

  a_ready_low_in_reset :
  assert property (disable iff (1'b0) !i_rst_n |-> !o_report_ready)
  else $error("report port ready in reset");

  a_ready_only_full :
  assert property (i_init_done && !o_report_ready |-> count_r == FIFO_FULL)
  else $error("report port not ready with room in the FIFO");

  // FIFO handshakes
  a_no_push_full :
  assert property (push |-> count_r < FIFO_FULL)
  else $error("report FIFO written while full");

  a_no_pop_empty :
  assert property (pop |-> count_r != '0)
  else $error("report FIFO read while empty");

  a_pointers :
  assert property ((32'(wr_ptr_r) + FIFO_DEPTH - 32'(rd_ptr_r)) % FIFO_DEPTH
      == 32'(count_r) % FIFO_DEPTH && count_r <= FIFO_FULL)
  else $error("report FIFO pointers disagree with its count");

  // Nothing lost or duplicated
  a_conservation :
  assert property (taken_total_r == ended_total_r + in_flight)
  else $error("reports taken differ from reports ended plus reports held");

  // Slots and the hold
  a_slot_b :
  assert property (pop || o_snap_rd_en || o_rep_wr_en |-> i_slot)
  else $error("report unit request outside slot B");

  a_hold :
  assert property (i_hold && (o_applied || o_stale) |-> draining_r || i_build_start)
  else $error("report applied during the hold after the drain");

  // The drain ends with exactly the reports taken before build start
  a_drain_complete :
  assert property (o_drain_done |-> ended_total_r == drain_mark_r)
  else $error("drain ended with %0d of %0d reports", ended_total_r, drain_mark_r);

  a_one_outcome :
  assert property (!(o_applied && o_stale))
  else $error("report applied and stale at once");

  // Requests are zero when not enabled, because the top merges them by OR
  a_snap_rd_zero :
  assert property (!o_snap_rd_en |-> o_snap_rd_addr == '0)
  else $error("snapshot read address without enable");

  a_rep_wr_zero :
  assert property (!o_rep_wr_en |-> o_rep_wr_addr == '0 && o_rep_wr_data == '0)
  else $error("report write request without enable");

  // The source holds an offered report until it is taken
  a_report_held :
  assert property (i_report_valid && !o_report_ready |=> i_report_valid && $stable(
      i_report_entry
  ) && $stable(
      i_report_seq
  ) && $stable(
      i_report_occupancy
  ))
  else $error("report changed before it was taken");

  // Order. A copy of every report taken goes into a queue of our own, and each
  // report that ends must be the oldest one in it.
  localparam int SHADOW_DEPTH = FIFO_DEPTH + 4;

  queued_t shadow_r[SHADOW_DEPTH];
  int unsigned shadow_head_r;
  int unsigned shadow_tail_r;
  queued_t shadow_front;

  assign shadow_front = shadow_r[shadow_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_head_r <= 0;
      shadow_tail_r <= 0;
    end else begin
      if (push) begin
        shadow_r[shadow_tail_r] <= queued_in;
        shadow_tail_r <= (shadow_tail_r + 1) % SHADOW_DEPTH;
      end
      if (write_valid_r) begin
        shadow_head_r <= (shadow_head_r + 1) % SHADOW_DEPTH;
      end
    end
  end

  a_order :
  assert property (write_valid_r |-> shadow_head_r != shadow_tail_r && write_r == shadow_front)
  else $error("report for entry %0d ended out of order", write_r.entry);

  a_window_stale :
  assert property (write_valid_r && !write_r.in_window |-> !apply)
  else $error("report outside the window applied");
`endif

endmodule
