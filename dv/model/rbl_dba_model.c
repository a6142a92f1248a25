/* Reference model of the bandwidth allocation engine, at transaction level */
#include "rbl_dba_model.h"

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define G_MASK 0xFFFFFFu
#define GRANT_MAX 16383u
#define OCC_CLAMP ((1u << 24) - (1u << 15) - 1u)
#define NO_REPORT_DEMAND 0xFFFFFFu
#define NUM_CLASSES 5
#define NUM_COUNTERS 10
#define NUM_PROFILES 4
#define SNAP_SLOTS 8
#define DIRECTED_DEPTH 8
#define ROUNDS_AFTER_THIRD 4
#define WINDOW_MIN 2
#define WINDOW_MAX 7
#define ID_VALUE 0x44420100u

/* Counters */
enum {
  CNT_MAPS = 0,
  CNT_OVERRUNS = 1,
  CNT_REPORTS = 2,
  CNT_STALE = 3,
  CNT_SHORTFALL = 4,
  CNT_RECORD_CUT = 5,
  CNT_ORDER_ERROR = 6,
  CNT_SKIPPED = 7,
  CNT_DIRECTED = 8,
  CNT_DIRECTED_DROPPED = 9
};

/* Interrupt causes */
enum {
  IRQ_MAP = 0,
  IRQ_OVERRUN = 1,
  IRQ_SKIPPED = 2,
  IRQ_SHORTFALL = 3,
  IRQ_RECORD_CUT = 4,
  IRQ_ORDER_ERROR = 5,
  IRQ_STALE = 6,
  IRQ_TABLE_ERROR = 7
};

/* ONU events */
enum {
  ONU_ENABLE = 0,
  ONU_DISABLE = 1,
  ONU_SET_PROFILE = 2,
  ONU_LOW_POWER_IN = 3,
  ONU_LOW_POWER_OUT = 4,
  ONU_FWI_ON = 5,
  ONU_FWI_OFF = 6,
  ONU_PLOAMU = 7
};

/* Tables of the indirect access */
enum { TABLE_CONFIG = 0, TABLE_STATE = 1, TABLE_REPORT = 2, TABLE_SNAPSHOT = 3 };

/* Register map */
enum {
  ADDR_ID = 0x000,
  ADDR_CTRL = 0x004,
  ADDR_FRAME_WORDS = 0x008,
  ADDR_DBRU_WORDS = 0x00C,
  ADDR_PLOAMU_WORDS = 0x010,
  ADDR_OVERHEAD0 = 0x014,
  ADDR_OVERHEAD3 = 0x020,
  ADDR_TBL_INDEX = 0x030,
  ADDR_TBL_DATA0 = 0x034,
  ADDR_TBL_DATA3 = 0x040,
  ADDR_TBL_CMD = 0x044,
  ADDR_STATUS = 0x050,
  ADDR_BUILD_LAST = 0x054,
  ADDR_BUILD_WORST = 0x058,
  ADDR_IRQ_STATUS = 0x060,
  ADDR_IRQ_ENABLE = 0x064,
  ADDR_IRQ_TEST = 0x068,
  ADDR_COUNTER0 = 0x080
};

#define RESET_FRAME_WORDS 38880u
#define RESET_DBRU_WORDS 2u
#define RESET_PLOAMU_WORDS 12u
#define RESET_OVERHEAD 64u

typedef struct {
  uint32_t alloc_id;
  uint32_t onu;
  uint32_t surplus_class;
  uint32_t reporting;
  uint32_t enable;
  uint32_t fixed_words;
  uint32_t service_interval;
  uint32_t dbru_period;
  uint32_t weight;
  uint32_t assured_rate;
  uint32_t max_rate;
  uint32_t assured_bucket;
  uint32_t max_bucket;
} config_t;

typedef struct {
  uint32_t grant_count;
  uint32_t assured_credit;
  uint32_t max_credit;
  uint32_t share_rem;
  uint32_t si_phase;
  uint32_t dbru_phase;
  uint32_t demand;
  uint32_t payload;
  uint32_t dbru_due;
  uint32_t has_record;
  int new_config;
} state_t;

typedef struct {
  uint32_t valid;
  uint32_t occupancy;
  uint32_t grant_ref;
} report_t;

typedef struct {
  uint32_t valid;
  uint32_t tag;
  uint32_t grant_count;
} snapshot_t;

typedef struct {
  int enabled;
  int low_power;
  int fwi;
  int ploamu;
  int profile;
} onu_t;

typedef struct {
  int kind;
  uint32_t alloc_id;
  uint32_t words;
  int dbru;
  int ploamu;
  int fwi;
  int profile;
} directed_t;

typedef struct {
  int number;
  int seq;
  int count;
  uint64_t *records;
} map_t;

/* Per-entry figures of the last map */
typedef struct {
  int active;
  int low_power;
  uint32_t demand;
  uint32_t fixed_due;
  uint32_t assured_due;
  uint32_t fixed;
  uint32_t assured;
  uint32_t surplus;
  uint32_t payload;
  uint32_t demand_left;
  int record;
  int dbru;
  uint32_t start;
  uint32_t size;
  int shortfall;
  int eligible_end;
  int reporting;
  int surplus_class;
  int weight;
  int eligible_start;
  int service_due;
  uint32_t assured_credit;
  uint32_t max_credit;
  uint32_t max_credit_left;
  uint32_t over_grant;
  int blocked;
} entry_stat_t;

typedef struct {
  int number;
  int seq;
  int records;
  uint32_t frame_words;
  uint32_t directed_words;
  int directed_taken;
  uint32_t free_pass1;
  uint32_t free_end;
  uint32_t idle;
  int eligible_left;
  int directed_dropped;
  uint32_t dropped_words;
  uint32_t idle_reason;
  uint32_t events[NUM_COUNTERS];
  uint32_t class_weight[NUM_CLASSES + 1];
  uint32_t class_share[NUM_CLASSES + 1];
  uint32_t class_surplus[NUM_CLASSES + 1];
  uint32_t class_free[NUM_CLASSES + 1];
  uint32_t class_reserve[NUM_CLASSES + 1];
  uint32_t class_eligible[NUM_CLASSES + 1];
  uint32_t class_need[NUM_CLASSES + 1];
  uint32_t class_record_cut[NUM_CLASSES + 1];
  uint32_t class_overhead[NUM_CLASSES + 1];
  uint32_t class_unrecorded[NUM_CLASSES + 1];
  int class_first[NUM_CLASSES + 1];
  int class_point[NUM_CLASSES + 1];
} map_stat_t;

/* Per-map figures of the last RBL_DBA_WINDOW maps, with their running sums */
typedef struct {
  int count;
  int position;
  uint32_t *entry_surplus;
  uint8_t *entry_saturated;
  uint32_t class_surplus[RBL_DBA_WINDOW][NUM_CLASSES + 1];
  uint32_t class_free[RBL_DBA_WINDOW][NUM_CLASSES + 1];
  uint32_t *entry_surplus_sum;
  uint32_t *entry_saturated_sum;
  uint32_t class_surplus_sum[NUM_CLASSES + 1];
  uint32_t class_free_sum[NUM_CLASSES + 1];
} window_t;

/* Register values taken at build start */
typedef struct {
  uint32_t frame_words;
  uint32_t dbru_words;
  uint32_t ploamu_words;
  uint32_t overhead[NUM_PROFILES];
} build_cfg_t;

typedef struct {
  int num_alloc;
  int num_onu;
  int map_records;
  uint32_t g_init;

  config_t *config;
  state_t *state;
  report_t *report;
  snapshot_t *snapshot;
  onu_t *onu;

  directed_t directed[DIRECTED_DEPTH];
  int directed_head;
  int directed_count;

  /* registers */
  uint32_t ctrl;
  uint32_t frame_words;
  uint32_t dbru_words;
  uint32_t ploamu_words;
  uint32_t overhead[NUM_PROFILES];
  uint32_t tbl_index;
  uint32_t tbl_data[4];
  uint32_t tbl_error;
  uint32_t irq_status;
  uint32_t irq_enable;
  uint32_t counter[NUM_COUNTERS];

  /* frame control */
  int init_done;
  int builds;
  int hold_point[NUM_CLASSES + 1];
  int record_point[NUM_CLASSES + 1];
  int published;
  int last_seq;
  int any_build;

  /* effects of the build in flight, applied when it is known done */
  int build_open;
  int open_map;
  uint32_t pend_counter[NUM_COUNTERS];
  uint32_t pend_irq;
  /* causes and counters that the open build raises, kept through clears */
  uint32_t open_irq;
  uint32_t open_counters;

  /* reports that may still wait in the FIFO */
  int reports_applied_open;
  int reports_stale_open;
  int *report_open;

  /* table command that may still be busy, and one waiting for a build */
  int cmd_open;
  int cmd_open_read;
  int cmd_open_refused;
  int cmd_deferred;
  int cmd_racing;
  int cmd_moved_entry;
  uint32_t cmd_word;
  uint32_t tbl_data_unknown;

  /* fields whose value was lost to a clear that met its events */
  uint32_t counter_unsure;
  uint32_t irq_unsure;

  /* map buffers */
  map_t maps[2];
  int map_head;
  int map_count;
  int beat_pos;
  int beats_checked;

  /* build scratch */
  int *onu_visited;
  int *onu_has_record;
  int *onu_placed;
  int *onu_ploamu_placed;
  int *onu_reserved;
  int *share_list[2];
  int *class_chain;

  entry_stat_t *entry_stat;
  map_stat_t map_stat;
  window_t *window;

  char message[768];
} model_t;

