`timescale 1ps / 1fs

// Unit testbench of the ONU state: random events, builds and PLOAMu clears
// against a reference array kept here from the ONU state rules
module rbl_dba_onu_tb
  import rbl_dba_pkg::*;
#(
    // Every build sets all three; this bench uses NUM_ONU only
    parameter int NUM_ALLOC   = 64,
    parameter int NUM_ONU     = 16,
    parameter int MAP_RECORDS = 64
);

  localparam int ONU_IDX_W = $clog2(NUM_ONU);
  localparam int CYCLES = 20_000;

  logic clk = 1'b0;
  logic rst_n;
  logic init_done;
  logic build_busy;
  logic onu_valid;
  logic onu_ready;
  logic [ONU_W-1:0] onu_index;
  onu_event_e onu_event;
  logic [PROFILE_W-1:0] onu_profile;
  logic [ONU_IDX_W-1:0] pass_index;
  onu_state_t pass_state;
  logic [ONU_IDX_W-1:0] layout_index;
  onu_state_t layout_state;
  logic ploamu_clear;
  logic [ONU_IDX_W-1:0] ploamu_clear_index;

  string test_name;
  int seed;
  bit result_done = 1'b0;

  always #804 clk = ~clk;

  rbl_dba_onu #(
      .NUM_ONU(NUM_ONU)
  ) dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_init_done         (init_done),
      .i_build_busy        (build_busy),
      .i_onu_valid         (onu_valid),
      .o_onu_ready         (onu_ready),
      .i_onu_index         (onu_index),
      .i_onu_event         (onu_event),
      .i_onu_profile       (onu_profile),
      .i_pass_index        (pass_index),
      .o_pass_state        (pass_state),
      .i_layout_index      (layout_index),
      .o_layout_state      (layout_state),
      .i_ploamu_clear      (ploamu_clear),
      .i_ploamu_clear_index(ploamu_clear_index)
  );

  function automatic void tb_fail(input string reason);
    if (!result_done) begin
      result_done = 1'b1;
      $display("RESULT FAIL %s: %s", test_name, reason);
      $fatal(1, "%s", reason);
    end
  endfunction

  // Reference state
  onu_state_t model[NUM_ONU];
  int taken_events;
  int ignored_events;
  int clears;

  function automatic void model_reset();
    foreach (model[u]) model[u] = '0;
  endfunction

  function automatic void model_event(input int index, input onu_event_e kind,
                                      input logic [PROFILE_W-1:0] profile);
    if (index >= NUM_ONU) begin
      ignored_events++;
      return;
    end
    case (kind)
      ONU_ENABLE:        model[index].enabled = 1'b1;
      ONU_DISABLE:       model[index].enabled = 1'b0;
      ONU_SET_PROFILE:   model[index].profile = profile;
      ONU_LOW_POWER_IN:  model[index].low_power = 1'b1;
      ONU_LOW_POWER_OUT: model[index].low_power = 1'b0;
      ONU_FWI_ON:        model[index].fwi = 1'b1;
      ONU_FWI_OFF:       model[index].fwi = 1'b0;
      ONU_PLOAMU:        model[index].ploamu = 1'b1;
      default:           ;
    endcase
  endfunction

  // Stimulus: random events held until taken, init walk and builds of random
  // length, clears inside builds, and a second reset in the middle
  initial begin
    int build_left;
    int init_left;
    bit event_taken;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unit_onu_random";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));

    rst_n = 1'b0;
    init_done = 1'b0;
    build_busy = 1'b0;
    onu_valid = 1'b0;
    onu_index = '0;
    onu_event = ONU_ENABLE;
    onu_profile = '0;
    pass_index = '0;
    layout_index = '0;
    ploamu_clear = 1'b0;
    ploamu_clear_index = '0;
    model_reset();
    build_left  = 0;
    init_left   = 20;
    event_taken = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Expected outputs in this cycle
      if (!rst_n && onu_ready) tb_fail("ready in reset");
      if (rst_n && onu_ready != (init_done && !build_busy)) begin
        tb_fail($sformatf(
                "ready %0b with init done %0b and build %0b", onu_ready, init_done, build_busy));
      end
      if (pass_state !== model[pass_index]) begin
        tb_fail($sformatf(
                "cycle %0d pass read of ONU %0d: %p, expected %p",
                cycle,
                pass_index,
                pass_state,
                model[pass_index]
                ));
      end
      if (layout_state !== model[layout_index]) begin
        tb_fail($sformatf(
                "cycle %0d layout read of ONU %0d: %p, expected %p",
                cycle,
                layout_index,
                layout_state,
                model[layout_index]
                ));
      end

      // An event offered in the last cycle was taken at its end if ready was high
      if (event_taken) onu_valid = 1'b0;

      // Next inputs
      pass_index   = ONU_IDX_W'($urandom_range(NUM_ONU - 1));
      layout_index = ONU_IDX_W'($urandom_range(NUM_ONU - 1));

      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        init_done = 1'b0;
        build_busy = 1'b0;
        build_left = 0;
        init_left = 30;
      end else if (!rst_n && cycle > 3) begin
        rst_n = 1'b1;
      end

      if (rst_n && !init_done) begin
        if (init_left == 0) init_done = 1'b1;
        else init_left--;
      end

      if (rst_n && init_done) begin
        if (build_left > 0) begin
          build_left--;
          build_busy = build_left > 0;
        end else if ($urandom_range(40) == 0) begin
          build_left = $urandom_range(30, 1);
          build_busy = 1'b1;
        end
      end

      ploamu_clear = build_busy && $urandom_range(3) == 0;
      ploamu_clear_index = ONU_IDX_W'($urandom_range(NUM_ONU - 1));

      if (!onu_valid && $urandom_range(2) != 0) begin
        onu_valid   = 1'b1;
        onu_event   = onu_event_e'($urandom_range(7));
        onu_profile = PROFILE_W'($urandom_range(3));
        // Mostly in range, sometimes past NUM_ONU
        if ($urandom_range(9) == 0) onu_index = ONU_W'($urandom_range(255));
        else onu_index = ONU_W'($urandom_range(NUM_ONU - 1));
      end

      // Reference update for the coming edge
      event_taken = onu_valid && rst_n && init_done && !build_busy;
      if (!rst_n) begin
        model_reset();
      end else begin
        if (ploamu_clear) begin
          model[ploamu_clear_index].ploamu = 1'b0;
          clears++;
        end
        if (event_taken) begin
          taken_events++;
          model_event(int'(onu_index), onu_event, onu_profile);
        end
      end
    end

    if (taken_events < CYCLES / 4 || (NUM_ONU < 256 && ignored_events == 0) || clears == 0) begin
      tb_fail($sformatf(
              "stimulus too thin: %0d events, %0d ignored, %0d clears",
              taken_events,
              ignored_events,
              clears
              ));
    end
    $display("METRIC %s events %0d", test_name, taken_events);
    $display("METRIC %s ignored %0d", test_name, ignored_events);
    $display("METRIC %s clears %0d", test_name, clears);
    result_done = 1'b1;
    $display("RESULT PASS %s", test_name);
    $finish;
  end

endmodule
