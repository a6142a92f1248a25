// The four entry tables of the engine: config, state, report and snapshot, each
// on a one-port RAM. Every RAM alternates between slot A, where the build reads
// and layout writes snapshots, and slot B, where the build writes state and
// reports and the report unit reads snapshots. After reset we walk every entry
// of every table once before anything else may use them. Software commands take
// the slots that the build would use, so they never meet a request of the
// report unit.
module rbl_dba_tables
  import rbl_dba_pkg::*;
#(
    parameter int NUM_ALLOC = 256,
    parameter int G_START   = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_slot,
    input logic i_build_busy,

    // Build and report unit requests
    input  logic                                          i_cfg_rd_en,
    input  logic      [            $clog2(NUM_ALLOC)-1:0] i_cfg_rd_addr,
    input  logic                                          i_state_rd_en,
    input  logic      [            $clog2(NUM_ALLOC)-1:0] i_state_rd_addr,
    input  logic                                          i_state_wr_en,
    input  logic      [            $clog2(NUM_ALLOC)-1:0] i_state_wr_addr,
    input  state_t                                        i_state_wr_data,
    input  logic                                          i_state_wr_clear_new,
    input  logic                                          i_rep_rd_en,
    input  logic      [            $clog2(NUM_ALLOC)-1:0] i_rep_rd_addr,
    input  logic                                          i_rep_wr_en,
    input  logic      [            $clog2(NUM_ALLOC)-1:0] i_rep_wr_addr,
    input  report_t                                       i_rep_wr_data,
    input  logic                                          i_snap_wr_en,
    input  logic      [$clog2(NUM_ALLOC)+SNAP_SLOT_W-1:0] i_snap_wr_addr,
    input  snapshot_t                                     i_snap_wr_data,
    input  logic                                          i_snap_rd_en,
    input  logic      [$clog2(NUM_ALLOC)+SNAP_SLOT_W-1:0] i_snap_rd_addr,
    output config_t                                       o_cfg_rd_data,
    output state_t                                        o_state_rd_data,
    output logic                                          o_state_rd_new,
    output report_t                                       o_rep_rd_data,
    output snapshot_t                                     o_snap_rd_data,

    // Software commands
    input  logic                                       i_sw_valid,
    input  logic                                       i_sw_write,
    input  table_e                                     i_sw_table,
    input  logic   [$clog2(NUM_ALLOC)+SNAP_SLOT_W-1:0] i_sw_index,
    input  logic   [                     CONFIG_W-1:0] i_sw_wdata,
    output logic                                       o_sw_done,
    output logic   [                     CONFIG_W-1:0] o_sw_rdata,
    output logic                                       o_sw_idle,
    output logic                                       o_init_done
);

  localparam int ALLOC_W = $clog2(NUM_ALLOC);
  localparam int SNAP_ADDR_W = ALLOC_W + SNAP_SLOT_W;
  localparam int SNAP_DEPTH = NUM_ALLOC * SNAP_SLOTS;
  localparam logic SLOT_A = 1'b0;
  localparam logic SLOT_B = 1'b1;
  localparam logic [G_W-1:0] G_INIT = G_W'((1 << G_W) - G_START);

  // Init walk: one snapshot slot a cycle, and the other tables in the first
  // NUM_ALLOC cycles, since nothing else uses the RAMs yet
  logic init_done_r;
  logic [SNAP_ADDR_W-1:0] init_count_r;
  logic init_walk;
  logic init_entry;
  logic [ALLOC_W-1:0] init_addr;

  assign init_walk  = !init_done_r;
  assign init_entry = init_walk && init_count_r < SNAP_ADDR_W'(NUM_ALLOC);
  assign init_addr  = init_count_r[ALLOC_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r  <= 1'b0;
      init_count_r <= '0;
    end else if (init_walk) begin
      init_count_r <= init_count_r + 1'b1;
      if (init_count_r == SNAP_ADDR_W'(SNAP_DEPTH - 1)) begin
        init_done_r <= 1'b1;
      end
    end
  end

  // Software command. The register block holds the command fields from the
  // request to the done pulse. A request seen in the first cycle of a build was
  // accepted before its frame start, so it is taken and run before pass 1.
  //
  // A read takes one slot A access. A config write first reads the old entry
  // in slot A and writes the new one in the slot B after it. When the write
  // moves the entry to another Alloc-ID or ONU, we then clear its eight
  // snapshot slots and last its report, all in slot A. The report unit reads a
  // snapshot in slot B and writes the report two cycles later, so clearing the
  // report after every snapshot also removes a report that passed its lookup
  // just before the snapshots went.
  typedef enum logic [1:0] {
    SW_ACCESS,
    SW_COMPARE,
    SW_CLEAR
  } sw_step_e;

  localparam int CLEAR_W = SNAP_SLOT_W + 1;

  logic busy_prev_r;
  logic sw_take;
  logic sw_active_r;
  sw_step_e sw_step_r;
  logic sw_done_r;
  logic [CLEAR_W-1:0] clear_count_r;
  logic sw_access;
  logic sw_write;
  logic sw_moved;
  logic sw_clear;
  logic sw_snap_clear;
  logic sw_rep_clear;
  logic [ALLOC_W-1:0] sw_entry;
  config_t sw_config;

  assign sw_take = i_sw_valid && !sw_active_r && init_done_r && !(i_build_busy && busy_prev_r);
  assign sw_access = sw_active_r && !sw_done_r && sw_step_r == SW_ACCESS && i_slot == SLOT_A;
  assign sw_write = sw_active_r && !sw_done_r && sw_step_r == SW_COMPARE;
  assign sw_clear = sw_active_r && !sw_done_r && sw_step_r == SW_CLEAR && i_slot == SLOT_A;
  assign sw_snap_clear = sw_clear && !clear_count_r[SNAP_SLOT_W];
  assign sw_rep_clear = sw_clear && clear_count_r[SNAP_SLOT_W];
  assign sw_entry = i_sw_index[ALLOC_W-1:0];
  assign sw_moved = o_cfg_rd_data.alloc_id != sw_config.alloc_id
      || o_cfg_rd_data.onu != sw_config.onu;

  // Reserved config bits are not stored
  always_comb begin
    sw_config = i_sw_wdata;
    sw_config.reserved0 = '0;
    sw_config.reserved1 = '0;
    sw_config.reserved2 = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_prev_r <= 1'b0;
      sw_active_r <= 1'b0;
      sw_step_r <= SW_ACCESS;
      sw_done_r <= 1'b0;
      clear_count_r <= '0;
    end else begin
      busy_prev_r <= i_build_busy;
      sw_done_r   <= 1'b0;
      if (sw_take) begin
        sw_active_r <= 1'b1;
        sw_step_r <= SW_ACCESS;
        clear_count_r <= '0;
      end
      if (sw_done_r) begin
        sw_active_r <= 1'b0;
      end
      if (sw_access) begin
        if (i_sw_write) begin
          sw_step_r <= SW_COMPARE;
        end else begin
          sw_done_r <= 1'b1;
        end
      end
      if (sw_write) begin
        if (sw_moved) begin
          sw_step_r <= SW_CLEAR;
        end else begin
          sw_done_r <= 1'b1;
        end
      end
      if (sw_clear) begin
        clear_count_r <= clear_count_r + 1'b1;
        if (sw_rep_clear) begin
          sw_done_r <= 1'b1;
        end
      end
    end
  end

  // Config RAM: build and software reads in slot A, software writes in slot B
  logic cfg_en;
  logic cfg_we;
  logic [ALLOC_W-1:0] cfg_addr;
  config_t cfg_wdata;
  logic sw_cfg_read;

  assign sw_cfg_read = sw_access && (i_sw_write || i_sw_table == TABLE_CONFIG);
  assign cfg_en = init_entry || i_cfg_rd_en || sw_cfg_read || sw_write;
  assign cfg_we = init_entry || sw_write;
  assign cfg_wdata = init_walk ? '0 : sw_config;

  always_comb begin
    if (init_walk) begin
      cfg_addr = init_addr;
    end else if (sw_cfg_read || sw_write) begin
      cfg_addr = sw_entry;
    end else begin
      cfg_addr = i_cfg_rd_addr;
    end
  end

  rbl_dba_ram_1p #(
      .DEPTH(NUM_ALLOC),
      .WIDTH(CONFIG_W)
  ) u_cfg_ram (
      .i_clk  (i_clk),
      .i_en   (cfg_en),
      .i_we   (cfg_we),
      .i_addr (cfg_addr),
      .i_wdata(cfg_wdata),
      .o_rdata(o_cfg_rd_data)
  );

  // State RAM: build and software reads in slot A, build writes in slot B
  localparam state_t STATE_INIT = '{grant_count: G_INIT, default: '0};

  logic state_en;
  logic state_we;
  logic [ALLOC_W-1:0] state_addr;
  state_t state_wdata;
  logic sw_state_read;

  assign sw_state_read = sw_access && !i_sw_write && i_sw_table == TABLE_STATE;
  assign state_en = init_entry || i_state_rd_en || i_state_wr_en || sw_state_read;
  assign state_we = init_entry || i_state_wr_en;
  assign state_wdata = init_walk ? STATE_INIT : i_state_wr_data;

  always_comb begin
    if (init_walk) begin
      state_addr = init_addr;
    end else if (sw_state_read) begin
      state_addr = sw_entry;
    end else if (i_slot == SLOT_B) begin
      state_addr = i_state_wr_addr;
    end else begin
      state_addr = i_state_rd_addr;
    end
  end

  rbl_dba_ram_1p #(
      .DEPTH(NUM_ALLOC),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_en   (state_en),
      .i_we   (state_we),
      .i_addr (state_addr),
      .i_wdata(state_wdata),
      .o_rdata(o_state_rd_data)
  );

  // New-configuration flags, set by a config write and cleared by the pass
  // that takes the new config over
  logic [NUM_ALLOC-1:0] new_r;
  logic state_rd_new_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_r <= '0;
      state_rd_new_r <= 1'b0;
    end else begin
      if (sw_write) begin
        new_r[sw_entry] <= 1'b1;
      end
      if (i_state_wr_en && i_state_wr_clear_new) begin
        new_r[i_state_wr_addr] <= 1'b0;
      end
      if (i_state_rd_en) begin
        state_rd_new_r <= new_r[i_state_rd_addr];
      end
    end
  end

  assign o_state_rd_new = state_rd_new_r;

  // Report RAM: build and software reads in slot A, build and report unit
  // writes in slot B
  logic rep_en;
  logic rep_we;
  logic [ALLOC_W-1:0] rep_addr;
  report_t rep_wdata;
  logic sw_rep_read;

  assign sw_rep_read = sw_access && !i_sw_write && i_sw_table == TABLE_REPORT;
  assign rep_en = init_entry || i_rep_rd_en || i_rep_wr_en || sw_rep_read || sw_rep_clear;
  assign rep_we = init_entry || i_rep_wr_en || sw_rep_clear;
  assign rep_wdata = (init_walk || sw_rep_clear) ? '0 : i_rep_wr_data;

  always_comb begin
    if (init_walk) begin
      rep_addr = init_addr;
    end else if (sw_rep_read || sw_rep_clear) begin
      rep_addr = sw_entry;
    end else if (i_slot == SLOT_B) begin
      rep_addr = i_rep_wr_addr;
    end else begin
      rep_addr = i_rep_rd_addr;
    end
  end

  rbl_dba_ram_1p #(
      .DEPTH(NUM_ALLOC),
      .WIDTH(REPORT_W)
  ) u_rep_ram (
      .i_clk  (i_clk),
      .i_en   (rep_en),
      .i_we   (rep_we),
      .i_addr (rep_addr),
      .i_wdata(rep_wdata),
      .o_rdata(o_rep_rd_data)
  );

  // Snapshot RAM: layout writes and software reads in slot A, report unit
  // reads in slot B
  logic snap_en;
  logic snap_we;
  logic [SNAP_ADDR_W-1:0] snap_addr;
  snapshot_t snap_wdata;
  logic sw_snap_read;

  assign sw_snap_read = sw_access && !i_sw_write && i_sw_table == TABLE_SNAPSHOT;
  assign snap_en = init_walk || i_snap_wr_en || i_snap_rd_en || sw_snap_read || sw_snap_clear;
  assign snap_we = init_walk || i_snap_wr_en || sw_snap_clear;
  assign snap_wdata = (init_walk || sw_snap_clear) ? '0 : i_snap_wr_data;

  always_comb begin
    if (init_walk) begin
      snap_addr = init_count_r;
    end else if (sw_snap_read) begin
      snap_addr = i_sw_index;
    end else if (sw_snap_clear) begin
      snap_addr = {sw_entry, clear_count_r[SNAP_SLOT_W-1:0]};
    end else if (i_slot == SLOT_B) begin
      snap_addr = i_snap_rd_addr;
    end else begin
      snap_addr = i_snap_wr_addr;
    end
  end

  rbl_dba_ram_1p #(
      .DEPTH(SNAP_DEPTH),
      .WIDTH(SNAPSHOT_W)
  ) u_snap_ram (
      .i_clk  (i_clk),
      .i_en   (snap_en),
      .i_we   (snap_we),
      .i_addr (snap_addr),
      .i_wdata(snap_wdata),
      .o_rdata(o_snap_rd_data)
  );

  // Software result, one cycle after the access
  always_comb begin
    case (i_sw_table)
      TABLE_CONFIG: o_sw_rdata = o_cfg_rd_data;
      TABLE_STATE: o_sw_rdata = CONFIG_W'(o_state_rd_data);
      TABLE_REPORT: o_sw_rdata = CONFIG_W'(o_rep_rd_data);
      default: o_sw_rdata = CONFIG_W'(o_snap_rd_data);
    endcase
  end

  assign o_sw_done   = sw_done_r;
  assign o_sw_idle   = !sw_active_r && !sw_take;
  assign o_init_done = init_done_r;

