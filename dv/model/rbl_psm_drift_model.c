/* Double-precision drift and phase predictor for the timekeeping testbenches */
#ifndef _POSIX_C_SOURCE
#define _POSIX_C_SOURCE 200809L
#endif
#include "rbl_psm_drift_model.h"

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <time.h>

#define PS_PER_S 1.0e12
#define MAX_SEGMENTS 4096

typedef struct {
  double start_ps;
  double phase;
  double ppm;
  double wander;
  int running;
} osc_segment_t;

typedef struct {
  double start_ps;
  double cycles;
  double ppm;
} main_segment_t;

static osc_segment_t osc_segments[MAX_SEGMENTS];
static int osc_count;
static main_segment_t main_segments[MAX_SEGMENTS];
static int main_count;
static double frame0_ps;
static long long frame_sfc0;

static const double nominal_ratio = RBL_DRIFT_MAIN_HZ / RBL_DRIFT_SLEEP_HZ;

void rbl_drift_reset(void) {
  osc_count = 0;
  main_count = 0;
  frame0_ps = 0.0;
  frame_sfc0 = 0;
}

/* Sleep oscillator */

int rbl_drift_osc_segment(double start_ps, double phase, double ppm, double wander_ppm_per_s,
                          int running) {
  if (osc_count == MAX_SEGMENTS) return -1;
  if (osc_count > 0 && start_ps < osc_segments[osc_count - 1].start_ps) return -1;
  osc_segments[osc_count].start_ps = start_ps;
  osc_segments[osc_count].phase = phase;
  osc_segments[osc_count].ppm = ppm;
  osc_segments[osc_count].wander = wander_ppm_per_s;
  osc_segments[osc_count].running = running;
  osc_count++;
  return osc_count;
}

static int osc_segment_of(double time_ps) {
  int index = 0;
  while (index + 1 < osc_count && osc_segments[index + 1].start_ps <= time_ps) index++;
  return index;
}

static double segment_phase(const osc_segment_t *segment, double time_ps) {
  double seconds;
  if (!segment->running) return segment->phase;
  seconds = (time_ps - segment->start_ps) / PS_PER_S;
  return segment->phase +
         RBL_DRIFT_SLEEP_HZ * seconds *
             (1.0 + 1.0e-6 * (segment->ppm + 0.5 * segment->wander * seconds));
}

/* Same stable root as the oscillator model, so both give one edge time */
static double segment_time_of_phase(const osc_segment_t *segment, double phase) {
  double delta = phase - segment->phase;
  double linear = RBL_DRIFT_SLEEP_HZ * (1.0 + 1.0e-6 * segment->ppm);
  double quadratic = 0.5e-6 * RBL_DRIFT_SLEEP_HZ * segment->wander;
  double seconds = 2.0 * delta / (linear + sqrt(linear * linear + 4.0 * quadratic * delta));
  return segment->start_ps + seconds * PS_PER_S;
}

double rbl_drift_osc_phase(double time_ps) {
  if (osc_count == 0) return 0.0;
  return segment_phase(&osc_segments[osc_segment_of(time_ps)], time_ps);
}

double rbl_drift_osc_ppm(double time_ps) {
  const osc_segment_t *segment;
  if (osc_count == 0) return 0.0;
  segment = &osc_segments[osc_segment_of(time_ps)];
  return segment->ppm + segment->wander * (time_ps - segment->start_ps) / PS_PER_S;
}

/* Time of the rising edge at phase tick, or -1 when the oscillator never
 * reaches it in the segments given so far. Segments change only at edges, and
 * each one carries the exact phase of its first edge, so a tick on a boundary
 * takes the start of the first segment holding that phase (the stop, not the
 * restart, when the oscillator stopped on it). */
double rbl_drift_tick_time(long long tick) {
  double target = (double)tick;
  int index;
  for (index = 0; index < osc_count; index++) {
    const osc_segment_t *segment = &osc_segments[index];
    if (segment->phase == target) return segment->start_ps;
    if (!segment->running || target < segment->phase) continue;
    if (index + 1 < osc_count && target >= osc_segments[index + 1].phase) continue;
    return segment_time_of_phase(segment, target);
  }
  return -1.0;
}

/* Main clock */

int rbl_drift_main_segment(double start_ps, double ppm) {
  double cycles = 0.0;
  if (main_count == MAX_SEGMENTS) return -1;
  if (main_count > 0) {
    if (start_ps < main_segments[main_count - 1].start_ps) return -1;
    cycles = rbl_drift_main_cycles(start_ps);
  }
  main_segments[main_count].start_ps = start_ps;
  main_segments[main_count].cycles = cycles;
  main_segments[main_count].ppm = ppm;
  main_count++;
  return main_count;
}

