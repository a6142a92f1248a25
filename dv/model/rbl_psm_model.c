/* Reference model of the power-state engine, negotiation and power sequencer */
#include "rbl_psm_model.h"

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_CLASSES 16
#define MAX_DOMAINS 8
#define FRAME_HIST 4
#define IN_HIST 4
#define NO_TYPE (-1)
#define SAT32 0xFFFFFFFFull

/* Register map */
#define A_ID 0x000
#define A_CTRL 0x004
#define A_STATUS 0x008
#define A_IRQ_STATUS 0x00C
#define A_IRQ_ENABLE 0x010
#define A_CAUSE 0x014
#define A_PWR_STATUS 0x018
#define A_PWR_FAULT 0x01C
#define A_T_HOLD 0x020
#define A_T_AWARE 0x024
#define A_T_LOWPOWER 0x028
#define A_T_SLEEP 0x02C
#define A_T_LISTEN 0x030
#define A_RETRY 0x034
#define A_GUARD 0x040
#define A_WARMUP 0x044
#define A_GAP 0x048
#define A_URGENT 0x04C
#define A_EST_GAIN 0x050
#define A_EST_OUTLIER 0x054
#define A_EST_LOCK 0x058
#define A_RATIO_INT 0x05C
#define A_RATIO_FRAC 0x060
#define A_RATIO_LOAD 0x064
#define A_DRIFT_GUARD 0x068
#define A_WDOG 0x06C
#define A_PHASE_ERR 0x070
#define A_EST_ERR 0x074
#define A_THRESH 0x080
#define A_TIMEOUT 0x0C0
#define A_LOCK_TIME 0x0E0
#define A_COUNTER 0x100

#define ID_VALUE 0x52500100u
#define RATIO_INT_NOMINAL 18984u
#define RATIO_FRAC_NOMINAL 0x60000000u

/* Plain read-write registers: address, writable bits, reset value */
typedef struct {
  int addr;
  uint32_t mask;
  uint32_t reset;
} rw_reg;

static const rw_reg rw_regs[] = {
    {A_IRQ_ENABLE, 0xFFu, 0u},
    {A_T_HOLD, 0xFFFFu, 8u},
    {A_T_AWARE, 0xFFFFu, 8u},
    {A_T_LOWPOWER, 0xFFFFu, 160u},
    {A_T_SLEEP, 0xFFFFu, 1600u},
    {A_T_LISTEN, 0xFFFFu, 16u},
    {A_RETRY, 0xFFFFFu, 0x30010u},
    {A_GUARD, 0xFFFFu, 64u},
    {A_WARMUP, 0xFFFFFFu, 31200u},
    {A_GAP, 0xFFFFFFu, 62208u},
    {A_URGENT, 0x10Fu, 0u},
    {A_EST_GAIN, 0xFFFFFFFFu, 0x01004000u},
    {A_EST_OUTLIER, 0xFFFFFFu, 0x040040u},
    {A_EST_LOCK, 0xFFFFFFu, 0x400008u},
    {A_DRIFT_GUARD, 0xFFFFu, 0x0BAAu},
    {A_WDOG, 0xFFFFFFFFu, 0x0400EA60u},
};
#define NUM_RW_REGS ((int)(sizeof(rw_regs) / sizeof(rw_regs[0])))

/* Everything that changes from cycle to cycle, so a step can be replayed */
typedef struct {
  int started;
  int in_reset;
  long long cycle;

  /* configuration */
  uint32_t ctrl;
  uint32_t rw[NUM_RW_REGS];
  uint32_t thresh[MAX_CLASSES];
  uint32_t timeout[MAX_DOMAINS];
  uint32_t lock_time[MAX_DOMAINS];
  uint32_t ratio_int_stage;
  uint32_t ratio_frac_stage;

  /* ratio as software reads it */
  int ratio_known;
  uint32_t ratio_int;
  uint32_t ratio_frac;
  int frac_capture_known;
  uint32_t frac_capture;
  int est_err_known;
  int phase_err_known;
  int lock_strobes;
  int armed_possible;

  /* input pipelines */
  int occ_r[MAX_CLASSES];
  int traffic_r;
  int evt_valid;
  int evt_event;
  int evt_mask;
  int evt_ack_type;
  int forced_r;
  int grant_held;
  int sw_pulse;
  int sync_r;
  int fs_r;
  int sync_r2;
  int fs_r2;
  int strobe_taken;
  long long last_strobe_cycle;
  int hand_pulse;
  int port_busy;
  int port_type;
  int port_forgotten;
  int port_is_resend;

  /* engine */
  int state;
  int hold;
  int aware;
  int lowpower;
  int listen;
  int cause;

  /* negotiation */
  int mask;
  int inflight;
  int inflight_type;
  int sends;
  int retry_rem;
  int resend_due;
  long long resend_cycle;
  int pending;
  int pending_type;
  long long pending_cycle;
  int last_ack;
  int replaced_type;
  long long replaced_cycle;
  int dropped_type;
  long long dropped_cycle;
  long long handover_cycle;
  long long transfer_cycle;
  int fail_window;
  int fail_type;
  long long offer_since;
  int offer_type;
  int phase_pending;

  /* interrupt status: value, known bits, cycle of the last set */
  uint32_t irq;
  uint32_t irq_care;
  long long irq_set_cycle[8];

  /* counters as ranges */
  unsigned long long cnt_lo[RBL_NUM_COUNTERS];
  unsigned long long cnt_hi[RBL_NUM_COUNTERS];
  long long cnt_inc_cycle[RBL_NUM_COUNTERS];

  /* power faults */
  uint32_t fault;
  uint32_t fault_care;
  long long fault_set_cycle[MAX_DOMAINS];
} mstate;

/* Per-domain tracking of the power request walk */
typedef struct {
  int inflight;
  int walk;
  int foreign;
  int stale;
  int settle;
  int pmu_busy;
  int seq_len;
  int seq[2];
  long long deadline;
  long long doubt_from;
} dom_track;

typedef struct {
  int state;
  int target;
  int mask;
  int sync;
  int cause;
  uint32_t irq;
  uint32_t irq_care;
  uint32_t fault;
  uint32_t fault_care;
  int req;
  int ack_s;
  int tb_fault;
  int burst;
  int demand;
  unsigned long long cnt_lo[RBL_NUM_COUNTERS];
  unsigned long long cnt_hi[RBL_NUM_COUNTERS];
} hist_entry;

struct rbl_psm_model {
  int num_classes;
  int num_domains;
  int kind[MAX_DOMAINS];

  int opt[8];

  mstate cur;
  mstate prev;
  mstate prev2;
  int prev_valid;
  int prev2_valid;
  int in_hist[IN_HIST][RBL_IN_WORDS];
  int in_count;
  int state_hist[IN_HIST];

  /* walk checker */
  dom_track dom[MAX_DOMAINS];
  int seq_started;
  long long reset_exit_cycle;
  int post_reset_armed;
  long long idle_since;
  long long gate_drop_cycle;

  hist_entry hist[FRAME_HIST];
  int hist_pos;

  /* timebase fault from the sleep edges */
  int edge_pending;
  int edge_rst_n;
  int link_up;
  int link_edges;
  int core_down;
  int release_edges;
  long long last_tick;
  int wdog_fault;
  int good_run;
  int reset_fault;
  long long fault_doubt_until;

  char msg[1024];
  int error;
};

/* ---------------------------------------------------------------------- */
/* Helpers */

/* A loaded ratio keeps only the design's fraction bits, left-aligned in 32 */
static uint32_t frac_mask(const struct rbl_psm_model *m) {
  int width = m->opt[RBL_OPT_FRAC_WIDTH];
  if (width <= 0 || width >= 32) return 0xFFFFFFFFu;
  return ~((1u << (32 - width)) - 1u);
}

static int hint(const int *in, int which) { return (in[RBL_IN_HINTS] >> (2 * which)) & 3; }

static uint32_t merge_bytes(uint32_t old, uint32_t data, int strb) {
  uint32_t lanes = 0;
  int b;
  for (b = 0; b < 4; b++)
    if ((strb >> b) & 1) lanes |= 0xFFu << (8 * b);
  return (old & ~lanes) | (data & lanes);
}

static int rw_index(int addr) {
  int i;
  for (i = 0; i < NUM_RW_REGS; i++)
    if (rw_regs[i].addr == addr) return i;
  return -1;
}

static uint32_t rw_value(const mstate *s, int addr) { return s->rw[rw_index(addr)]; }

static int mode_of(int st) {
  if (st == RBL_ST_DOZE_AWARE || st == RBL_ST_DOZE) return 0;
  if (st >= RBL_ST_SLEEP_AWARE && st <= RBL_ST_LISTEN) return 1;
  if (st >= RBL_ST_WATCH_AWARE) return 2;
  return -1;
}

static int is_active(int st) { return st == RBL_ST_ACTIVE_HELD || st == RBL_ST_ACTIVE_FREE; }

static int is_aware(int st) {
  return st == RBL_ST_DOZE_AWARE || st == RBL_ST_SLEEP_AWARE || st == RBL_ST_WATCH_AWARE;
}

