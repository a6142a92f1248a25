/* Reference model of grant scheduling */
#include "rbl_psm_grant_model.h"

#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/*
 * Cycles of doubt. The specification ties the lead rule to the acceptance and
 * the outcome to the cycle before the start; our view of the synchronized
 * acknowledgment, the state and registered sync can be a cycle off the
 * design's, so a condition is certain only when it holds across its window.
 */
#define ACCEPT_WINDOW 3   /* either side of the acceptance, for the lead rule */
#define START_WINDOW 2    /* either side of start minus 1, for the outcome */
#define ACCEPT_REPORT 2   /* an acceptance miss leaves this long after acceptance at the earliest */
#define LATE_REPORT 4     /* "a few cycles" for the reports that may come after their start */
#define QUEUE_SLACK 2     /* a record may leave the queue this long after its decision */
#define FLAG_SLACK 8      /* demand, burst and queued may lag their rule by this much */
#define DOZE_SETTLE 12    /* doze and sync held this long before the TX requests are checked */
#define GUARD_SLACK 2     /* acknowledgment by start minus guard, give or take the synchronizer */
#define RECORD_WRITE_DELAY 3 /* GUARD and WARMUP: records accepted this long after the write's access cycle take it */
#define GAP_WRITE_DELAY 3    /* the demand decision takes a GAP write from this cycle after its access cycle */
#define GAP_HISTORY 32       /* GAP values kept with the cycle each applies from */
#define FORGET (1LL << 30) /* record ends older than this are forgotten */
#define FAR (1LL << 31)    /* record ends this far ahead are after every start */
#define HIST 128
#define PENDING_MAX 64

/* Engine states, as on o_state */
enum {
  ST_DOZE_AWARE = 2,
  ST_DOZE = 3,
  ST_SLEEP_AWARE = 4,
  ST_ASLEEP = 5,
  ST_WATCH_AWARE = 7,
  ST_WATCH_OFF = 8,
  ST_WATCH_ON = 9
};

/* Registers the model follows */
#define ADDR_GUARD 0x040
#define ADDR_WARMUP 0x044
#define ADDR_GAP 0x048
#define RST_GUARD 64u
#define RST_WARMUP 31200u
#define RST_GAP 62208u

/* Flag values; doubt where a record's own outcome is not yet known */
enum { FLAG_LOW = 0, FLAG_HIGH = 1, FLAG_DOUBT = 2 };

/* A rule that holds, does not, or may */
enum { NO = 0, YES = 1, DOUBT = 2 };

#define ACCEPT_REASONS ((1u << RBL_GM_ORDER) | (1u << RBL_GM_PAST) | (1u << RBL_GM_LEAD))

typedef struct {
  unsigned tag;
  uint32_t start;
  uint32_t size;
  int32_t lead;
  uint32_t warmup;
  uint32_t guard;
  long long accept_step;
  long long start_step;
  long long end_step;
  long long turn_on_step;
  long long on_step; /* demand and burst from here: turn-on, or 2 cycles after a late acceptance */

  /* the acceptance rules */
  int order_prev; /* start before the end of the record accepted just before */
  int past;
  int lead_rule;  /* lead below the warm-up */
  int late_ok;    /* a start report the specification lets come a few cycles late */
  int accepted_final;
  int order;
  int lead_miss;
  int entered;    /* it went into the queue */
  int allowed_at_accept;
  int sync_broken;

  unsigned expect; /* one bit per outcome */
  int decided;
  long long deadline;

  int miss_seen;
  int miss_reason;
  long long miss_step;

  int resolved;
  int outcome;
  int reachable;
  int tx_port_at_start;
  int guard_ok;
  int ended;
  long long tx_drop_step;
  long long tx_down_step; /* a TX domain not up inside the burst */
} record_t;

typedef struct {
  int allowed;
  int sync;
  int acked;
  int tx_req;
  int tx_up;
  int state;
} hist_t;

typedef struct {
  long long first;
  long long last;
  int demand;
  int burst;
} status_check_t;

typedef struct {
  long long step;
  int receiver_off;
  int state;
} entry_check_t;

typedef struct {
  long long step;
  int addr;
  uint32_t data;
  int strb;
} write_t;

typedef struct {
  long long from;
  uint32_t value;
} gap_value_t;

typedef struct {
  int depth;
  int tx_domains;
  int trace;
  long long now;
  int in_reset;
  long long reset_exit;

  uint32_t guard;
  uint32_t warmup;
  uint32_t gap; /* the value in effect now */
  gap_value_t gaps[GAP_HISTORY];
  int ngaps;
  uint32_t warmup_floor;
  write_t writes[4];
  int nwrites;

  record_t *rec;
  int nrec;
  int caprec;

  /* the record accepted just before */
  int has_prev;
  uint32_t prev_start;
  uint32_t prev_size;
  long long prev_end_step;

  hist_t hist[HIST];
  status_check_t status[PENDING_MAX];
  int nstatus;
  entry_check_t entry[PENDING_MAX];
  int nentry;

  /* newest record of each tag, kept after the record itself is purged */
  signed char tag_outcome[65536];
  long long tag_accept[65536];
  int tag_lead[65536];

  int stat[RBL_GM_NUM_STATS];
  char message[768];
  char first_unserved[256];
} model_t;

static const char *outcome_name[] = {"order", "past", "lead", "state", "late", "sync", "served", "pending"};