static uint32_t min_u32(uint32_t a, uint32_t b) { return a < b ? a : b; }

static uint32_t strobe_mask(int strb) {
  uint32_t mask = 0;
  int byte;
  for (byte = 0; byte < 4; byte++) {
    if (strb & (1 << byte)) mask |= 0xFFu << (8 * byte);
  }
  return mask;
}

static uint32_t merge(uint32_t old, uint32_t data, uint32_t mask) {
  return (old & ~mask) | (data & mask);
}

static void count_event(model_t *m, int counter, uint32_t amount) {
  uint64_t sum = (uint64_t)m->counter[counter] + amount;
  m->counter[counter] = sum > 0xFFFFFFFFu ? 0xFFFFFFFFu : (uint32_t)sum;
}

static uint64_t pack_record(uint32_t alloc_id, uint32_t start, uint32_t size, int dbru, int ploamu,
                            int fwi, int profile) {
  return ((uint64_t)(alloc_id & 0x3FFFu) << 35) | ((uint64_t)(start & 0xFFFFu) << 19) |
         ((uint64_t)(size & 0x3FFFu) << 5) | ((uint64_t)(dbru & 1) << 4) |
         ((uint64_t)(ploamu & 1) << 3) | ((uint64_t)(fwi & 1) << 2) | (uint64_t)(profile & 3);
}

/* ------------------------------------------------------------------------ */
/* Life cycle */

void *rbl_dba_model_new(int num_alloc, int num_onu, int map_records, int g_start) {
  model_t *m = (model_t *)calloc(1, sizeof(model_t));
  int buffer;
  if (m == NULL) return NULL;
  m->num_alloc = num_alloc;
  m->num_onu = num_onu;
  m->map_records = map_records;
  m->g_init = (uint32_t)(-(int64_t)g_start) & G_MASK;
  m->config = (config_t *)calloc((size_t)num_alloc, sizeof(config_t));
  m->state = (state_t *)calloc((size_t)num_alloc, sizeof(state_t));
  m->report = (report_t *)calloc((size_t)num_alloc, sizeof(report_t));
  m->snapshot = (snapshot_t *)calloc((size_t)num_alloc * SNAP_SLOTS, sizeof(snapshot_t));
  m->onu = (onu_t *)calloc((size_t)num_onu, sizeof(onu_t));
  m->onu_visited = (int *)calloc((size_t)num_onu, sizeof(int));
  m->onu_has_record = (int *)calloc((size_t)num_onu, sizeof(int));
  m->onu_placed = (int *)calloc((size_t)num_onu, sizeof(int));
  m->onu_ploamu_placed = (int *)calloc((size_t)num_onu, sizeof(int));
  m->onu_reserved = (int *)calloc((size_t)num_onu, sizeof(int));
  m->share_list[0] = (int *)calloc((size_t)num_alloc, sizeof(int));
  m->share_list[1] = (int *)calloc((size_t)num_alloc, sizeof(int));
  m->class_chain = (int *)calloc((size_t)num_alloc, sizeof(int));
  m->report_open = (int *)calloc((size_t)num_alloc, sizeof(int));
  m->entry_stat = (entry_stat_t *)calloc((size_t)num_alloc, sizeof(entry_stat_t));
  m->window = (window_t *)calloc(1, sizeof(window_t));
  m->window->entry_surplus =
      (uint32_t *)calloc((size_t)num_alloc * RBL_DBA_WINDOW, sizeof(uint32_t));
  m->window->entry_saturated = (uint8_t *)calloc((size_t)num_alloc * RBL_DBA_WINDOW, 1);
  m->window->entry_surplus_sum = (uint32_t *)calloc((size_t)num_alloc, sizeof(uint32_t));
  m->window->entry_saturated_sum = (uint32_t *)calloc((size_t)num_alloc, sizeof(uint32_t));
  for (buffer = 0; buffer < 2; buffer++) {
    m->maps[buffer].records = (uint64_t *)calloc((size_t)map_records + 1, sizeof(uint64_t));
  }
  rbl_dba_model_reset(m);
  return m;
}

void rbl_dba_model_free(void *handle) {
  model_t *m = (model_t *)handle;
  if (m == NULL) return;
  free(m->config);
  free(m->state);
  free(m->report);
  free(m->snapshot);
  free(m->onu);
  free(m->onu_visited);
  free(m->onu_has_record);
  free(m->onu_placed);
  free(m->onu_ploamu_placed);
  free(m->onu_reserved);
  free(m->share_list[0]);
  free(m->share_list[1]);
  free(m->class_chain);
  free(m->report_open);
  free(m->entry_stat);
  free(m->window->entry_surplus);
  free(m->window->entry_saturated);
  free(m->window->entry_surplus_sum);
  free(m->window->entry_saturated_sum);
  free(m->window);
  free(m->maps[0].records);
  free(m->maps[1].records);
  free(m);
}

static void clear_window(model_t *m) {
  window_t *w = m->window;
  size_t slots = (size_t)m->num_alloc * RBL_DBA_WINDOW;
  memset(w->entry_surplus, 0, slots * sizeof(uint32_t));
  memset(w->entry_saturated, 0, slots);
  memset(w->entry_surplus_sum, 0, (size_t)m->num_alloc * sizeof(uint32_t));
  memset(w->entry_saturated_sum, 0, (size_t)m->num_alloc * sizeof(uint32_t));
  memset(w->class_surplus, 0, sizeof(w->class_surplus));
  memset(w->class_free, 0, sizeof(w->class_free));
  memset(w->class_surplus_sum, 0, sizeof(w->class_surplus_sum));
  memset(w->class_free_sum, 0, sizeof(w->class_free_sum));
  w->count = 0;
  w->position = 0;
}

void rbl_dba_model_reset(void *handle) {
  model_t *m = (model_t *)handle;
  int entry;
  int profile;

  /* tables as the init walk leaves them */
  memset(m->config, 0, (size_t)m->num_alloc * sizeof(config_t));
  memset(m->state, 0, (size_t)m->num_alloc * sizeof(state_t));
  memset(m->report, 0, (size_t)m->num_alloc * sizeof(report_t));
  memset(m->snapshot, 0, (size_t)m->num_alloc * SNAP_SLOTS * sizeof(snapshot_t));
  for (entry = 0; entry < m->num_alloc; entry++) m->state[entry].grant_count = m->g_init;
  memset(m->onu, 0, (size_t)m->num_onu * sizeof(onu_t));
  memset(m->entry_stat, 0, (size_t)m->num_alloc * sizeof(entry_stat_t));
  memset(&m->map_stat, 0, sizeof(m->map_stat));
  clear_window(m);

  m->directed_head = 0;
  m->directed_count = 0;

  /* registers */
  m->ctrl = 0;
  m->frame_words = RESET_FRAME_WORDS;
  m->dbru_words = RESET_DBRU_WORDS;
  m->ploamu_words = RESET_PLOAMU_WORDS;
  for (profile = 0; profile < NUM_PROFILES; profile++) m->overhead[profile] = RESET_OVERHEAD;
  m->tbl_index = 0;
  memset(m->tbl_data, 0, sizeof(m->tbl_data));
  m->tbl_error = 0;
  m->irq_status = 0;
  m->irq_enable = 0;
  memset(m->counter, 0, sizeof(m->counter));

  m->init_done = 0;
  m->builds = 0;
  memset(m->hold_point, 0, sizeof(m->hold_point));
  memset(m->record_point, 0, sizeof(m->record_point));
  m->published = 0;
  m->last_seq = 0;
  m->any_build = 0;

  m->build_open = 0;
  m->open_map = -1;
  memset(m->pend_counter, 0, sizeof(m->pend_counter));
  m->pend_irq = 0;
  m->open_irq = 0;
  m->open_counters = 0;
  m->reports_applied_open = 0;
  m->reports_stale_open = 0;
  memset(m->report_open, 0, (size_t)m->num_alloc * sizeof(int));
  m->cmd_open = 0;
  m->cmd_open_read = 0;
  m->cmd_open_refused = 0;
  m->cmd_deferred = 0;
  m->cmd_racing = 0;
  m->cmd_moved_entry = -1;
  m->cmd_word = 0;
  m->tbl_data_unknown = 0;
  m->counter_unsure = 0;
  m->irq_unsure = 0;

  m->map_head = 0;
  m->map_count = 0;
  m->beat_pos = 0;
  m->beats_checked = 0;
  m->message[0] = '\0';
}

/* ------------------------------------------------------------------------ */
/* Table commands */

static void state_words(const state_t *s, uint32_t words[4]) {
  /* state_t packed from bit 0: has_record, dbru_due, payload 15:2,
     demand 39:16, dbru_phase 43:40, si_phase 47:44, share_rem 63:48,
     max_credit 79:64, assured_credit 95:80, grant_count 119:96 */
  words[0] = (s->has_record & 1u) | ((s->dbru_due & 1u) << 1) | ((s->payload & 0x3FFFu) << 2) |
             ((s->demand & 0xFFFFu) << 16);
  words[1] = ((s->demand >> 16) & 0xFFu) | ((s->dbru_phase & 0xFu) << 8) |
             ((s->si_phase & 0xFu) << 12) | ((s->share_rem & 0xFFFFu) << 16);
  words[2] = (s->max_credit & 0xFFFFu) | ((s->assured_credit & 0xFFFFu) << 16);
  words[3] = s->grant_count & G_MASK;
}