static int target_of(int st) {
  switch (st) {
    case RBL_ST_ASLEEP:
    case RBL_ST_WATCH_OFF:
      return 0;
    case RBL_ST_DOZE:
    case RBL_ST_LISTEN:
    case RBL_ST_WATCH_ON:
      return 1;
    default:
      return 2;
  }
}

/* A timer expires in the cycle of its N-th strobe after the cycle it was started in */
static int timer_expired(int rem, int strobe) { return rem == 0 || (rem == 1 && strobe); }

static int timer_next(int rem, int strobe) { return (strobe && rem > 0) ? rem - 1 : rem; }

static void count_inc(mstate *s, int index) {
  if (s->cnt_lo[index] < SAT32) s->cnt_lo[index]++;
  if (s->cnt_hi[index] < SAT32) s->cnt_hi[index]++;
  s->cnt_inc_cycle[index] = s->cycle;
}

static void count_maybe(mstate *s, int index) {
  if (s->cnt_hi[index] < SAT32) s->cnt_hi[index]++;
  s->cnt_inc_cycle[index] = s->cycle;
}

static void irq_set(mstate *s, int bit) {
  s->irq |= 1u << bit;
  s->irq_care |= 1u << bit;
  s->irq_set_cycle[bit] = s->cycle;
}

static void irq_maybe(mstate *s, int bit) {
  if (!((s->irq >> bit) & 1)) s->irq_care &= ~(1u << bit);
  s->irq_set_cycle[bit] = s->cycle;
}

static void model_fail(rbl_psm_model *m, const char *fmt, const char *detail, long long a, long long b) {
  if (m->error) return;
  m->error = 1;
  snprintf(m->msg, sizeof m->msg, "cycle %lld: ", m->cur.cycle);
  {
    size_t used = strlen(m->msg);
    char body[800];
    snprintf(body, sizeof body, fmt, detail, a, b);
    snprintf(m->msg + used, sizeof m->msg - used, "%s", body);
  }
}

static const char *state_name(int st) {
  static const char *names[] = {"active-held", "active-free", "doze-aware", "doze",      "sleep-aware",
                                "asleep",      "listen",      "watch-aware", "watch-off", "watch-on"};
  if (st < 0 || st >= RBL_NUM_STATES) return "invalid";
  return names[st];
}

/* ---------------------------------------------------------------------- */
/* Reset */

static void reset_state(mstate *s) {
  int i;
  long long cycle = s->cycle;
  int started = s->started;
  memset(s, 0, sizeof *s);
  s->cycle = cycle;
  s->started = started;
  s->in_reset = 1;
  for (i = 0; i < NUM_RW_REGS; i++) s->rw[i] = rw_regs[i].reset;
  for (i = 0; i < MAX_CLASSES; i++) s->thresh[i] = 0xFFFFu;
  for (i = 0; i < MAX_DOMAINS; i++) {
    s->timeout[i] = 124416u;
    s->lock_time[i] = 12442u;
  }
  s->ratio_known = 1;
  s->ratio_int = RATIO_INT_NOMINAL;
  s->ratio_frac = RATIO_FRAC_NOMINAL;
  s->frac_capture_known = 1;
  s->frac_capture = RATIO_FRAC_NOMINAL;
  s->est_err_known = 1;
  s->phase_err_known = 1;
  s->state = RBL_ST_ACTIVE_HELD;
  s->hold = 8;
  s->aware = 0;
  s->lowpower = 0;
  s->listen = 0;
  s->inflight_type = NO_TYPE;
  s->pending_type = NO_TYPE;
  s->last_ack = NO_TYPE;
  s->replaced_type = NO_TYPE;
  s->dropped_type = NO_TYPE;
  s->replaced_cycle = -100;
  s->dropped_cycle = -100;
  s->handover_cycle = -100;
  s->transfer_cycle = -100;
  s->resend_cycle = -100;
  s->fail_type = NO_TYPE;
  s->offer_type = NO_TYPE;
  s->hand_pulse = NO_TYPE;
  s->last_strobe_cycle = -1000000;
  s->irq_care = 0xFFu;
  for (i = 0; i < 8; i++) s->irq_set_cycle[i] = -100;
  for (i = 0; i < RBL_NUM_COUNTERS; i++) s->cnt_inc_cycle[i] = -100;
  s->fault_care = 0xFFu;
  for (i = 0; i < MAX_DOMAINS; i++) s->fault_set_cycle[i] = -100;
}

/* ---------------------------------------------------------------------- */
/* Register writes */

static void apb_write(rbl_psm_model *m, mstate *s, int addr, uint32_t data, int strb) {
  int i;
  addr &= 0xFFC;
  if (addr == A_CTRL) {
    s->ctrl = merge_bytes(s->ctrl, data, strb) & 0x7u;
    if ((strb >> 1) & 1 && (data >> 8) & 1) s->sw_pulse = 1;
    return;
  }
  if (addr == A_IRQ_STATUS) {
    if (strb & 1) {
      for (i = 0; i < 8; i++) {
        if (!((data >> i) & 1)) continue;
        if (s->cycle - s->irq_set_cycle[i] <= 2) {
          s->irq_care &= ~(1u << i);
        } else {
          s->irq &= ~(1u << i);
          s->irq_care |= 1u << i;
        }
      }
    }
    return;
  }
  if (addr == A_PWR_FAULT) {
    if (strb & 1) {
      for (i = 0; i < m->num_domains; i++) {
        if (!((data >> i) & 1)) continue;
        if (s->cycle - s->fault_set_cycle[i] <= 2) {
          s->fault_care &= ~(1u << i);
        } else {
          s->fault &= ~(1u << i);
          s->fault_care |= 1u << i;
        }
      }
    }
    return;
  }
  if (addr == A_RATIO_INT) {
    s->ratio_int_stage = merge_bytes(s->ratio_int_stage, data, strb) & 0x7FFFu;
    return;
  }
  if (addr == A_RATIO_FRAC) {
    s->ratio_frac_stage = merge_bytes(s->ratio_frac_stage, data, strb);
    return;
  }
  if (addr == A_RATIO_LOAD) {
    if ((strb & 1) && (data & 1)) {
      s->ratio_known = 1;
      s->ratio_int = s->ratio_int_stage;
      s->ratio_frac = s->ratio_frac_stage & frac_mask(m);
      s->lock_strobes = 0;
    }
    return;
  }
  if (addr >= A_THRESH && addr < A_THRESH + 4 * MAX_CLASSES) {
    i = (addr - A_THRESH) / 4;
    if (i < m->num_classes) s->thresh[i] = merge_bytes(s->thresh[i], data, strb) & 0xFFFFu;
    return;
  }
  if (addr >= A_TIMEOUT && addr < A_TIMEOUT + 4 * MAX_DOMAINS) {
    i = (addr - A_TIMEOUT) / 4;
    if (i < m->num_domains) s->timeout[i] = merge_bytes(s->timeout[i], data, strb) & 0xFFFFFFu;
    return;
  }
  if (addr >= A_LOCK_TIME && addr < A_LOCK_TIME + 4 * MAX_DOMAINS) {
    i = (addr - A_LOCK_TIME) / 4;
    if (i < m->num_domains) s->lock_time[i] = merge_bytes(s->lock_time[i], data, strb) & 0xFFFFFFu;
    return;
  }
  if (addr >= A_COUNTER && addr < A_COUNTER + 4 * RBL_NUM_COUNTERS) {
    i = (addr - A_COUNTER) / 4;
    {
      /* A write meets any increment the design may still be adding */
      uint32_t base = (uint32_t)(s->cnt_lo[i] == s->cnt_hi[i] ? s->cnt_lo[i] : 0);
      int known = s->cnt_lo[i] == s->cnt_hi[i] || strb == 0xF;
      uint32_t value = merge_bytes(base, data, strb);
      if (!known) {
        s->cnt_lo[i] = 0;
        s->cnt_hi[i] = SAT32;
      } else {
        s->cnt_lo[i] = value;
        s->cnt_hi[i] = value;
        if (s->cycle - s->cnt_inc_cycle[i] <= 2 && s->cnt_hi[i] < SAT32) s->cnt_hi[i]++;
      }
    }
    return;
  }
  i = rw_index(addr);
  if (i >= 0) s->rw[i] = merge_bytes(s->rw[i], data, strb) & rw_regs[i].mask;
}

/* ---------------------------------------------------------------------- */
/* Negotiation: hand-over of a new request from the engine */

/*
 * A new request from the engine replaces the pending one and supersedes the
 * one in flight, whatever their types. A request already on the port cannot
 * be withdrawn: if it is replaced or superseded it is still sent and then
 * forgotten, so nothing of it stays in flight.
 */
static void hand_over(mstate *s, int type, int same_edge_transfer) {
  s->last_ack = NO_TYPE;
  s->handover_cycle = s->cycle;
  if (s->inflight) {
    if (same_edge_transfer)
      count_maybe(s, RBL_CNT_REQ_SUPERSEDE);
    else
      count_inc(s, RBL_CNT_REQ_SUPERSEDE);
    if (s->port_busy && s->port_is_resend) s->port_forgotten = 1;
    s->inflight = 0;
    s->inflight_type = NO_TYPE;
    s->resend_due = 0;
  }
  if (s->port_busy && !s->port_is_resend) s->port_forgotten = 1;
  if (s->pending) {
    s->replaced_type = s->pending_type;
    s->replaced_cycle = s->cycle;
  }
  s->pending = 1;
  s->pending_type = type;
  s->pending_cycle = s->cycle;
}

