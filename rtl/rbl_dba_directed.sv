// Directed-request queue and the directed step of a build. Requests wait in an
// 8-entry queue of flops. At build start we go through the requests that were
// queued by the frame start, in order, each in four cycles (head, cost, fit
// check, take), until one does not fit or none is left. A request that would
// not fit even an empty frame is dropped on the way. Every allocation taken
// is written into the build's map buffer at the next record address.
module rbl_dba_directed
  import rbl_dba_pkg::*;
#(
    parameter int MAP_RECORDS = 256,
    parameter int REC_ADDR_W  = $clog2(MAP_RECORDS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Request port
    input  logic      i_directed_valid,
    output logic      o_directed_ready,
    input  directed_t i_directed,

    // Build
    input  logic                     i_build_start,
    // Every field but the DBRu words is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  build_cfg_t               i_build_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     o_done,
    output logic                     o_placed,
    output logic                     o_dropped,
    output logic       [ WORD_W-1:0] o_cursor,
    output logic       [ WORD_W-1:0] o_free,
    output logic       [COUNT_W-1:0] o_records,

    // Records into the map buffer
    output logic                     o_rec_wr_en,
    output logic    [REC_ADDR_W-1:0] o_rec_wr_addr,
    output record_t                  o_rec_wr_data
);

  localparam int PTR_W = $clog2(DIRECTED_DEPTH);
  localparam int QCOUNT_W = $clog2(DIRECTED_DEPTH + 1);
  localparam int LEAD_W = OVERHEAD_W + 1;
  localparam int COST_W = WORD_W + 1;
  localparam logic [QCOUNT_W-1:0] QUEUE_FULL = QCOUNT_W'(DIRECTED_DEPTH);
  localparam logic [COUNT_W-1:0] RECORDS_MAX = COUNT_W'(MAP_RECORDS);
  localparam logic [WORD_W-1:0] SIZE_MAX = WORD_W'(GRANT_MAX);

  // ------------------------------------------------------------------------
  // Queue

  directed_t [DIRECTED_DEPTH-1:0] queue_r;
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] tail_r;
  logic [QCOUNT_W-1:0] count_r;
  logic [QCOUNT_W-1:0] count_next;
  logic full_r;
  logic push;
  logic pop;

  assign o_directed_ready = i_rst_n && i_init_done && !full_r;
  assign push = i_directed_valid && o_directed_ready;
  assign count_next = count_r + QCOUNT_W'(push) - QCOUNT_W'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
      full_r  <= 1'b0;
    end else begin
      if (push) begin
        tail_r <= tail_r + 1'b1;
      end
      if (pop) begin
        head_r <= head_r + 1'b1;
      end
      count_r <= count_next;
      full_r  <= count_next == QUEUE_FULL;
    end
  end

  // The tail slot is free whenever the queue is not full, so it takes the
  // port's data in every such cycle and only a transfer moves the tail. That
  // keeps the valid input off the enables of the queue flops.
  always_ff @(posedge i_clk) begin
    if (!full_r) begin
      queue_r[tail_r] <= i_directed;
    end
  end

  // ------------------------------------------------------------------------
  // Directed step

  typedef enum logic [2:0] {
    STEP_IDLE,
    STEP_HEAD,
    STEP_COST,
    STEP_CHECK,
    STEP_FIT,
    STEP_DONE
  } step_e;

  step_e step_r;
  logic [QCOUNT_W-1:0] take_left_r;
  logic [WORD_W-1:0] cursor_r;
  logic [WORD_W-1:0] free_r;
  logic [COUNT_W-1:0] records_r;

  // Head request with its record size and lead, then its cost
  directed_t head_req_r;
  logic [GRANT_W-1:0] size_r;
  logic [OVERHEAD_W-1:0] overhead_r;
  logic [LEAD_W-1:0] lead_r;
  logic [COST_W-1:0] cost_r;
  logic never_fits_r;
  logic fits_r;
  logic quiet;

  assign quiet = head_req_r.kind == DIRECTED_QUIET;
  assign pop   = step_r == STEP_FIT && (never_fits_r || fits_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= STEP_IDLE;
      take_left_r <= '0;
      cursor_r <= '0;
      free_r <= '0;
      records_r <= '0;
    end else begin
      unique case (step_r)
        STEP_IDLE: begin
          if (i_build_start) begin
            step_r <= STEP_HEAD;
            take_left_r <= count_r;
            cursor_r <= '0;
            free_r <= i_build_cfg.frame_words;
            records_r <= '0;
          end
        end
        STEP_HEAD: begin
          step_r <= take_left_r == '0 ? STEP_DONE : STEP_COST;
        end
        STEP_COST: begin
          step_r <= STEP_CHECK;
        end
        STEP_CHECK: begin
          step_r <= STEP_FIT;
        end
        STEP_FIT: begin
          if (never_fits_r) begin
            step_r <= STEP_HEAD;
            take_left_r <= take_left_r - 1'b1;
          end else if (fits_r) begin
            step_r <= STEP_HEAD;
            take_left_r <= take_left_r - 1'b1;
            cursor_r <= cursor_r + WORD_W'(cost_r);
            free_r <= free_r - WORD_W'(cost_r);
            records_r <= records_r + COUNT_W'(!quiet);
          end else begin
            step_r <= STEP_DONE;
          end
        end
        STEP_DONE: begin
          step_r <= STEP_IDLE;
        end
      endcase
    end
  end

  // An allocation's record follows the burst overhead and, with its PLOAMu
  // flag, the PLOAMu words. It needs a record as well as room.
  always_ff @(posedge i_clk) begin
    if (step_r == STEP_HEAD) begin
      head_req_r <= queue_r[head_r];
      size_r <= queue_r[head_r].words > SIZE_MAX ? GRANT_W'(GRANT_MAX)
          : queue_r[head_r].words[GRANT_W-1:0];
      overhead_r <= i_build_cfg.overhead[queue_r[head_r].profile];
    end
    if (step_r == STEP_COST) begin
      lead_r <= LEAD_W'(overhead_r) + (head_req_r.ploamu ? LEAD_W'(i_build_cfg.ploamu_words) : '0);
      cost_r <= quiet ? COST_W'(head_req_r.words)
          : COST_W'(overhead_r) + COST_W'(size_r)
          + (head_req_r.ploamu ? COST_W'(i_build_cfg.ploamu_words) : '0);
    end
    if (step_r == STEP_CHECK) begin
      never_fits_r <= cost_r > COST_W'(i_build_cfg.frame_words);
      fits_r <= COST_W'(free_r) >= cost_r && (quiet || records_r < RECORDS_MAX);
    end
  end

  // Record write, registered one cycle after the take. The record is formed
  // in every fit cycle, so the fit decision only drives the enable.
  logic take;
  logic rec_wr_en_r;
  logic [REC_ADDR_W-1:0] rec_wr_addr_r;
  record_t rec_wr_data_r;
  logic placed_r;
  logic dropped_r;

  assign take = pop && !never_fits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_wr_en_r <= 1'b0;
      placed_r <= 1'b0;
      dropped_r <= 1'b0;
    end else begin
      rec_wr_en_r <= take && !quiet;
      placed_r <= take;
      dropped_r <= pop && never_fits_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_r == STEP_FIT) begin
      rec_wr_addr_r <= REC_ADDR_W'(records_r);
      rec_wr_data_r <= '{
          alloc_id: head_req_r.alloc_id,
          start: cursor_r + WORD_W'(lead_r),
          size: size_r,
          dbru: head_req_r.dbru,
          ploamu: head_req_r.ploamu,
          fwi: head_req_r.fwi,
          profile: head_req_r.profile
      };
    end
  end

  assign o_rec_wr_en = rec_wr_en_r;
  assign o_rec_wr_addr = rec_wr_en_r ? rec_wr_addr_r : '0;
  assign o_rec_wr_data = rec_wr_en_r ? rec_wr_data_r : '0;
  assign o_placed = placed_r;
  assign o_dropped = dropped_r;

  // The last record write lands in the STEP_DONE cycle, before the pulse
  assign o_done = step_r == STEP_DONE;
  assign o_cursor = cursor_r;
  assign o_free = free_r;
  assign o_records = records_r;