static void config_words(const config_t *c, uint32_t words[4]) {
  words[0] = (c->alloc_id & 0x3FFFu) | ((c->onu & 0xFFu) << 16) | ((c->surplus_class & 7u) << 24) |
             ((c->reporting & 1u) << 30) | ((c->enable & 1u) << 31);
  words[1] = (c->fixed_words & 0x3FFFu) | ((c->service_interval & 0xFu) << 16) |
             ((c->dbru_period & 0xFu) << 20) | ((c->weight & 0xFFu) << 24);
  words[2] = (c->assured_rate & 0xFFFFu) | ((c->max_rate & 0xFFFFu) << 16);
  words[3] = (c->assured_bucket & 0xFFFFu) | ((c->max_bucket & 0xFFFFu) << 16);
}

static int reports_open(const model_t *m) {
  return m->reports_applied_open || m->reports_stale_open;
}

/* The design may have applied the report or found it stale, so the report
   counters and the stale cause stay open until their next settled clear. */
static void reports_race_move(model_t *m) {
  m->counter_unsure |= (1u << CNT_REPORTS) | (1u << CNT_STALE);
  m->irq_unsure |= 1u << IRQ_STALE;
}

static void clear_report_and_snapshots(model_t *m, uint32_t index) {
  memset(&m->report[index], 0, sizeof(report_t));
  memset(&m->snapshot[index * SNAP_SLOTS], 0, SNAP_SLOTS * sizeof(snapshot_t));
}

static int command_refused(const model_t *m, uint32_t word) {
  int write = (int)(word & 1u);
  int table = (int)((word >> 4) & 3u);
  uint32_t limit = table == TABLE_SNAPSHOT ? (uint32_t)m->num_alloc * SNAP_SLOTS
                                            : (uint32_t)m->num_alloc;
  if (m->tbl_index >= limit) return 1;
  if (!write) return 0;
  if (table != TABLE_CONFIG) return 1;
  if ((m->tbl_data[1] & 0x3FFFu) > GRANT_MAX - m->dbru_words) return 1;
  if (((m->tbl_data[0] >> 16) & 0xFFu) >= (uint32_t)m->num_onu) return 1;
  if (((m->tbl_data[0] >> 24) & 7u) > NUM_CLASSES) return 1;
  return 0;
}

static void run_command(model_t *m, uint32_t word) {
  int write = (int)(word & 1u);
  int table = (int)((word >> 4) & 3u);
  uint32_t index = m->tbl_index;

  if (command_refused(m, word)) {
    m->tbl_error = 1;
    m->irq_status |= 1u << IRQ_TABLE_ERROR;
    return;
  }
  m->tbl_error = 0;

  if (write) {
    config_t *c = &m->config[index];
    uint32_t alloc_id = m->tbl_data[0] & 0x3FFFu;
    uint32_t onu = (m->tbl_data[0] >> 16) & 0xFFu;

    /* entry moved to another allocation */
    if (alloc_id != c->alloc_id || onu != c->onu) {
      clear_report_and_snapshots(m, index);
      m->cmd_moved_entry = (int)index;
      if (m->report_open[index]) reports_race_move(m);
    }

    c->alloc_id = alloc_id;
    c->onu = onu;
    c->surplus_class = (m->tbl_data[0] >> 24) & 7u;
    c->reporting = (m->tbl_data[0] >> 30) & 1u;
    c->enable = (m->tbl_data[0] >> 31) & 1u;
    c->fixed_words = m->tbl_data[1] & 0x3FFFu;
    c->service_interval = (m->tbl_data[1] >> 16) & 0xFu;
    c->dbru_period = (m->tbl_data[1] >> 20) & 0xFu;
    c->weight = (m->tbl_data[1] >> 24) & 0xFFu;
    c->assured_rate = m->tbl_data[2] & 0xFFFFu;
    c->max_rate = m->tbl_data[2] >> 16;
    c->assured_bucket = m->tbl_data[3] & 0xFFFFu;
    c->max_bucket = m->tbl_data[3] >> 16;
    m->state[index].new_config = 1;
    return;
  }

  /* a report read that may have passed reports still in the FIFO */
  m->tbl_data_unknown = table == TABLE_REPORT && (m->cmd_racing || reports_open(m)) ? 0xFu : 0;
  memset(m->tbl_data, 0, sizeof(m->tbl_data));
  switch (table) {
    case TABLE_CONFIG:
      config_words(&m->config[index], m->tbl_data);
      break;
    case TABLE_STATE:
      state_words(&m->state[index], m->tbl_data);
      break;
    case TABLE_REPORT: {
      const report_t *r = &m->report[index];
      m->tbl_data[0] = (r->grant_ref & G_MASK) | ((r->occupancy & 0xFFu) << 24);
      m->tbl_data[1] = ((r->occupancy >> 8) & 0xFFFFu) | ((r->valid & 1u) << 16);
      break;
    }
    default: {
      const snapshot_t *s = &m->snapshot[index];
      m->tbl_data[0] = (s->grant_count & G_MASK) | ((s->tag & 0xFFu) << 24);
      m->tbl_data[1] = s->valid & 1u;
      break;
    }
  }
}

static void start_command(model_t *m, uint32_t word) {
  m->cmd_open = 1;
  m->cmd_moved_entry = -1;
  m->cmd_open_read = !(word & 1u);
  m->cmd_racing = reports_open(m);
  if (!m->init_done || m->build_open) {
    m->cmd_deferred = 1;
    m->cmd_word = word;
    m->cmd_open_refused = 1; /* unknown until it runs */
    return;
  }
  m->cmd_open_refused = command_refused(m, word);
  run_command(m, word);
}

static void run_deferred(model_t *m) {
  if (!m->cmd_deferred) return;
  m->cmd_deferred = 0;
  m->cmd_open_refused = command_refused(m, m->cmd_word);
  run_command(m, m->cmd_word);
}

/* ------------------------------------------------------------------------ */
/* Settling */

static void close_build(model_t *m) {
  int counter;
  if (!m->build_open) return;
  for (counter = 0; counter < NUM_COUNTERS; counter++) {
    count_event(m, counter, m->pend_counter[counter]);
    m->pend_counter[counter] = 0;
  }
  m->irq_status |= m->pend_irq;
  m->pend_irq = 0;
  m->open_irq = 0;
  m->open_counters = 0;
  m->published = 1;
  m->last_seq = m->open_map & 0xFF;
  m->build_open = 0;
  run_deferred(m);
}

void rbl_dba_model_build_done(void *handle) { close_build((model_t *)handle); }

void rbl_dba_model_quiet(void *handle) {
  model_t *m = (model_t *)handle;
  close_build(m);
  if (m->init_done) run_deferred(m);
  m->reports_applied_open = 0;
  m->reports_stale_open = 0;
  memset(m->report_open, 0, (size_t)m->num_alloc * sizeof(int));
  if (!m->cmd_deferred) m->cmd_open = 0;
}

void rbl_dba_model_command_done(void *handle) {
  model_t *m = (model_t *)handle;
  if (!m->init_done) return;
  if (m->cmd_deferred) close_build(m);
  run_deferred(m);
  m->cmd_open = 0;
}

void rbl_dba_model_init_done(void *handle) {
  model_t *m = (model_t *)handle;
  m->init_done = 1;
  run_deferred(m);
}

/* ------------------------------------------------------------------------ */
/* APB */

static void write_counter(model_t *m, int counter, uint32_t mask) {
  int in_flight = (m->build_open && (m->open_counters & (1u << counter))) ||
                  (counter == CNT_REPORTS && m->reports_applied_open) ||
                  (counter == CNT_STALE && m->reports_stale_open);
  if (mask == 0) return;
  m->counter[counter] &= ~mask;
  if (in_flight) {
    m->counter_unsure |= 1u << counter;
    m->pend_counter[counter] = 0;
  } else if (mask == 0xFFFFFFFFu) {
    m->counter_unsure &= ~(1u << counter);
  }
}

static void clear_causes(model_t *m, uint32_t bits) {
  int cause;
  for (cause = 0; cause < 8; cause++) {
    uint32_t bit = 1u << cause;
    int in_flight;
    if (!(bits & bit)) continue;
    in_flight = (m->build_open && (m->open_irq & bit)) ||
                (cause == IRQ_STALE && m->reports_stale_open) ||
                (cause == IRQ_TABLE_ERROR && m->cmd_open && m->cmd_open_refused);
    m->irq_status &= ~bit;
    if (in_flight) {
      m->irq_unsure |= bit;
      m->pend_irq &= ~bit;
    } else {
      m->irq_unsure &= ~bit;
    }
  }
}

