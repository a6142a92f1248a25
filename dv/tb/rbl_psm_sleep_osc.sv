`timescale 1ps / 1fs

// Sleep oscillator model with offset, wander, stop and restart
module rbl_psm_sleep_osc #(
    parameter real NOMINAL_HZ = 32_768.0
) (
    output logic o_clk
);

  localparam real PS_PER_S = 1.0e12;

  // Current segment of the frequency law. The offset in ppm is
  // seg_ppm + seg_wander * (t - seg_start_ps) with t in seconds, and the phase
  // in cycles is seg_phase at the segment start, with a rising edge at every
  // whole number. A testbench hands these to the drift model unchanged.
  real    seg_start_ps = 0.0;
  real    seg_phase = 0.5;
  real    seg_ppm = 0.0;
  real    seg_wander = 0.0;
  bit     seg_running = 1'b1;
  longint seg_count = 0;
  event   seg_changed;

  // Settings waiting for the next edge
  real    req_ppm = 0.0;
  real    req_wander = 0.0;
  bit     req_running = 1'b1;
  bit     req_pending = 1'b0;
  bit     req_offset_given = 1'b0;
  event   req_changed;

  // Observed edges
  longint tick_count = 0;
  real    last_rise_ps = 0.0;
  real    edge_ps = 0.0;
  real    edge_phase = 0.5;
  event   rise;

  // Settings take effect at the next edge of either polarity. While stopped
  // the output holds its level, and a restart resumes half a period later.
  task automatic set_offset_ppm(input real ppm);
    req_ppm = ppm;
    req_offset_given = 1'b1;
    req_pending = 1'b1;
    ->req_changed;
  endtask

  task automatic set_wander_ppm_per_s(input real rate);
    req_wander  = rate;
    req_pending = 1'b1;
    ->req_changed;
  endtask

  task automatic stop();
    req_running = 1'b0;
    req_pending = 1'b1;
    ->req_changed;
  endtask

  task automatic restart();
    req_running = 1'b1;
    req_pending = 1'b1;
    ->req_changed;
  endtask

  // Power-up: the output stays low until a true time, and the first rising
  // edge comes half a period after it. Call it before the first edge.
  real start_ps = 0.0;

  task automatic start_late(input real at_ps);
    if (tick_count != 0) $error("sleep oscillator: late start asked after the first edge");
    start_ps = at_ps;
  endtask

  // Offset in ppm at a true time inside the current segment
  function automatic real ppm_at(input real time_ps);
    return seg_ppm + seg_wander * (time_ps - seg_start_ps) / PS_PER_S;
  endfunction

  // True time at which the phase reaches a value inside the current segment.
  // We solve the quadratic phase law from the segment start, in the stable
  // form, and wait for that absolute time, so neither the double rounding nor
  // the femtosecond rounding of each delay builds up from edge to edge.
  function automatic real time_of_phase(input real phase);
    real delta;
    real linear;
    real quadratic;
    real seconds;
    delta = phase - seg_phase;
    linear = NOMINAL_HZ * (1.0 + 1.0e-6 * seg_ppm);
    quadratic = 0.5e-6 * NOMINAL_HZ * seg_wander;
    seconds = 2.0 * delta / (linear + $sqrt(linear * linear + 4.0 * quadratic * delta));
    return seg_start_ps + seconds * PS_PER_S;
  endfunction

  // Start a new segment at an edge, carrying the offset reached so far
  function automatic void apply_request(input real at_ps, input real at_phase);
    real reached;
    reached = ppm_at(at_ps);
    seg_ppm = req_offset_given ? req_ppm : reached;
    seg_wander = req_wander;
    seg_running = req_running;
    seg_start_ps = at_ps;
    seg_phase = at_phase;
    seg_count++;
    req_offset_given = 1'b0;
    req_pending = 1'b0;
    ->seg_changed;
  endfunction

  // Edge generator
  initial begin
    o_clk = 1'b0;
    forever begin
      if (!seg_running) begin
        // Stopped: the output holds its level until restart
        while (!req_pending) @(req_changed);
        edge_ps = $realtime;
        apply_request(edge_ps, edge_phase);
      end else begin
        real next_ps;
        next_ps = time_of_phase(edge_phase + 0.5);
        /* verilator lint_off ZERODLY */
        #(next_ps - $realtime);
        /* verilator lint_on ZERODLY */
        if ($realtime < start_ps) begin
          #(start_ps - $realtime);
          seg_start_ps = $realtime;
          seg_phase = edge_phase;
          seg_count++;
          ->seg_changed;
          continue;
        end
        edge_ps = next_ps;
        edge_phase = edge_phase + 0.5;
        if (edge_phase - $floor(edge_phase) < 0.25) begin
          o_clk = 1'b1;
          tick_count++;
          last_rise_ps = edge_ps;
          ->rise;
        end else begin
          o_clk = 1'b0;
        end
        if (req_pending) apply_request(edge_ps, edge_phase);
      end
    end
  end

endmodule