static int fail(model_t *m, const char *fmt, ...) {
  va_list args;
  int used;
  used = snprintf(m->message, sizeof m->message, "step %lld: ", m->now);
  va_start(args, fmt);
  vsnprintf(m->message + used, sizeof m->message - (size_t)used, fmt, args);
  va_end(args);
  return 1;
}

static void outcome_list(unsigned set, char *out, size_t size) {
  int i;
  out[0] = '\0';
  for (i = 0; i < RBL_GM_NUM_OUTCOMES; i++) {
    if (!(set & (1u << i))) continue;
    if (out[0]) strncat(out, " or ", size - strlen(out) - 1);
    strncat(out, outcome_name[i], size - strlen(out) - 1);
  }
}

static const hist_t *hist_at(const model_t *m, long long step) {
  return &m->hist[(unsigned long long)step % HIST];
}

static int allowed_in(int state) { return state != ST_ASLEEP && state != ST_WATCH_OFF; }

enum { F_ALLOWED = 0, F_SYNC = 1, F_ACKED = 2 };

/* Values a history field takes over steps a..b: bit 0 for seen low, bit 1 for seen high */
static int seen_over(const model_t *m, long long a, long long b, int field) {
  int seen = 0;
  long long s;
  if (a < 0) a = 0;
  for (s = a; s <= b; s++) {
    const hist_t *h = hist_at(m, s);
    int v = field == F_ALLOWED ? h->allowed : field == F_SYNC ? h->sync : h->acked;
    seen |= v ? 2 : 1;
  }
  return seen;
}

static int tri_of(int seen_yes, int seen_no) { return seen_yes && seen_no ? DOUBT : seen_yes ? YES : NO; }

/* ------------------------------------------------------------------------ */
/* Records */

static record_t *record_add(model_t *m) {
  record_t *r;
  if (m->nrec == m->caprec) {
    m->caprec = m->caprec ? 2 * m->caprec : 64;
    m->rec = (record_t *)realloc(m->rec, (size_t)m->caprec * sizeof(record_t));
  }
  r = &m->rec[m->nrec++];
  memset(r, 0, sizeof *r);
  return r;
}

static void describe(const record_t *r, char *out, size_t size) {
  snprintf(out, size, "tag 0x%04x (start 0x%08x, size %u, lead %d, accepted at step %lld, start step %lld)", r->tag,
           r->start, r->size, r->lead, r->accept_step, r->start_step);
}

static long long reason_deadline(const model_t *m, const record_t *r, int reason) {
  if (reason <= RBL_GM_LEAD) return r->accept_step + ACCEPT_REPORT + (m->depth - 1) + LATE_REPORT;
  return r->start_step + (r->late_ok ? LATE_REPORT : 0);
}

static void set_deadline(const model_t *m, record_t *r) {
  int i;
  r->deadline = -1;
  for (i = 0; i < RBL_GM_SERVED; i++) {
    if (r->expect & (1u << i)) {
      long long d = reason_deadline(m, r, i);
      if (d > r->deadline) r->deadline = d;
    }
  }
}

static int resolve(model_t *m, record_t *r, int outcome) {
  char text[160];
  r->resolved = 1;
  r->outcome = outcome;
  if (m->tag_accept[r->tag] == r->accept_step) m->tag_outcome[r->tag] = (signed char)outcome;
  if (outcome == RBL_GM_SERVED) m->stat[RBL_GM_ST_SERVED]++;
  if (r->reachable) {
    m->stat[RBL_GM_ST_REACHABLE]++;
    if (outcome != RBL_GM_SERVED || !r->tx_port_at_start) {
      m->stat[RBL_GM_ST_REACH_NOT_SERVED]++;
      if (outcome != RBL_GM_SERVED) m->stat[RBL_GM_ST_REACH_MISS]++;
      if (!r->tx_port_at_start) m->stat[RBL_GM_ST_REACH_PORT_OFF]++;
      if (!m->first_unserved[0]) {
        describe(r, text, sizeof text);
        snprintf(m->first_unserved, sizeof m->first_unserved, "%s: outcome %s, transmitter %s at the ports at start",
                 text, outcome_name[outcome], r->tx_port_at_start ? "on" : "off");
      }
    }
    if ((uint32_t)r->lead >= r->warmup + r->guard) {
      m->stat[RBL_GM_ST_GUARD_CHECKED]++;
      if (!r->guard_ok) m->stat[RBL_GM_ST_GUARD_MISSED]++;
    }
  }
  if (outcome == RBL_GM_SERVED && r->ended && r->tx_drop_step >= 0) {
    describe(r, text, sizeof text);
    return fail(m, "%s was served, but a TX request fell at step %lld inside the burst", text, r->tx_drop_step);
  }
  if (outcome == RBL_GM_SERVED && r->start_step <= m->now && !r->tx_port_at_start) {
    describe(r, text, sizeof text);
    return fail(m, "%s was served, but a TX domain was not up at its start", text);
  }
  if (outcome == RBL_GM_SERVED && r->tx_down_step >= 0) {
    describe(r, text, sizeof text);
    return fail(m, "%s was served, but a TX domain was not up at step %lld inside the burst", text, r->tx_down_step);
  }
  return 0;
}