`ifndef SYNTHESIS
  // Assertions

  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  logic build_reads_a;
  logic build_writes_b;

  assign build_reads_a  = i_cfg_rd_en || i_state_rd_en || i_rep_rd_en || i_snap_wr_en;
  assign build_writes_b = i_state_wr_en || i_rep_wr_en || i_snap_rd_en;

  // Every request keeps to its slot
  assert property (build_reads_a |-> i_slot == SLOT_A)
  else $error("slot A request in slot B");

  assert property (build_writes_b |-> i_slot == SLOT_B)
  else $error("slot B request in slot A");

  // Nothing but the walk uses the tables before it is done
  assert property (init_walk |-> !build_reads_a && !build_writes_b && !sw_active_r)
  else $error("table request during the init walk");

  // A software access meets no other request of its RAM
  assert property (sw_cfg_read || sw_write |-> !i_cfg_rd_en)
  else $error("software config access meets a build read");

  assert property (sw_state_read |-> !i_state_rd_en && !i_state_wr_en)
  else $error("software state read meets a build access");

  assert property (sw_rep_read || sw_rep_clear |-> !i_rep_rd_en && !i_rep_wr_en)
  else $error("software report access meets a unit access");

  assert property (sw_snap_read || sw_snap_clear |-> !i_snap_wr_en && !i_snap_rd_en)
  else $error("software snapshot access meets a unit access");

  // Only config is written by software, within range
  assert property (sw_active_r && i_sw_write |-> i_sw_table == TABLE_CONFIG
                   && 32'(i_sw_index) < NUM_ALLOC)
  else $error("refused software write reached the tables");

  assert property (sw_active_r && i_sw_table != TABLE_SNAPSHOT |-> 32'(i_sw_index) < NUM_ALLOC)
  else $error("software index out of range");

  // One done pulse for each command taken
  assert property (o_sw_done |-> sw_active_r)
  else $error("table command done while none is in flight");

  // The command fields hold while the command is in flight
  assert property (sw_active_r |-> i_sw_valid && $stable(
      i_sw_write
  ) && $stable(
      i_sw_table
  ) && $stable(
      i_sw_index
  ) && $stable(
      i_sw_wdata
  ))
  else $error("software command changed in flight");

  // The walk ends within its bound
  logic [31:0] walk_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_cycles_r <= '0;
    end else if (init_walk) begin
      walk_cycles_r <= walk_cycles_r + 1;
    end
  end

  assert property (walk_cycles_r <= 2 * SNAP_SLOTS * NUM_ALLOC)
  else $error("init walk over its bound");
`endif

endmodule