/* ---------------------------------------------------------------------- */
/* One edge */

enum {
  CH_STROBE = 0,
  CH_ARMED,
  CH_LOCK,
  CH_TB_FAULT,
  CH_TIMED_WAKE,
  CH_BURST,
  CH_QUEUED,
  CH_FAIL,
  CH_SW_ENTRY,
  NUM_CHOICES
};

/* Which choices are open in this step */
static unsigned open_choices(const rbl_psm_model *m, const mstate *s, const int *in) {
  unsigned open = 0;
  (void)m;
  if (!in[RBL_IN_RST_N] || s->in_reset) return 0;
  if (!s->sync_r2 && in[RBL_IN_STROBE_OOS] == RBL_STROBE_WINDOW && !s->strobe_taken) open |= 1u << CH_STROBE;
  if (hint(in, RBL_HINT_ARMED) == RBL_XX) open |= 1u << CH_ARMED;
  if (hint(in, RBL_HINT_LOCK) == RBL_XX && s->lock_strobes >= (int)((rw_value(s, A_EST_LOCK) >> 16) & 0xFF))
    open |= 1u << CH_LOCK;
  if (hint(in, RBL_HINT_TB_FAULT) == RBL_XX) open |= 1u << CH_TB_FAULT;
  if (hint(in, RBL_HINT_TIMED_WAKE) == RBL_XX) open |= 1u << CH_TIMED_WAKE;
  if (hint(in, RBL_HINT_BURST) == RBL_XX) open |= 1u << CH_BURST;
  if (hint(in, RBL_HINT_QUEUED) == RBL_XX) open |= 1u << CH_QUEUED;
  if (s->fail_window > 1 || (s->inflight && !s->resend_due)) open |= 1u << CH_FAIL;
  return open;
}

static int pick(const int *in, int which, unsigned choice) {
  int h = hint(in, which);
  if (h == RBL_XX) return 0;
  (void)choice;
  return h;
}