/* The expectation is final: check a miss already seen against it */
static int settle(model_t *m, record_t *r) {
  char text[160], set[64];
  set_deadline(m, r);
  r->decided = 1;
  if (!r->miss_seen) return 0;
  describe(r, text, sizeof text);
  if (!(r->expect & (1u << r->miss_reason))) {
    outcome_list(r->expect, set, sizeof set);
    return fail(m, "%s reported missed for %s at step %lld, the specification gives %s", text,
                outcome_name[r->miss_reason], r->miss_step, set);
  }
  if (r->miss_step > reason_deadline(m, r, r->miss_reason))
    return fail(m, "%s reported missed (%s) at step %lld, after its deadline, step %lld", text,
                outcome_name[r->miss_reason], r->miss_step, reason_deadline(m, r, r->miss_reason));
  return resolve(m, r, r->miss_reason);
}

/*
 * Order against the last record that went into the queue. A record whose own
 * entry is in doubt gives both answers, and the search goes on past it.
 */
static int order_by_queue(const model_t *m, int index) {
  const record_t *r = &m->rec[index];
  int seen_yes = 0, seen_no = 0, j;
  for (j = index - 1; j >= 0; j--) {
    const record_t *q = &m->rec[j];
    int before;
    if (q->entered == NO) continue;
    before = r->accept_step - q->end_step <= FORGET &&
             (q->end_step - r->accept_step >= FAR || (int32_t)(r->start - (q->start + q->size)) < 0);
    if (before)
      seen_yes = 1;
    else
      seen_no = 1;
    if (q->entered == YES) return tri_of(seen_yes, seen_no);
  }
  return tri_of(seen_yes, 1);
}

/* Acceptance rules, once the acknowledgment around the acceptance is known */
static int accept_rules(model_t *m, int index) {
  record_t *r = &m->rec[index];
  int acked = seen_over(m, r->accept_step - ACCEPT_WINDOW, r->accept_step + ACCEPT_WINDOW, F_ACKED);
  unsigned set = 0;

  r->allowed_at_accept =
      seen_over(m, r->accept_step - ACCEPT_WINDOW, r->accept_step + ACCEPT_WINDOW, F_ALLOWED) == 2;
  if (seen_over(m, r->accept_step - ACCEPT_WINDOW, r->accept_step + ACCEPT_WINDOW, F_SYNC) != 2) r->sync_broken = 1;
  r->order = r->order_prev ? YES : order_by_queue(m, index);
  r->lead_miss = !r->lead_rule ? NO : acked == 2 ? NO : acked == 1 ? YES : DOUBT;

  /* order, then past, then lead */
  if (r->order != NO) set |= 1u << RBL_GM_ORDER;
  if (r->order != YES) {
    if (r->past)
      set |= 1u << RBL_GM_PAST;
    else if (r->lead_miss != NO)
      set |= 1u << RBL_GM_LEAD;
  }
  if (r->order == YES || r->past || r->lead_miss == YES)
    r->entered = NO;
  else if (r->order == NO && r->lead_miss == NO)
    r->entered = YES;
  else
    r->entered = DOUBT;
  r->accepted_final = 1;
  r->expect = set;
  if (r->entered == NO) return settle(m, r);

  /* a miss of acceptance already seen must be one of these */
  if (r->miss_seen && r->miss_reason <= RBL_GM_LEAD && !(set & (1u << r->miss_reason))) {
    char text[160];
    describe(r, text, sizeof text);
    return fail(m, "%s reported missed for %s, which does not apply to it", text, outcome_name[r->miss_reason]);
  }
  return 0;
}

/* Outcome from the state, receiver sync and acknowledgment around start minus 1 */
static unsigned start_outcomes(const model_t *m, const record_t *r) {
  unsigned set = 0;
  long long a = r->start_step - 1 - START_WINDOW, b = r->start_step - 1 + START_WINDOW;
  int allowed = seen_over(m, a, b, F_ALLOWED);
  int sync = seen_over(m, a, b, F_SYNC);
  int acked = seen_over(m, a, b, F_ACKED);
  int x, s, k;
  for (x = 0; x < 2; x++) {
    if (!(allowed & (1 << x))) continue;
    for (s = 0; s < 2; s++) {
      if (!(sync & (1 << s))) continue;
      for (k = 0; k < 2; k++) {
        if (!(acked & (1 << k))) continue;
        set |= 1u << (!x ? RBL_GM_STATE : !s ? RBL_GM_SYNC : !k ? RBL_GM_LATE : RBL_GM_SERVED);
      }
    }
  }
  return set;
}

/* ------------------------------------------------------------------------ */
/* GAP as the demand decision sees it in each cycle */

static uint32_t gap_at(const model_t *m, long long t) {
  int i;
  for (i = m->ngaps - 1; i > 0; i--)
    if (m->gaps[i].from <= t) return m->gaps[i].value;
  return m->gaps[0].value;
}

static uint32_t gap_largest(const model_t *m) {
  uint32_t largest = 0;
  int i;
  for (i = 0; i < m->ngaps; i++)
    if (m->gaps[i].value > largest) largest = m->gaps[i].value;
  return largest;
}

