// Grant look-ahead and transmit scheduler.
// An accepted record spends one cycle in a check stage (order, past start,
// lead), then waits in a FIFO behind a head register, or is reported missed at
// once. The head is decided in the cycle before its start from the transmitter
// state, and a served record then holds the burst flag until its end. We compare
// stored times only against registered offsets of the local time, so no path
// carries more than one 32-bit add or compare.
module rbl_psm_grant_sched
  import rbl_psm_pkg::*;
#(
    parameter int GRANT_DEPTH = 16,
    parameter logic [TIME_W-1:0] LOCAL_TIME_START = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Only GUARD, WARMUP and GAP of the shared configuration are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input psm_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Grant records
    input  logic   i_grant_valid,
    output logic   o_grant_ready,
    input  grant_t i_grant,

    // Miss reports
    output logic                     o_miss_valid,
    output logic         [TAG_W-1:0] o_miss_tag,
    output miss_reason_e             o_miss_reason,

    // Time and transmitter state
    input logic [TIME_W-1:0] i_local_time,
    input logic              i_tx_allowed,
    input logic              i_tx_ready,
    input logic              i_rx_sync,

    // To the engine and sequencer
    output logic o_forced,
    output logic o_tx_demand,
    output logic o_burst,
    output logic o_hold,
    output logic o_ev_served,
    output logic o_ev_miss
);

  localparam logic [TIME_W-1:0] TIME_ONE = 1;
  localparam logic [TIME_W-1:0] TIME_TWO = 2;
  localparam logic [TIME_W-1:0] TIME_THREE = 3;
  localparam logic [TIME_W-1:0] TIME_FOUR = 4;

  localparam int QUEUE_DEPTH = GRANT_DEPTH - 1;
  localparam int QUEUE_ADDR_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int MISS_DEPTH = GRANT_DEPTH;
  localparam int MISS_ADDR_W = $clog2(MISS_DEPTH);
  localparam int COUNT_W = $clog2(GRANT_DEPTH + 1);
  localparam int OFFSET_W = CYC_W + 2;

  // Offsets of the local time at reset, matching the register reset values
  localparam logic [OFFSET_W-1:0] RST_TURN_ON_OFFSET = OFFSET_W'(RST_GUARD) + OFFSET_W'(RST_WARMUP);

  typedef struct packed {
    logic [TIME_W-1:0] start;
    logic [TIME_W-1:0] burst_end;
    logic [TIME_W-1:0] turn_on;
    logic [TAG_W-1:0]  tag;
  } record_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    miss_reason_e     reason;
  } miss_t;

  localparam int RECORD_W = $bits(record_t);
  localparam int MISS_W = $bits(miss_t);

  // Modular time order: a is before b when b - a, read as signed, is positive.
  // The inequality is written out so that it runs beside the subtraction.
  function automatic logic time_before(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] diff;
    diff = b - a;
    return !diff[TIME_W-1] && (a != b);
  endfunction

  function automatic logic [QUEUE_ADDR_W-1:0] queue_step(input logic [QUEUE_ADDR_W-1:0] ptr);
    return (ptr == QUEUE_ADDR_W'(QUEUE_DEPTH - 1)) ? '0 : ptr + QUEUE_ADDR_W'(1);
  endfunction

  function automatic logic [MISS_ADDR_W-1:0] miss_step(input logic [MISS_ADDR_W-1:0] ptr);
    return (ptr == MISS_ADDR_W'(MISS_DEPTH - 1)) ? '0 : ptr + MISS_ADDR_W'(1);
  endfunction

  // Configuration offsets
  // Every check-stage rule takes GUARD and WARMUP as they stood two cycles
  // before the acceptance, because the gap window needs the turn-on window
  // a cycle ahead. A write then never splits one record's view of them.
  logic [OFFSET_W-1:0] turn_on_offset_r;
  logic [OFFSET_W-1:0] turn_on_offset_late_r;
  logic [CYC_W-1:0] warmup_r;
  logic [CYC_W-1:0] warmup_late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_on_offset_r <= RST_TURN_ON_OFFSET;
      turn_on_offset_late_r <= RST_TURN_ON_OFFSET;
      warmup_r <= RST_WARMUP;
      warmup_late_r <= RST_WARMUP;
    end else begin
      turn_on_offset_r <= OFFSET_W'(i_cfg.guard) + OFFSET_W'(i_cfg.warmup);
      turn_on_offset_late_r <= turn_on_offset_r;
      warmup_r <= i_cfg.warmup;
      warmup_late_r <= warmup_r;
    end
  end

  // Each register below holds the local time of the current cycle plus a
  // fixed offset. That holds only because the local time starts at a known
  // value after reset and counts up by one, which the assertions check. The
  // limits take the local time plus 2 or 3 from time_after_next_r and
  // time_third_r, so their offsets carry no constant.
  logic [TIME_W-1:0] time_last_r;
  logic [TIME_W-1:0] time_next_r;
  logic [TIME_W-1:0] time_after_next_r;
  logic [TIME_W-1:0] time_third_r;
  logic [TIME_W-1:0] lead_limit_r;
  logic [TIME_W-1:0] window_ahead_r;
  logic [TIME_W-1:0] window_limit_r;
  logic [TIME_W-1:0] gap_limit_r;
  logic [TIME_W-1:0] gap_window_limit_r;

  // The gap limits add GAP straight from the register block, where it is a
  // flop, so a write reaches the demand decision in the cycle after it lands.
  // The turn-on window is formed a cycle ahead in window_ahead_r to keep the
  // gap window a single add.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_last_r <= LOCAL_TIME_START - TIME_ONE;
      time_next_r <= LOCAL_TIME_START + TIME_ONE;
      time_after_next_r <= LOCAL_TIME_START + TIME_TWO;
      time_third_r <= LOCAL_TIME_START + TIME_THREE;
      lead_limit_r <= LOCAL_TIME_START + TIME_W'(RST_WARMUP) - TIME_ONE;
      window_ahead_r <= LOCAL_TIME_START + TIME_W'(RST_TURN_ON_OFFSET) + TIME_TWO;
      window_limit_r <= LOCAL_TIME_START + TIME_W'(RST_TURN_ON_OFFSET) + TIME_ONE;
      gap_limit_r <= LOCAL_TIME_START + TIME_W'(RST_GAP) + TIME_ONE;
      gap_window_limit_r <= LOCAL_TIME_START + TIME_W'(RST_GAP) + TIME_W'(RST_TURN_ON_OFFSET)
          + TIME_ONE;
    end else begin
      time_last_r <= i_local_time;
      time_next_r <= i_local_time + TIME_TWO;
      time_after_next_r <= i_local_time + TIME_THREE;
      time_third_r <= i_local_time + TIME_FOUR;
      lead_limit_r <= i_local_time + TIME_W'(warmup_late_r);
      window_ahead_r <= time_third_r + TIME_W'(turn_on_offset_r);
      window_limit_r <= window_ahead_r;
      gap_limit_r <= time_after_next_r + TIME_W'(i_cfg.gap);
      gap_window_limit_r <= window_ahead_r + TIME_W'(i_cfg.gap);
    end
  end

  // Acceptance
  logic full_r;
  logic accept;

  assign o_grant_ready = i_rst_n && !full_r;
  assign accept = i_grant_valid && o_grant_ready;

  // Forced-wake flag, once per offered record
  logic offer_waiting_r;
  logic forced_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_waiting_r <= 1'b0;
      forced_r <= 1'b0;
    end else begin
      offer_waiting_r <= i_grant_valid && !o_grant_ready;
      forced_r <= i_grant_valid && i_grant.forced && !offer_waiting_r;
    end
  end

  // Check stage
  logic check_valid_r;
  logic [TIME_W-1:0] check_start_r;
  logic [SIZE_W-1:0] check_size_r;
  logic [TAG_W-1:0] check_tag_r;
  logic check_tx_ready_r;
  logic [OFFSET_W-1:0] check_offset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= 1'b0;
    end else begin
      check_valid_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      check_start_r <= i_grant.start;
      check_size_r <= i_grant.size;
      check_tag_r <= i_grant.tag;
      check_tx_ready_r <= i_tx_ready;
      check_offset_r <= turn_on_offset_late_r;
    end
  end

  // Ends of the record accepted before this one and of the last queued one.
  // Checking the queued end as well keeps every queued record in start order
  // when the record just before it was itself missed at acceptance.
  logic [TIME_W-1:0] previous_end_r;
  logic previous_live_r;
  logic previous_fresh_r;
  logic previous_future_r;
  logic previous_far_r;
  logic [TIME_W-1:0] previous_age;
  logic previous_band;
  logic previous_far_kept;
  logic previous_far;
  logic previous_stale;
  logic [TIME_W-1:0] queued_end_r;
  logic queued_live_r;
  logic queued_fresh_r;
  logic queued_far_r;
  logic [TIME_W-1:0] queued_age;
  logic queued_band;
  logic queued_far_kept;
  logic queued_far;
  logic queued_stale;

  // Stored end ages
  // The age is taken at the acceptance of the record now checked, less one
  // (time_last_r plus the complement of the end), and an end is forgotten once
  // it is more than 2^30. The difference alone cannot tell an end lying over
  // 2^31 cycles ahead from one long past, so each end keeps a far flag. In the
  // cycle after an end is stored the flag comes from its own record: the end
  // of a record whose start was after its acceptance can only be ahead. A far
  // end lies 2^31 or more cycles ahead, and every start counts as before it.
  assign previous_age = time_last_r + ~previous_end_r;
  assign previous_band = !previous_age[TIME_W-1] && previous_age[TIME_W-2];
  assign previous_far_kept = previous_fresh_r ? previous_future_r : previous_far_r;
  assign previous_far = previous_far_kept && previous_band;
  // A past record can leave an end aged up to 2^31 at once, just over the band
  assign previous_stale = !previous_far_kept && (previous_band
      || (previous_fresh_r && previous_age[TIME_W-1] && !previous_age[TIME_W-2]));

  assign queued_age = time_last_r + ~queued_end_r;
  assign queued_band = !queued_age[TIME_W-1] && queued_age[TIME_W-2];
  assign queued_far_kept = queued_fresh_r || queued_far_r;
  assign queued_far = queued_far_kept && queued_band;
  assign queued_stale = !queued_far_kept && queued_band;

  // Checks, all against the local time of the acceptance cycle
  logic [TIME_W-1:0] check_end;
  logic [TIME_W-1:0] check_turn_on;
  logic start_before_previous;
  logic start_before_queued;
  logic check_before_previous;
  logic check_before_queued;
  logic check_order;
  logic [TIME_W-1:0] start_age;
  logic check_past;
  logic check_lead;
  logic check_miss;
  logic check_live;
  miss_reason_e check_reason;
  logic check_due;
  logic check_due_next;
  logic check_window;
  logic check_near;
  logic check_end_after;
  record_t check_record;

  assign check_end = check_start_r + TIME_W'(check_size_r);
  assign check_turn_on = check_start_r - TIME_W'(check_offset_r);

  assign start_before_previous = time_before(check_start_r, previous_end_r);
  assign start_before_queued = time_before(check_start_r, queued_end_r);
  assign check_before_previous = previous_live_r && !previous_stale
      && (previous_far || start_before_previous);
  assign check_before_queued = queued_live_r && !queued_stale && (queued_far || start_before_queued);
  assign check_order = check_before_previous || check_before_queued;
  // The local time minus the start, taken from time_next_r rather than from the
  // local time port, which is far away and heavily loaded. time_next_r plus
  // the complement of the start is that difference without a carry in.
  assign start_age = time_next_r + ~check_start_r;
  assign check_past = !time_before(time_last_r, check_start_r);
  assign check_lead = time_before(check_start_r, lead_limit_r) && !check_tx_ready_r;
  assign check_miss = check_order || check_past || check_lead;
  assign check_live = check_valid_r && !check_miss;

  always_comb begin
    if (check_order) begin
      check_reason = MISS_ORDER;
    end else if (check_past) begin
      check_reason = MISS_PAST;
    end else begin
      check_reason = MISS_LEAD;
    end
  end

  // A record that passes has its start at the current or the next local time
  // when it is due, so its burst outlasts the next cycle on size alone.
  assign check_due = !time_before(time_next_r, check_start_r);
  assign check_due_next = !time_before(time_after_next_r, check_start_r);
  assign check_window = !time_before(window_limit_r, check_start_r);
  assign check_near = !time_before(gap_window_limit_r, check_start_r);
  assign check_end_after = (start_age == '0) ? (check_size_r > SIZE_W'(1)) : (check_size_r != '0);

  assign check_record = '{
          start: check_start_r,
          burst_end: check_end,
          turn_on: check_turn_on,
          tag: check_tag_r
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      previous_live_r <= 1'b0;
      previous_fresh_r <= 1'b0;
      previous_future_r <= 1'b0;
      previous_far_r <= 1'b0;
    end else begin
      previous_fresh_r <= check_valid_r;
      previous_far_r   <= previous_far;
      if (check_valid_r) begin
        previous_live_r   <= 1'b1;
        previous_future_r <= !check_past;
      end else if (previous_stale) begin
        previous_live_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (check_valid_r) begin
      previous_end_r <= check_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_live_r  <= 1'b0;
      queued_fresh_r <= 1'b0;
      queued_far_r   <= 1'b0;
    end else begin
      queued_fresh_r <= check_live;
      queued_far_r   <= queued_far;
      if (check_live) begin
        queued_live_r <= 1'b1;
      end else if (queued_stale) begin
        queued_live_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (check_live) begin
      queued_end_r <= check_end;
    end
  end

  // Head record
  logic head_valid_r;
  logic head_due_r;
  record_t head_r;
  logic head_window;
  logic head_near;
  logic head_due_next;
  logic head_end_after;

  assign head_window = !time_before(time_next_r, head_r.turn_on);
  assign head_near = !time_before(gap_limit_r, head_r.turn_on);
  assign head_due_next = !time_before(time_after_next_r, head_r.start);
  assign head_end_after = time_before(time_next_r, head_r.burst_end);

  // Record FIFO behind the head
  logic [QUEUE_ADDR_W-1:0] queue_wr_ptr_r;
  logic [QUEUE_ADDR_W-1:0] queue_rd_ptr_r;
  logic [QUEUE_COUNT_W-1:0] queue_count_r;
  logic queue_empty;
  logic queue_write;
  logic queue_push;
  logic queue_pop;
  record_t queue_rd_data;
  logic queue_window;
  logic queue_near;
  logic queue_due_next;

  assign queue_empty = queue_count_r == '0;
  assign queue_window = !time_before(time_next_r, queue_rd_data.turn_on);
  assign queue_near = !time_before(gap_limit_r, queue_rd_data.turn_on);
  assign queue_due_next = !time_before(time_after_next_r, queue_rd_data.start);

  rbl_psm_ram_1r1w #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(RECORD_W)
  ) u_queue_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (queue_write),
      .i_wr_addr(queue_wr_ptr_r),
      .i_wr_data(check_record),
      .i_rd_addr(queue_rd_ptr_r),
      .o_rd_data(queue_rd_data)
  );

  // Burst of the last served record
  logic burst_active_r;
  logic [TIME_W-1:0] burst_end_r;
  logic burst_continues;

  assign burst_continues = burst_active_r && time_before(time_next_r, burst_end_r);

  // Start decision, one record per cycle. The check stage decides its own
  // record when nothing older is queued.
  logic check_direct;
  logic check_enqueue;
  logic decide;
  logic served;
  logic decide_miss;
  logic [TAG_W-1:0] decide_tag;
  miss_reason_e start_reason;
  logic decided_end_after;

  assign check_direct = check_live && !head_valid_r && check_due;
  assign check_enqueue = check_live && !check_direct;

  // Transmission and sync gate the outcome as well as the acknowledgment. In
  // the first cycle of a sync loss the TX requests are still high and settled.
  assign decide = head_due_r || check_direct;
  assign served = decide && i_tx_ready && i_tx_allowed && i_rx_sync;
  assign decide_miss = decide && !served;
  assign decide_tag = head_due_r ? head_r.tag : check_tag_r;
  assign decided_end_after = head_due_r ? head_end_after : check_end_after;

  always_comb begin
    if (!i_tx_allowed) begin
      start_reason = MISS_STATE;
    end else if (!i_rx_sync) begin
      start_reason = MISS_SYNC;
    end else begin
      start_reason = MISS_LATE;
    end
  end

  // Head refill
  logic head_free;
  logic head_from_queue;
  logic head_from_check;
  logic head_stays;
  logic head_valid_nxt;
  logic head_due_nxt;

  assign head_free = !head_valid_r || head_due_r;
  assign head_from_queue = head_free && !queue_empty;
  assign head_from_check = head_free && queue_empty && check_enqueue;
  assign head_stays = head_valid_r && !head_due_r;

  // The RAM entry is written whether or not the record passes, so that its
  // enable does not wait for the checks; only the pointer does.
  assign queue_write = check_valid_r && !(head_free && queue_empty);
  assign queue_push = check_enqueue && !(head_free && queue_empty);
  assign queue_pop = head_from_queue;

  assign head_valid_nxt = head_from_queue || head_from_check || head_stays;

  always_comb begin
    if (head_from_queue) begin
      head_due_nxt = queue_due_next;
    end else if (head_from_check) begin
      head_due_nxt = check_due_next;
    end else begin
      head_due_nxt = head_stays && head_due_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      head_due_r   <= 1'b0;
    end else begin
      head_valid_r <= head_valid_nxt;
      head_due_r   <= head_due_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_free) begin
      head_r <= queue_empty ? check_record : queue_rd_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_wr_ptr_r <= '0;
      queue_rd_ptr_r <= '0;
      queue_count_r  <= '0;
    end else begin
      if (queue_push) begin
        queue_wr_ptr_r <= queue_step(queue_wr_ptr_r);
      end
      if (queue_pop) begin
        queue_rd_ptr_r <= queue_step(queue_rd_ptr_r);
      end
      if (queue_push && !queue_pop) begin
        queue_count_r <= queue_count_r + QUEUE_COUNT_W'(1);
      end else if (queue_pop && !queue_push) begin
        queue_count_r <= queue_count_r - QUEUE_COUNT_W'(1);
      end
    end
  end

  // Occupancy counts the check stage, the head and the FIFO
  logic [COUNT_W-1:0] occupancy_r;
  logic [COUNT_W-1:0] occupancy_nxt;
  logic check_leave;

  assign check_leave = check_valid_r && !check_enqueue;

  always_comb begin
    occupancy_nxt = occupancy_r;
    if (accept) begin
      occupancy_nxt = occupancy_nxt + COUNT_W'(1);
    end
    if (check_leave) begin
      occupancy_nxt = occupancy_nxt - COUNT_W'(1);
    end
    if (head_due_r) begin
      occupancy_nxt = occupancy_nxt - COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupancy_r <= '0;
      full_r <= 1'b0;
    end else begin
      occupancy_r <= occupancy_nxt;
      full_r <= occupancy_nxt == COUNT_W'(GRANT_DEPTH);
    end
  end

  // Burst tracking. Queued records never overlap, so one end is enough.
  logic burst_active_nxt;

  assign burst_active_nxt = burst_continues || (served && decided_end_after);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_active_r <= 1'b0;
    end else begin
      burst_active_r <= burst_active_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (served) begin
      burst_end_r <= head_due_r ? head_r.burst_end : check_end;
    end
  end

  // Demand, burst and hold, one cycle ahead
  logic next_window;
  logic next_near;
  logic burst_nxt;
  logic demand_nxt;
  logic hold_nxt;
  logic demand_r;
  logic burst_r;
  logic hold_r;

  always_comb begin
    if (head_from_queue) begin
      next_window = queue_window;
      next_near   = queue_near;
    end else if (head_from_check) begin
      next_window = check_window;
      next_near   = check_near;
    end else begin
      next_window = head_stays && head_window;
      next_near   = head_stays && head_near;
    end
  end

  assign burst_nxt  = burst_active_nxt || next_window;
  assign demand_nxt = i_tx_allowed && (burst_nxt || (demand_r && next_near));
  assign hold_nxt   = (occupancy_nxt != '0) || burst_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      demand_r <= 1'b0;
      burst_r  <= 1'b0;
      hold_r   <= 1'b0;
    end else begin
      demand_r <= demand_nxt;
      burst_r  <= burst_nxt;
      hold_r   <= hold_nxt;
    end
  end

  // Miss reports. A start decision goes out in the next cycle. Check-stage
  // misses go out in acceptance order in the cycles that no start decision
  // takes, and wait in the miss FIFO meanwhile.
  logic [MISS_ADDR_W-1:0] miss_wr_ptr_r;
  logic [MISS_ADDR_W-1:0] miss_rd_ptr_r;
  logic [COUNT_W-1:0] miss_count_r;
  logic miss_pending;
  logic check_reject;
  logic report_from_fifo;
  logic report_from_check;
  logic miss_push;
  logic miss_pop;
  miss_t miss_rd_data;
  miss_t check_miss_entry;
  logic miss_valid_r;
  miss_t miss_report_r;
  logic served_r;

  assign miss_pending = miss_count_r != '0;
  assign check_reject = check_valid_r && check_miss;
  assign report_from_fifo = !decide_miss && miss_pending;
  assign report_from_check = !decide_miss && !miss_pending && check_reject;
  assign miss_push = check_reject && !report_from_check;
  assign miss_pop = report_from_fifo;
  assign check_miss_entry = '{tag: check_tag_r, reason: check_reason};

  rbl_psm_ram_1r1w #(
      .DEPTH(MISS_DEPTH),
      .WIDTH(MISS_W)
  ) u_miss_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (miss_push),
      .i_wr_addr(miss_wr_ptr_r),
      .i_wr_data(check_miss_entry),
      .i_rd_addr(miss_rd_ptr_r),
      .o_rd_data(miss_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      miss_wr_ptr_r <= '0;
      miss_rd_ptr_r <= '0;
      miss_count_r  <= '0;
    end else begin
      if (miss_push) begin
        miss_wr_ptr_r <= miss_step(miss_wr_ptr_r);
      end
      if (miss_pop) begin
        miss_rd_ptr_r <= miss_step(miss_rd_ptr_r);
      end
      if (miss_push && !miss_pop) begin
        miss_count_r <= miss_count_r + COUNT_W'(1);
      end else if (miss_pop && !miss_push) begin
        miss_count_r <= miss_count_r - COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      miss_valid_r <= 1'b0;
      miss_report_r <= '{tag: '0, reason: MISS_ORDER};
      served_r <= 1'b0;
    end else begin
      miss_valid_r <= decide_miss || miss_pending || check_reject;
      if (decide_miss) begin
        miss_report_r <= '{tag: decide_tag, reason: start_reason};
      end else if (miss_pending) begin
        miss_report_r <= miss_rd_data;
      end else if (check_reject) begin
        miss_report_r <= check_miss_entry;
      end
      served_r <= served;
    end
  end

  // Outputs
  assign o_miss_valid = miss_valid_r;
  assign o_miss_tag = miss_report_r.tag;
  assign o_miss_reason = miss_report_r.reason;
  assign o_forced = forced_r;
  assign o_tx_demand = demand_r;
  assign o_burst = burst_r;
  assign o_hold = hold_r || accept;
  assign o_ev_served = served_r;
  assign o_ev_miss = miss_valid_r;