static void apply_step(rbl_psm_model *m, mstate *s, const int *in, unsigned choice) {
  int strobe, traffic, forced, sw, tbf, lock, armed, timed, burst, queued;
  int st, next, hand = NO_TYPE, mask_new, c;
  int fail_now = 0, fail_type = NO_TYPE;
  int ps_en, mode, retry_limit;
  int interval_start = 0;

  s->cycle++;

  if (!in[RBL_IN_RST_N]) {
    reset_state(s);
    return;
  }
  if (s->in_reset) s->in_reset = 0;

  /*
   * Frame strobe of the cycle that ends here: two cycles after the port's
   * frame sync while in sync, a flywheel window otherwise, and never two
   * strobes within half a frame.
   */
  if (s->sync_r2) {
    strobe = s->fs_r2 && s->cycle - 1 - s->last_strobe_cycle >= 38880;
    s->strobe_taken = 0;
  } else if (in[RBL_IN_STROBE_OOS] == RBL_STROBE_NONE) {
    strobe = 0;
    s->strobe_taken = 0;
  } else if (s->strobe_taken || s->cycle - 1 - s->last_strobe_cycle < 38880) {
    strobe = 0;
  } else if (in[RBL_IN_STROBE_OOS] == RBL_STROBE_WINDOW_END) {
    strobe = 1;
  } else {
    strobe = (choice >> CH_STROBE) & 1;
  }
  if (!s->sync_r2 && strobe) s->strobe_taken = 1;
  if (strobe) s->last_strobe_cycle = s->cycle - 1;

  /* engine inputs */
  ps_en = s->ctrl & 1;
  mode = (s->ctrl >> 1) & 3;
  traffic = s->traffic_r;
  forced = s->forced_r;
  sw = s->sw_pulse || !ps_en;
  tbf = hint(in, RBL_HINT_TB_FAULT) == RBL_XX ? (int)((choice >> CH_TB_FAULT) & 1) : pick(in, RBL_HINT_TB_FAULT, 0);
  if (hint(in, RBL_HINT_LOCK) == RBL_XX)
    lock = (int)((choice >> CH_LOCK) & 1);
  else
    lock = pick(in, RBL_HINT_LOCK, 0);
  if (s->lock_strobes < (int)((rw_value(s, A_EST_LOCK) >> 16) & 0xFF)) lock = 0;
  armed = hint(in, RBL_HINT_ARMED) == RBL_XX ? (int)((choice >> CH_ARMED) & 1) : pick(in, RBL_HINT_ARMED, 0);
  timed = hint(in, RBL_HINT_TIMED_WAKE) == RBL_XX ? (int)((choice >> CH_TIMED_WAKE) & 1)
                                                  : pick(in, RBL_HINT_TIMED_WAKE, 0);
  burst = hint(in, RBL_HINT_BURST) == RBL_XX ? (int)((choice >> CH_BURST) & 1) : pick(in, RBL_HINT_BURST, 0);
  queued = hint(in, RBL_HINT_QUEUED) == RBL_XX ? (int)((choice >> CH_QUEUED) & 1) : pick(in, RBL_HINT_QUEUED, 0);

  /* negotiation events that act in this cycle */
  mask_new = s->mask;
  {
    int last_ack = s->last_ack;
    /* a request pulse in this cycle means one was handed over since the acknowledgment */
    int engine_ack = s->hand_pulse != NO_TYPE ? NO_TYPE : s->last_ack;
    if (s->evt_valid) {
      switch (s->evt_event) {
        case RBL_OLT_ALLOW_ON:
          mask_new = s->evt_mask & 7;
          break;
        case RBL_OLT_ALLOW_OFF:
          mask_new = 0;
          break;
        case RBL_OLT_ACK:
          if (s->inflight && s->inflight_type == s->evt_ack_type) {
            last_ack = s->evt_ack_type;
            s->inflight = 0;
            s->inflight_type = NO_TYPE;
            if (s->resend_due) s->resend_cycle = s->cycle;
            if (s->port_busy && s->port_is_resend) s->port_forgotten = 1;
            s->resend_due = 0;
          } else {
            count_inc(s, RBL_CNT_ACK_MISMATCH);
          }
          break;
        default:
          mask_new = 0;
          if (s->pending) {
            s->dropped_type = s->pending_type;
            s->dropped_cycle = s->cycle;
          } else if (s->inflight && s->resend_due) {
            s->dropped_type = s->inflight_type;
            s->dropped_cycle = s->cycle;
          }
          s->inflight = 0;
          s->inflight_type = NO_TYPE;
          s->resend_due = 0;
          s->pending = 0;
          s->pending_type = NO_TYPE;
          if (s->port_busy) s->port_forgotten = 1;
          last_ack = NO_TYPE;
          break;
      }
    }

    /* the engine's request pulse of the cycle that ends here, and the port transfer */
    {
      int transfer = in[RBL_IN_REQ_VALID] && in[RBL_IN_REQ_READY];
      int type = in[RBL_IN_REQ_TYPE] & 3;
      if (transfer) {
        s->transfer_cycle = s->cycle;
        if (s->port_busy && s->port_forgotten) {
          /* sent and forgotten */
        } else if (s->inflight && s->resend_due && type == s->inflight_type) {
          s->sends++;
          s->resend_due = 0;
          s->retry_rem = (int)(rw_value(s, A_RETRY) & 0xFFFF);
          interval_start = 1;
        } else if (s->pending && !s->inflight && type == s->pending_type) {
          s->inflight = 1;
          s->inflight_type = type;
          s->sends = 1;
          s->retry_rem = (int)(rw_value(s, A_RETRY) & 0xFFFF);
          interval_start = 1;
          s->pending = 0;
          s->pending_type = NO_TYPE;
        }
        s->port_busy = 0;
        s->port_forgotten = 0;
      } else if (in[RBL_IN_REQ_VALID] && !s->port_busy) {
        s->port_busy = 1;
        s->port_type = type;
        s->port_forgotten = 0;
        s->port_is_resend = s->inflight && s->resend_due && type == s->inflight_type;
      }
      if (s->hand_pulse != NO_TYPE) {
        hand_over(s, s->hand_pulse, transfer);
        s->hand_pulse = NO_TYPE;
        last_ack = NO_TYPE;
      }
    }

    /* retry interval, which ignores a strobe in the cycle of the send that starts it */
    retry_limit = (int)((rw_value(s, A_RETRY) >> 16) & 0xF);
    if (s->inflight && !s->resend_due && !interval_start) {
      if (timer_expired(s->retry_rem, strobe)) {
        if (s->sends < 1 + retry_limit) {
          s->resend_due = 1;
          s->resend_cycle = s->cycle;
          count_inc(s, RBL_CNT_REQ_RETRY);
        } else {
          count_inc(s, RBL_CNT_REQ_FAIL);
          irq_set(s, RBL_IRQ_REQ_FAIL);
          s->fail_type = s->inflight_type;
          s->fail_window = 4;
          s->inflight = 0;
          s->inflight_type = NO_TYPE;
        }
      } else {
        s->retry_rem = timer_next(s->retry_rem, strobe);
      }
    }

    /* failure seen by the engine within its window */
    if (s->fail_window > 0) {
      if (s->fail_window == 1 || ((choice >> CH_FAIL) & 1)) {
        fail_now = 1;
        fail_type = s->fail_type;
        s->fail_window = 0;
      } else {
        s->fail_window--;
      }
    }

    /* engine */
    st = s->state;
    next = st;
    if (is_active(st)) {
      if (forced) {
        next = RBL_ST_ACTIVE_HELD;
        s->hold = (int)rw_value(s, A_T_HOLD);
      } else if (st == RBL_ST_ACTIVE_HELD) {
        if (timer_expired(s->hold, strobe)) next = RBL_ST_ACTIVE_FREE;
        s->hold = timer_next(s->hold, strobe);
      } else if (mode != 3) {
        int ok = ps_en && ((s->mask >> mode) & 1) && !traffic;
        if (mode != 0) ok = ok && lock && !tbf;
        if (s->sw_pulse) ok = 0;
        if (ok) {
          next = mode == 0 ? RBL_ST_DOZE_AWARE : mode == 1 ? RBL_ST_SLEEP_AWARE : RBL_ST_WATCH_AWARE;
          s->aware = (int)rw_value(s, A_T_AWARE);
          hand = mode + 1;
          if (mode != 0) s->armed_possible = 1;
        }
      }
    } else {
      int md = mode_of(st);
      int cw = md != 0;
      int remote = !((s->mask >> md) & 1);
      c = RBL_CAUSE_NONE;
      if (forced)
        c = RBL_CAUSE_FORCED;
      else if (remote)
        c = RBL_CAUSE_REMOTE;
      else if (traffic)
        c = RBL_CAUSE_TRAFFIC;
      else if (sw)
        c = RBL_CAUSE_SOFTWARE;
      else if (cw && tbf)
        c = RBL_CAUSE_TIMEBASE;
      if (c != RBL_CAUSE_NONE) {
        next = RBL_ST_ACTIVE_HELD;
        s->hold = (int)rw_value(s, A_T_HOLD);
        s->cause = c;
        count_inc(s, RBL_CNT_WAKE_FORCED + c - 1);
        irq_set(s, RBL_IRQ_WAKE);
        hand = RBL_REQ_AWAKE;
      } else if (fail_now && is_aware(st) && fail_type == md + 1) {
        next = RBL_ST_ACTIVE_HELD;
        s->hold = (int)rw_value(s, A_T_HOLD);
        s->cause = RBL_CAUSE_REQ_FAIL;
        irq_maybe(s, RBL_IRQ_WAKE);
      } else {
        int aware_exp = timer_expired(s->aware, strobe);
        int lp_exp = timer_expired(s->lowpower, strobe);
        int listen_exp = timer_expired(s->listen, strobe);
        switch (st) {
          case RBL_ST_DOZE_AWARE:
            if (aware_exp && engine_ack == RBL_REQ_DOZE && !burst) {
              next = RBL_ST_DOZE;
              s->lowpower = (int)rw_value(s, A_T_LOWPOWER);
              count_inc(s, RBL_CNT_ENTRY_DOZE);
              irq_set(s, RBL_IRQ_ENTRY);
            }
            break;
          case RBL_ST_DOZE:
            if (lp_exp) {
              next = RBL_ST_DOZE_AWARE;
              s->aware = (int)rw_value(s, A_T_AWARE);
            }
            break;
          case RBL_ST_SLEEP_AWARE:
            if (aware_exp && engine_ack == RBL_REQ_SLEEP && !burst && !queued && armed) {
              next = RBL_ST_ASLEEP;
              count_inc(s, RBL_CNT_ENTRY_CYCLIC);
              irq_set(s, RBL_IRQ_ENTRY);
            }
            break;
          case RBL_ST_ASLEEP:
            if (timed) {
              next = RBL_ST_LISTEN;
              s->listen = (int)rw_value(s, A_T_LISTEN);
            }
            break;
          case RBL_ST_LISTEN:
            if (listen_exp) {
              next = RBL_ST_SLEEP_AWARE;
              s->aware = (int)rw_value(s, A_T_AWARE);
            }
            break;
          case RBL_ST_WATCH_AWARE:
            if (aware_exp && engine_ack == RBL_REQ_WATCH && !burst && !queued && armed) {
              next = RBL_ST_WATCH_OFF;
              s->lowpower = (int)rw_value(s, A_T_LOWPOWER);
              count_inc(s, RBL_CNT_ENTRY_WATCH);
              irq_set(s, RBL_IRQ_ENTRY);
            }
            break;
          case RBL_ST_WATCH_OFF:
            if (timed) {
              next = RBL_ST_WATCH_ON;
              s->listen = (int)rw_value(s, A_T_LISTEN);
            }
            break;
          case RBL_ST_WATCH_ON:
            if (lp_exp) {
              next = RBL_ST_WATCH_AWARE;
              s->aware = (int)rw_value(s, A_T_AWARE);
            } else if (listen_exp && !burst && !queued && armed) {
              next = RBL_ST_WATCH_OFF;
            }
            break;
          default:
            break;
        }
        /* timers run on every strobe unless restarted above */
        if (next == st) {
          s->aware = timer_next(s->aware, strobe);
          s->listen = timer_next(s->listen, strobe);
        }
        if (!(st == RBL_ST_WATCH_AWARE && next == RBL_ST_WATCH_OFF) &&
            !(st == RBL_ST_DOZE_AWARE && next == RBL_ST_DOZE))
          s->lowpower = timer_next(s->lowpower, strobe);
      }
    }
    if ((next == RBL_ST_LISTEN || next == RBL_ST_WATCH_ON) && next != st) s->listen = (int)rw_value(s, A_T_LISTEN);
    s->state = next;
    s->mask = mask_new;
    s->last_ack = last_ack;
  }

  /* the request pulse is in the first cycle of the new state */
  s->hand_pulse = hand;

  /* lock and estimator bookkeeping */
  if (s->sync_r2 && s->fs_r2) {
    if (s->lock_strobes < 1000000) s->lock_strobes++;
    s->ratio_known = 0;
    s->est_err_known = 0;
  }
  if (hint(in, RBL_HINT_TB_FAULT) == RBL_X1) s->lock_strobes = 0;
  if (s->state == RBL_ST_ASLEEP || s->state == RBL_ST_WATCH_OFF) {
    s->phase_err_known = 0;
    s->phase_pending = 1;
  }
  if (s->phase_pending) irq_maybe(s, RBL_IRQ_PHASE_ERR);
  if (s->phase_pending && s->sync_r && s->fs_r && s->state != RBL_ST_ASLEEP && s->state != RBL_ST_WATCH_OFF)
    s->phase_pending = 0;

  /* input pipelines for the next cycle */
  {
    int t = 0;
    int urgent = (int)(rw_value(s, A_URGENT) & 0xF);
    int urgent_en = (int)((rw_value(s, A_URGENT) >> 8) & 1);
    for (c = 0; c < m->num_classes; c++)
      if ((uint32_t)s->occ_r[c] > s->thresh[c]) t = 1;
    if (urgent_en && urgent < m->num_classes && s->occ_r[urgent] != 0) t = 1;
    s->traffic_r = t;
    for (c = 0; c < m->num_classes; c++) s->occ_r[c] = in[RBL_IN_OCC + c] & 0xFFFF;
  }
  s->evt_valid = in[RBL_IN_OLT_VALID] && in[RBL_IN_OLT_READY];
  s->evt_event = in[RBL_IN_OLT_EVENT] & 3;
  s->evt_mask = in[RBL_IN_OLT_MASK] & 7;
  s->evt_ack_type = in[RBL_IN_OLT_ACK_TYPE] & 3;
  s->forced_r = in[RBL_IN_GRANT_VALID] && in[RBL_IN_GRANT_FORCED] && !s->grant_held;
  s->grant_held = in[RBL_IN_GRANT_VALID] && !in[RBL_IN_GRANT_READY];
  s->sync_r2 = s->sync_r;
  s->fs_r2 = s->fs_r;
  s->sync_r = in[RBL_IN_RX_SYNC] & 1;
  s->fs_r = in[RBL_IN_FRAME_SYNC] & 1;
  s->sw_pulse = 0;

  if (in[RBL_IN_MISS_VALID]) {
    count_inc(s, RBL_CNT_GRANT_MISS);
    irq_set(s, RBL_IRQ_GRANT_MISS);
  }

  if (in[RBL_IN_APB_WRITE])
    apb_write(m, s, in[RBL_IN_APB_ADDR], (uint32_t)in[RBL_IN_APB_WDATA], in[RBL_IN_APB_STRB] & 0xF);

  /* what the request port should offer from the next cycle */
  {
    int offer = NO_TYPE;
    if (s->port_busy)
      offer = s->port_type;
    else if (s->pending && !s->inflight)
      offer = s->pending_type;
    else if (s->inflight && s->resend_due)
      offer = s->inflight_type;
    if (offer != s->offer_type) {
      s->offer_type = offer;
      s->offer_since = s->cycle;
    }
  }
}

/* ---------------------------------------------------------------------- */
/* Request port check: DUT outputs of the cycle that ends at this edge */