void rbl_dba_model_apb_write(void *handle, int addr, unsigned data, int strb) {
  model_t *m = (model_t *)handle;
  uint32_t mask = strobe_mask(strb);
  int a = addr & 0xFFC;

  if (a == ADDR_CTRL) {
    m->ctrl = merge(m->ctrl, data, mask) & 1u;
  } else if (a == ADDR_FRAME_WORDS) {
    m->frame_words = merge(m->frame_words, data, mask) & 0xFFFFu;
  } else if (a == ADDR_DBRU_WORDS) {
    m->dbru_words = merge(m->dbru_words, data, mask) & 0xFFu;
  } else if (a == ADDR_PLOAMU_WORDS) {
    m->ploamu_words = merge(m->ploamu_words, data, mask) & 0xFFu;
  } else if (a >= ADDR_OVERHEAD0 && a <= ADDR_OVERHEAD3) {
    int profile = (a - ADDR_OVERHEAD0) / 4;
    m->overhead[profile] = merge(m->overhead[profile], data, mask) & 0xFFFu;
  } else if (a == ADDR_TBL_INDEX) {
    if (!m->cmd_deferred) m->cmd_open = 0;
    m->tbl_index = merge(m->tbl_index, data, mask) & 0x1FFFu;
  } else if (a >= ADDR_TBL_DATA0 && a <= ADDR_TBL_DATA3) {
    int word = (a - ADDR_TBL_DATA0) / 4;
    if (!m->cmd_deferred) m->cmd_open = 0;
    m->tbl_data[word] = merge(m->tbl_data[word], data, mask);
    if (mask == 0xFFFFFFFFu) m->tbl_data_unknown &= ~(1u << word);
  } else if (a == ADDR_TBL_CMD) {
    if (strb & 1) start_command(m, data & 0x31u);
  } else if (a == ADDR_IRQ_STATUS) {
    clear_causes(m, data & mask & 0xFFu);
  } else if (a == ADDR_IRQ_ENABLE) {
    m->irq_enable = merge(m->irq_enable, data, mask) & 0xFFu;
  } else if (a == ADDR_IRQ_TEST) {
    m->irq_status |= data & mask & 0xFFu;
    m->irq_unsure &= ~(data & mask & 0xFFu);
  } else if (a >= ADDR_COUNTER0 && a < ADDR_COUNTER0 + 4 * NUM_COUNTERS) {
    write_counter(m, (a - ADDR_COUNTER0) / 4, mask);
  }
}

static int counter_known(const model_t *m, int counter) {
  if (m->counter_unsure & (1u << counter)) return 0;
  if (m->build_open && m->pend_counter[counter] != 0) return 0;
  if (counter == CNT_REPORTS && m->reports_applied_open) return 0;
  if (counter == CNT_STALE && m->reports_stale_open) return 0;
  return 1;
}

static uint32_t irq_unknown_bits(const model_t *m) {
  uint32_t bits = m->irq_unsure;
  if (m->build_open) bits |= m->pend_irq;
  if (m->reports_stale_open) bits |= 1u << IRQ_STALE;
  if (m->cmd_open && m->cmd_open_refused) bits |= 1u << IRQ_TABLE_ERROR;
  return bits;
}

int rbl_dba_model_apb_read(void *handle, int addr, unsigned *data, int *care) {
  model_t *m = (model_t *)handle;
  int a = addr & 0xFFC;
  uint32_t value = 0;
  uint32_t known = 0xFFFFFFFFu;
  int error = 0;

  if (a == ADDR_ID) {
    value = ID_VALUE;
  } else if (a == ADDR_CTRL) {
    value = m->ctrl;
  } else if (a == ADDR_FRAME_WORDS) {
    value = m->frame_words;
  } else if (a == ADDR_DBRU_WORDS) {
    value = m->dbru_words;
  } else if (a == ADDR_PLOAMU_WORDS) {
    value = m->ploamu_words;
  } else if (a >= ADDR_OVERHEAD0 && a <= ADDR_OVERHEAD3) {
    value = m->overhead[(a - ADDR_OVERHEAD0) / 4];
  } else if (a == ADDR_TBL_INDEX) {
    value = m->tbl_index;
  } else if (a >= ADDR_TBL_DATA0 && a <= ADDR_TBL_DATA3) {
    int word = (a - ADDR_TBL_DATA0) / 4;
    value = m->tbl_data[word];
    if ((m->cmd_open && m->cmd_open_read) || (m->tbl_data_unknown & (1u << word))) known = 0;
  } else if (a == ADDR_TBL_CMD) {
    value = m->tbl_error << 30;
    known = ~(1u << 31);
    if (m->cmd_open) known &= ~(1u << 30);
  } else if (a == ADDR_STATUS) {
    value = (uint32_t)m->init_done | ((uint32_t)m->published << 2) |
            ((uint32_t)m->last_seq << 8);
    if (!m->init_done) known &= ~1u;
    if (m->build_open) known &= ~(0xFF06u);
  } else if (a == ADDR_BUILD_LAST || a == ADDR_BUILD_WORST) {
    value = 0;
    if (m->any_build) known = ~0x1FFFFu;
  } else if (a == ADDR_IRQ_STATUS) {
    value = m->irq_status;
    known = ~irq_unknown_bits(m);
  } else if (a == ADDR_IRQ_ENABLE) {
    value = m->irq_enable;
  } else if (a == ADDR_IRQ_TEST) {
    value = 0;
  } else if (a >= ADDR_COUNTER0 && a < ADDR_COUNTER0 + 4 * NUM_COUNTERS) {
    int counter = (a - ADDR_COUNTER0) / 4;
    value = m->counter[counter];
    if (!counter_known(m, counter)) known = 0;
  } else {
    error = 1;
  }
  *data = value;
  *care = (int)known;
  return error;
}

int rbl_dba_model_irq(void *handle) {
  model_t *m = (model_t *)handle;
  uint32_t unknown = irq_unknown_bits(m) & m->irq_enable;
  if (m->irq_status & ~unknown & m->irq_enable) return 1;
  return unknown ? 2 : 0;
}

/* ------------------------------------------------------------------------ */
/* Input ports */

void rbl_dba_model_report(void *handle, int entry, int seq, unsigned occupancy) {
  model_t *m = (model_t *)handle;
  int next_map = m->builds;
  int distance = (next_map - (seq & 0xFF)) & 0xFF;
  int stale = 0;

  if (m->cmd_open && m->cmd_moved_entry == entry) reports_race_move(m);

  if (entry < 0 || entry >= m->num_alloc) {
    stale = 1;
  } else if (distance < WINDOW_MIN || distance > WINDOW_MAX || distance > m->builds) {
    stale = 1;
  } else {
    const snapshot_t *s = &m->snapshot[entry * SNAP_SLOTS + (seq & (SNAP_SLOTS - 1))];
    if (!s->valid || s->tag != (uint32_t)(seq & 0xFF)) stale = 1;
  }

  if (stale) {
    count_event(m, CNT_STALE, 1);
    m->irq_status |= 1u << IRQ_STALE;
    m->reports_stale_open = 1;
    return;
  }

  m->report[entry].valid = 1;
  m->report[entry].occupancy = min_u32(occupancy & 0xFFFFFFu, OCC_CLAMP);
  m->report[entry].grant_ref =
      m->snapshot[entry * SNAP_SLOTS + (seq & (SNAP_SLOTS - 1))].grant_count;
  count_event(m, CNT_REPORTS, 1);
  m->reports_applied_open = 1;
  m->report_open[entry] = 1;
}

void rbl_dba_model_onu_event(void *handle, int index, int event, int profile) {
  model_t *m = (model_t *)handle;
  onu_t *u;
  if (index < 0 || index >= m->num_onu) return;
  u = &m->onu[index];
  switch (event & 7) {
    case ONU_ENABLE:
      u->enabled = 1;
      break;
    case ONU_DISABLE:
      u->enabled = 0;
      break;
    case ONU_SET_PROFILE:
      u->profile = profile & 3;
      break;
    case ONU_LOW_POWER_IN:
      u->low_power = 1;
      break;
    case ONU_LOW_POWER_OUT:
      u->low_power = 0;
      break;
    case ONU_FWI_ON:
      u->fwi = 1;
      break;
    case ONU_FWI_OFF:
      u->fwi = 0;
      break;
    default:
      u->ploamu = 1;
      break;
  }
}

int rbl_dba_model_directed(void *handle, int kind, int alloc_id, int words, int dbru, int ploamu,
                           int fwi, int profile) {
  model_t *m = (model_t *)handle;
  directed_t *d;
  if (m->directed_count >= DIRECTED_DEPTH) return 1;
  d = &m->directed[(m->directed_head + m->directed_count) % DIRECTED_DEPTH];
  d->kind = kind & 1;
  d->alloc_id = (uint32_t)alloc_id & 0x3FFFu;
  d->words = (uint32_t)words & 0xFFFFu;
  d->dbru = dbru & 1;
  d->ploamu = ploamu & 1;
  d->fwi = fwi & 1;
  d->profile = profile & 3;
  m->directed_count++;
  return 0;
}

/* ------------------------------------------------------------------------ */
/* Build */

typedef struct {
  model_t *m;
  build_cfg_t cfg;
  int number;
  map_t *map;
  uint32_t free;
  int records;
  int rounds_after_third;
  uint32_t reserve[NUM_CLASSES + 1];
  uint32_t events[NUM_COUNTERS];
} build_t;

static int entry_active(const model_t *m, int entry) {
  const config_t *c = &m->config[entry];
  return c->enable && m->onu[c->onu].enabled;
}

static int entry_eligible(const model_t *m, int entry, int surplus_class) {
  const config_t *c = &m->config[entry];
  const state_t *s = &m->state[entry];
  if (!entry_active(m, entry) || m->onu[c->onu].low_power) return 0;
  if (c->surplus_class == 0 || c->weight == 0) return 0;
  if (surplus_class != 0 && (int)c->surplus_class != surplus_class) return 0;
  return s->demand > 0 && s->max_credit > 0;
}