static void gap_write(model_t *m, long long access_step, uint32_t data, int strb) {
  uint32_t mask = 0, value;
  int b;
  for (b = 0; b < 4; b++)
    if (strb & (1 << b)) mask |= 0xFFu << (8 * b);
  value = ((m->gaps[m->ngaps - 1].value & ~mask) | (data & mask)) & 0xFFFFFFu;
  if (m->ngaps == GAP_HISTORY) {
    memmove(&m->gaps[0], &m->gaps[1], (GAP_HISTORY - 1) * sizeof m->gaps[0]);
    m->ngaps--;
  }
  m->gaps[m->ngaps].from = access_step + GAP_WRITE_DELAY;
  m->gaps[m->ngaps].value = value;
  m->ngaps++;
}

/* Drop values that no bridge still open can have seen */
static void gap_advance(model_t *m) {
  while (m->ngaps > 1 && m->gaps[1].from <= m->now - 4 * HIST - (long long)gap_largest(m)) {
    memmove(&m->gaps[0], &m->gaps[1], (size_t)(m->ngaps - 1) * sizeof m->gaps[0]);
    m->ngaps--;
  }
  m->gap = gap_at(m, m->now);
}

/* ------------------------------------------------------------------------ */
/* Demand, burst-in-progress and queued, exactly as the rules give them */

static int merge(int a, int b) {
  if (a == FLAG_HIGH || b == FLAG_HIGH) return FLAG_HIGH;
  if (a == FLAG_DOUBT || b == FLAG_DOUBT) return FLAG_DOUBT;
  return FLAG_LOW;
}

/* Last cycle of demand and burst, plus one: the end, or the start for a record missed there */
static long long span_end(const record_t *r) {
  if (r->miss_seen && r->miss_reason >= RBL_GM_STATE) return r->start_step;
  return r->end_step;
}

static int record_flag(const record_t *r) {
  if (!r->accepted_final || r->entered == DOUBT) return FLAG_DOUBT;
  return r->entered == YES ? FLAG_HIGH : FLAG_LOW;
}

/*
 * A burst end bridged to the next turn-on, in cycle t. Demand holds after
 * the end while the turn-on is at most GAP cycles away, with GAP as it stands
 * in each cycle, and once it has dropped it stays low until the turn-on.
 * The distance only shrinks, so each GAP value is tested at its first cycle
 * in the bridge.
 */
static int bridge_exact(const model_t *m, long long end, long long turn_on, long long t) {
  int k, doubt = 0;
  for (k = 0; k < m->ngaps; k++) {
    long long from = k == 0 ? end : m->gaps[k].from;
    long long until = k + 1 < m->ngaps ? m->gaps[k + 1].from : t + 1;
    long long gap = (long long)m->gaps[k].value;
    long long first = from > end ? from : end;
    long long away;
    if (until <= end) continue;
    if (first > t) break;
    away = turn_on - first;
    if (away >= gap - 2 && away <= gap + 2)
      doubt = 1;
    else if (away > gap)
      return FLAG_LOW;
  }
  return doubt ? FLAG_DOUBT : FLAG_HIGH;
}

static int demand_exact(const model_t *m, long long t) {
  int v = FLAG_LOW, i;
  const record_t *p = NULL;
  for (i = 0; i < m->nrec; i++) {
    const record_t *r = &m->rec[i];
    int here;
    if (r->accept_step >= t) break;
    here = record_flag(r);
    if (here == FLAG_LOW) continue;
    if (t >= r->on_step && t < span_end(r)) v = merge(v, here);

    /* the bridge from the previous burst's end, when this one was queued by then */
    if (p && t >= p->end_step && t < r->on_step && r->accept_step <= p->end_step + 2) {
      int bridge = bridge_exact(m, p->end_step, r->turn_on_step, t);
      int near = r->accept_step >= p->end_step - 2;
      if (near || here == FLAG_DOUBT || record_flag(p) == FLAG_DOUBT || p->miss_seen)
        v = merge(v, FLAG_DOUBT);
      else
        v = merge(v, bridge);
    }
    p = r;
  }
  return v;
}

static int burst_exact(const model_t *m, long long t) {
  int v = FLAG_LOW, i;
  for (i = 0; i < m->nrec; i++) {
    const record_t *r = &m->rec[i];
    if (r->accept_step >= t) break;
    if (t >= r->on_step && t < span_end(r)) v = merge(v, record_flag(r));
  }
  return v;
}

/* The engine's hold: from acceptance to the decision, and the burst after it */
static int queued_exact(const model_t *m, long long t) {
  int v = FLAG_LOW, i;
  for (i = 0; i < m->nrec; i++) {
    const record_t *r = &m->rec[i];
    if (r->accept_step > t) break;
    if (t <= r->accept_step + 1)
      v = merge(v, FLAG_DOUBT);
    else if (t < r->start_step)
      v = merge(v, record_flag(r));
  }
  return v;
}

typedef int (*flag_fn)(const model_t *, long long);

/* A flag is known over a..b only if the rule gives one value throughout */
static int known_over(const model_t *m, flag_fn fn, long long a, long long b) {
  int first = fn(m, a);
  long long t;
  if (first == FLAG_DOUBT) return FLAG_DOUBT;
  for (t = a + 1; t <= b; t++)
    if (fn(m, t) != first) return FLAG_DOUBT;
  return first;
}

/* ------------------------------------------------------------------------ */
/* Per-step checks */