static int req_port_fault(const rbl_psm_model *m, const mstate *s, const int *in, char *msg, size_t len) {
  int lat = m->opt[RBL_OPT_REQ_LATENCY];
  int valid = in[RBL_IN_REQ_VALID] & 1;
  int type = in[RBL_IN_REQ_TYPE] & 3;
  int offer = s->offer_type;

  if (s->port_busy && (!valid || type != s->port_type)) {
    snprintf(msg, len, "request of type %d withdrawn or changed on the port (valid %d, type %d)", s->port_type, valid,
             type);
    return 1;
  }
  if (valid) {
    if (offer == type) return 0;
    if (s->replaced_type == type && s->cycle - s->replaced_cycle <= lat) return 0;
    if (s->dropped_type == type && s->cycle - s->dropped_cycle <= lat) return 0;
    if (s->cycle - s->resend_cycle <= lat && s->inflight_type == NO_TYPE) return 0;
    if (s->cycle - s->transfer_cycle <= 1 && s->cycle - s->offer_since <= lat) return 0;
    snprintf(msg, len, "request port offers type %d, model offers %d (pending %d)", type, offer,
             s->pending ? s->pending_type : -1);
    return 1;
  }
  if (offer != NO_TYPE && s->cycle - s->offer_since > lat) {
    snprintf(msg, len, "request port idle while the model offers a request (type %d since cycle %lld)", offer,
             s->offer_since);
    return 1;
  }
  return 0;
}

static void check_req_port(rbl_psm_model *m, const int *in) {
  char msg[160];
  if (!m->opt[RBL_OPT_CHECK_REQ]) return;
  if (req_port_fault(m, &m->cur, in, msg, sizeof msg)) model_fail(m, "%s", msg, 0, 0);
}

/* ---------------------------------------------------------------------- */
/* Power request walk */

static int wanted(const rbl_psm_model *m, int d, int st, int sync, int demand) {
  int tgt = target_of(st);
  if (m->kind[d] != RBL_DK_TX) return tgt != 0;
  if (tgt == 0 || !sync) return 0;
  if (tgt == 2) return 1;
  return demand;
}

static void walk_start(rbl_psm_model *m, int d, int level, int walk, long long cycle) {
  dom_track *t = &m->dom[d];
  t->inflight = 1;
  t->walk = walk;
  t->foreign = 0;
  t->settle = 0;
  t->seq_len = 1;
  t->seq[0] = level;
  t->deadline = cycle + (long long)m->cur.timeout[d];
  t->doubt_from = t->deadline - m->opt[RBL_OPT_TIMEOUT_SLACK];
}

static void walk_reverse(rbl_psm_model *m, int d, int level, long long cycle) {
  dom_track *t = &m->dom[d];
  if (t->seq_len == 2 && t->seq[0] == level) {
    t->seq_len = 1;
  } else if (t->seq_len == 2) {
    t->seq[1] = level;
  } else if (t->seq[0] != level) {
    t->seq[1] = level;
    t->seq_len = 2;
  }
  t->deadline = cycle + (long long)m->cur.timeout[d];
  t->doubt_from = t->deadline - m->opt[RBL_OPT_TIMEOUT_SLACK];
}

static void fault_event(rbl_psm_model *m, int d, int cnt, int certain) {
  mstate *s = &m->cur;
  if (certain) {
    s->fault |= 1u << d;
    s->fault_care |= 1u << d;
    count_inc(s, cnt);
    irq_set(s, RBL_IRQ_PWR_FAULT);
  } else {
    if (!((s->fault >> d) & 1)) s->fault_care &= ~(1u << d);
    count_maybe(s, cnt);
    irq_maybe(s, RBL_IRQ_PWR_FAULT);
  }
  s->fault_set_cycle[d] = s->cycle;
}

/*
 * Validate the change of o_pwr_req at the previous edge. in_now holds the
 * outputs of the cycle after that edge, in_prev those of the cycle before.
 */