/* Burst overhead, with PLOAMu words, when the ONU has no record yet */
static uint32_t burst_cost(const build_t *b, uint32_t onu) {
  const model_t *m = b->m;
  const onu_t *u = &m->onu[onu];
  if (m->onu_has_record[onu]) return 0;
  return b->cfg.overhead[u->profile] + (u->ploamu ? b->cfg.ploamu_words : 0);
}

static void directed_step(build_t *b) {
  model_t *m = b->m;
  uint32_t cursor = 0;
  int taken = 0;
  int dropped = 0;

  while (m->directed_count > 0) {
    const directed_t *d = &m->directed[m->directed_head];
    uint32_t size = min_u32(d->words, GRANT_MAX);
    uint32_t lead = b->cfg.overhead[d->profile] + (d->ploamu ? b->cfg.ploamu_words : 0);
    uint32_t cost = d->kind ? d->words : lead + size;
    int never_fits = cost > b->cfg.frame_words;

    if (!never_fits) {
      if (cursor + cost > b->cfg.frame_words) break;
      if (!d->kind && b->records >= m->map_records) break;
      if (!d->kind) {
        b->map->records[b->map->count++] =
            pack_record(d->alloc_id, cursor + lead, size, d->dbru, d->ploamu, d->fwi, d->profile);
        b->records++;
      }
      cursor += cost;
      taken++;
    } else {
      dropped++;
    }
    m->directed_head = (m->directed_head + 1) % DIRECTED_DEPTH;
    m->directed_count--;
  }

  b->events[CNT_DIRECTED] += (uint32_t)taken;
  b->events[CNT_DIRECTED_DROPPED] += (uint32_t)dropped;
  b->free = b->cfg.frame_words - cursor;
  m->map_stat.directed_words = cursor;
  m->map_stat.directed_taken = taken;
  m->map_stat.directed_dropped = dropped;
}

static void pass1_entry(build_t *b, int entry, uint32_t weight_sum[NUM_CLASSES + 1]) {
  model_t *m = b->m;
  const config_t *c = &m->config[entry];
  state_t *s = &m->state[entry];
  const onu_t *u = &m->onu[c->onu];
  entry_stat_t *st = &m->entry_stat[entry];
  uint32_t demand;
  uint32_t next_phase;
  int fixed_due;
  int dbru_due;
  int first;
  int wanted;
  uint32_t cost;
  uint32_t lim;
  uint32_t avail;
  uint32_t gf;
  uint32_t ga;
  uint32_t wf;
  uint32_t wa;
  int cost_ok;
  int made;

  st->active = 1;
  st->low_power = u->low_power;

  /* new configuration */
  if (s->new_config) {
    s->assured_credit = 0;
    s->max_credit = 0;
    s->share_rem = 0;
    s->si_phase = 0;
    s->dbru_phase = 0;
    s->new_config = 0;
  }

  /* credits */
  s->assured_credit = min_u32(s->assured_credit + c->assured_rate, c->assured_bucket);
  s->max_credit = min_u32(s->max_credit + c->max_rate, c->max_bucket);
  st->assured_credit = s->assured_credit;
  st->max_credit = s->max_credit;

  /* phases */
  fixed_due = s->si_phase == 0;
  dbru_due = c->dbru_period != 0 && s->dbru_phase == 0;
  next_phase = s->si_phase + 1;
  s->si_phase = next_phase >= c->service_interval + 1 ? 0 : next_phase;
  next_phase = s->dbru_phase + 1;
  s->dbru_phase = next_phase >= c->dbru_period ? 0 : next_phase;
  st->service_due = fixed_due;

  /* demand */
  if (!c->reporting) {
    demand = NO_REPORT_DEMAND;
  } else if (!m->report[entry].valid) {
    demand = 0;
  } else {
    uint32_t used = (s->grant_count - m->report[entry].grant_ref) & G_MASK;
    if (used >= m->report[entry].occupancy) {
      m->report[entry].valid = 0;
      demand = 0;
    } else {
      demand = m->report[entry].occupancy - used;
    }
  }
  st->demand = demand;

  /* record wanted and its fixed cost */
  first = !m->onu_visited[c->onu];
  m->onu_visited[c->onu] = 1;
  wanted = dbru_due || (first && (u->ploamu || u->fwi));
  cost = (dbru_due ? b->cfg.dbru_words : 0) + burst_cost(b, c->onu);

  /* grants */
  lim = GRANT_MAX - (dbru_due ? b->cfg.dbru_words : 0);
  cost_ok = cost <= b->free;
  avail = cost_ok ? b->free - cost : 0;
  gf = min_u32(min_u32(fixed_due ? c->fixed_words : 0, avail), lim);
  ga = min_u32(min_u32(demand - min_u32(demand, gf), s->assured_credit),
               min_u32(avail - gf, lim - gf));
  if (u->low_power) {
    gf = 0;
    ga = 0;
  }

  /* shortfall, from the grant before the record limit */
  wf = min_u32(fixed_due ? c->fixed_words : 0, lim);
  wa = min_u32(min_u32(demand - min_u32(demand, wf), s->assured_credit), lim - wf);
  st->fixed_due = wf;
  st->assured_due = wa;
  if (!u->low_power && gf + ga < wf + wa) {
    b->events[CNT_SHORTFALL]++;
    st->shortfall = 1;
  }

  /* record */
  made = (wanted || gf + ga > 0) && cost_ok && b->records < m->map_records;
  if ((wanted || gf + ga > 0) && b->records >= m->map_records) b->events[CNT_RECORD_CUT]++;
  /* A DBRu that gets no record here is dropped for the map, because no later
     pass charges its words. */
  if (!made) {
    gf = 0;
    ga = 0;
    s->demand = demand;
    s->payload = 0;
    s->dbru_due = 0;
    s->has_record = 0;
  } else {
    b->free -= cost + gf + ga;
    b->records++;
    m->onu_has_record[c->onu] = 1;
    s->payload = gf + ga;
    s->assured_credit -= ga;
    s->max_credit -= min_u32(s->max_credit, gf + ga);
    s->demand = demand - min_u32(demand, gf) - ga;
    s->dbru_due = (uint32_t)dbru_due;
    s->has_record = 1;
  }
  st->fixed = gf;
  st->assured = ga;
  st->max_credit_left = s->max_credit;

  /* weight sums */
  if (entry_eligible(m, entry, 0)) weight_sum[c->surplus_class] += c->weight;
}

/* Words the entry's record can still hold */
static uint32_t record_room(const build_t *b, const state_t *s) {
  return GRANT_MAX - (s->dbru_due ? b->cfg.dbru_words : 0) - s->payload;
}

/* Outcome of a surplus visit */
enum { GRANT_CAPPED = 1, GRANT_HELD = 2, GRANT_NO_RECORD = 4, GRANT_NO_BURST = 8 };

/* The ONU's first record takes its burst cost out of every class's reserve */
static void reserve_release(build_t *b, uint32_t onu, uint32_t cost) {
  model_t *m = b->m;
  int surplus;
  for (surplus = 1; surplus <= NUM_CLASSES; surplus++) {
    if (m->onu_reserved[onu] & (1 << surplus)) b->reserve[surplus] -= cost;
  }
  m->onu_reserved[onu] = 0;
}

/*
 * Grant of one visit. The capacity is free less the hold in the first share
 * round and free less the fixed cost otherwise. CAPPED means words were
 * granted but fewer than wanted because demand, credit or room is below the
 * want and capacity did not hold it lower. HELD means the capacity kept the
 * grant below the rest of the minimum. NO_RECORD and NO_BURST mean the entry
 * was refused because it needs a new record and none is free, or because its
 * fixed cost is above free, whatever its grant would have been.
 */
static int surplus_grant(build_t *b, int entry, uint64_t want, int first_round, uint32_t hold) {
  model_t *m = b->m;
  const config_t *c = &m->config[entry];
  state_t *s = &m->state[entry];
  int new_record = !s->has_record;
  int new_burst = new_record && !m->onu_has_record[c->onu];
  int no_record = new_record && b->records >= m->map_records;
  uint32_t cost = new_record ? burst_cost(b, c->onu) : 0;
  uint32_t limit = min_u32(min_u32(s->demand, s->max_credit), record_room(b, s));
  uint32_t bound = want < limit ? (uint32_t)want : limit;
  uint32_t capacity;
  uint32_t grant;
  int outcome = 0;

  if (no_record) outcome |= GRANT_NO_RECORD;
  if (cost > b->free) {
    capacity = 0;
    outcome |= GRANT_NO_BURST;
  } else if (first_round) {
    capacity = b->free > hold ? b->free - hold : 0;
  } else {
    capacity = b->free - cost;
  }
  grant = min_u32(bound, capacity);
  if (capacity < bound) outcome |= GRANT_HELD;
  if (grant == 0) return outcome;
  if (no_record) {
    b->events[CNT_RECORD_CUT]++;
    m->map_stat.class_record_cut[c->surplus_class]++;
    return outcome;
  }

  s->payload += grant;
  b->free -= cost + grant;
  s->max_credit -= grant;
  s->demand -= grant;
  if (new_record) {
    b->records++;
    s->has_record = 1;
    m->onu_has_record[c->onu] = 1;
  }
  if (new_burst) reserve_release(b, c->onu, cost);
  m->entry_stat[entry].surplus += grant;
  m->map_stat.class_surplus[c->surplus_class] += grant;
  m->map_stat.class_overhead[c->surplus_class] += cost;
  if (limit < want && !(outcome & GRANT_HELD)) outcome |= GRANT_CAPPED;
  return outcome;
}