double rbl_drift_main_cycles(double time_ps) {
  int index = 0;
  const main_segment_t *segment;
  if (main_count == 0) return time_ps * RBL_DRIFT_MAIN_HZ / PS_PER_S;
  while (index + 1 < main_count && main_segments[index + 1].start_ps <= time_ps) index++;
  segment = &main_segments[index];
  return segment->cycles + (time_ps - segment->start_ps) * RBL_DRIFT_MAIN_HZ *
                               (1.0 + 1.0e-6 * segment->ppm) / PS_PER_S;
}

double rbl_drift_main_time(double cycles) {
  int index = 0;
  const main_segment_t *segment;
  if (main_count == 0) return cycles * PS_PER_S / RBL_DRIFT_MAIN_HZ;
  while (index + 1 < main_count && main_segments[index + 1].cycles <= cycles) index++;
  segment = &main_segments[index];
  return segment->start_ps + (cycles - segment->cycles) * PS_PER_S /
                                 (RBL_DRIFT_MAIN_HZ * (1.0 + 1.0e-6 * segment->ppm));
}

/* OLT frames */

static long long sfc_wrap(long long value) {
  return value & ((1LL << RBL_DRIFT_SFC_BITS) - 1);
}

void rbl_drift_frames(double first_frame_ps, long long sfc0) {
  frame0_ps = first_frame_ps;
  frame_sfc0 = sfc_wrap(sfc0);
}

long long rbl_drift_frame_index(double time_ps) {
  return (long long)floor((time_ps - frame0_ps) / RBL_DRIFT_FRAME_PS);
}

double rbl_drift_frame_start(long long index) {
  return frame0_ps + (double)index * RBL_DRIFT_FRAME_PS;
}

long long rbl_drift_sfc_at(double time_ps) {
  return sfc_wrap(frame_sfc0 + rbl_drift_frame_index(time_ps));
}

double rbl_drift_phase_at(double time_ps) {
  double since = time_ps - rbl_drift_frame_start(rbl_drift_frame_index(time_ps));
  return since * RBL_DRIFT_MAIN_HZ / PS_PER_S;
}

/* Ratios */

double rbl_drift_true_ratio(double time_ps) {
  return nominal_ratio / (1.0 + 1.0e-6 * rbl_drift_osc_ppm(time_ps));
}

double rbl_drift_mean_ratio(double start_ps, double end_ps) {
  double ticks = rbl_drift_osc_phase(end_ps) - rbl_drift_osc_phase(start_ps);
  double cycles = (end_ps - start_ps) * RBL_DRIFT_MAIN_HZ / PS_PER_S;
  if (ticks <= 0.0) return 0.0;
  return cycles / ticks;
}

double rbl_drift_ratio_error_ppm(double ratio, double time_ps) {
  double truth = rbl_drift_true_ratio(time_ps);
  return (ratio - truth) / truth * 1.0e6;
}

/* Fixed point */

double rbl_drift_fixed_to_cycles(long long value, int frac_width) {
  return ldexp((double)value, -frac_width);
}

long long rbl_drift_cycles_to_fixed(double cycles, int frac_width) {
  return (long long)llround(ldexp(cycles, frac_width));
}

/* Exact accumulator: phase0 + ticks * ratio, wrapped at one frame and carried
 * into the superframe count */
void rbl_drift_fixed_advance(long long phase0, long long sfc0, long long ratio, long long ticks,
                             int frac_width, long long *phase1, long long *sfc1) {
  unsigned __int128 frame = (unsigned __int128)RBL_DRIFT_FRAME_CYCLES << frac_width;
  unsigned __int128 total =
      (unsigned __int128)(uint64_t)phase0 + (unsigned __int128)(uint64_t)ratio * (uint64_t)ticks;
  unsigned __int128 frames = total / frame;
  *phase1 = (long long)(total - frames * frame);
  *sfc1 = sfc_wrap(sfc0 + (long long)(frames & ((1ULL << RBL_DRIFT_SFC_BITS) - 1)));
}

/* Prediction error */

/* Predicted position minus true position at a true time, in cycles. The SFC
 * difference is read as signed modulo 2^51. */
double rbl_drift_phase_error(long long sfc_pred, double phase_pred, double time_ps) {
  long long modulus = 1LL << RBL_DRIFT_SFC_BITS;
  long long diff = sfc_wrap(sfc_pred - rbl_drift_sfc_at(time_ps));
  if (diff >= modulus / 2) diff -= modulus;
  return (double)diff * RBL_DRIFT_FRAME_CYCLES + (phase_pred - rbl_drift_phase_at(time_ps));
}