static void check_walk(rbl_psm_model *m, const int *in_now, const int *in_prev, const int *in_prev2) {
  int n = m->num_domains;
  int req_prev = in_prev[RBL_IN_PWR_REQ];
  int req_now = in_now[RBL_IN_PWR_REQ];
  int changed = (req_prev ^ req_now) & ((1 << n) - 1);
  int sync_prev = in_prev2[RBL_IN_RX_SYNC] & 1;
  int ack_s_prev = m->in_count >= 3 ? m->in_hist[(m->in_count - 3) % IN_HIST][RBL_IN_PWR_ACK] : 0;
  int ack_s_prev2 = m->in_count >= 4 ? m->in_hist[(m->in_count - 4) % IN_HIST][RBL_IN_PWR_ACK] : ack_s_prev;
  int demand_h = hint(in_prev, RBL_HINT_DEMAND);
  long long cyc = m->cur.cycle - 1;
  int d, walk_busy = 0, walk_doubt = 0, any_inflight = 0, gated = 0, req_seen;
  int w[MAX_DOMAINS];
  char dn[32];
  int st_prev = in_prev[RBL_IN_STATE];

  /* reset: every request low */
  if (!in_prev[RBL_IN_RST_N]) {
    if (req_now & ((1 << n) - 1)) {
      snprintf(dn, sizeof dn, "0x%x", req_now);
      model_fail(m, "power requests %s high in reset (%lld, %lld)", dn, 0, 0);
    }
    for (d = 0; d < n; d++) memset(&m->dom[d], 0, sizeof m->dom[d]);
    m->seq_started = 1;
    m->reset_exit_cycle = -1;
    m->post_reset_armed = 0;
    m->idle_since = cyc;
    return;
  }
  if (!m->seq_started) return;
  if (m->reset_exit_cycle < 0) m->reset_exit_cycle = cyc;

  /* the first three cycles after reset change nothing, and a domain acknowledged high counts as busy */
  if (cyc - m->reset_exit_cycle < 3) {
    if (changed) {
      snprintf(dn, sizeof dn, "0x%x", changed);
      model_fail(m, "power requests %s changed in the first three cycles after reset (%lld, %lld)", dn, 0, 0);
    }
    for (d = 0; d < n; d++) m->dom[d].pmu_busy = (ack_s_prev >> d) & 1;
    m->idle_since = cyc;
    return;
  }
  if (!m->post_reset_armed) {
    m->post_reset_armed = 1;
    for (d = 0; d < n; d++) {
      if ((ack_s_prev >> d) & 1) {
        walk_start(m, d, 0, 1, cyc - 1);
        m->dom[d].settle = 1;
      }
    }
  }

  for (d = 0; d < n; d++) {
    int demand = demand_h == RBL_XX ? 2 : demand_h;
    int v = wanted(m, d, st_prev, sync_prev, demand == 2 ? 1 : demand);
    if (demand == 2 && m->kind[d] == RBL_DK_TX && target_of(st_prev) == 1 && sync_prev) v = 2;
    w[d] = v;
  }

  /*
   * The sequencer's own PMU model, run on the request as the PMU saw it. A
   * domain whose acknowledgment dropped while its request was high is busy
   * with a rise the PMU starts on its own, so its power-down does not end on
   * the acknowledgment that is already low.
   */
  req_seen = m->in_count >= 4 ? m->in_hist[(m->in_count - 4) % IN_HIST][RBL_IN_PWR_REQ] : req_prev;
  for (d = 0; d < n; d++) {
    dom_track *t = &m->dom[d];
    int ack = (ack_s_prev >> d) & 1;
    int ack_before = (ack_s_prev2 >> d) & 1;
    t->pmu_busy = ack == ack_before && (t->pmu_busy || ((req_seen >> d) & 1) != ack_before);

    /* every acknowledgment change in flight reloads the timeout */
    if (t->inflight && ack != ack_before) {
      t->deadline = cyc + (long long)m->cur.timeout[d];
      t->doubt_from = t->deadline - m->opt[RBL_OPT_TIMEOUT_SLACK];
    }
  }

  /* transitions that ended with the acknowledgment of the previous cycle */
  for (d = 0; d < n; d++) {
    dom_track *t = &m->dom[d];
    int ack = (ack_s_prev >> d) & 1;
    if (!t->inflight) continue;
    if (ack == t->seq[0] && t->seq_len == 1 && (t->pmu_busy || ack != ((req_seen >> d) & 1))) {
      if (cyc > t->deadline + m->opt[RBL_OPT_TIMEOUT_SLACK]) {
        fault_event(m, d, RBL_CNT_PWR_TIMEOUT, 1);
        t->inflight = 0;
        if (t->walk) m->idle_since = cyc;
      }
    } else if (ack == t->seq[0]) {
      if (t->seq_len == 2) {
        t->seq[0] = t->seq[1];
        t->seq_len = 1;
        t->deadline = cyc + (long long)m->cur.timeout[d];
        t->doubt_from = t->deadline - m->opt[RBL_OPT_TIMEOUT_SLACK];
      } else {
        if (cyc >= t->doubt_from && !t->foreign) fault_event(m, d, RBL_CNT_PWR_TIMEOUT, 0);
        t->inflight = 0;
        if (t->walk) m->idle_since = cyc;
      }
    } else if (cyc > t->deadline + m->opt[RBL_OPT_TIMEOUT_SLACK]) {
      if (t->foreign)
        t->stale = 1;
      else
        fault_event(m, d, RBL_CNT_PWR_TIMEOUT, 1);
      t->inflight = 0;
      if (t->walk) m->idle_since = cyc;
    }
  }

  /*
   * An acknowledgment that rises while the request is low is a transition the
   * PMU started before a reset and finishes now. The safe reading is to wait
   * for it to come back down, and the design may do so.
   */
  for (d = 0; d < n; d++) {
    dom_track *t = &m->dom[d];
    int ack = (ack_s_prev >> d) & 1;
    if (ack == ((req_prev >> d) & 1)) t->stale = 0;
    if (t->inflight || t->stale) continue;
    if (!((req_prev >> d) & 1) && ack) {
      walk_start(m, d, 0, 0, cyc);
      t->foreign = 1;
    }
  }

  /* dropped acknowledgments of finished domains */
  for (d = 0; d < n; d++) {
    if (m->dom[d].inflight) continue;
    if (((req_prev >> d) & 1) && ((ack_s_prev2 >> d) & 1) && !((ack_s_prev >> d) & 1))
      fault_event(m, d, RBL_CNT_PWR_DROP, 1);
  }

  for (d = 0; d < n; d++) {
    if (m->dom[d].inflight && m->dom[d].walk) {
      walk_busy = 1;
      if (cyc >= m->dom[d].doubt_from) walk_doubt = 1;
    }
    if (m->dom[d].inflight) any_inflight = 1;
  }

  /* receiver sync gate on TX */
  for (d = 0; d < n; d++) {
    if (m->kind[d] != RBL_DK_TX) continue;
    if (!sync_prev && ((req_now >> d) & 1)) {
      snprintf(dn, sizeof dn, "%d", d);
      model_fail(m, "TX request %s high the cycle after receiver sync fell (%lld, %lld)", dn, 0, 0);
    }
    if (!sync_prev && ((req_prev >> d) & 1)) {
      changed &= ~(1 << d);
      gated |= 1 << d;
      if (m->dom[d].inflight)
        walk_reverse(m, d, 0, cyc);
      else
        walk_start(m, d, 0, 0, cyc);
      m->gate_drop_cycle = cyc;
    }
  }

  /*
   * The in-flight walk domain reverses the cycle after its wanted level flips.
   * A TX domain whose rise meets the sync drop flips with the registered sync,
   * and the gate at the output flop is then its reversal.
   */
  for (d = 0; d < n; d++) {
    dom_track *t = &m->dom[d];
    int cur = (req_prev >> d) & 1;
    if (!t->inflight || ((gated >> d) & 1)) continue;
    if ((changed >> d) & 1) {
      if (t->settle) {
        snprintf(dn, sizeof dn, "%d", d);
        model_fail(m, "domain %s raised before its acknowledgment fell after reset (%lld, %lld)", dn, 0, 0);
      }
      if (w[d] != 2 && w[d] == cur) {
        snprintf(dn, sizeof dn, "%d", d);
        model_fail(m, "domain %s in flight changed its request without a reason (%lld, %lld)", dn, 0, 0);
      }
      walk_reverse(m, d, !cur, cyc);
      changed &= ~(1 << d);
    } else if (t->walk && !t->settle && w[d] != 2 && w[d] != cur && !(cyc >= t->doubt_from)) {
      snprintf(dn, sizeof dn, "%d", d);
      model_fail(m, "domain %s in flight did not reverse the cycle after its wanted level flipped (%lld, %lld)", dn,
                 w[d], cur);
    }
  }

  /* a new step of the walk */
  if (changed) {
    int ok = 1, fall_max = -1, rise_min = n;
    if (changed & (changed - 1)) {
      snprintf(dn, sizeof dn, "0x%x", changed);
      model_fail(m, "power requests %s changed together (%lld, %lld)", dn, 0, 0);
      return;
    }
    for (d = 0; d < n; d++)
      if ((changed >> d) & 1) break;
    if (walk_busy && !walk_doubt) ok = 0;
    for (d = 0; d < n; d++) {
      int cur = (req_prev >> d) & 1;
      if (m->dom[d].inflight && !m->dom[d].walk) continue;
      if (cur && w[d] == 0) fall_max = d;
      if (!cur && w[d] == 1 && rise_min == n) rise_min = d;
    }
    for (d = 0; d < n; d++)
      if ((changed >> d) & 1) break;
    {
      int cur = (req_prev >> d) & 1;
      if (cur) {
        if (w[d] == 1) ok = 0;
        if (fall_max > d) ok = 0;
      } else {
        if (w[d] == 0) ok = 0;
        if (fall_max >= 0) ok = 0;
        if (rise_min < d) ok = 0;
      }
      if (!ok) {
        snprintf(dn, sizeof dn, "%d", d);
        model_fail(m, "power request of domain %s changed out of order (busy %lld, wanted %lld)", dn, walk_busy,
                   w[d]);
      }
      walk_start(m, d, !cur, 1, cyc);
    }
    m->idle_since = cyc + 1;
  } else if (!walk_busy && !any_inflight) {
    int need = 0, candidate = -1;
    for (d = n - 1; d >= 0 && candidate < 0; d--)
      if (((req_prev >> d) & 1) && w[d] == 0) candidate = d;
    for (d = 0; d < n && candidate < 0; d++)
      if (!((req_prev >> d) & 1) && w[d] == 1) candidate = d;
    if (candidate >= 0 && !m->dom[candidate].inflight) need = 1;
    if (!need) {
      m->idle_since = cyc + 1;
    } else if (cyc - m->idle_since >= 1 + m->opt[RBL_OPT_SEQ_SLACK]) {
      char d[64];
      snprintf(d, sizeof d, "requests 0x%x, acks 0x%x", req_prev, ack_s_prev);
      model_fail(m, "power request walk stalled with %s (idle since %lld, now %lld)", d, m->idle_since, cyc);
    }
  }
}

/* ---------------------------------------------------------------------- */
/* History for register reads */

static void push_hist(rbl_psm_model *m, const int *in) {
  hist_entry *h = &m->hist[m->hist_pos];
  const mstate *s = &m->cur;
  h->state = s->state;
  h->target = target_of(s->state);
  h->mask = s->mask;
  h->sync = s->sync_r;
  h->cause = s->cause;
  h->irq = s->irq;
  h->irq_care = s->irq_care;
  h->fault = s->fault;
  h->fault_care = s->fault_care;
  h->req = in[RBL_IN_PWR_REQ];
  h->ack_s = m->in_count >= 2 ? m->in_hist[(m->in_count - 2) % IN_HIST][RBL_IN_PWR_ACK] : 0;
  h->tb_fault = hint(in, RBL_HINT_TB_FAULT);
  h->burst = hint(in, RBL_HINT_BURST);
  h->demand = hint(in, RBL_HINT_DEMAND);
  memcpy(h->cnt_lo, s->cnt_lo, sizeof h->cnt_lo);
  memcpy(h->cnt_hi, s->cnt_hi, sizeof h->cnt_hi);
  m->hist_pos = (m->hist_pos + 1) % FRAME_HIST;
}

/*
 * Replay the last step with the choices that were open there, and the last two
 * with a frame strobe one step further back, because a strobe in an open window
 * shows one cycle later, when the timer it ended has expired. The first replay
 * that reaches the design's state, and with check_port also agrees with the
 * request port, becomes the current state. The port check matters for a strobe
 * that ends only the retry interval: it changes no engine state, and the
 * resend it causes shows on the request port alone.
 */
static int replay_agrees(const rbl_psm_model *m, const mstate *trial, const int *in, int check_port) {
  char msg[160];
  if (trial->state != in[RBL_IN_STATE]) return 0;
  return !check_port || !req_port_fault(m, trial, in, msg, sizeof msg);
}

static int replay_open_choices(rbl_psm_model *m, const int *in, const int *in_prev, int check_port) {
  unsigned open = open_choices(m, &m->prev, in_prev);
  unsigned ch;

  for (ch = 1; ch < (1u << NUM_CHOICES); ch++) {
    mstate trial;
    if (ch & ~open) continue;
    trial = m->prev;
    apply_step(m, &trial, in_prev, ch);
    if (replay_agrees(m, &trial, in, check_port)) {
      m->cur = trial;
      return 1;
    }
  }

  if (m->prev2_valid && m->in_count >= 2) {
    const int *in_back = m->in_hist[(m->in_count - 2) % IN_HIST];
    unsigned open_back = open_choices(m, &m->prev2, in_back);
    mstate back;
    if (!(open_back & (1u << CH_STROBE))) return 0;
    back = m->prev2;
    apply_step(m, &back, in_back, 1u << CH_STROBE);
    if (back.state != in_prev[RBL_IN_STATE]) return 0;
    open = open_choices(m, &back, in_prev);
    for (ch = 0; ch < (1u << NUM_CHOICES); ch++) {
      mstate trial;
      if (ch & ~open) continue;
      trial = back;
      apply_step(m, &trial, in_prev, ch);
      if (replay_agrees(m, &trial, in, check_port)) {
        m->cur = trial;
        return 1;
      }
    }
  }
  return 0;
}

/* ---------------------------------------------------------------------- */
/* Timebase fault */

/* Nominal main cycles per sleep tick, for the wait on the anchor */
#define TICK_CYCLES 18985

static void fault_reset(rbl_psm_model *m) {
  m->edge_pending = 0;
  m->link_up = 0;
  m->link_edges = 0;
  m->core_down = 0;
  m->release_edges = 0;
  m->wdog_fault = 0;
  m->good_run = 0;
  m->reset_fault = 0;
  m->fault_doubt_until = -1;
}