static int check_deadlines(model_t *m) {
  int i;
  char text[160], set[64];
  for (i = 0; i < m->nrec; i++) {
    record_t *r = &m->rec[i];
    if (!r->decided || r->resolved || r->miss_seen) continue;
    if (r->deadline >= 0 && m->now <= r->deadline) continue;
    if (r->expect & (1u << RBL_GM_SERVED)) {
      if (resolve(m, r, RBL_GM_SERVED)) return 1;
      continue;
    }
    describe(r, text, sizeof text);
    outcome_list(r->expect, set, sizeof set);
    return fail(m, "%s: no miss report by step %lld, the specification gives %s", text, r->deadline, set);
  }
  return 0;
}

static int on_miss(model_t *m, unsigned tag, int reason) {
  int i;
  record_t *r = NULL;
  char text[160], set[64];
  if (reason < 0 || reason > RBL_GM_SYNC) return fail(m, "miss report with reason %d, which is not defined", reason);
  for (i = 0; i < m->nrec; i++) {
    if (m->rec[i].tag == tag && !m->rec[i].miss_seen) {
      r = &m->rec[i];
      break;
    }
  }
  m->stat[RBL_GM_ST_MISSED]++;
  m->stat[RBL_GM_ST_MISS_BASE + reason]++;
  if (m->trace) printf("grant model: step %lld miss of tag 0x%04x for %s\n", m->now, tag, outcome_name[reason]);
  if (!r) return fail(m, "miss report (%s) for tag 0x%04x, which has no open record", outcome_name[reason], tag);
  describe(r, text, sizeof text);
  if (r->resolved)
    return fail(m, "%s reported missed (%s) after it was taken as served at its deadline", text, outcome_name[reason]);
  r->miss_seen = 1;
  r->miss_reason = reason;
  r->miss_step = m->now;

  /* when it may come */
  if (reason <= RBL_GM_LEAD && m->now < r->accept_step + ACCEPT_REPORT)
    return fail(m, "%s reported missed (%s) less than %d cycles after acceptance", text, outcome_name[reason],
                ACCEPT_REPORT);
  if (reason > RBL_GM_LEAD && m->now < r->start_step)
    return fail(m, "%s reported missed (%s) before its start", text, outcome_name[reason]);
  if (reason <= RBL_GM_LEAD && r->accepted_final && !(r->expect & (1u << reason)))
    return fail(m, "%s reported missed for %s, which does not apply to it", text, outcome_name[reason]);

  /* acceptance misses leave in acceptance order */
  if (reason <= RBL_GM_LEAD) {
    for (i = 0; i < m->nrec && &m->rec[i] != r; i++) {
      const record_t *q = &m->rec[i];
      if (q->accepted_final && q->entered == NO && !q->miss_seen && q->accept_step < r->accept_step) {
        char earlier[160];
        describe(q, earlier, sizeof earlier);
        return fail(m, "%s reported missed before %s, which was accepted earlier", text, earlier);
      }
    }
  }

  if (!r->decided) return 0;
  if (!(r->expect & (1u << reason))) {
    outcome_list(r->expect, set, sizeof set);
    return fail(m, "%s reported missed for %s, the specification gives %s", text, outcome_name[reason], set);
  }
  if (r->deadline >= 0 && m->now > r->deadline)
    return fail(m, "%s reported missed (%s) after its deadline, step %lld", text, outcome_name[reason], r->deadline);
  return resolve(m, r, reason);
}

static void on_accept(model_t *m, const int *in) {
  record_t *r = record_add(m);
  uint32_t start = (uint32_t)in[RBL_GM_IN_START];
  uint32_t local = (uint32_t)in[RBL_GM_IN_LOCAL_TIME];
  r->tag = (unsigned)in[RBL_GM_IN_TAG] & 0xFFFFu;
  r->start = start;
  r->size = (uint32_t)in[RBL_GM_IN_SIZE] & 0x1FFFFu;
  r->lead = (int32_t)(start - local);
  r->warmup = m->warmup;
  r->guard = m->guard;
  r->accept_step = m->now;
  r->start_step = m->now + r->lead;
  r->end_step = r->start_step + r->size;
  r->turn_on_step = r->start_step - (long long)m->guard - (long long)m->warmup;
  r->on_step = r->turn_on_step > m->now + 2 ? r->turn_on_step : m->now + 2;
  r->tx_drop_step = -1;
  r->tx_down_step = -1;
  r->miss_reason = -1;

  r->order_prev = m->has_prev && m->now - m->prev_end_step <= FORGET &&
                  (m->prev_end_step - m->now >= FAR || (int32_t)(start - (m->prev_start + m->prev_size)) < 0);
  r->past = r->lead <= 0;
  r->lead_rule = !r->past && (uint32_t)r->lead < m->warmup;
  r->late_ok = r->lead <= 2 || (m->has_prev && m->prev_size == 0 && m->prev_start == start);
  r->entered = DOUBT;

  m->has_prev = 1;
  m->prev_start = start;
  m->prev_size = r->size;
  m->prev_end_step = r->end_step;
  m->tag_outcome[r->tag] = RBL_GM_PENDING;
  m->tag_accept[r->tag] = r->accept_step;
  m->tag_lead[r->tag] = r->lead;
  m->stat[RBL_GM_ST_ACCEPTED]++;
  if (m->trace) {
    char text[160];
    describe(r, text, sizeof text);
    printf("grant model: accepted %s\n", text);
  }
}