`ifndef SYNTHESIS
  // Assertions

  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Ready
  a_ready_low_in_reset :
  assert property (disable iff (1'b0) !i_rst_n |-> !o_directed_ready)
  else $error("directed port ready in reset");

  a_ready_only_full :
  assert property (i_init_done && !o_directed_ready |-> count_r == QUEUE_FULL)
  else $error("directed port not ready with room in the queue");

  // Queue handshakes
  a_no_push_full :
  assert property (push |-> count_r != QUEUE_FULL)
  else $error("directed queue written while full");

  a_no_pop_empty :
  assert property (pop |-> count_r != '0 && take_left_r != '0)
  else $error("directed request taken that was not queued at build start");

  a_one_outcome :
  assert property (!(o_placed && o_dropped))
  else $error("directed request placed and dropped at once");

  logic [PTR_W-1:0] queue_span;

  assign queue_span = tail_r - head_r;

  a_pointers :
  assert property (32'(count_r) <= DIRECTED_DEPTH
      && 32'(queue_span) == 32'(count_r) % DIRECTED_DEPTH)
  else $error("directed queue pointers disagree with its count");

  // Capacity and records
  a_cursor :
  assert property (32'(cursor_r) + 32'(free_r) == 32'(i_build_cfg.frame_words)
      || step_r == STEP_IDLE)
  else $error("directed cursor and free capacity disagree");

  a_records :
  assert property (records_r <= RECORDS_MAX)
  else $error("directed records past MAP_RECORDS");

  a_one_step :
  assert property (i_build_start |-> step_r == STEP_IDLE)
  else $error("build start during the directed step");

  a_zero_when_idle :
  assert property (!o_rec_wr_en |-> o_rec_wr_addr == '0 && o_rec_wr_data == '0)
  else $error("record write request without enable");

  // Order. A copy of every request taken goes into a queue of our own. Each
  // request that leaves is the oldest one in it, leaves exactly once, was
  // queued before its step began, and, when placed as an allocation, writes
  // one record with its own fields.
  directed_t shadow_r[DIRECTED_DEPTH+1];
  int unsigned shadow_head_r;
  int unsigned shadow_tail_r;
  int unsigned shadow_count_r;
  int unsigned eligible_r;
  logic left;
  logic left_quiet;
  logic [GRANT_W-1:0] left_size;

  assign left = o_placed || o_dropped;
  assign left_quiet = shadow_r[shadow_head_r].kind == DIRECTED_QUIET;
  assign left_size = shadow_r[shadow_head_r].words > SIZE_MAX ? GRANT_W'(GRANT_MAX)
      : shadow_r[shadow_head_r].words[GRANT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_head_r <= 0;
      shadow_tail_r <= 0;
      shadow_count_r <= 0;
      eligible_r <= 0;
    end else begin
      if (push) begin
        shadow_r[shadow_tail_r] <= i_directed;
        shadow_tail_r <= (shadow_tail_r + 1) % (DIRECTED_DEPTH + 1);
      end
      if (left) begin
        shadow_head_r <= (shadow_head_r + 1) % (DIRECTED_DEPTH + 1);
      end
      shadow_count_r <= shadow_count_r + 32'(push) - 32'(left);
      if (i_build_start) begin
        eligible_r <= shadow_count_r - 32'(left);
      end else if (left) begin
        eligible_r <= eligible_r - 1;
      end
    end
  end

  a_leaves_in_order :
  assert property (left |-> shadow_count_r != 0 && head_req_r == shadow_r[shadow_head_r])
  else $error("directed request left out of order");

  a_leaves_queued_before_step :
  assert property (left |-> eligible_r != 0 && step_r != STEP_IDLE)
  else $error("directed request taken that was queued after its build start");

  a_record_of_placed :
  assert property (o_rec_wr_en == (o_placed && !left_quiet))
  else $error("record write without a placed allocation");

  a_record_fields :
  assert property (o_rec_wr_en |-> o_rec_wr_data.alloc_id == shadow_r[shadow_head_r].alloc_id
      && o_rec_wr_data.size == left_size && o_rec_wr_data.dbru == shadow_r[shadow_head_r].dbru
      && o_rec_wr_data.ploamu == shadow_r[shadow_head_r].ploamu
      && o_rec_wr_data.fwi == shadow_r[shadow_head_r].fwi
      && o_rec_wr_data.profile == shadow_r[shadow_head_r].profile)
  else $error("directed record differs from its request");

  a_held :
  assert property (shadow_count_r == 32'(count_r) + 32'(left))
  else $error("directed requests taken differ from requests left plus queued");
`endif

endmodule