/*
 * Watchdog and sleep reset of the step about to be taken, n being its index.
 * An edge reported since the last step lies between main edges n - 1 and n.
 * The moments the design takes from a synchronizer are held open for a few
 * cycles around the nominal cycle, and the anchor after a sleep reset for
 * the ticks its transfer may take.
 */
static int timebase_fault(rbl_psm_model *m, const int *in) {
  long long n = m->in_count;
  uint32_t wdog = rw_value(&m->cur, A_WDOG);
  long long thresh = (long long)(wdog & 0xFFFFFFu);
  int run = (int)(wdog >> 24);
  int before = m->wdog_fault || m->reset_fault;
  int after;

  if (!in[RBL_IN_RST_N]) {
    fault_reset(m);
    return RBL_X0;
  }

  if (m->edge_pending) {
    m->edge_pending = 0;
    if (!m->edge_rst_n) {
      if (m->link_up && !m->core_down) {
        m->reset_fault = 1;
        m->fault_doubt_until = n + 6;
      }
      m->core_down = 1;
      m->release_edges = 0;
    } else if (m->core_down) {
      m->release_edges++;
      if (!m->link_up) {
        m->link_edges++;
        if (m->link_edges >= 4) {
          m->link_up = 1;
          m->core_down = 0;
          m->last_tick = n;
        }
      } else {
        /* the first tick after the reset is never a good one */
        if (m->wdog_fault && m->release_edges > 1 && n - m->last_tick <= thresh)
          m->good_run++;
        else
          m->good_run = 0;
        if (m->wdog_fault && m->good_run >= run) m->wdog_fault = 0;
        m->last_tick = n;
        if (m->release_edges >= 5 && m->cur.sync_r) {
          m->core_down = 0;
          m->reset_fault = 0;
          m->fault_doubt_until = n + (m->release_edges == 5 ? 64 : 6 * TICK_CYCLES);
        }
      }
    } else if (!m->link_up) {
      m->link_edges++;
      if (m->link_edges >= 4) {
        m->link_up = 1;
        m->last_tick = n;
      }
    } else {
      if (m->wdog_fault) {
        if (n - m->last_tick <= thresh)
          m->good_run++;
        else
          m->good_run = 0;
        if (m->good_run >= run) {
          m->wdog_fault = 0;
          m->fault_doubt_until = n + 8;
        }
      }
      m->last_tick = n;
    }
  }

  /* the cause starts WDOG.THRESH + 4 edges after the last tick edge */
  if (m->link_up && !m->wdog_fault && n >= m->last_tick + 3 + thresh) {
    m->wdog_fault = 1;
    m->good_run = 0;
    m->fault_doubt_until = n + 4;
  }

  after = m->wdog_fault || m->reset_fault;
  if (!before && after) {
    count_inc(&m->cur, RBL_CNT_OSC_FAULT);
    irq_set(&m->cur, RBL_IRQ_OSC_FAULT);
    m->cur.cnt_hi[RBL_CNT_EST_OUTLIER] = SAT32;
    irq_maybe(&m->cur, RBL_IRQ_EST_REINIT);
    m->cur.ratio_known = 0;
  }
  if (n <= m->fault_doubt_until) return RBL_XX;
  return after ? RBL_X1 : RBL_X0;
}

/* ---------------------------------------------------------------------- */
/* Public interface */

void *rbl_psm_model_new(int num_classes, int num_domains, int domain_kinds) {
  rbl_psm_model *m = (rbl_psm_model *)calloc(1, sizeof *m);
  int d;
  if (!m) return 0;
  m->num_classes = num_classes;
  m->num_domains = num_domains;
  for (d = 0; d < MAX_DOMAINS; d++) m->kind[d] = (domain_kinds >> (3 * d)) & 7;
  m->opt[RBL_OPT_CHECK_STATE] = 1;
  m->opt[RBL_OPT_CHECK_REQ] = 1;
  m->opt[RBL_OPT_CHECK_PWR] = 1;
  m->opt[RBL_OPT_CHECK_IRQ] = 1;
  m->opt[RBL_OPT_REQ_LATENCY] = 2;
  m->opt[RBL_OPT_SEQ_SLACK] = 1;
  m->opt[RBL_OPT_TIMEOUT_SLACK] = 3;
  reset_state(&m->cur);
  m->cur.cycle = 0;
  m->reset_exit_cycle = -1;
  fault_reset(m);
  return m;
}

void rbl_psm_model_free(void *handle) { free(handle); }

void rbl_psm_model_set_option(void *handle, int option, int value) {
  rbl_psm_model *m = (rbl_psm_model *)handle;
  if (option >= 0 && option < 8) m->opt[option] = value;
}

const char *rbl_psm_model_message(void *handle) { return ((rbl_psm_model *)handle)->msg; }

int rbl_psm_model_step(void *handle, const int *in_port) {
  rbl_psm_model *m = (rbl_psm_model *)handle;
  const int *in_prev = 0;
  const int *in_prev2 = 0;
  int in[RBL_IN_WORDS];
  int fault;

  /* The testbench's fault hint stands where it knows more than the edges */
  memcpy(in, in_port, sizeof in);
  fault = timebase_fault(m, in);
  if (hint(in, RBL_HINT_TB_FAULT) == RBL_X0) in[RBL_IN_HINTS] |= fault << (2 * RBL_HINT_TB_FAULT);

  if (m->in_count >= 1) in_prev = m->in_hist[(m->in_count - 1) % IN_HIST];
  if (m->in_count >= 2) in_prev2 = m->in_hist[(m->in_count - 2) % IN_HIST];

  /* compare the last prediction with what the design did */
  if (m->cur.started && !m->cur.in_reset && in_prev && in_prev[RBL_IN_RST_N] && m->opt[RBL_OPT_CHECK_STATE] &&
      in[RBL_IN_STATE] != m->cur.state && m->prev_valid) {
    int found = replay_open_choices(m, in, in_prev, 0);
    if (!found) {
      char d[96];
      snprintf(d, sizeof d, "%s, model %s", state_name(in[RBL_IN_STATE]), state_name(m->cur.state));
      model_fail(m, "engine state: design %s (model came from %lld, cause %lld)", d, m->prev.state, m->cur.cause);
    }
  }
  if (m->cur.started && in_prev && in_prev[RBL_IN_RST_N] == 0 && in[RBL_IN_STATE] != RBL_ST_ACTIVE_HELD &&
      m->opt[RBL_OPT_CHECK_STATE]) {
    model_fail(m, "engine state %s in reset (%lld, %lld)", state_name(in[RBL_IN_STATE]), 0, 0);
  }

  /*
   * The request port in the cycle that ends here. A main reset takes a request
   * off the port at once, so a cycle in reset is not checked.
   */
  if (m->cur.started && !m->cur.in_reset && in_prev && in_prev[RBL_IN_RST_N] && in[RBL_IN_RST_N]) {
    char msg[160];
    if (m->opt[RBL_OPT_CHECK_REQ] && m->prev_valid && req_port_fault(m, &m->cur, in, msg, sizeof msg))
      replay_open_choices(m, in, in_prev, 1);
    check_req_port(m, in);
  }

  /* power request walk of the previous edge */
  if (m->opt[RBL_OPT_CHECK_PWR] && m->cur.started && in_prev && in_prev2)
    check_walk(m, in, in_prev, in_prev2);

  /* interrupt line */
  if (m->opt[RBL_OPT_CHECK_IRQ] && m->cur.started && !m->cur.in_reset && in_prev && in_prev[RBL_IN_RST_N]) {
    uint32_t en = rw_value(&m->cur, A_IRQ_ENABLE);
    int k, matched = 0, known = 1;
    for (k = 0; k < FRAME_HIST; k++) {
      const hist_entry *h = &m->hist[(m->hist_pos + FRAME_HIST - 1 - k) % FRAME_HIST];
      if ((h->irq_care & en) != en) {
        known = 0;
        break;
      }
      if ((((h->irq & en) != 0) ? 1 : 0) == (in[RBL_IN_IRQ] & 1)) matched = 1;
    }
    if (known && !matched && m->in_count > FRAME_HIST + 2)
      model_fail(m, "o_irq is %s, model status 0x%llx enable 0x%llx", in[RBL_IN_IRQ] ? "high" : "low",
                 (long long)m->cur.irq, (long long)en);
  }

  /* advance */
  m->prev2 = m->prev;
  m->prev2_valid = m->prev_valid;
  m->prev = m->cur;
  m->prev_valid = 1;
  if (!m->cur.started && !in[RBL_IN_RST_N]) m->cur.started = 1;
  apply_step(m, &m->cur, in, 0);

  memcpy(m->in_hist[m->in_count % IN_HIST], in, sizeof(int) * RBL_IN_WORDS);
  m->state_hist[m->in_count % IN_HIST] = m->cur.state;
  m->in_count++;
  push_hist(m, in);

  return m->error ? RBL_MISMATCH : RBL_OK;
}

/* ---------------------------------------------------------------------- */
/* Register expectations */