/* Work on one record at this step */
static int record_step(model_t *m, int index) {
  record_t *r = &m->rec[index];
  long long n = m->now;
  const hist_t *h = hist_at(m, n);

  if (n > r->accept_step + ACCEPT_WINDOW && n <= r->start_step + START_WINDOW && !h->sync) r->sync_broken = 1;
  if (!r->accepted_final && n >= r->accept_step + ACCEPT_WINDOW && accept_rules(m, index)) return 1;

  /* the transmitter by start minus guard */
  if (n == r->start_step - (long long)r->guard + GUARD_SLACK) r->guard_ok = h->acked;

  /* outcome window closed */
  if (r->accepted_final && !r->decided && n >= r->start_step - 1 + START_WINDOW) {
    r->expect |= start_outcomes(m, r);
    r->reachable = r->order == NO && !r->past && (uint32_t)r->lead >= r->warmup && r->warmup >= m->warmup_floor &&
                   r->allowed_at_accept && !r->sync_broken;
    if (settle(m, r)) return 1;
  }

  /* the burst itself: TX requests stay up while the receiver is in sync */
  if (n > r->start_step + START_WINDOW && n < r->end_step && seen_over(m, n - START_WINDOW, n, F_SYNC) == 2) {
    if (r->tx_drop_step < 0 && h->tx_req < m->tx_domains) r->tx_drop_step = n;
    if (r->tx_down_step < 0 && !h->tx_up) {
      r->tx_down_step = n;
      if (r->resolved && r->outcome == RBL_GM_SERVED) {
        char text[160];
        describe(r, text, sizeof text);
        return fail(m, "%s was served, but a TX domain was not up at step %lld inside the burst", text, n);
      }
    }
  }
  if (n == r->end_step) {
    char text[160];
    r->ended = 1;
    if (r->resolved && r->outcome == RBL_GM_SERVED && r->tx_drop_step >= 0) {
      describe(r, text, sizeof text);
      return fail(m, "%s was served, but a TX request fell at step %lld inside the burst", text, r->tx_drop_step);
    }
  }
  return 0;
}

/* Ready against the records that may be, and the records that must be, in the queue */
static int check_ready(model_t *m, int ready) {
  int i, possible = 0, certain = 0;
  long long n = m->now;
  if (m->in_reset || n < m->reset_exit + 3) return 0;
  for (i = 0; i < m->nrec; i++) {
    const record_t *r = &m->rec[i];
    int likely_in;
    if (r->accept_step > n - 1) continue;
    if (n <= r->accept_step + 2 || (r->entered != NO && n <= r->start_step + QUEUE_SLACK)) possible++;
    likely_in = r->accepted_final ? r->entered == YES : !r->order_prev && !r->past && !r->lead_rule;
    if (likely_in && !r->miss_seen && n < r->start_step - 1 - QUEUE_SLACK) certain++;
  }
  if (!ready && possible < m->depth)
    return fail(m, "o_grant_ready low with at most %d of %d records queued", possible, m->depth);
  if (ready && certain >= m->depth)
    return fail(m, "o_grant_ready high with %d records queued and a depth of %d", certain, m->depth);
  return 0;
}

static int check_entries(model_t *m) {
  int i, j = 0, bad = 0;
  for (i = 0; i < m->nentry; i++) {
    entry_check_t *e = &m->entry[i];
    long long t = e->step - 1;
    if (m->now <= e->step + FLAG_SLACK) {
      m->entry[j++] = *e;
      continue;
    }
    if (!bad && known_over(m, burst_exact, t - FLAG_SLACK, t + FLAG_SLACK) == FLAG_HIGH)
      bad = fail(m, "low-power entry (state %d) at step %lld during a burst in progress", e->state, e->step);
    if (!bad && e->receiver_off && known_over(m, queued_exact, t - FLAG_SLACK, t + FLAG_SLACK) == FLAG_HIGH)
      bad = fail(m, "receiver-off entry (state %d) at step %lld with a grant queued", e->state, e->step);
  }
  m->nentry = j;
  return bad;
}

static int check_doze(model_t *m) {
  long long e = m->now - FLAG_SLACK - 1, s;
  int want;
  const hist_t *h;
  if (e - DOZE_SETTLE < m->reset_exit || m->in_reset) return 0;
  for (s = e - DOZE_SETTLE; s <= e; s++) {
    if (hist_at(m, s)->state != ST_DOZE || !hist_at(m, s)->sync) return 0;
  }
  want = known_over(m, demand_exact, e - FLAG_SLACK, e + FLAG_SLACK);
  h = hist_at(m, e);
  if (want == FLAG_HIGH && h->tx_req == 0)
    return fail(m, "doze with transmitter demand at step %lld, but no TX request is high", e);
  if (want == FLAG_LOW && h->tx_req == m->tx_domains)
    return fail(m, "doze without transmitter demand at step %lld, but every TX request is high", e);
  return 0;
}