`ifndef SYNTHESIS
  // Records accepted and not yet reported, counted at the ports
  logic [31:0] open_records_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_records_r <= '0;
    end else begin
      open_records_r <= open_records_r + 32'(accept) - 32'(o_miss_valid) - 32'(o_ev_served);
    end
  end

  // Local time the offsets rely on
  a_time_starts :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> i_local_time == LOCAL_TIME_START);
  a_time_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> i_local_time == $past(
      i_local_time
  ) + TIME_ONE);
  a_time_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      time_last_r == i_local_time - TIME_ONE && time_next_r == i_local_time + TIME_ONE
      && time_after_next_r == i_local_time + TIME_TWO
      && time_third_r == i_local_time + TIME_THREE);

  // The gap limits take GAP as the register block held it a cycle before
  logic [CYC_W-1:0] gap_before_r;

  always_ff @(posedge i_clk) begin
    gap_before_r <= i_rst_n ? i_cfg.gap : RST_GAP;
  end

  a_gap_limits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gap_limit_r == time_next_r + TIME_W'(gap_before_r)
      && gap_window_limit_r == window_limit_r + TIME_W'(gap_before_r));

  // The turn-on window of a checked record agrees with its turn-on time
  a_check_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_valid_r |-> window_limit_r == time_next_r + TIME_W'(check_offset_r));

  // Queue pointers and occupancy
  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(queue_wr_ptr_r) + QUEUE_DEPTH - 32'(queue_rd_ptr_r)) % QUEUE_DEPTH
      == 32'(queue_count_r) % QUEUE_DEPTH);
  a_queue_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !queue_empty |-> head_valid_r);
  a_due_needs_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_due_r |-> head_valid_r);
  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(occupancy_r) == 32'(check_valid_r) + 32'(head_valid_r) + 32'(queue_count_r)
      && 32'(occupancy_r) <= GRANT_DEPTH);
  a_no_overfill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(queue_push && !queue_pop && 32'(queue_count_r) == QUEUE_DEPTH));
  a_miss_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(miss_count_r) <= MISS_DEPTH
      && !(miss_push && !miss_pop && 32'(miss_count_r) == MISS_DEPTH)
      && (32'(miss_wr_ptr_r) + MISS_DEPTH - 32'(miss_rd_ptr_r)) % MISS_DEPTH
      == 32'(miss_count_r) % MISS_DEPTH);

  // Ready is low only when full or in reset
  a_ready :
  assert property (@(posedge i_clk)
      !o_grant_ready |-> !i_rst_n || 32'(check_valid_r) + 32'(head_valid_r)
      + 32'(queue_count_r) == GRANT_DEPTH);

  // Exactly one outcome per accepted record
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_records_r == 32'(occupancy_r) + 32'(miss_count_r) + 32'(o_miss_valid)
      + 32'(o_ev_served));

  // Only an end still in force can be far ahead, and a head record waiting
  // for its start still has it ahead
  logic head_ahead;

  assign head_ahead = time_before(time_next_r, head_r.start);

  a_far_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!previous_far_r || previous_live_r) && (!queued_far_r || queued_live_r));
  a_head_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r && !head_due_r |-> head_ahead);

  // Served bursts never overlap
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(served && decided_end_after && burst_continues));

  // No demand while transmission is forbidden
  a_demand_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tx_demand |-> i_tx_allowed);

  // Forced-wake flag at most once per record, and only for an offered one
  a_forced_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant_valid && !o_grant_ready ##1 i_grant_valid |=> !o_forced);
  a_forced_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_forced |-> $past(
      i_grant_valid && i_grant.forced
  ));
`endif

endmodule
