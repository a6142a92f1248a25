// Drift model imports and helpers shared by the timekeeping testbenches
package rbl_psm_drift_pkg;

  // Reference clocks
  localparam real MAIN_HZ = 622.08e6;
  localparam real SLEEP_HZ = 32_768.0;
  localparam real MAIN_PERIOD_PS = 1.0e12 / MAIN_HZ;
  localparam real NOMINAL_RATIO = MAIN_HZ / SLEEP_HZ;
  localparam real CYCLES_PER_US = MAIN_HZ / 1.0e6;

  // Drift and phase predictor
  import "DPI-C" function void rbl_drift_reset();
  import "DPI-C" function int rbl_drift_osc_segment(
    input real start_ps,
    input real phase,
    input real ppm,
    input real wander_ppm_per_s,
    input int  running
  );
  import "DPI-C" function real rbl_drift_osc_phase(input real time_ps);
  import "DPI-C" function real rbl_drift_osc_ppm(input real time_ps);
  import "DPI-C" function real rbl_drift_tick_time(input longint tick);
  import "DPI-C" function int rbl_drift_main_segment(
    input real start_ps,
    input real ppm
  );
  import "DPI-C" function real rbl_drift_main_cycles(input real time_ps);
  import "DPI-C" function real rbl_drift_main_time(input real cycles);
  import "DPI-C" function void rbl_drift_frames(
    input real frame0_ps,
    input longint sfc0
  );
  import "DPI-C" function longint rbl_drift_frame_index(input real time_ps);
  import "DPI-C" function real rbl_drift_frame_start(input longint index);
  import "DPI-C" function longint rbl_drift_sfc_at(input real time_ps);
  import "DPI-C" function real rbl_drift_phase_at(input real time_ps);
  import "DPI-C" function real rbl_drift_true_ratio(input real time_ps);
  import "DPI-C" function real rbl_drift_mean_ratio(
    input real start_ps,
    input real end_ps
  );
  import "DPI-C" function real rbl_drift_ratio_error_ppm(
    input real ratio,
    input real time_ps
  );
  import "DPI-C" function real rbl_drift_fixed_to_cycles(
    input longint value,
    input int frac_width
  );
  import "DPI-C" function longint rbl_drift_cycles_to_fixed(
    input real cycles,
    input int  frac_width
  );
  import "DPI-C" function void rbl_drift_fixed_advance(
    input longint phase0,
    input longint sfc0,
    input longint ratio,
    input longint ticks,
    input int frac_width,
    output longint phase1,
    output longint sfc1
  );
  import "DPI-C" function real rbl_drift_phase_error(
    input longint sfc_pred,
    input real phase_pred,
    input real time_ps
  );
  import "DPI-C" function real rbl_drift_sleep_error(
    input longint tick0,
    input longint ticks,
    input real ratio
  );
  import "DPI-C" function real rbl_drift_wake_bound(
    input real ticks,
    input real ratio_err_ppm,
    input real wander_ppm_per_s
  );
  import "DPI-C" function real rbl_drift_wall_seconds();
  import "DPI-C" function int rbl_drift_self_check();

  // Seeded generator, so a run repeats in both simulators
  class drift_random;
    int unsigned state;

    function new(int unsigned seed);
      state = seed ^ 32'h9E37_79B9;
      if (state == 0) state = 32'h1234_5678;
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      return state;
    endfunction

    // Uniform in lo to hi inclusive
    function int range(int lo, int hi);
      return lo + int'(next() % (hi - lo + 1));
    endfunction

    function real uniform(real lo, real hi);
      return lo + (hi - lo) * (real'(next()) / 4294967296.0);
    endfunction
  endclass

  function automatic real abs_real(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic logic [15:0] gray_to_binary(input logic [15:0] gray);
    logic [15:0] binary;
    binary[15] = gray[15];
    for (int i = 14; i >= 0; i--) binary[i] = binary[i+1] ^ gray[i];
    return binary;
  endfunction

endpackage