static int check_status(model_t *m) {
  int i, j = 0, bad = 0;
  for (i = 0; i < m->nstatus; i++) {
    status_check_t *c = &m->status[i];
    long long a = c->first - FLAG_SLACK, b = c->last + FLAG_SLACK;
    int want, allowed;
    if (m->now <= b) {
      m->status[j++] = *c;
      continue;
    }
    if (bad) continue;
    want = known_over(m, burst_exact, a, b);
    if (want != FLAG_DOUBT && want != c->burst)
      bad = fail(m, "STATUS.BURST read %d in steps %lld..%lld, expected %d", c->burst, c->first, c->last, want);

    /* demand is gated by the state's transmit permission */
    allowed = seen_over(m, a, b, F_ALLOWED);
    want = allowed == 1 ? FLAG_LOW : allowed == 2 ? known_over(m, demand_exact, a, b) : FLAG_DOUBT;
    if (!bad && want != FLAG_DOUBT && want != c->demand)
      bad = fail(m, "STATUS.DEMAND read %d in steps %lld..%lld, expected %d", c->demand, c->first, c->last, want);
  }
  m->nstatus = j;
  return bad;
}

static void purge(model_t *m) {
  int i, j = 0;
  for (i = 0; i < m->nrec; i++) {
    record_t *r = &m->rec[i];
    long long last = r->end_step > r->deadline ? r->end_step : r->deadline;
    if (r->miss_seen && r->miss_step > last) last = r->miss_step;
    /* a record that ended still bridges the gap to the next turn-on */
    last += (long long)gap_largest(m) + 4 * HIST;
    if (r->resolved && (r->ended || r->end_step <= r->accept_step) && m->now > last) continue;
    m->rec[j++] = *r;
  }
  m->nrec = j;
}

static void apply_write(model_t *m, int addr, uint32_t data, int strb) {
  uint32_t mask = 0, *reg;
  uint32_t width;
  int b;
  addr &= 0xFFC;
  if (addr == ADDR_GUARD) {
    reg = &m->guard;
    width = 0xFFFFu;
  } else if (addr == ADDR_WARMUP) {
    reg = &m->warmup;
    width = 0xFFFFFFu;
  } else {
    return;
  }
  for (b = 0; b < 4; b++)
    if (strb & (1 << b)) mask |= 0xFFu << (8 * b);
  *reg = ((*reg & ~mask) | (data & mask)) & width;
}

static void model_reset(model_t *m) {
  int i;
  for (i = 0; i < m->nrec; i++) {
    if (m->rec[i].resolved) continue;
    m->stat[RBL_GM_ST_DROPPED]++;
    m->tag_outcome[m->rec[i].tag] = -1;
  }
  m->nrec = 0;
  m->has_prev = 0;
  m->nstatus = 0;
  m->nentry = 0;
  m->nwrites = 0;
  m->guard = RST_GUARD;
  m->warmup = RST_WARMUP;
  m->gap = RST_GAP;
  m->gaps[0].from = m->now;
  m->gaps[0].value = RST_GAP;
  m->ngaps = 1;
  m->stat[RBL_GM_ST_ACCEPTED] = 0;
  m->stat[RBL_GM_ST_SERVED] = 0;
  m->stat[RBL_GM_ST_MISSED] = 0;
  for (i = 0; i < 6; i++) m->stat[RBL_GM_ST_MISS_BASE + i] = 0;
}

/* ------------------------------------------------------------------------ */
/* Interface */

void *rbl_psm_grant_model_new(int grant_depth, int tx_domains) {
  model_t *m = (model_t *)calloc(1, sizeof(model_t));
  int i;
  m->depth = grant_depth;
  m->tx_domains = tx_domains;
  m->now = -1;
  m->in_reset = 1;
  m->trace = getenv("RBL_GRANT_MODEL_TRACE") != NULL;
  for (i = 0; i < 65536; i++) {
    m->tag_outcome[i] = -1;
    m->tag_accept[i] = -1;
  }
  model_reset(m);
  return m;
}

void rbl_psm_grant_model_free(void *handle) {
  model_t *m = (model_t *)handle;
  free(m->rec);
  free(m);
}

const char *rbl_psm_grant_model_message(void *handle) { return ((model_t *)handle)->message; }
long long rbl_psm_grant_model_now(void *handle) { return ((model_t *)handle)->now; }