/* Weighted grant of one share round */
static int share_grant(build_t *b, int entry, uint32_t share, int first_round, uint32_t hold) {
  state_t *s = &b->m->state[entry];
  uint64_t q = (uint64_t)b->m->config[entry].weight * share + s->share_rem;
  uint64_t want = q >> 16;
  int outcome;

  if (first_round && want == 0) want = 1;
  outcome = surplus_grant(b, entry, want, first_round, hold);
  /* An entry that capacity held back carries just under a word to its next
     visit, in place of what the fraction would have kept, when its share came
     to a word at least. */
  s->share_rem = ((outcome & GRANT_HELD) && q >= 0x10000u) ? 0xFFFFu : (uint32_t)(q & 0xFFFFu);
  return outcome;
}

/* Put the entry on the next round's list when it can still take words. A
   refusal stays for the rest of the map, because the record count only grows
   and free only shrinks. */
static void share_keep(build_t *b, int entry, int outcome, int *list, int *count,
                       uint32_t *weight) {
  model_t *m = b->m;
  if (outcome & (GRANT_NO_RECORD | GRANT_NO_BURST)) return;
  if (!entry_eligible(m, entry, 0) || record_room(b, &m->state[entry]) == 0) return;
  list[(*count)++] = entry;
  *weight += m->config[entry].weight;
}

static void surplus_class(build_t *b, int surplus_class, uint32_t weight_sum) {
  model_t *m = b->m;
  uint32_t reserve = b->reserve[surplus_class];
  uint32_t spare = b->free > reserve ? b->free - reserve : 0;
  uint32_t share;
  uint32_t list_weight = 0;
  int *chain = m->class_chain;
  int chain_count = 0;
  int begin = -1;
  int refused = -1;
  int *point;
  int *list = m->share_list[0];
  int count = 0;
  int capped = 0;
  int round;
  int step;
  int entry;

  m->map_stat.class_free[surplus_class] = b->free;
  m->map_stat.class_reserve[surplus_class] = reserve;
  m->map_stat.class_first[surplus_class] = -1;
  m->map_stat.class_point[surplus_class] = -1;
  if (weight_sum == 0) return;
  share = (uint32_t)(((uint64_t)spare << 16) / weight_sum);
  m->map_stat.class_share[surplus_class] = share;

  /* Start from the record point when the free records cannot cover the
     entries still without one, else from the hold point. Keeping the record
     point apart stops maps with enough records from pulling the rotation of
     refusals back. */
  if (m->map_records - b->records < (int)m->map_stat.class_unrecorded[surplus_class]) {
    point = &m->record_point[surplus_class];
    m->map_stat.class_point[surplus_class] = RBL_DBA_POINT_RECORD;
  } else {
    point = &m->hold_point[surplus_class];
    m->map_stat.class_point[surplus_class] = RBL_DBA_POINT_HOLD;
  }

  /* Chain of the class and its first visit. Nothing before this round
     changes whether an entry of the class is eligible, so the chain can be
     read off the table here. */
  for (entry = 0; entry < m->num_alloc; entry++) {
    if (!entry_eligible(m, entry, surplus_class)) continue;
    if (begin < 0 && entry >= *point) begin = chain_count;
    chain[chain_count++] = entry;
  }
  if (begin < 0) begin = 0;
  m->map_stat.class_first[surplus_class] = chain[begin];

  /* first round, holding the reserve and a word for each entry still to come */
  for (step = 0; step < chain_count; step++) {
    uint32_t hold = b->reserve[surplus_class] + (uint32_t)(chain_count - 1 - step);
    int outcome;
    entry = chain[(begin + step) % chain_count];
    outcome = share_grant(b, entry, share, 1, hold);
    if (refused < 0 && (outcome & GRANT_NO_RECORD)) refused = entry;
    share_keep(b, entry, outcome, list, &count, &list_weight);
  }

  /* only the point this round started from moves */
  *point = refused >= 0 ? refused : (chain[begin] + 1) % m->num_alloc;

  /* later rounds over the list, without the reserve */
  for (round = 2; b->free > 0 && count > 0; round++) {
    int *next = m->share_list[(round - 1) & 1];
    int next_count = 0;
    uint32_t next_weight = 0;

    /* A round after the third needs a capped entry in the round before, and
       the build runs at most four such rounds over all its classes. */
    if (round > 3) {
      if (!capped || b->rounds_after_third == ROUNDS_AFTER_THIRD) break;
      b->rounds_after_third++;
    }

    share = (uint32_t)(((uint64_t)b->free << 16) / list_weight);
    capped = 0;
    for (step = 0; step < count; step++) {
      int outcome = share_grant(b, list[step], share, 0, 0);
      capped |= outcome & GRANT_CAPPED;
      share_keep(b, list[step], outcome, next, &next_count, &next_weight);
    }
    list = next;
    count = next_count;
    list_weight = next_weight;
  }

  /* fill pass over the last list */
  if (b->free == 0) return;
  for (step = 0; step < count; step++) {
    surplus_grant(b, list[step], m->state[list[step]].demand, 0, 0);
  }
}

/* Burst reserves, eligible entries and their needs, after pass 1 */
static void class_figures(build_t *b) {
  model_t *m = b->m;
  map_stat_t *ms = &m->map_stat;
  int entry;

  memset(m->onu_reserved, 0, (size_t)m->num_onu * sizeof(int));
  for (entry = 0; entry < m->num_alloc; entry++) {
    const config_t *c = &m->config[entry];
    const onu_t *u = &m->onu[c->onu];
    entry_stat_t *st = &m->entry_stat[entry];
    int class_bit = 1 << c->surplus_class;

    st->reporting = (int)c->reporting;
    st->surplus_class = (int)c->surplus_class;
    st->weight = (int)c->weight;
    if (!entry_eligible(m, entry, 0)) continue;
    st->eligible_start = 1;
    ms->class_eligible[c->surplus_class]++;
    if (!m->state[entry].has_record) ms->class_unrecorded[c->surplus_class]++;
    ms->class_need[c->surplus_class] +=
        1 + b->cfg.overhead[u->profile] + (u->ploamu ? b->cfg.ploamu_words : 0);

    /* one burst per ONU and class */
    if (!m->onu_has_record[c->onu] && !(m->onu_reserved[c->onu] & class_bit)) {
      m->onu_reserved[c->onu] |= class_bit;
      b->reserve[c->surplus_class] += burst_cost(b, c->onu);
    }
  }
}

/* Over-grants and the reason each entry still eligible gets no more */
static void entry_outcomes(build_t *b) {
  model_t *m = b->m;
  map_stat_t *ms = &m->map_stat;
  int entry;

  for (entry = 0; entry < m->num_alloc; entry++) {
    const config_t *c = &m->config[entry];
    const state_t *s = &m->state[entry];
    entry_stat_t *st = &m->entry_stat[entry];
    uint32_t lim;

    if (st->active && c->reporting) {
      uint64_t bound = (uint64_t)st->demand + st->fixed;
      st->over_grant = s->payload > bound ? (uint32_t)(s->payload - bound) : 0;
    } else if (st->active) {
      st->over_grant = (st->assured > st->assured_credit ? st->assured - st->assured_credit : 0) +
                       (st->surplus > st->max_credit_left ? st->surplus - st->max_credit_left : 0);
    }

    if (!entry_eligible(m, entry, 0)) continue;
    lim = GRANT_MAX - (s->dbru_due ? b->cfg.dbru_words : 0) - s->payload;
    if (b->free == 0) {
      st->blocked = RBL_DBA_BLOCKED_FULL;
    } else if (lim == 0) {
      st->blocked = RBL_DBA_BLOCKED_SIZE;
      ms->idle_reason |= RBL_DBA_IDLE_SIZE;
    } else if (!s->has_record && b->records >= m->map_records) {
      st->blocked = RBL_DBA_BLOCKED_RECORDS;
      ms->idle_reason |= RBL_DBA_IDLE_RECORDS;
    } else if (!s->has_record && burst_cost(b, c->onu) >= b->free) {
      st->blocked = RBL_DBA_BLOCKED_OVERHEAD;
      ms->idle_reason |= RBL_DBA_IDLE_OVERHEAD;
    } else {
      st->blocked = RBL_DBA_BLOCKED_UNEXPLAINED;
      ms->idle_reason |= RBL_DBA_IDLE_UNEXPLAINED;
    }
  }
}

static void window_update(model_t *m) {
  window_t *w = m->window;
  int position = w->position;
  int entry;
  int surplus;

  for (entry = 0; entry < m->num_alloc; entry++) {
    const entry_stat_t *st = &m->entry_stat[entry];
    size_t slot = (size_t)entry * RBL_DBA_WINDOW + (size_t)position;
    uint8_t saturated = (uint8_t)(st->eligible_start && st->eligible_end);
    w->entry_surplus_sum[entry] += st->surplus - w->entry_surplus[slot];
    w->entry_saturated_sum[entry] += (uint32_t)saturated - w->entry_saturated[slot];
    w->entry_surplus[slot] = st->surplus;
    w->entry_saturated[slot] = saturated;
  }
  for (surplus = 1; surplus <= NUM_CLASSES; surplus++) {
    w->class_surplus_sum[surplus] +=
        m->map_stat.class_surplus[surplus] - w->class_surplus[position][surplus];
    w->class_free_sum[surplus] +=
        m->map_stat.class_free[surplus] - w->class_free[position][surplus];
    w->class_surplus[position][surplus] = m->map_stat.class_surplus[surplus];
    w->class_free[position][surplus] = m->map_stat.class_free[surplus];
  }
  w->position = (position + 1) % RBL_DBA_WINDOW;
  if (w->count < RBL_DBA_WINDOW) w->count++;
}