int rbl_psm_model_mapped(void *handle, int addr) {
  rbl_psm_model *m = (rbl_psm_model *)handle;
  addr &= 0xFFC;
  if (addr <= A_PWR_FAULT) return 1;
  if (addr >= A_T_HOLD && addr <= A_RETRY) return 1;
  if (addr >= A_GUARD && addr <= A_EST_ERR) return 1;
  if (addr >= A_THRESH && addr < A_THRESH + 4 * m->num_classes) return 1;
  if (addr >= A_TIMEOUT && addr < A_TIMEOUT + 4 * m->num_domains) return 1;
  if (addr >= A_LOCK_TIME && addr < A_LOCK_TIME + 4 * m->num_domains) return 1;
  if (addr >= A_COUNTER && addr < A_COUNTER + 4 * RBL_NUM_COUNTERS) return 1;
  return 0;
}

/* Expected read value of one history entry; care gets the known bits */
static uint32_t expect(rbl_psm_model *m, int addr, const hist_entry *h, uint32_t *care, int *counter) {
  const mstate *s = &m->cur;
  int i;
  *care = 0xFFFFFFFFu;
  *counter = -1;
  addr &= 0xFFC;
  if (!rbl_psm_model_mapped(m, addr)) return 0;
  switch (addr) {
    case A_ID:
      return ID_VALUE;
    case A_CTRL:
      return s->ctrl;
    case A_STATUS: {
      uint32_t v = (uint32_t)h->state | ((uint32_t)h->target << 4) | ((uint32_t)h->mask << 6) |
                   ((uint32_t)h->sync << 15);
      int lock_run = (int)((rw_value(s, A_EST_LOCK) >> 16) & 0xFF);
      if (s->lock_strobes >= lock_run) *care &= ~(1u << 9);
      *care &= ~(1u << 10);
      if (s->armed_possible) *care &= ~(1u << 11);
      if (h->tb_fault == RBL_XX)
        *care &= ~(1u << 12);
      else
        v |= (uint32_t)h->tb_fault << 12;
      if (h->burst == RBL_XX)
        *care &= ~(1u << 13);
      else
        v |= (uint32_t)h->burst << 13;
      if (h->demand == RBL_XX)
        *care &= ~(1u << 14);
      else
        v |= (uint32_t)h->demand << 14;
      return v;
    }
    case A_IRQ_STATUS:
      *care = 0xFFFFFF00u | h->irq_care;
      return h->irq;
    case A_CAUSE:
      return (uint32_t)h->cause;
    case A_PWR_STATUS:
      return ((uint32_t)h->req & 0xFFu) | (((uint32_t)h->ack_s & 0xFFu) << 8);
    case A_PWR_FAULT:
      *care = 0xFFFFFF00u | h->fault_care;
      return h->fault;
    case A_RATIO_INT:
      if (!s->ratio_known) *care = 0xFFFF8000u;
      return s->ratio_known ? s->ratio_int : 0;
    case A_RATIO_FRAC:
      if (!s->frac_capture_known) *care = 0;
      return s->frac_capture;
    case A_RATIO_LOAD:
      return 0;
    case A_PHASE_ERR:
      if (!s->phase_err_known) *care = 0;
      return 0;
    case A_EST_ERR:
      if (!s->est_err_known) *care = 0;
      return 0;
    default:
      break;
  }
  if (addr >= A_THRESH && addr < A_THRESH + 4 * MAX_CLASSES) return s->thresh[(addr - A_THRESH) / 4];
  if (addr >= A_TIMEOUT && addr < A_TIMEOUT + 4 * MAX_DOMAINS) return s->timeout[(addr - A_TIMEOUT) / 4];
  if (addr >= A_LOCK_TIME && addr < A_LOCK_TIME + 4 * MAX_DOMAINS) return s->lock_time[(addr - A_LOCK_TIME) / 4];
  if (addr >= A_COUNTER && addr < A_COUNTER + 4 * RBL_NUM_COUNTERS) {
    *counter = (addr - A_COUNTER) / 4;
    return (uint32_t)h->cnt_lo[*counter];
  }
  i = rw_index(addr);
  if (i >= 0) return s->rw[i];
  return 0;
}

int rbl_psm_model_read_check(void *handle, int addr, int data) {
  rbl_psm_model *m = (rbl_psm_model *)handle;
  int k;
  for (k = 0; k < FRAME_HIST; k++) {
    const hist_entry *h = &m->hist[(m->hist_pos + FRAME_HIST - 1 - k) % FRAME_HIST];
    uint32_t care;
    int counter;
    uint32_t v = expect(m, addr, h, &care, &counter);
    if (counter >= 0) {
      unsigned long long lo = h->cnt_lo[counter] > SAT32 ? SAT32 : h->cnt_lo[counter];
      unsigned long long hi = h->cnt_hi[counter] > SAT32 ? SAT32 : h->cnt_hi[counter];
      if ((unsigned long long)(uint32_t)data >= lo && (unsigned long long)(uint32_t)data <= hi) return 1;
    } else if ((((uint32_t)data ^ v) & care) == 0) {
      return 1;
    }
  }
  return 0;
}

int rbl_psm_model_expected(void *handle, int addr) {
  rbl_psm_model *m = (rbl_psm_model *)handle;
  uint32_t care;
  int counter;
  return (int)expect(m, addr, &m->hist[(m->hist_pos + FRAME_HIST - 1) % FRAME_HIST], &care, &counter);
}

int rbl_psm_model_expected_care(void *handle, int addr) {
  rbl_psm_model *m = (rbl_psm_model *)handle;
  uint32_t care;
  int counter;
  expect(m, addr, &m->hist[(m->hist_pos + FRAME_HIST - 1) % FRAME_HIST], &care, &counter);
  if (counter >= 0) {
    const mstate *s = &m->cur;
    if (s->cnt_lo[counter] != s->cnt_hi[counter]) return 0;
  }
  return (int)care;
}

void rbl_psm_model_note_read(void *handle, int addr) {
  rbl_psm_model *m = (rbl_psm_model *)handle;
  if ((addr & 0xFFC) == A_RATIO_INT) {
    m->cur.frac_capture_known = m->cur.ratio_known;
    m->cur.frac_capture = m->cur.ratio_frac;
  }
}

int rbl_psm_model_state(void *handle) { return ((rbl_psm_model *)handle)->cur.state; }
int rbl_psm_model_target(void *handle) { return target_of(((rbl_psm_model *)handle)->cur.state); }
int rbl_psm_model_allow_mask(void *handle) { return ((rbl_psm_model *)handle)->cur.mask; }
int rbl_psm_model_cause(void *handle) { return ((rbl_psm_model *)handle)->cur.cause; }
int rbl_psm_model_pwr_fault(void *handle) { return (int)((rbl_psm_model *)handle)->cur.fault; }
int rbl_psm_model_in_reset(void *handle) { return ((rbl_psm_model *)handle)->cur.in_reset; }
long long rbl_psm_model_cycle(void *handle) { return ((rbl_psm_model *)handle)->cur.cycle; }

int rbl_psm_model_wake_pending(void *handle) {
  const mstate *s = &((rbl_psm_model *)handle)->cur;
  return s->traffic_r || s->forced_r || s->sw_pulse || !(s->ctrl & 1);
}

int rbl_psm_model_counter_lo(void *handle, int index) {
  const mstate *s = &((rbl_psm_model *)handle)->cur;
  if (index < 0 || index >= RBL_NUM_COUNTERS) return 0;
  return (int)(uint32_t)(s->cnt_lo[index] > SAT32 ? SAT32 : s->cnt_lo[index]);
}

int rbl_psm_model_counter_hi(void *handle, int index) {
  const mstate *s = &((rbl_psm_model *)handle)->cur;
  if (index < 0 || index >= RBL_NUM_COUNTERS) return 0;
  return (int)(uint32_t)(s->cnt_hi[index] > SAT32 ? SAT32 : s->cnt_hi[index]);
}

void rbl_psm_model_count(void *handle, int index, int lo_add, int hi_add) {
  mstate *s = &((rbl_psm_model *)handle)->cur;
  if (index < 0 || index >= RBL_NUM_COUNTERS) return;
  s->cnt_lo[index] += (unsigned)lo_add;
  s->cnt_hi[index] += (unsigned)hi_add;
  if (s->cnt_lo[index] > SAT32) s->cnt_lo[index] = SAT32;
  if (s->cnt_hi[index] > SAT32) s->cnt_hi[index] = SAT32;
  s->cnt_inc_cycle[index] = s->cycle;
}

void rbl_psm_model_counter_unknown(void *handle, int index) {
  mstate *s = &((rbl_psm_model *)handle)->cur;
  if (index < 0 || index >= RBL_NUM_COUNTERS) return;
  s->cnt_hi[index] = SAT32;
}

void rbl_psm_model_irq_unknown(void *handle, int bit) {
  mstate *s = &((rbl_psm_model *)handle)->cur;
  irq_maybe(s, bit);
}

void rbl_psm_model_sleep_edge(void *handle, int sleep_rst_n) {
  rbl_psm_model *m = (rbl_psm_model *)handle;
  m->edge_pending = 1;
  m->edge_rst_n = sleep_rst_n;
}

void rbl_psm_model_ratio_unknown(void *handle) {
  mstate *s = &((rbl_psm_model *)handle)->cur;
  s->ratio_known = 0;
}