int rbl_psm_grant_model_step(void *handle, const int *in) {
  model_t *m = (model_t *)handle;
  hist_t *h;
  int i, j, state, prev_state;

  m->now++;
  h = &m->hist[(unsigned long long)m->now % HIST];
  prev_state = m->now > 0 ? hist_at(m, m->now - 1)->state : 0;
  state = in[RBL_GM_IN_STATE];
  h->state = state;
  h->allowed = allowed_in(state);
  h->sync = in[RBL_GM_IN_RX_SYNC] != 0;
  h->acked = in[RBL_GM_IN_TX_ACKED] != 0;
  h->tx_req = in[RBL_GM_IN_TX_REQ];
  h->tx_up = in[RBL_GM_IN_TX_PORT] != 0;

  if (!in[RBL_GM_IN_RST_N]) {
    if (!m->in_reset || m->nrec) model_reset(m);
    m->in_reset = 1;
    return 0;
  }
  if (m->in_reset) {
    m->in_reset = 0;
    m->reset_exit = m->now;
  }

  /* a write is applied before the acceptance of the same step */
  gap_advance(m);
  for (i = 0, j = 0; i < m->nwrites; i++) {
    if (m->now >= m->writes[i].step + RECORD_WRITE_DELAY)
      apply_write(m, m->writes[i].addr, m->writes[i].data, m->writes[i].strb);
    else
      m->writes[j++] = m->writes[i];
  }
  m->nwrites = j;

  if (in[RBL_GM_IN_ACCEPT]) on_accept(m, in);
  if (in[RBL_GM_IN_MISS_VALID] && on_miss(m, (unsigned)in[RBL_GM_IN_MISS_TAG] & 0xFFFFu, in[RBL_GM_IN_MISS_REASON]))
    return 1;

  for (i = 0; i < m->nrec; i++) {
    if (m->now == m->rec[i].start_step) m->rec[i].tx_port_at_start = in[RBL_GM_IN_TX_PORT] != 0;
    if (record_step(m, i)) return 1;
  }

  /* low-power entries */
  if (m->now > m->reset_exit && state != prev_state && m->nentry < PENDING_MAX) {
    int entry = (state == ST_DOZE && prev_state == ST_DOZE_AWARE) ||
                (state == ST_ASLEEP && prev_state == ST_SLEEP_AWARE) ||
                (state == ST_WATCH_OFF && (prev_state == ST_WATCH_AWARE || prev_state == ST_WATCH_ON));
    if (entry) {
      m->entry[m->nentry].step = m->now;
      m->entry[m->nentry].state = state;
      m->entry[m->nentry].receiver_off = state != ST_DOZE;
      m->nentry++;
    }
  }

  if (check_deadlines(m)) return 1;
  if (check_ready(m, in[RBL_GM_IN_READY])) return 1;
  if (check_entries(m)) return 1;
  if (check_doze(m)) return 1;
  if (check_status(m)) return 1;

  if (in[RBL_GM_IN_APB_WRITE] && (in[RBL_GM_IN_APB_ADDR] & 0xFFC) == ADDR_GAP) {
    gap_write(m, m->now, (uint32_t)in[RBL_GM_IN_APB_WDATA], in[RBL_GM_IN_APB_STRB]);
  } else if (in[RBL_GM_IN_APB_WRITE] && m->nwrites < 4) {
    m->writes[m->nwrites].step = m->now;
    m->writes[m->nwrites].addr = in[RBL_GM_IN_APB_ADDR];
    m->writes[m->nwrites].data = (uint32_t)in[RBL_GM_IN_APB_WDATA];
    m->writes[m->nwrites].strb = in[RBL_GM_IN_APB_STRB];
    m->nwrites++;
  }

  if ((m->now & 255) == 0) purge(m);
  return 0;
}

void rbl_psm_grant_model_status_read(void *handle, long long first, long long last, int demand, int burst) {
  model_t *m = (model_t *)handle;
  if (m->nstatus >= PENDING_MAX) return;
  m->status[m->nstatus].first = first;
  m->status[m->nstatus].last = last;
  m->status[m->nstatus].demand = demand;
  m->status[m->nstatus].burst = burst;
  m->nstatus++;
}

int rbl_psm_grant_model_outcome(void *handle, int tag) { return ((model_t *)handle)->tag_outcome[tag & 0xFFFF]; }

long long rbl_psm_grant_model_accept_step(void *handle, int tag) {
  return ((model_t *)handle)->tag_accept[tag & 0xFFFF];
}

int rbl_psm_grant_model_lead(void *handle, int tag) { return ((model_t *)handle)->tag_lead[tag & 0xFFFF]; }

int rbl_psm_grant_model_stat(void *handle, int which) {
  model_t *m = (model_t *)handle;
  int i, open = 0;
  if (which == RBL_GM_ST_OPEN) {
    for (i = 0; i < m->nrec; i++)
      if (!m->rec[i].resolved || (!m->rec[i].ended && m->rec[i].end_step > m->rec[i].accept_step)) open++;
    return open;
  }
  if (which < 0 || which >= RBL_GM_NUM_STATS) return 0;
  return m->stat[which];
}

int rbl_psm_grant_model_config(void *handle, int which) {
  model_t *m = (model_t *)handle;
  return which == 0 ? (int)m->guard : which == 1 ? (int)m->warmup : (int)m->gap;
}

void rbl_psm_grant_model_warmup_floor(void *handle, int cycles) {
  ((model_t *)handle)->warmup_floor = cycles > 0 ? (uint32_t)cycles : 0u;
}

const char *rbl_psm_grant_model_first_unserved(void *handle) { return ((model_t *)handle)->first_unserved; }

void rbl_psm_grant_model_dump(void *handle) {
  const model_t *m = (const model_t *)handle;
  int i;
  char text[160], set[64];
  printf("grant model at step %lld: guard %u, warm-up %u, gap %u, %d records\n", m->now, m->guard, m->warmup, m->gap,
         m->nrec);
  for (i = 0; i < m->nrec; i++) {
    const record_t *r = &m->rec[i];
    describe(r, text, sizeof text);
    outcome_list(r->expect, set, sizeof set);
    printf("  %s turn-on %lld on %lld end %lld queued %d expect %s%s outcome %s\n", text, r->turn_on_step, r->on_step,
           r->end_step, r->entered, set, r->decided ? "" : " (open)", r->resolved ? outcome_name[r->outcome] : "-");
  }
  fflush(stdout);
}

int rbl_psm_grant_model_finish(void *handle) {
  model_t *m = (model_t *)handle;
  int i;
  char text[160];
  for (i = 0; i < m->nrec; i++) {
    const record_t *r = &m->rec[i];
    if (r->resolved) continue;
    describe(r, text, sizeof text);
    return fail(m, "%s has no outcome at the end of the test", text);
  }
  return 0;
}