static void layout(build_t *b, uint32_t cursor) {
  model_t *m = b->m;
  int slot = b->number & (SNAP_SLOTS - 1);
  int previous_onu = -1;
  int entry;
  int onu;

  memset(m->onu_placed, 0, (size_t)m->num_onu * sizeof(int));
  memset(m->onu_ploamu_placed, 0, (size_t)m->num_onu * sizeof(int));

  for (entry = 0; entry < m->num_alloc; entry++) {
    const config_t *c = &m->config[entry];
    state_t *s = &m->state[entry];
    snapshot_t *snap = &m->snapshot[entry * SNAP_SLOTS + slot];
    entry_stat_t *st = &m->entry_stat[entry];
    uint32_t g_before = s->grant_count;
    int placed = 0;

    st->payload = s->payload;
    st->demand_left = s->demand;
    st->eligible_end = entry_eligible(m, entry, 0);
    if (st->eligible_end) m->map_stat.eligible_left++;

    if (s->has_record) {
      const onu_t *u = &m->onu[c->onu];
      if ((int)c->onu != previous_onu && m->onu_placed[c->onu]) {
        b->events[CNT_ORDER_ERROR]++;
        st->record = 2;
        m->map_stat.dropped_words += s->payload + (s->dbru_due ? b->cfg.dbru_words : 0);
      } else {
        int ploamu_flag = 0;
        uint32_t size = s->payload + (s->dbru_due ? b->cfg.dbru_words : 0);
        if (!m->onu_placed[c->onu]) {
          cursor += b->cfg.overhead[u->profile];
          if (u->ploamu) {
            cursor += b->cfg.ploamu_words;
            ploamu_flag = 1;
            m->onu_ploamu_placed[c->onu] = 1;
          }
          m->onu_placed[c->onu] = 1;
        }
        b->map->records[b->map->count++] = pack_record(
            c->alloc_id, cursor, size, (int)s->dbru_due, ploamu_flag, u->fwi, u->profile);
        st->record = 1;
        st->dbru = (int)s->dbru_due;
        st->start = cursor;
        st->size = size;
        cursor += size;
        s->grant_count = (s->grant_count + s->payload) & G_MASK;
        previous_onu = (int)c->onu;
        placed = 1;
      }
    }

    /* snapshot and per-map fields */
    snap->valid = (uint32_t)(placed && s->dbru_due);
    snap->tag = (uint32_t)(b->number & 0xFF);
    snap->grant_count = g_before;
    s->demand = 0;
    s->payload = 0;
    s->dbru_due = 0;
    s->has_record = 0;
  }

  for (onu = 0; onu < m->num_onu; onu++) {
    if (m->onu_ploamu_placed[onu]) m->onu[onu].ploamu = 0;
  }
  m->map_stat.idle = b->cfg.frame_words > cursor ? b->cfg.frame_words - cursor : 0;
  if (m->map_stat.dropped_words > 0) m->map_stat.idle_reason |= RBL_DBA_IDLE_DROPPED;
}

static void build_map(model_t *m) {
  build_t b;
  uint32_t weight_sum[NUM_CLASSES + 1];
  uint32_t directed_cursor;
  int entry;
  int surplus;
  int counter;
  int profile;

  memset(&b, 0, sizeof(b));
  b.m = m;
  b.number = m->builds;
  b.cfg.frame_words = m->frame_words;
  b.cfg.dbru_words = m->dbru_words;
  b.cfg.ploamu_words = m->ploamu_words;
  for (profile = 0; profile < NUM_PROFILES; profile++) b.cfg.overhead[profile] = m->overhead[profile];
  b.map = &m->maps[(m->map_head + m->map_count) % 2];
  b.map->number = b.number;
  b.map->seq = b.number & 0xFF;
  b.map->count = 0;

  memset(m->entry_stat, 0, (size_t)m->num_alloc * sizeof(entry_stat_t));
  memset(&m->map_stat, 0, sizeof(m->map_stat));
  memset(m->onu_visited, 0, (size_t)m->num_onu * sizeof(int));
  memset(m->onu_has_record, 0, (size_t)m->num_onu * sizeof(int));
  memset(weight_sum, 0, sizeof(weight_sum));

  /* directed requests */
  directed_step(&b);
  directed_cursor = m->map_stat.directed_words;

  /* pass 1 */
  for (entry = 0; entry < m->num_alloc; entry++) {
    if (entry_active(m, entry)) pass1_entry(&b, entry, weight_sum);
  }
  m->map_stat.free_pass1 = b.free;
  class_figures(&b);

  /* surplus */
  for (surplus = 1; surplus <= NUM_CLASSES; surplus++) {
    m->map_stat.class_weight[surplus] = weight_sum[surplus];
    surplus_class(&b, surplus, weight_sum[surplus]);
  }
  m->map_stat.free_end = b.free;
  entry_outcomes(&b);

  /* layout */
  layout(&b, directed_cursor);
  b.events[CNT_MAPS] = 1;

  /* the counters and causes show when the build is known done */
  for (counter = 0; counter < NUM_COUNTERS; counter++) {
    m->pend_counter[counter] += b.events[counter];
    m->map_stat.events[counter] = b.events[counter];
    if (b.events[counter]) m->open_counters |= 1u << counter;
  }
  m->pend_irq |= 1u << IRQ_MAP;
  if (b.events[CNT_SHORTFALL]) m->pend_irq |= 1u << IRQ_SHORTFALL;
  if (b.events[CNT_RECORD_CUT]) m->pend_irq |= 1u << IRQ_RECORD_CUT;
  if (b.events[CNT_ORDER_ERROR]) m->pend_irq |= 1u << IRQ_ORDER_ERROR;
  m->open_irq = m->pend_irq;

  m->map_stat.number = b.number;
  m->map_stat.seq = b.number & 0xFF;
  m->map_stat.records = b.map->count;
  m->map_stat.frame_words = b.cfg.frame_words;
  window_update(m);

  m->map_count++;
  m->builds++;
  m->any_build = 1;
  m->build_open = 1;
  m->open_map = b.number;
}

int rbl_dba_model_frame_start(void *handle, int build_running) {
  model_t *m = (model_t *)handle;

  if (!build_running) close_build(m);
  if (!m->init_done || !(m->ctrl & 1u)) return RBL_DBA_FS_IGNORED;

  if (build_running) {
    count_event(m, CNT_OVERRUNS, 1);
    m->irq_status |= 1u << IRQ_OVERRUN;
    return RBL_DBA_FS_OVERRUN;
  }
  if (m->map_count >= 2) {
    count_event(m, CNT_SKIPPED, 1);
    m->irq_status |= 1u << IRQ_SKIPPED;
    return RBL_DBA_FS_SKIPPED;
  }
  build_map(m);
  return RBL_DBA_FS_BUILT;
}

/* ------------------------------------------------------------------------ */
/* Map beats */

static int describe(char *text, size_t size, int header, int last, uint64_t data) {
  if (header) {
    return snprintf(text, size, "header seq %u count %u last %d%s", (unsigned)((data >> 10) & 0xFF),
                    (unsigned)(data & 0x3FF), last,
                    (data >> 18) ? " (nonzero upper bits)" : "");
  }
  return snprintf(text, size, "record alloc_id %u start %u size %u dbru %u ploamu %u fwi %u "
                  "profile %u last %d",
                  (unsigned)((data >> 35) & 0x3FFF), (unsigned)((data >> 19) & 0xFFFF),
                  (unsigned)((data >> 5) & 0x3FFF), (unsigned)((data >> 4) & 1),
                  (unsigned)((data >> 3) & 1), (unsigned)((data >> 2) & 1),
                  (unsigned)(data & 3), last);
}

int rbl_dba_model_check_beat(void *handle, int header, int last, const svBitVecVal *data) {
  model_t *m = (model_t *)handle;
  uint64_t seen = ((uint64_t)(data[1] & 0x1FFFFu) << 32) | data[0];
  map_t *map;
  uint64_t expected;
  int expected_header;
  int expected_last;
  int position;
  char expected_text[256];
  char seen_text[256];

  m->beats_checked++;
  if (m->map_count == 0) {
    describe(seen_text, sizeof(seen_text), header, last, seen);
    snprintf(m->message, sizeof(m->message), "beat with no map expected: seen %s", seen_text);
    return RBL_DBA_UNEXPECTED;
  }

  map = &m->maps[m->map_head];
  position = m->beat_pos;
  if (position == 0) {
    expected_header = 1;
    expected = ((uint64_t)(map->seq & 0xFF) << 10) | (uint64_t)(map->count & 0x3FF);
    expected_last = map->count == 0;
    if (m->build_open && map->number == m->open_map) close_build(m);
  } else {
    expected_header = 0;
    expected = map->records[position - 1];
    expected_last = position == map->count;
  }

  if (expected_last) {
    m->map_head = (m->map_head + 1) % 2;
    m->map_count--;
    m->beat_pos = 0;
  } else {
    m->beat_pos++;
  }

  if (expected == seen && expected_header == (header & 1) && expected_last == (last & 1)) {
    return RBL_DBA_MATCH;
  }
  describe(expected_text, sizeof(expected_text), expected_header, expected_last, expected);
  describe(seen_text, sizeof(seen_text), header & 1, last & 1, seen);
  if (position == 0) {
    snprintf(m->message, sizeof(m->message), "map %d (seq %d) header: expected %s, seen %s",
             map->number, map->seq, expected_text, seen_text);
  } else {
    snprintf(m->message, sizeof(m->message), "map %d (seq %d) record %d of %d: expected %s, seen %s",
             map->number, map->seq, position - 1, map->count, expected_text, seen_text);
  }
  return RBL_DBA_MISMATCH;
}

