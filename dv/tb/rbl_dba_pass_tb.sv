`timescale 1ps / 1fs

// Unit testbench of the allocation passes
//
// Behavioral tables answer the unit's reads one cycle later and put random
// data on the read outputs in every other cycle. Before each build we copy
// the tables into a plain sequential model of pass 1 and the surplus
// classes, written from the specification, and after the build we compare
// every state and report entry, the event counts and the number of surplus
// passes, seen as config reads (one per entry visited). Between builds we
// stand in for layout (G grows by the payload, per-map fields clear) and
// change configs, reports, ONU states and build values at random. A few
// builds aim at a case, with free words or credits that trial builds of the
// model on the same tables show to reach it.
module rbl_dba_pass_tb
  import rbl_dba_pkg::*;
#(
    parameter int NUM_ALLOC   = 64,
    parameter int NUM_ONU     = 16,
    parameter int MAP_RECORDS = 64
);

  localparam int ALLOC_W = $clog2(NUM_ALLOC);
  localparam int ONU_IDX_W = $clog2(NUM_ONU);
  localparam int PERIOD_PS = 1608;
  localparam longint G_MASK = (64'd1 << G_W) - 1;
  localparam int BUDGET = 24 * NUM_ALLOC + 512;

  // ------------------------------------------------------------------------
  // Clock, reset, slot

  logic clk = 1'b0;
  logic rst_n;
  logic slot;

  always #(PERIOD_PS / 2) clk = ~clk;

  always_ff @(posedge clk) begin
    if (!rst_n) slot <= 1'b0;
    else slot <= ~slot;
  end

  // ------------------------------------------------------------------------
  // The unit

  logic                       build_start;
  logic                       pass1_start;
  logic                       pass1_done;
  logic                       surplus_start;
  logic                       surplus_done;
  build_cfg_t                 build_cfg;
  logic       [   WORD_W-1:0] free_init;
  logic       [  COUNT_W-1:0] records_init;
  logic                       cfg_rd_en;
  logic       [  ALLOC_W-1:0] cfg_rd_addr;
  config_t                    cfg_rd_data;
  logic                       state_rd_en;
  logic       [  ALLOC_W-1:0] state_rd_addr;
  state_t                     state_rd_data;
  logic                       state_rd_new;
  logic                       state_wr_en;
  logic       [  ALLOC_W-1:0] state_wr_addr;
  state_t                     state_wr_data;
  logic                       state_wr_clear_new;
  logic                       rep_rd_en;
  logic       [  ALLOC_W-1:0] rep_rd_addr;
  report_t                    rep_rd_data;
  logic                       rep_wr_en;
  logic       [  ALLOC_W-1:0] rep_wr_addr;
  report_t                    rep_wr_data;
  logic       [ONU_IDX_W-1:0] onu_index;
  onu_state_t                 onu_state;
  logic                       shortfall;
  logic                       record_cut;

  rbl_dba_pass #(
      .NUM_ALLOC  (NUM_ALLOC),
      .NUM_ONU    (NUM_ONU),
      .MAP_RECORDS(MAP_RECORDS)
  ) dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_slot              (slot),
      .i_build_start       (build_start),
      .i_pass1_start       (pass1_start),
      .o_pass1_done        (pass1_done),
      .i_surplus_start     (surplus_start),
      .o_surplus_done      (surplus_done),
      .i_build_cfg         (build_cfg),
      .i_free_init         (free_init),
      .i_records_init      (records_init),
      .o_cfg_rd_en         (cfg_rd_en),
      .o_cfg_rd_addr       (cfg_rd_addr),
      .i_cfg_rd_data       (cfg_rd_data),
      .o_state_rd_en       (state_rd_en),
      .o_state_rd_addr     (state_rd_addr),
      .i_state_rd_data     (state_rd_data),
      .i_state_rd_new      (state_rd_new),
      .o_state_wr_en       (state_wr_en),
      .o_state_wr_addr     (state_wr_addr),
      .o_state_wr_data     (state_wr_data),
      .o_state_wr_clear_new(state_wr_clear_new),
      .o_rep_rd_en         (rep_rd_en),
      .o_rep_rd_addr       (rep_rd_addr),
      .i_rep_rd_data       (rep_rd_data),
      .o_rep_wr_en         (rep_wr_en),
      .o_rep_wr_addr       (rep_wr_addr),
      .o_rep_wr_data       (rep_wr_data),
      .o_onu_index         (onu_index),
      .i_onu_state         (onu_state),
      .o_shortfall         (shortfall),
      .o_record_cut        (record_cut)
  );

  // ------------------------------------------------------------------------
  // Behavioral tables

  config_t    cfg_mem  [NUM_ALLOC];
  state_t     state_mem[NUM_ALLOC];
  bit         new_mem  [NUM_ALLOC];
  report_t    rep_mem  [NUM_ALLOC];
  onu_state_t onu_mem  [  NUM_ONU];

  assign onu_state = onu_mem[onu_index];

  // Read data lives one cycle; at any other time the outputs carry noise
  always_ff @(posedge clk) begin
    cfg_rd_data <= cfg_rd_en ? cfg_mem[cfg_rd_addr] :
        config_t'(CONFIG_W'({$urandom, $urandom, $urandom, $urandom}));
    state_rd_data <= state_rd_en ? state_mem[state_rd_addr] :
        state_t'(STATE_W'({$urandom, $urandom, $urandom, $urandom}));
    state_rd_new <= state_rd_en ? new_mem[state_rd_addr] : 1'($urandom);
    rep_rd_data <= rep_rd_en ? rep_mem[rep_rd_addr] : report_t'(REPORT_W'({$urandom, $urandom}));
    if (state_wr_en) begin
      state_mem[state_wr_addr] <= state_wr_data;
      if (state_wr_clear_new) new_mem[state_wr_addr] <= 1'b0;
    end
    if (rep_wr_en) rep_mem[rep_wr_addr] <= rep_wr_data;
  end

  // Slot discipline seen from the table side
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if ((cfg_rd_en || state_rd_en || rep_rd_en) && slot) tb_fail("read in slot B");
      if ((state_wr_en || rep_wr_en) && !slot) tb_fail("write in slot A");
    end
  end

  // ------------------------------------------------------------------------
  // Results

  string test_name;
  int unsigned seed;
  bit result_done = 1'b0;

  function automatic void tb_fail(input string reason);
    if (!result_done) begin
      result_done = 1'b1;
      $display("RESULT FAIL %s: %s", test_name, reason);
      $fatal(1, "%s", reason);
    end
  endfunction

  task automatic tb_pass();
    if (!result_done) begin
      result_done = 1'b1;
      $display("RESULT PASS %s", test_name);
    end
    $finish;
  endtask

  function automatic void metric(input string key, input string value);
    $display("METRIC %s %s %s", test_name, key, value);
  endfunction

  // ------------------------------------------------------------------------
  // Model of pass 1 and surplus

  config_t m_cfg                [NUM_ALLOC];
  state_t  m_state              [NUM_ALLOC];
  bit      m_new                [NUM_ALLOC];
  report_t m_rep                [NUM_ALLOC];
  int      m_shortfalls;
  int      m_cuts;
  int      m_surplus_reads;
  int      m_late_rounds;
  int      m_class_rounds       [NUM_CLASSES];
  bit      m_class_fill         [NUM_CLASSES];
  int      m_late_reads;
  longint  m_pass1_free;
  int      m_round_words        [NUM_ALLOC][8];

  // Each class's hold and record points live in the unit from reset to
  // reset, so the model keeps its own copies across builds and clears them
  // wherever we reset. A class marks a hold-point round after a record-point
  // one, so the next record-point round counts as one that came back.
  int      m_hold_point         [NUM_CLASSES];
  int      m_record_point       [NUM_CLASSES];
  bit      m_record_used        [NUM_CLASSES];
  bit      m_hold_between       [NUM_CLASSES];

  // What the model saw, so a test can show it reached its cases. A trial
  // build puts these back as they were.
  typedef struct {
    int fill_passes;
    int fills_ruled_out;
    int share_passes;
    int extra_rounds;
    int room_caps;
    int surplus_records;
    int surplus_grants;
    int report_clears;
    int new_resets;
    int lim_caps;
    int records_full;
    int shortfalls;
    int reserved_shares;
    int cuts;
    int hold_cuts;
    int hold_zeros;
    int carries;
    int partial_carries;
    int least_wants;
    int refused_records;
    int refused_bursts;
    int refused_starts;
    int moved_starts;
    int hold_rounds;
    int record_rounds;
    int record_rounds_unrefused;
    int record_rounds_resumed;
  } seen_t;

  seen_t seen;

  function automatic void clear_points();
    foreach (m_hold_point[c]) begin
      m_hold_point[c]   = 0;
      m_record_point[c] = 0;
      m_record_used[c]  = 0;
      m_hold_between[c] = 0;
    end
  endfunction

  function automatic string show_state(input state_t s);
    return $sformatf(
        "G %0d AC %0d MC %0d rem %0d si %0d dp %0d demand %0d payload %0d dbru %0d record %0d",
        s.grant_count,
        s.assured_credit,
        s.max_credit,
        s.share_rem,
        s.si_phase,
        s.dbru_phase,
        s.demand,
        s.payload,
        s.dbru_due,
        s.has_record
    );
  endfunction

  function automatic string show_entry(input int e);
    config_t c = m_cfg[e];
    return $sformatf(
        "enable %0d onu %0d %b reporting %0d class %0d weight %0d si %0d dbru %0d",
        c.enable,
        c.onu,
        onu_mem[c.onu],
        c.reporting,
        c.surplus_class,
        c.weight,
        c.service_interval,
        c.dbru_period
    );
  endfunction

  function automatic string show_report(input report_t r);
    return $sformatf("valid %0d occupancy %0d Gref %0d", r.valid, r.occupancy, r.grant_ref);
  endfunction

  function automatic longint min2(input longint a, input longint b);
    return a < b ? a : b;
  endfunction

  function automatic bit m_active(input int e);
    return m_cfg[e].enable && onu_mem[m_cfg[e].onu].enabled;
  endfunction

  function automatic bit m_eligible(input int e, input int cls);
    return m_active(e) && !onu_mem[m_cfg[e].onu].low_power && int'(m_cfg[e].surplus_class) == cls &&
        m_cfg[e].weight != 0 && m_state[e].demand != 0 && m_state[e].max_credit != 0;
  endfunction

  function automatic longint burst_cost(input int u);
    return longint'(build_cfg.overhead[onu_mem[u].profile]) + (onu_mem[u].ploamu ? build_cfg.ploamu_words : 0);
  endfunction

  // The open simulator copies a module function into every place that calls
  // it, and the model runs for trial builds as well, so it is a method, which
  // it compiles once
  class pass_model;
    static function void build(input int free_start, input int records_start);
      longint free = free_start;
      int records = records_start;
      bit onu_seen[NUM_ONU];
      bit onu_record[NUM_ONU];
      longint weight_sum[NUM_CLASSES];
      int unrecorded[NUM_CLASSES];
      longint reserve[NUM_CLASSES];
      bit reserve_counts[NUM_CLASSES][NUM_ONU];
      longint dbru_words = build_cfg.dbru_words;
      longint ploamu_words = build_cfg.ploamu_words;

      m_shortfalls = 0;
      m_cuts = 0;
      m_surplus_reads = 0;
      m_late_rounds = 0;
      m_late_reads = 0;
      foreach (m_round_words[e, r]) m_round_words[e][r] = 0;
      foreach (m_class_rounds[c]) begin
        m_class_rounds[c] = 0;
        m_class_fill[c]   = 0;
      end
      foreach (onu_seen[u]) begin
        onu_seen[u]   = 0;
        onu_record[u] = 0;
      end
      foreach (weight_sum[c]) begin
        weight_sum[c] = 0;
        unrecorded[c] = 0;
      end

      // Pass 1
      for (int e = 0; e < NUM_ALLOC; e++) begin
        config_t c = m_cfg[e];
        onu_state_t o = onu_mem[c.onu];
        state_t s = m_state[e];
        longint ac, mc, demand, used, fixed_cost, lim, avail, wf, gf, ga, wfc, wa;
        bit fixed_due, dbru_due, first, wanted, need, fits, made, cut;

        if (!m_active(e)) continue;

        if (m_new[e]) begin
          s.assured_credit = 0;
          s.max_credit = 0;
          s.share_rem = 0;
          s.si_phase = 0;
          s.dbru_phase = 0;
          m_new[e] = 0;
          seen.new_resets++;
        end

        ac = min2(longint'(s.assured_credit) + c.assured_rate, c.assured_bucket);
        mc = min2(longint'(s.max_credit) + c.max_rate, c.max_bucket);

        fixed_due = s.si_phase == 0;
        dbru_due = c.dbru_period != 0 && s.dbru_phase == 0;
        s.si_phase = int'(s.si_phase) + 1 >= int'(c.service_interval) + 1 ? 0 : s.si_phase + 1;
        s.dbru_phase = int'(s.dbru_phase) + 1 >= int'(c.dbru_period) ? 0 : s.dbru_phase + 1;

        if (!c.reporting) begin
          demand = (64'd1 << 24) - 1;
        end else if (!m_rep[e].valid) begin
          demand = 0;
        end else begin
          used = (longint'(s.grant_count) - longint'(m_rep[e].grant_ref)) & G_MASK;
          if (used >= m_rep[e].occupancy) begin
            m_rep[e].valid = 0;
            demand = 0;
            seen.report_clears++;
          end else begin
            demand = longint'(m_rep[e].occupancy) - used;
          end
        end

        first = !onu_seen[c.onu];
        onu_seen[c.onu] = 1;
        wanted = dbru_due || (first && (o.ploamu || o.fwi));
        fixed_cost = dbru_due ? dbru_words : 0;
        if (!onu_record[c.onu]) begin
          fixed_cost += build_cfg.overhead[o.profile] + (o.ploamu ? ploamu_words : 0);
        end

        lim = GRANT_MAX - (dbru_due ? dbru_words : 0);
        avail = free - fixed_cost;
        fits = fixed_cost <= free;
        wf = fixed_due ? c.fixed_words : 0;
        if (!fits || o.low_power) begin
          gf = 0;
          ga = 0;
        end else begin
          gf = min2(min2(wf, avail), lim);
          ga = min2(min2(demand - min2(demand, gf), ac), min2(avail - gf, lim - gf));
        end
        if (wf > lim) seen.lim_caps++;

        // What the entry was owed, for the shortfall
        wa  = min2(demand - min2(demand, wf), ac);
        wfc = min2(wf, lim);
        wa  = min2(wa, lim - wfc);
        if (!o.low_power && gf + ga < wfc + wa) m_shortfalls++;

        need = wanted || gf + ga > 0;
        made = need && fits && records < MAP_RECORDS;
        cut  = need && records >= MAP_RECORDS;
        if (cut) begin
          m_cuts++;
          seen.records_full++;
        end
        if (!made) begin
          gf = 0;
          ga = 0;
        end

        s.payload = 0;
        s.has_record = 0;
        s.dbru_due = 0;
        if (made) begin
          free -= fixed_cost + gf + ga;
          records++;
          onu_record[c.onu] = 1;
          s.payload = GRANT_W'(gf + ga);
          s.has_record = 1;
          s.dbru_due = dbru_due;
          ac -= ga;
          mc -= min2(mc, gf + ga);
        end
        demand = demand - min2(demand, gf) - ga;
        s.assured_credit = CREDIT_W'(ac);
        s.max_credit = CREDIT_W'(mc);
        s.demand = OCC_W'(demand);
        m_state[e] = s;

        if (!o.low_power && c.surplus_class != CLASS_NONE && c.weight != 0 && demand > 0 && mc > 0)
        begin
          weight_sum[int'(c.surplus_class)-1] += c.weight;
          if (!made) unrecorded[int'(c.surplus_class)-1]++;
        end
      end

      // Burst reserve of each class after pass 1: every ONU with an eligible
      // entry of the class and no record, once. An ONU's first surplus record
      // takes its cost out again, in every class that counts it.
      foreach (reserve[c]) reserve[c] = 0;
      for (int cls = 1; cls <= NUM_CLASSES; cls++) begin
        for (int u = 0; u < NUM_ONU; u++) begin
          reserve_counts[cls-1][u] = 0;
          for (int e = 0; e < NUM_ALLOC; e++) begin
            if (!reserve_counts[cls-1][u] && int'(m_cfg[e].onu) == u && !onu_record[u] && m_eligible(e, cls))
            begin
              reserve[cls-1] += burst_cost(u);
              reserve_counts[cls-1][u] = 1;
            end
          end
        end
      end

      m_pass1_free = free;

      // Surplus, one class after the other: a share round over the class's
      // eligible entries, more rounds over the entries that can still take
      // words, then the fill pass over what the last round listed
      for (int cls = 1; cls <= NUM_CLASSES; cls++) begin
        longint share;
        int list[$];
        int next_list[$];
        int eligible_count;
        longint list_weight;
        bit demand_met = 0;
        bit capped;
        bit fill = 0;
        int first_refused;
        int refused_records;
        int refused_bursts;
        bit from_record;
        int start;
        if (weight_sum[cls-1] == 0) continue;
        share = ((free > reserve[cls-1] ? free - reserve[cls-1] : 0) << 16) / weight_sum[cls-1];
        if (reserve[cls-1] > 0) seen.reserved_shares++;

        // First round from the record point when the free records cannot
        // cover the class, else from the hold point
        from_record = MAP_RECORDS - records < unrecorded[cls-1];
        start = from_record ? m_record_point[cls-1] : m_hold_point[cls-1];
        if (from_record) begin
          seen.record_rounds++;
          if (m_hold_between[cls-1]) seen.record_rounds_resumed++;
          m_record_used[cls-1]  = 1;
          m_hold_between[cls-1] = 0;
        end else begin
          seen.hold_rounds++;
          if (m_record_used[cls-1]) m_hold_between[cls-1] = 1;
        end
        list.delete();
        for (int k = 0; k < NUM_ALLOC; k++) begin
          int e = (start + k) % NUM_ALLOC;
          if (m_eligible(e, cls)) list.push_back(e);
        end
        eligible_count = list.size();
        first_refused = -1;

        for (int round = 0; round < 8; round++) begin
          if (round > 0) begin
            if (!(free > 0 && list.size() > 0)) begin
              if (free > 0 && demand_met) seen.fills_ruled_out++;
              break;
            end
            if (round >= 3 && !(capped && m_late_rounds < 4)) fill = 1;
            // The refused entries are missed only by a pass that follows
            seen.refused_records += refused_records;
            seen.refused_bursts += refused_bursts;
            if (fill) begin
              seen.fill_passes++;
              m_class_fill[cls-1] = 1;
            end else begin
              share = (free << 16) / list_weight;
              seen.extra_rounds++;
              if (round >= 3) m_late_rounds++;
            end
          end else begin
            seen.share_passes++;
          end
          if (!fill) m_class_rounds[cls-1]++;
          m_surplus_reads += list.size();
          if (round >= 3 && !fill) m_late_reads += list.size();
          next_list.delete();
          list_weight = 0;
          capped = 0;
          refused_records = 0;
          refused_bursts = 0;
          foreach (list[k]) begin
            int e = list[k];
            config_t c = m_cfg[e];
            state_t s = m_state[e];
            longint q, want, lim, fixed_cost, uncut, cap, g;
            bit no_record, no_burst;
            if (!fill) begin
              q = longint'(c.weight) * share + s.share_rem;
              want = q >> 16;
              if (round == 0 && want == 0) begin
                want = 1;
                seen.least_wants++;
              end
            end else begin
              want = s.demand;
            end
            lim = GRANT_MAX - (s.dbru_due ? dbru_words : 0) - s.payload;
            fixed_cost = 0;
            if (!s.has_record && !onu_record[c.onu]) fixed_cost = burst_cost(c.onu);

            // Neither refusal can lift later in the map, so the entry leaves the list
            no_record = !s.has_record && records >= MAP_RECORDS;
            no_burst = fixed_cost > free;

            // The first round holds the class's reserve as it stands and a
            // word for each entry still to visit
            uncut = min2(min2(want, s.demand), min2(s.max_credit, lim));
            if (round == 0) cap = free - reserve[cls-1] - (eligible_count - 1 - k);
            else cap = free - fixed_cost;
            if (cap < 0) cap = 0;
            g = fixed_cost > free ? 0 : min2(uncut, cap);
            if (round == 0 && fixed_cost <= free && g < min2(uncut, free - fixed_cost)) begin
              seen.hold_cuts++;
              if (g == 0) seen.hold_zeros++;
            end

            // What capacity held back from a share of a word or more is
            // carried, a record refused is not
            if (!fill) begin
              s.share_rem = g < uncut && q >= 65536 ? REM_W'(16'hFFFF) : REM_W'(q & 16'hFFFF);
              if (g < uncut && q >= 65536) seen.carries++;
              if (g < uncut && q >= 65536 && g > 0) seen.partial_carries++;
            end

            if (g > 0 && !s.has_record && records >= MAP_RECORDS) begin
              m_cuts++;
              seen.records_full++;
              g = 0;
            end
            if (g > 0) begin
              // Demand met with credit to spare takes the entry off the list
              if (!fill && g == s.demand && g < s.max_credit) demand_met = 1;
              if (!fill && g == lim && g < s.demand && g < s.max_credit) seen.room_caps++;
              if (!fill && g < want && (s.demand < want || s.max_credit < want || lim < want)) capped = 1;
              seen.surplus_grants++;
              if (!fill) m_round_words[e][round] = int'(g);
              s.payload = GRANT_W'(s.payload + g);
              free -= fixed_cost + g;
              s.max_credit = CREDIT_W'(s.max_credit - g);
              s.demand = OCC_W'(s.demand - g);
              if (!onu_record[c.onu]) begin
                for (int r = 0; r < NUM_CLASSES; r++) begin
                  if (reserve_counts[r][c.onu]) reserve[r] -= burst_cost(c.onu);
                  reserve_counts[r][c.onu] = 0;
                end
              end
              if (!s.has_record) begin
                s.has_record = 1;
                records++;
                onu_record[c.onu] = 1;
                seen.surplus_records++;
              end
            end
            m_state[e] = s;
            if (fill) continue;
            if (no_record) begin
              refused_records++;
              if (round == 0 && first_refused < 0) first_refused = e;
            end else if (no_burst) begin
              refused_bursts++;
            end else if (s.demand > 0 && s.max_credit > 0
                         && GRANT_MAX - (s.dbru_due ? dbru_words : 0) - s.payload > 0) begin
              next_list.push_back(e);
              list_weight += c.weight;
            end
          end

          // The point the round started from moves to the first entry refused
          // a record, else one past the first entry visited
          if (round == 0) begin
            start = first_refused >= 0 ? first_refused : (list[0] + 1) % NUM_ALLOC;
            if (from_record) m_record_point[cls-1] = start;
            else m_hold_point[cls-1] = start;
            if (from_record && first_refused < 0) seen.record_rounds_unrefused++;
            if (first_refused >= 0) seen.refused_starts++;
            if (first_refused >= 0 && first_refused != (list[0] + 1) % NUM_ALLOC) seen.moved_starts++;
          end
          if (fill) break;
          list = next_list;
        end
      end
    endfunction
  endclass

  // ------------------------------------------------------------------------
  // Stimulus

  typedef enum {
    MIX_RANDOM,
    MIX_SATURATE,
    MIX_RECORDS,
    MIX_BUDGET
  } mix_e;

  mix_e mix;
  int   build_number;

  function automatic int pick(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(input int percent);
    return int'($urandom % 100) < percent;
  endfunction

  function automatic bit rare();
    return $urandom % NUM_ALLOC < 2;
  endfunction

  function automatic logic [15:0] pick_rate();
    case ($urandom % 6)
      0: return 16'd0;
      1: return 16'($urandom % 64);
      2: return 16'($urandom % 2048);
      3: return 16'($urandom % 20000);
      4: return 16'hFFFF;
      default: return 16'($urandom);
    endcase
  endfunction

  function automatic void random_config(input int e, input int onu);
    config_t c = '0;
    c.alloc_id = ALLOC_ID_W'($urandom);
    c.onu = ONU_W'(onu);
    c.enable = mix == MIX_BUDGET || chance(90);
    c.reporting = mix == MIX_BUDGET ? 1'b0 : chance(70);
    c.surplus_class = surplus_class_e'(mix == MIX_BUDGET ? pick(1, 5) : pick(0, 5));
    // Saturation keeps the non-assured class to a few entries, so that its
    // shares can pass the record size and go round again
    if (mix == MIX_SATURATE && c.surplus_class == CLASS_NA && pick(0, NUM_ALLOC / 16) != 0) begin
      c.surplus_class = surplus_class_e'(pick(2, 5));
    end
    c.weight = mix == MIX_BUDGET ?
        WEIGHT_W'(pick(1, 255)) : (chance(10) ? '0 : WEIGHT_W'($urandom));
    c.service_interval = PHASE_W'($urandom);
    c.dbru_period = PHASE_W'($urandom);
    // Pass 1 loads that mostly fit the frame, with a few heavy entries in
    // every table whatever its size
    if (rare() && chance(50)) begin
      c.fixed_words = mix == MIX_SATURATE ? '0 : GRANT_W'(GRANT_MAX - ($urandom % 300));
      c.assured_rate = '0;
      c.assured_bucket = '0;
    end else if (rare()) begin
      c.fixed_words = '0;
      c.assured_rate = CREDIT_W'(pick(2048, 16000));
      c.assured_bucket = pick_rate();
    end else begin
      c.fixed_words = chance(45) ? '0 : GRANT_W'($urandom % (16000 / NUM_ALLOC + 1));
      c.assured_rate = chance(30) ? '0 : CREDIT_W'($urandom % (24000 / NUM_ALLOC + 1));
      c.assured_bucket = CREDIT_W'($urandom % (48000 / NUM_ALLOC + 1));
    end
    c.max_rate   = pick_rate();
    c.max_bucket = pick_rate();
    if (mix == MIX_SATURATE || mix == MIX_BUDGET) begin
      c.max_rate   = 16'hFFFF;
      c.max_bucket = 16'hFFFF;
    end
    // Every class leaves capacity and a light entry with credit after its
    // share rounds, so each of the five classes takes its fill pass
    if (mix == MIX_BUDGET) begin
      c.fixed_words = '0;
      c.assured_rate = '0;
      c.assured_bucket = '0;
      c.dbru_period = '0;
      c.max_bucket = CREDIT_W'(pick(1, 24000 / NUM_ALLOC));
      c.max_rate = c.max_bucket;
      if (chance(50)) c.weight = WEIGHT_W'(pick(1, 4));
    end
    cfg_mem[e] = c;
    new_mem[e] = 1'b1;
  endfunction

  function automatic void random_report(input int e);
    report_t r;
    longint  occ = $urandom % 4 == 0 ? longint'($urandom % 500) : longint'($urandom % OCC_CLAMP);
    longint  back = $urandom % 2 == 0 ? longint'($urandom % 200) : longint'($urandom % (occ + 500));
    r.valid = 1'b1;
    r.occupancy = OCC_W'(occ);
    r.grant_ref = G_W'((longint'(state_mem[e].grant_count) - back) & G_MASK);
    rep_mem[e] = r;
  endfunction

  function automatic void random_onu(input int u);
    onu_state_t o;
    o.enabled = mix == MIX_BUDGET || chance(92);
    o.low_power = mix != MIX_BUDGET && chance(12);
    o.fwi = chance(10);
    o.ploamu = chance(12);
    o.profile = PROFILE_W'($urandom);
    onu_mem[u] = o;
  endfunction

  function automatic void random_build_cfg();
    build_cfg.dbru_words   = chance(70) ? RESET_DBRU_WORDS : DBRU_W'($urandom);
    build_cfg.ploamu_words = chance(70) ? RESET_PLOAMU_WORDS : PLOAMU_W'($urandom);
    for (int p = 0; p < NUM_PROFILES; p++) begin
      build_cfg.overhead[p] = chance(50) ? RESET_OVERHEAD / OVERHEAD_W'(NUM_ONU / 16) :
          OVERHEAD_W'($urandom % (12000 / NUM_ONU + 1));
    end
    case (mix)
      MIX_SATURATE: build_cfg.frame_words = WORD_W'(pick(10000, 65535));
      MIX_BUDGET: build_cfg.frame_words = 16'hFFFF;
      default: build_cfg.frame_words = chance(20) ? 16'hFFFF : WORD_W'(pick(4000, 65535));
    endcase
    if (mix == MIX_BUDGET) begin
      build_cfg.ploamu_words = '0;
      build_cfg.overhead = '0;
    end
  endfunction

  // Tables as the init walk and a random history would leave them
  function automatic void random_tables();
    int onu = 0;
    for (int e = 0; e < NUM_ALLOC; e++) begin
      state_t s = '0;
      if (chance(30)) onu = pick(0, NUM_ONU - 1);
      random_config(e, onu);
      new_mem[e] = chance(50);
      s.grant_count = G_W'($urandom);
      s.assured_credit = CREDIT_W'($urandom);
      s.max_credit = CREDIT_W'($urandom);
      s.share_rem = REM_W'($urandom);
      s.si_phase = PHASE_W'($urandom % (int'(cfg_mem[e].service_interval) + 1));
      s.dbru_phase = cfg_mem[e].dbru_period == 0 ? '0 :
          PHASE_W'($urandom % int'(cfg_mem[e].dbru_period));
      state_mem[e] = s;
      rep_mem[e] = '0;
      if (chance(60)) random_report(e);
    end
    for (int u = 0; u < NUM_ONU; u++) random_onu(u);
  endfunction

  // Layout's part: G grows by the payload, per-map fields clear
  function automatic void stand_in_layout();
    for (int e = 0; e < NUM_ALLOC; e++) begin
      if (state_mem[e].has_record) begin
        state_mem[e].grant_count = state_mem[e].grant_count + G_W'(state_mem[e].payload);
      end
      state_mem[e].demand = '0;
      state_mem[e].payload = '0;
      state_mem[e].dbru_due = 1'b0;
      state_mem[e].has_record = 1'b0;
    end
  endfunction

  function automatic void change_between_builds();
    for (int e = 0; e < NUM_ALLOC; e++) begin
      if (chance(5)) random_config(e, chance(50) ? int'(cfg_mem[e].onu) : pick(0, NUM_ONU - 1));
      if (chance(25)) random_report(e);
    end
    for (int u = 0; u < NUM_ONU; u++) begin
      if (chance(10)) random_onu(u);
    end
    if (chance(30)) random_build_cfg();
  endfunction

  // Trial build of the model on the tables as they stand, so that stimulus
  // can aim at a case. The counts and start points are put back after it.
  seen_t tried;

  function automatic void model_try(input int free_start, input int records_start);
    seen_t kept = seen;
    int kept_hold[NUM_CLASSES];
    int kept_record[NUM_CLASSES];
    bit kept_used[NUM_CLASSES];
    bit kept_between[NUM_CLASSES];
    kept_hold = m_hold_point;
    kept_record = m_record_point;
    kept_used = m_record_used;
    kept_between = m_hold_between;
    m_cfg = cfg_mem;
    m_state = state_mem;
    m_new = new_mem;
    m_rep = rep_mem;
    pass_model::build(free_start, records_start);
    tried = seen;
    seen = kept;
    m_hold_point = kept_hold;
    m_record_point = kept_record;
    m_record_used = kept_used;
    m_hold_between = kept_between;
  endfunction

  // The non-assured class runs seven rounds over a long list. Entries 0 to 3
  // keep one in each other class, and the non-assured class takes as many
  // entries as records are left. Its heavy entries run out of credit in
  // groups, a group a round with one word taken in it, so that every round
  // from the third caps an entry and what the group would have taken stays
  // over for the next round. Its light entries stay listed to the fill pass.
  // The classes after it find no capacity left, because the fill pass gives
  // it to the light entries. Trial builds set the credits, and of a few
  // random weights, group sizes and free words we keep the one whose rounds
  // after the third read the most entries.
  int limit_free;

  function automatic void round_limit_class();
    int members[$];
    int size = (NUM_ALLOC < MAP_RECORDS ? NUM_ALLOC : MAP_RECORDS) - 8;
    config_t best_cfg[NUM_ALLOC];
    int best_free;
    int best_reads = -1;

    for (int e = 0; e < NUM_ALLOC; e++) begin
      int cls = e < NUM_CLASSES - 1 ? e + 2 : (e < size + NUM_CLASSES - 1 ? 1 : pick(2, NUM_CLASSES));
      cfg_mem[e].surplus_class = surplus_class_e'(cls);
      cfg_mem[e].fixed_words = '0;
      new_mem[e] = 1'b1;
      if (cls == 1) members.push_back(e);
    end

    // Pass 1 makes no record
    for (int u = 0; u < NUM_ONU; u++) begin
      onu_mem[u].fwi = 1'b0;
      onu_mem[u].ploamu = 1'b0;
    end

    best_cfg = cfg_mem;
    best_free = build_cfg.frame_words;
    for (int attempt = 0, found_count = 0; attempt < 100 && found_count < 3; attempt++) begin
      int group[7];
      int heavies = 0;
      int light_weight = pick(1, 3);
      int heavy_weight = pick(100, 255);
      int growth = pick(100, 130);
      int factor = pick(105, 150);
      longint weights = 0;
      bit found = 1;

      // Heavy entries by the round that caps them, more in the earlier rounds
      for (int r = 6; r >= 0; r--) begin
        group[r] = r == 6 ? 1 : (group[r+1] * growth + 99) / 100;
        heavies += group[r];
      end
      if (heavies >= members.size()) continue;
      members.shuffle();
      foreach (members[k]) begin
        cfg_mem[members[k]].weight = WEIGHT_W'(k < heavies ? heavy_weight : light_weight);
        cfg_mem[members[k]].max_rate = 16'hFFFF;
        cfg_mem[members[k]].max_bucket = 16'hFFFF;
        weights += cfg_mem[members[k]].weight;
      end
      limit_free = int'(weights * factor / 100);
      if (limit_free > build_cfg.frame_words) limit_free = build_cfg.frame_words;

      // A group's credit is what it took before its round and one word more
      for (int r = 0, k = 0; r < 7 && found; r++) begin
        model_try(limit_free, 0);
        for (int j = 0; j < group[r]; j++, k++) begin
          int e = members[k];
          longint earlier = 0;
          for (int i = 0; i < r; i++) earlier += m_round_words[e][i];
          if (m_round_words[e][r] < 2) found = 0;
          cfg_mem[e].max_rate = CREDIT_W'(earlier + 1);
          cfg_mem[e].max_bucket = cfg_mem[e].max_rate;
        end
      end
      if (!found) continue;
      model_try(limit_free, 0);
      if (!(m_class_rounds[0] == 7 && m_late_rounds == 4 && m_class_fill[0])) continue;
      found_count++;
      if (m_late_reads > best_reads) begin
        best_reads = m_late_reads;
        best_cfg = cfg_mem;
        best_free = limit_free;
      end
    end
    cfg_mem = best_cfg;
    limit_free = best_free;
  endfunction

  // Of up to eight free word counts, the first whose trial build takes the
  // quiet ONU's refusal or the even class's fill pass. Pass 1 takes the same
  // words from each, as long as it has them all.
  function automatic int aim_free(input int free_start, input int records_start);
    longint used;
    model_try(free_start, records_start);
    used = free_start - m_pass1_free;
    for (int k = 0; k < 8; k++) begin
      int candidate;
      if (quiet_burst > 1) candidate = int'(used) + pick(1, quiet_burst - 1);
      else candidate = int'(used) + even_size * pick(1, 64) + 1;
      model_try(candidate, records_start);
      if (quiet_burst > 1 && tried.refused_bursts > seen.refused_bursts) return candidate;
      if (even_size > 0 && tried.fill_passes > seen.fill_passes) return candidate;
    end
    return free_start;
  endfunction

  // The non-assured class reports small queues only, so its share pass can
  // meet every demand and leave words over. Its fill pass must then be
  // skipped. It is the first class served, so it sees the most free words.
  function automatic void light_class();
    for (int e = 0; e < NUM_ALLOC; e++) begin
      if (cfg_mem[e].surplus_class == CLASS_NA) begin
        if (!cfg_mem[e].reporting) begin
          cfg_mem[e].reporting = 1'b1;
          new_mem[e] = 1'b1;
        end
        rep_mem[e].valid = 1'b1;
        rep_mem[e].occupancy = OCC_W'(pick(1, 38400 / NUM_ALLOC));
        rep_mem[e].grant_ref = state_mem[e].grant_count;
      end
    end
  endfunction

  // The non-assured class holds the first few entries of the table alone,
  // with equal weights, cleared remainders and a fixed word a map, so that
  // pass 1 makes their records before the record limit. With one word over a
  // multiple of their number, the first round leaves that word and the next
  // two rounds want none, so the fill pass takes it.
  int even_size;

  function automatic void even_class();
    int weight = pick(1, 255);
    even_size = pick(4, 8);
    for (int e = 0; e < NUM_ALLOC; e++) begin
      config_t c = cfg_mem[e];
      if (e < even_size) begin
        c.enable = 1'b1;
        c.reporting = 1'b0;
        c.surplus_class = CLASS_NA;
        c.weight = WEIGHT_W'(weight);
        c.fixed_words = GRANT_W'(1);
        c.service_interval = '0;
        c.assured_rate = '0;
        c.assured_bucket = '0;
        c.max_rate = 16'hFFFF;
        c.max_bucket = 16'hFFFF;
        onu_mem[c.onu].enabled = 1'b1;
        onu_mem[c.onu].low_power = 1'b0;
        new_mem[e] = 1'b1;
      end else if (c.surplus_class == CLASS_NA) begin
        c.surplus_class = surplus_class_e'(pick(2, NUM_CLASSES));
        new_mem[e] = 1'b1;
      end
      cfg_mem[e] = c;
    end
  endfunction

  // One ONU has nothing due in pass 1, so it makes no record there and its
  // burst cost stands in the reserve of the non-assured class, where one of
  // its entries goes. Capacity aimed below that cost refuses the entry.
  int quiet_burst;

  function automatic void quiet_onu();
    int chosen = pick(0, NUM_ALLOC - 1);
    int u = int'(cfg_mem[chosen].onu);
    for (int p = 0; p < NUM_PROFILES; p++) begin
      if (build_cfg.overhead[p] > build_cfg.overhead[onu_mem[u].profile]) onu_mem[u].profile = PROFILE_W'(p);
    end
    quiet_burst = int'(build_cfg.overhead[onu_mem[u].profile]);
    onu_mem[u].enabled = 1'b1;
    onu_mem[u].low_power = 1'b0;
    onu_mem[u].fwi = 1'b0;
    onu_mem[u].ploamu = 1'b0;
    for (int e = 0; e < NUM_ALLOC; e++) begin
      config_t c = cfg_mem[e];
      if (int'(c.onu) != u) continue;
      c.fixed_words = '0;
      c.assured_rate = '0;
      c.assured_bucket = '0;
      c.dbru_period = '0;
      if (e == chosen) begin
        c.enable = 1'b1;
        c.reporting = 1'b0;
        c.surplus_class = CLASS_NA;
        c.weight = WEIGHT_W'(pick(1, 255));
        c.max_rate = 16'hFFFF;
        c.max_bucket = 16'hFFFF;
      end
      if (c != cfg_mem[e]) begin
        cfg_mem[e] = c;
        new_mem[e] = 1'b1;
      end
    end
  endfunction

  // ------------------------------------------------------------------------
  // One build

  int shortfall_seen;
  int cut_seen;
  int shortfall_base;
  int cut_base;
  bit counting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shortfall_seen <= 0;
      cut_seen <= 0;
    end else if (counting) begin
      if (shortfall) shortfall_seen <= shortfall_seen + 1;
      if (record_cut) cut_seen <= cut_seen + 1;
    end
  end

  // Config reads from the surplus start to its done pulse
  int surplus_reads;
  bit in_surplus;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_surplus <= 1'b0;
      surplus_reads <= 0;
    end else begin
      if (surplus_start) in_surplus <= 1'b1;
      else if (surplus_done) in_surplus <= 1'b0;
      if (surplus_start) surplus_reads <= int'(cfg_rd_en);
      else if (in_surplus && cfg_rd_en) surplus_reads <= surplus_reads + 1;
    end
  end

  int pass1_cycles_worst;
  int surplus_cycles_worst;
  int build_cycles_worst;
  int late_rounds_worst;
  int late_reads_worst;
  int seen_late_round_builds;
  int seen_round_limit_builds;
  int seen_long_limit_builds;
  bit limit_build;

  task automatic wait_done(input bit surplus, output int cycles);
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
      if (cycles > BUDGET) tb_fail($sformatf("no done within %0d cycles", BUDGET));
    end while (!(surplus ? surplus_done : pass1_done));
  endtask

  task automatic run_build(input bit abort);
    int free_start;
    int records_start;
    int pass1_cycles;
    int surplus_cycles;
    int gap;

    free_start = limit_build ? limit_free : build_cfg.frame_words;
    if (!limit_build && chance(30)) free_start = pick(0, free_start);
    records_start = 0;
    // Every fourth records build has records to spare, so a class's record
    // point must outlast a map that starts from its hold point
    if (mix == MIX_RECORDS) records_start = build_number % 4 == 2 ? 0 : pick(MAP_RECORDS * 3 / 4, MAP_RECORDS);
    else if (mix == MIX_BUDGET && !limit_build && build_number % 2 == 1) records_start = MAP_RECORDS;
    else if (!limit_build && chance(20)) records_start = pick(0, 8);
    if (even_size > 0 && records_start > MAP_RECORDS - even_size) records_start = MAP_RECORDS - even_size;
    if (quiet_burst > 1 || even_size > 0) free_start = aim_free(free_start, records_start);

    // The model starts from the tables as they are now
    m_cfg   = cfg_mem;
    m_state = state_mem;
    m_new   = new_mem;
    m_rep   = rep_mem;
    pass_model::build(free_start, records_start);

    @(posedge clk);
    build_start <= 1'b1;
    @(posedge clk);
    build_start <= 1'b0;
    free_init <= WORD_W'(free_start);
    records_init <= COUNT_W'(records_start);
    repeat (pick(1, 6)) @(posedge clk);
    shortfall_base = shortfall_seen;
    cut_base = cut_seen;
    counting <= 1'b1;
    pass1_start <= 1'b1;
    @(posedge clk);
    pass1_start <= 1'b0;
    wait_done(1'b0, pass1_cycles);
    gap = pick(1, 4);
    repeat (gap) @(posedge clk);
    if (abort) begin
      surplus_start <= 1'b1;
      @(posedge clk);
      surplus_start <= 1'b0;
      repeat (pick(1, 20 * NUM_ALLOC)) @(posedge clk);
      rst_n <= 1'b0;
      counting <= 1'b0;
      clear_points();
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      return;
    end
    surplus_start <= 1'b1;
    @(posedge clk);
    surplus_start <= 1'b0;
    wait_done(1'b1, surplus_cycles);
    repeat (4) @(posedge clk);
    counting <= 1'b0;
    @(posedge clk);

    // The tables against the model
    for (int e = 0; e < NUM_ALLOC; e++) begin
      string where;
      where = $sformatf("build %0d entry %0d (%s)", build_number, e, show_entry(e));
      if (state_mem[e] !== m_state[e]) begin
        tb_fail({where, ": state ", show_state(state_mem[e]), ", model ", show_state(m_state[e])});
      end
      if (new_mem[e] !== m_new[e]) begin
        tb_fail({where, $sformatf(": new flag %0d, model %0d", new_mem[e], m_new[e])});
      end
      if (rep_mem[e] !== m_rep[e]) begin
        tb_fail({where, ": report ", show_report(rep_mem[e]), ", model ", show_report(m_rep[e])});
      end
    end
    if (shortfall_seen - shortfall_base != m_shortfalls) begin
      tb_fail($sformatf(
              "build %0d shortfalls %0d, model %0d",
              build_number,
              shortfall_seen - shortfall_base,
              m_shortfalls
              ));
    end
    if (cut_seen - cut_base != m_cuts) begin
      tb_fail($sformatf(
              "build %0d record cuts %0d, model %0d", build_number, cut_seen - cut_base, m_cuts));
    end
    if (surplus_reads != m_surplus_reads) begin
      tb_fail($sformatf(
              "build %0d surplus read %0d configs, model %0d",
              build_number,
              surplus_reads,
              m_surplus_reads
              ));
    end
    seen.shortfalls += m_shortfalls;
    seen.cuts += m_cuts;

    if (m_late_rounds > 0) seen_late_round_builds++;
    if (m_late_rounds > late_rounds_worst) late_rounds_worst = m_late_rounds;
    if (m_late_rounds == 4) seen_round_limit_builds++;
    if (m_late_reads > late_reads_worst) late_reads_worst = m_late_reads;

    // The rounds after the third read a quarter of the records a round or
    // more. The classes after the long one cannot run their rounds as well,
    // because its fill pass gives its light entries the capacity left.
    if (limit_build && m_late_rounds == 4 && m_class_rounds[0] == 7 && m_class_fill[0]
        && m_late_reads >= (NUM_ALLOC < MAP_RECORDS ? NUM_ALLOC : MAP_RECORDS)) begin
      seen_long_limit_builds++;
    end

    if (pass1_cycles > pass1_cycles_worst) pass1_cycles_worst = pass1_cycles;
    if (surplus_cycles > surplus_cycles_worst) surplus_cycles_worst = surplus_cycles;
    if (pass1_cycles + surplus_cycles > build_cycles_worst) begin
      build_cycles_worst = pass1_cycles + surplus_cycles;
    end
  endtask

  // ------------------------------------------------------------------------
  // Tests

  initial begin
    int builds;
    int aborts;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unit_pass_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    case (test_name)
      "unit_pass_random":   mix = MIX_RANDOM;
      "unit_pass_saturate": mix = MIX_SATURATE;
      "unit_pass_records":  mix = MIX_RECORDS;
      "unit_pass_budget":   mix = MIX_BUDGET;
      default: begin
        test_name = {test_name, " (unknown test)"};
        tb_fail("no such test");
      end
    endcase
    builds = mix == MIX_BUDGET ? 8 : (NUM_ALLOC >= 1024 ? 12 : 30);

    rst_n = 1'b0;
    build_start = 1'b0;
    pass1_start = 1'b0;
    surplus_start = 1'b0;
    counting = 1'b0;
    limit_build = 1'b0;
    free_init = '0;
    records_init = '0;
    clear_points();
    build_number = int'($urandom % 1024);
    random_build_cfg();
    random_tables();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    aborts = 0;
    for (int b = 0; b < builds; b++) begin
      bit abort;
      abort = mix == MIX_RANDOM && b > 0 && chance(8);
      // Every fourth budget build runs the round limit over a long list
      limit_build = mix == MIX_BUDGET && build_number % 4 == 3;
      if (limit_build) round_limit_class();
      run_build(abort);
      if (abort) aborts++;
      stand_in_layout();
      change_between_builds();
      if (mix == MIX_RANDOM && chance(30)) light_class();
      quiet_burst = 0;
      even_size = 0;
      if (mix == MIX_RANDOM && chance(30)) quiet_onu();
      if (mix == MIX_RECORDS && chance(30)) even_class();
      build_number++;
    end

    metric("builds", $sformatf("%0d", builds));
    metric("aborted_builds", $sformatf("%0d", aborts));
    metric("pass1_cycles_worst", $sformatf("%0d", pass1_cycles_worst));
    metric("surplus_cycles_worst", $sformatf("%0d", surplus_cycles_worst));
    metric("pass_cycles_worst", $sformatf("%0d", build_cycles_worst));
    metric("share_passes", $sformatf("%0d", seen.share_passes));
    metric("extra_share_rounds", $sformatf("%0d", seen.extra_rounds));
    metric("builds_with_round_after_third", $sformatf("%0d", seen_late_round_builds));
    metric("rounds_after_third_worst", $sformatf("%0d", late_rounds_worst));
    metric("builds_at_round_limit", $sformatf("%0d", seen_round_limit_builds));
    metric("late_round_reads_worst", $sformatf("%0d", late_reads_worst));
    metric("long_list_limit_builds", $sformatf("%0d", seen_long_limit_builds));
    metric("record_room_caps", $sformatf("%0d", seen.room_caps));
    metric("fill_passes", $sformatf("%0d", seen.fill_passes));
    metric("fills_ruled_out", $sformatf("%0d", seen.fills_ruled_out));
    metric("surplus_grants", $sformatf("%0d", seen.surplus_grants));
    metric("surplus_records", $sformatf("%0d", seen.surplus_records));
    metric("report_clears", $sformatf("%0d", seen.report_clears));
    metric("new_config_resets", $sformatf("%0d", seen.new_resets));
    metric("record_limit_hits", $sformatf("%0d", seen.records_full));
    metric("fixed_words_capped", $sformatf("%0d", seen.lim_caps));
    metric("shortfalls", $sformatf("%0d", seen.shortfalls));
    metric("reserved_shares", $sformatf("%0d", seen.reserved_shares));
    metric("record_cuts", $sformatf("%0d", seen.cuts));
    metric("least_wants", $sformatf("%0d", seen.least_wants));
    metric("hold_cuts", $sformatf("%0d", seen.hold_cuts));
    metric("hold_cuts_to_zero", $sformatf("%0d", seen.hold_zeros));
    metric("remainder_carries", $sformatf("%0d", seen.carries));
    metric("carries_after_grant", $sformatf("%0d", seen.partial_carries));
    metric("refused_for_record", $sformatf("%0d", seen.refused_records));
    metric("refused_for_burst", $sformatf("%0d", seen.refused_bursts));
    metric("start_points_at_refused", $sformatf("%0d", seen.refused_starts));
    metric("start_points_moved_on", $sformatf("%0d", seen.moved_starts));
    metric("rounds_from_hold_point", $sformatf("%0d", seen.hold_rounds));
    metric("rounds_from_record_point", $sformatf("%0d", seen.record_rounds));
    metric("record_point_rounds_unrefused", $sformatf("%0d", seen.record_rounds_unrefused));
    metric("record_point_rounds_after_hold", $sformatf("%0d", seen.record_rounds_resumed));

    // Each test must reach what it is about
    if (seen.share_passes == 0 || seen.surplus_grants == 0) tb_fail("no surplus grant made");
    if (mix != MIX_BUDGET && seen.reserved_shares == 0) tb_fail("no share with a burst reserve");
    if (seen.new_resets == 0) tb_fail("no config reset");
    if (mix != MIX_BUDGET && seen.report_clears == 0) tb_fail("no report cleared");
    if (mix == MIX_RECORDS && seen.records_full == 0) tb_fail("record limit never reached");
    // Under saturation the later share rounds mostly leave no word for the
    // fill pass, so the even class and the long class aim at it
    if ((mix == MIX_RECORDS || mix == MIX_BUDGET) && seen.fill_passes == 0) tb_fail("no fill pass");

    // The record limit refuses entries, which leave the list before another
    // pass, and moves start points to them. Where pass 1 fills the records,
    // the quiet ONU's entry is refused a record before its burst cost counts.
    if (mix == MIX_RECORDS && seen.refused_records == 0) tb_fail("no entry refused a record before another pass");
    if ((mix == MIX_RECORDS || mix == MIX_BUDGET) && seen.moved_starts == 0) begin
      tb_fail("no start point moved to a refused entry");
    end
    if (mix == MIX_RECORDS && seen.record_rounds == 0) tb_fail("no first round from a record point");
    if (mix == MIX_RECORDS && seen.hold_rounds == 0) tb_fail("no first round from a hold point");
    if (mix == MIX_RECORDS && seen.record_rounds_resumed == 0) begin
      tb_fail("no record point kept through a map started from the hold point");
    end
    if (mix == MIX_RANDOM && NUM_ALLOC <= MAP_RECORDS && seen.refused_bursts == 0) begin
      tb_fail("no entry refused for its burst cost before another pass");
    end
    if (mix == MIX_SATURATE && seen.room_caps == 0) tb_fail("no share held to the record size");
    if (mix == MIX_SATURATE && seen.extra_rounds == 0) tb_fail("no second share round");

    // With more entries than records, pass 1 mostly fills the map and the
    // record limit keeps the light class eligible, so only the smaller
    // builds must see it skip its fill pass.
    if (mix == MIX_RANDOM && NUM_ALLOC <= MAP_RECORDS && seen.fills_ruled_out == 0) begin
      tb_fail("no fill pass ruled out by met demand");
    end
    // A refused entry leaves the list, so only entries with a record go on
    // past the first round. The long class's eight passes over its list,
    // after every class's first round, read four entries a table entry, at
    // one config read every other cycle.
    if (mix == MIX_BUDGET && surplus_cycles_worst < 8 * NUM_ALLOC) begin
      tb_fail($sformatf("budget test ran only %0d surplus cycles", surplus_cycles_worst));
    end
    if (mix == MIX_BUDGET && seen_long_limit_builds == 0) begin
      tb_fail("no build ran four rounds after a third over a long list");
    end

    // Our part of the build: pass 1, each entry read in its class's first
    // round, up to three list passes of every class, four rounds after a
    // third and nineteen divides
    if (build_cycles_worst > 22 * NUM_ALLOC + 256) begin
      tb_fail($sformatf("passes took %0d cycles", build_cycles_worst));
    end
    tb_pass();
  end

endmodule