/* Error of a prediction that advances by a fixed ratio from tick0 over the
 * given ticks, against the nominal main cycles that truly elapse */
double rbl_drift_sleep_error(long long tick0, long long ticks, double ratio) {
  double start = rbl_drift_tick_time(tick0);
  double end = rbl_drift_tick_time(tick0 + ticks);
  if (start < 0.0 || end < 0.0) return NAN;
  return (double)ticks * ratio - (end - start) * RBL_DRIFT_MAIN_HZ / PS_PER_S;
}

/* Worst wake error for a sleep of the given ticks: the ratio error, the wander
 * inside the sleep, 3 cycles of anchor and stamps, and 8 cycles of main-clock
 * error over one snapshot interval */
double rbl_drift_wake_bound(double ticks, double ratio_err_ppm, double wander_ppm_per_s) {
  double seconds = ticks / RBL_DRIFT_SLEEP_HZ;
  double ratio_part = ticks * nominal_ratio * fabs(ratio_err_ppm) * 1.0e-6;
  double wander_part = 0.5 * fabs(wander_ppm_per_s) * 1.0e-6 * seconds * seconds * RBL_DRIFT_MAIN_HZ;
  return ratio_part + wander_part + 3.0 + 8.0;
}

double rbl_drift_wall_seconds(void) {
  struct timespec now;
  clock_gettime(CLOCK_MONOTONIC, &now);
  return (double)now.tv_sec + 1.0e-9 * (double)now.tv_nsec;
}

/* Self-check */

static int check(int condition, const char *what, double seen, double expected) {
  if (condition) return 0;
  fprintf(stderr, "drift model self-check failed: %s: seen %.9g, expected %.9g\n", what, seen,
          expected);
  return 1;
}