const char *rbl_dba_model_message(void *handle) { return ((model_t *)handle)->message; }

/* ------------------------------------------------------------------------ */
/* Statistics */

int rbl_dba_model_stat(void *handle, int what, int index) {
  model_t *m = (model_t *)handle;
  const map_stat_t *ms = &m->map_stat;
  int class_ok = index >= 1 && index <= NUM_CLASSES;
  int entry_ok = index >= 0 && index < m->num_alloc;
  const entry_stat_t *es = entry_ok ? &m->entry_stat[index] : NULL;
  const state_t *s = entry_ok ? &m->state[index] : NULL;
  const report_t *r = entry_ok ? &m->report[index] : NULL;

  switch (what) {
    case RBL_DBA_STAT_BUILDS: return m->builds;
    case RBL_DBA_STAT_MAP_SEQ: return ms->seq;
    case RBL_DBA_STAT_MAP_RECORDS: return ms->records;
    case RBL_DBA_STAT_MAP_FRAME_WORDS: return (int)ms->frame_words;
    case RBL_DBA_STAT_MAP_DIRECTED_WORDS: return (int)ms->directed_words;
    case RBL_DBA_STAT_MAP_DIRECTED_TAKEN: return ms->directed_taken;
    case RBL_DBA_STAT_MAP_FREE_PASS1: return (int)ms->free_pass1;
    case RBL_DBA_STAT_MAP_FREE_END: return (int)ms->free_end;
    case RBL_DBA_STAT_MAP_IDLE: return (int)ms->idle;
    case RBL_DBA_STAT_MAP_ELIGIBLE_LEFT: return ms->eligible_left;
    case RBL_DBA_STAT_MAP_SHORTFALL: return (int)ms->events[CNT_SHORTFALL];
    case RBL_DBA_STAT_MAP_RECORD_CUT: return (int)ms->events[CNT_RECORD_CUT];
    case RBL_DBA_STAT_MAP_ORDER_ERROR: return (int)ms->events[CNT_ORDER_ERROR];
    case RBL_DBA_STAT_MAP_DIRECTED_DROPPED: return ms->directed_dropped;
    case RBL_DBA_STAT_MAP_DROPPED_WORDS: return (int)ms->dropped_words;
    case RBL_DBA_STAT_MAP_IDLE_REASON: return (int)ms->idle_reason;
    case RBL_DBA_STAT_CLASS_WEIGHT: return class_ok ? (int)ms->class_weight[index] : 0;
    case RBL_DBA_STAT_CLASS_SHARE: return class_ok ? (int)ms->class_share[index] : 0;
    case RBL_DBA_STAT_CLASS_SURPLUS: return class_ok ? (int)ms->class_surplus[index] : 0;
    case RBL_DBA_STAT_CLASS_FREE: return class_ok ? (int)ms->class_free[index] : 0;
    case RBL_DBA_STAT_CLASS_RESERVE: return class_ok ? (int)ms->class_reserve[index] : 0;
    case RBL_DBA_STAT_CLASS_ELIGIBLE: return class_ok ? (int)ms->class_eligible[index] : 0;
    case RBL_DBA_STAT_CLASS_NEED: return class_ok ? (int)ms->class_need[index] : 0;
    case RBL_DBA_STAT_CLASS_RECORD_CUT: return class_ok ? (int)ms->class_record_cut[index] : 0;
    case RBL_DBA_STAT_CLASS_OVERHEAD: return class_ok ? (int)ms->class_overhead[index] : 0;
    case RBL_DBA_STAT_CLASS_FIRST: return class_ok ? ms->class_first[index] : -1;
    case RBL_DBA_STAT_CLASS_UNRECORDED: return class_ok ? (int)ms->class_unrecorded[index] : 0;
    case RBL_DBA_STAT_CLASS_POINT: return class_ok ? ms->class_point[index] : -1;
    case RBL_DBA_STAT_ENTRY_ACTIVE: return es ? es->active : 0;
    case RBL_DBA_STAT_ENTRY_DEMAND: return es ? (int)es->demand : 0;
    case RBL_DBA_STAT_ENTRY_FIXED_DUE: return es ? (int)es->fixed_due : 0;
    case RBL_DBA_STAT_ENTRY_ASSURED_DUE: return es ? (int)es->assured_due : 0;
    case RBL_DBA_STAT_ENTRY_FIXED: return es ? (int)es->fixed : 0;
    case RBL_DBA_STAT_ENTRY_ASSURED: return es ? (int)es->assured : 0;
    case RBL_DBA_STAT_ENTRY_SURPLUS: return es ? (int)es->surplus : 0;
    case RBL_DBA_STAT_ENTRY_PAYLOAD: return es ? (int)es->payload : 0;
    case RBL_DBA_STAT_ENTRY_DEMAND_LEFT: return es ? (int)es->demand_left : 0;
    case RBL_DBA_STAT_ENTRY_RECORD: return es ? es->record : 0;
    case RBL_DBA_STAT_ENTRY_DBRU: return es ? es->dbru : 0;
    case RBL_DBA_STAT_ENTRY_START: return es ? (int)es->start : 0;
    case RBL_DBA_STAT_ENTRY_SIZE: return es ? (int)es->size : 0;
    case RBL_DBA_STAT_ENTRY_SHORT: return es ? es->shortfall : 0;
    case RBL_DBA_STAT_ENTRY_ELIGIBLE_END: return es ? es->eligible_end : 0;
    case RBL_DBA_STAT_ENTRY_LOW_POWER: return es ? es->low_power : 0;
    case RBL_DBA_STAT_ENTRY_REPORTING: return es ? es->reporting : 0;
    case RBL_DBA_STAT_ENTRY_CLASS: return es ? es->surplus_class : 0;
    case RBL_DBA_STAT_ENTRY_WEIGHT: return es ? es->weight : 0;
    case RBL_DBA_STAT_ENTRY_ELIGIBLE_START: return es ? es->eligible_start : 0;
    case RBL_DBA_STAT_ENTRY_AC: return es ? (int)es->assured_credit : 0;
    case RBL_DBA_STAT_ENTRY_MC: return es ? (int)es->max_credit : 0;
    case RBL_DBA_STAT_ENTRY_OVER_GRANT: return es ? (int)es->over_grant : 0;
    case RBL_DBA_STAT_ENTRY_BLOCKED: return es ? es->blocked : 0;
    case RBL_DBA_STAT_ENTRY_SERVICE_DUE: return es ? es->service_due : 0;
    case RBL_DBA_STAT_G: return s ? (int)s->grant_count : 0;
    case RBL_DBA_STAT_AC: return s ? (int)s->assured_credit : 0;
    case RBL_DBA_STAT_MC: return s ? (int)s->max_credit : 0;
    case RBL_DBA_STAT_REM: return s ? (int)s->share_rem : 0;
    case RBL_DBA_STAT_REPORT_VALID: return r ? (int)r->valid : 0;
    case RBL_DBA_STAT_REPORT_OCC: return r ? (int)r->occupancy : 0;
    case RBL_DBA_STAT_REPORT_GREF: return r ? (int)r->grant_ref : 0;
    case RBL_DBA_STAT_ONU: {
      const onu_t *u;
      if (index < 0 || index >= m->num_onu) return 0;
      u = &m->onu[index];
      return u->enabled | (u->low_power << 1) | (u->fwi << 2) | (u->ploamu << 3) |
             (u->profile << 4);
    }
    case RBL_DBA_STAT_COUNTER: {
      uint64_t sum;
      if (index < 0 || index >= NUM_COUNTERS) return 0;
      sum = (uint64_t)m->counter[index] + m->pend_counter[index];
      return (int)(sum > 0xFFFFFFFFu ? 0xFFFFFFFFu : sum);
    }
    case RBL_DBA_STAT_IRQ_STATUS: return (int)(m->irq_status | m->pend_irq);
    case RBL_DBA_STAT_DIRECTED_QUEUED: return m->directed_count;
    case RBL_DBA_STAT_MAPS_UNREAD: return m->map_count;
    case RBL_DBA_STAT_WINDOW_MAPS: return m->window->count;
    case RBL_DBA_STAT_WINDOW_CLASS_SURPLUS:
      return class_ok ? (int)m->window->class_surplus_sum[index] : 0;
    case RBL_DBA_STAT_WINDOW_CLASS_FREE:
      return class_ok ? (int)m->window->class_free_sum[index] : 0;
    case RBL_DBA_STAT_WINDOW_ENTRY_SURPLUS:
      return entry_ok ? (int)m->window->entry_surplus_sum[index] : 0;
    case RBL_DBA_STAT_WINDOW_ENTRY_SATURATED:
      return entry_ok ? (int)m->window->entry_saturated_sum[index] : 0;
    default: return 0;
  }
}
