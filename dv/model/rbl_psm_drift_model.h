/* Double-precision drift and phase predictor for the timekeeping testbenches */
#ifndef RBL_PSM_DRIFT_MODEL_H
#define RBL_PSM_DRIFT_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Constants of the reference clocks */
#define RBL_DRIFT_MAIN_HZ 622.08e6
#define RBL_DRIFT_SLEEP_HZ 32768.0
#define RBL_DRIFT_FRAME_CYCLES 77760
#define RBL_DRIFT_FRAME_PS 125.0e6
#define RBL_DRIFT_SFC_BITS 51

/* Times are true simulation times in picoseconds. Phases of the sleep
 * oscillator are in cycles, with tick k at phase k. Main cycles are counted
 * from the first main segment. Frame phases are in cycles of the main clock
 * at its nominal, OLT-traceable rate. */

void rbl_drift_reset(void);

/* Sleep oscillator, one segment per change of the oscillator model */
int rbl_drift_osc_segment(double start_ps, double phase, double ppm, double wander_ppm_per_s,
                          int running);
double rbl_drift_osc_phase(double time_ps);
double rbl_drift_osc_ppm(double time_ps);
double rbl_drift_tick_time(long long tick);

/* Main clock, one segment per change of its error */
int rbl_drift_main_segment(double start_ps, double ppm);
double rbl_drift_main_cycles(double time_ps);
double rbl_drift_main_time(double cycles);

/* OLT frame timing */
void rbl_drift_frames(double frame0_ps, long long sfc0);
long long rbl_drift_frame_index(double time_ps);
double rbl_drift_frame_start(long long index);
long long rbl_drift_sfc_at(double time_ps);
double rbl_drift_phase_at(double time_ps);

/* True ratio of nominal main cycles per tick */
double rbl_drift_true_ratio(double time_ps);
double rbl_drift_mean_ratio(double start_ps, double end_ps);
double rbl_drift_ratio_error_ppm(double ratio, double time_ps);

/* Fixed-point helpers for 15.F ratios and 17.F phases */
double rbl_drift_fixed_to_cycles(long long value, int frac_width);
long long rbl_drift_cycles_to_fixed(double cycles, int frac_width);
void rbl_drift_fixed_advance(long long phase0, long long sfc0, long long ratio, long long ticks,
                             int frac_width, long long *phase1, long long *sfc1);

/* Prediction error and its bound, in cycles */
double rbl_drift_phase_error(long long sfc_pred, double phase_pred, double time_ps);
double rbl_drift_sleep_error(long long tick0, long long ticks, double ratio);
double rbl_drift_wake_bound(double ticks, double ratio_err_ppm, double wander_ppm_per_s);

/* Wall-clock seconds since an arbitrary origin, for run times */
double rbl_drift_wall_seconds(void);

/* Internal consistency, returns the number of failed checks */
int rbl_drift_self_check(void);

#ifdef __cplusplus
}
#endif

#endif