int rbl_drift_self_check(void) {
  int failures = 0;
  long long tick;
  double time_ps;
  double sum;
  int step;
  long long phase1;
  long long sfc1;

  rbl_drift_reset();

  /* Constant offset: ticks every nominal period over (1 + ppm) */
  rbl_drift_osc_segment(0.0, 0.5, 100.0, 0.0, 1);
  time_ps = rbl_drift_tick_time(32769) - rbl_drift_tick_time(1);
  failures += check(fabs(time_ps - PS_PER_S / 1.0001) < 1.0e-3, "one second of ticks at +100 ppm",
                    time_ps, PS_PER_S / 1.0001);
  failures += check(fabs(rbl_drift_true_ratio(5.0e11) - nominal_ratio / 1.0001) < 1.0e-9,
                    "ratio at +100 ppm", rbl_drift_true_ratio(5.0e11), nominal_ratio / 1.0001);

  /* Wander: phase from the closed form against a numeric integral */
  rbl_drift_reset();
  rbl_drift_osc_segment(0.0, 0.5, -150.0, 1.0, 1);
  sum = 0.5;
  for (step = 0; step < 100000; step++) {
    double mid = (step + 0.5) * 1.0e-5;
    sum += 1.0e-5 * RBL_DRIFT_SLEEP_HZ * (1.0 + 1.0e-6 * (-150.0 + mid));
  }
  failures += check(fabs(rbl_drift_osc_phase(PS_PER_S) - sum) < 1.0e-6, "phase after 1 s of wander",
                    rbl_drift_osc_phase(PS_PER_S), sum);
  for (tick = 1; tick < 400000; tick += 7919) {
    double phase = rbl_drift_osc_phase(rbl_drift_tick_time(tick));
    failures += check(fabs(phase - (double)tick) < 1.0e-7, "phase at a tick time", phase, (double)tick);
  }

  /* Stop and restart: no tick while stopped, phase resumes */
  rbl_drift_reset();
  rbl_drift_osc_segment(0.0, 0.5, 0.0, 0.0, 1);
  time_ps = rbl_drift_tick_time(100);
  rbl_drift_osc_segment(time_ps, 100.0, 0.0, 0.0, 0);
  rbl_drift_osc_segment(time_ps + 1.0e9, 100.0, 20.0, 0.0, 1);
  failures += check(rbl_drift_tick_time(101) > time_ps + 1.0e9, "first tick after restart",
                    rbl_drift_tick_time(101), time_ps + 1.0e9);
  failures += check(rbl_drift_osc_phase(time_ps + 5.0e8) == 100.0, "phase while stopped",
                    rbl_drift_osc_phase(time_ps + 5.0e8), 100.0);
  failures += check(rbl_drift_tick_time(100) == time_ps, "tick on which the oscillator stopped",
                    rbl_drift_tick_time(100), time_ps);
  rbl_drift_reset();
  rbl_drift_osc_segment(0.0, 0.5, 0.0, 0.0, 1);
  rbl_drift_osc_segment(1.0e9, rbl_drift_osc_phase(1.0e9), 0.0, 0.0, 0);
  failures += check(rbl_drift_tick_time(1000) < 0.0, "tick never reached", rbl_drift_tick_time(1000),
                    -1.0);

  /* Main clock: inverse and continuity across an error step */
  rbl_drift_reset();
  rbl_drift_main_segment(0.0, 0.0);
  rbl_drift_main_segment(1.0e9, 100.0);
  time_ps = 3.0e9;
  failures += check(fabs(rbl_drift_main_time(rbl_drift_main_cycles(time_ps)) - time_ps) < 1.0e-3,
                    "main time inverse", rbl_drift_main_time(rbl_drift_main_cycles(time_ps)), time_ps);
  sum = 1.0e9 * RBL_DRIFT_MAIN_HZ / PS_PER_S + 2.0e9 * RBL_DRIFT_MAIN_HZ * 1.0001 / PS_PER_S;
  failures += check(fabs(rbl_drift_main_cycles(time_ps) - sum) < 1.0e-6, "main cycles with error",
                    rbl_drift_main_cycles(time_ps), sum);

  /* Frames: phase and SFC around a frame start and the 2^51 wrap */
  rbl_drift_frames(1000.0, (1LL << RBL_DRIFT_SFC_BITS) - 2);
  time_ps = rbl_drift_frame_start(2) + 1.0;
  failures += check(rbl_drift_sfc_at(time_ps) == 0, "SFC after the wrap",
                    (double)rbl_drift_sfc_at(time_ps), 0.0);
  failures += check(fabs(rbl_drift_phase_at(time_ps) - RBL_DRIFT_MAIN_HZ / PS_PER_S) < 1.0e-6,
                    "phase just after a frame start", rbl_drift_phase_at(time_ps),
                    RBL_DRIFT_MAIN_HZ / PS_PER_S);
  failures += check(fabs(rbl_drift_phase_error(0, 10.0, time_ps) - (10.0 - 6.2208e-4)) < 1.0e-6,
                    "phase error across the wrap", rbl_drift_phase_error(0, 10.0, time_ps), 10.0);
  failures += check(fabs(rbl_drift_phase_error((1LL << RBL_DRIFT_SFC_BITS) - 1, 77750.0, time_ps) +
                         10.00062208) < 1.0e-6,
                    "phase error one frame behind",
                    rbl_drift_phase_error((1LL << RBL_DRIFT_SFC_BITS) - 1, 77750.0, time_ps), -10.0);

  /* Accumulator: wrap and carry against a double computation */
  rbl_drift_fixed_advance(rbl_drift_cycles_to_fixed(77000.0, 32), (1LL << RBL_DRIFT_SFC_BITS) - 1,
                          rbl_drift_cycles_to_fixed(nominal_ratio, 32), 6554, 32, &phase1, &sfc1);
  sum = fmod(77000.0 + 6554.0 * nominal_ratio, (double)RBL_DRIFT_FRAME_CYCLES);
  failures += check(fabs(rbl_drift_fixed_to_cycles(phase1, 32) - sum) < 1.0e-6, "advanced phase",
                    rbl_drift_fixed_to_cycles(phase1, 32), sum);
  sum = floor((77000.0 + 6554.0 * nominal_ratio) / RBL_DRIFT_FRAME_CYCLES) - 1.0;
  failures += check((double)sfc1 == sum, "advanced SFC after the wrap", (double)sfc1, sum);

  /* Sleep error: a ratio 2 ppm high over 6,554 ticks costs about 249 cycles */
  rbl_drift_reset();
  rbl_drift_osc_segment(0.0, 0.5, 37.0, 0.0, 1);
  sum = rbl_drift_sleep_error(10, 6554, rbl_drift_true_ratio(1.0e9) * (1.0 + 2.0e-6));
  failures += check(fabs(sum - 6554.0 * rbl_drift_true_ratio(1.0e9) * 2.0e-6) < 1.0e-3,
                    "sleep error of a 2 ppm ratio", sum, 248.8);
  sum = rbl_drift_wake_bound(6554.0, 2.0, 1.0);
  failures += check(sum > 270.0 && sum < 275.0, "wake bound for 2 ppm and 1 ppm/s", sum, 272.0);

  rbl_drift_reset();
  return failures;
}
