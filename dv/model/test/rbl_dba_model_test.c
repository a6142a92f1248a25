/* Standalone checks of the allocation engine model, without a simulator */
#include "../rbl_dba_model.c"

static int failures;

#define CHECK(cond, ...)                      \
  do {                                        \
    if (!(cond)) {                            \
      printf("FAIL %s:%d: ", __FILE__, __LINE__); \
      printf(__VA_ARGS__);                    \
      printf("\n");                           \
      failures++;                             \
    }                                         \
  } while (0)

/* Register and table helpers */
static void reg_write(void *m, int addr, unsigned data) { rbl_dba_model_apb_write(m, addr, data, 0xF); }

static unsigned reg_read(void *m, int addr) {
  unsigned data;
  int care;
  rbl_dba_model_apb_read(m, addr, &data, &care);
  return data;
}

static void config_write(void *m, int entry, unsigned w0, unsigned w1, unsigned w2, unsigned w3) {
  reg_write(m, ADDR_TBL_INDEX, (unsigned)entry);
  reg_write(m, ADDR_TBL_DATA0, w0);
  reg_write(m, ADDR_TBL_DATA0 + 4, w1);
  reg_write(m, ADDR_TBL_DATA0 + 8, w2);
  reg_write(m, ADDR_TBL_DATA0 + 12, w3);
  reg_write(m, ADDR_TBL_CMD, 0x01);
}

static unsigned cfg0(int alloc_id, int onu, int surplus, int reporting) {
  return (unsigned)alloc_id | ((unsigned)onu << 16) | ((unsigned)surplus << 24) |
         ((unsigned)reporting << 30) | (1u << 31);
}

static unsigned cfg1(int fixed, int interval, int dbru_period, int weight) {
  return (unsigned)fixed | ((unsigned)interval << 16) | ((unsigned)dbru_period << 20) |
         ((unsigned)weight << 24);
}

static void *fresh(int num_alloc, int num_onu, int map_records) {
  void *m = rbl_dba_model_new(num_alloc, num_onu, map_records, 0);
  rbl_dba_model_init_done(m);
  reg_write(m, ADDR_CTRL, 1);
  return m;
}

/* Read the oldest map through the beat check, returning its records */
static int read_map(void *handle, uint64_t *records, int *seq) {
  model_t *m = (model_t *)handle;
  map_t *map = &m->maps[m->map_head];
  int count = map->count;
  int position;
  svBitVecVal data[2];
  uint64_t header = ((uint64_t)(map->seq & 0xFF) << 10) | (uint64_t)count;
  data[0] = (svBitVecVal)header;
  data[1] = 0;
  *seq = map->seq;
  CHECK(rbl_dba_model_check_beat(m, 1, count == 0, data) == RBL_DBA_MATCH, "%s",
        rbl_dba_model_message(m));
  for (position = 0; position < count; position++) {
    uint64_t record = map->records[position];
    records[position] = record;
    data[0] = (svBitVecVal)(record & 0xFFFFFFFFu);
    data[1] = (svBitVecVal)(record >> 32);
    CHECK(rbl_dba_model_check_beat(m, 0, position == count - 1, data) == RBL_DBA_MATCH, "%s",
          rbl_dba_model_message(m));
  }
  return count;
}

#define R_ALLOC(r) ((int)(((r) >> 35) & 0x3FFF))
#define R_START(r) ((int)(((r) >> 19) & 0xFFFF))
#define R_SIZE(r) ((int)(((r) >> 5) & 0x3FFF))
#define R_DBRU(r) ((int)(((r) >> 4) & 1))
#define R_PLOAMU(r) ((int)(((r) >> 3) & 1))
#define R_FWI(r) ((int)(((r) >> 2) & 1))

/* Fixed words, then DBRu and an assured grant from a report */
static void test_fixed_and_report(void) {
  void *m = fresh(64, 16, 64);
  uint64_t records[600];
  int seq;
  int count;

  rbl_dba_model_onu_event(m, 0, ONU_ENABLE, 0);
  rbl_dba_model_onu_event(m, 1, ONU_ENABLE, 0);
  config_write(m, 0, cfg0(100, 0, 0, 0), cfg1(100, 0, 0, 0), 0, 0);
  config_write(m, 1, cfg0(101, 1, 0, 1), cfg1(0, 0, 1, 0), 1000, 5000);
  CHECK(reg_read(m, ADDR_TBL_CMD) == 0, "no error");

  /* map 0: fixed 100 at 64, DBRu of entry 1 after the second overhead */
  CHECK(rbl_dba_model_frame_start(m, 0) == RBL_DBA_FS_BUILT, "built");
  count = read_map(m, records, &seq);
  CHECK(count == 2 && seq == 0, "count %d", count);
  CHECK(R_ALLOC(records[0]) == 100 && R_START(records[0]) == 64 && R_SIZE(records[0]) == 100,
        "fixed record");
  CHECK(R_ALLOC(records[1]) == 101 && R_START(records[1]) == 228 && R_SIZE(records[1]) == 2 &&
            R_DBRU(records[1]),
        "dbru record start %d size %d", R_START(records[1]), R_SIZE(records[1]));

  /* map 1 built, then a report on map 0 is in the window (d = 2) */
  rbl_dba_model_frame_start(m, 0);
  read_map(m, records, &seq);
  rbl_dba_model_report(m, 1, 0, 3000);
  rbl_dba_model_report(m, 1, 1, 3000); /* d = 1, stale */
  rbl_dba_model_quiet(m);
  CHECK(reg_read(m, ADDR_COUNTER0 + 4 * CNT_REPORTS) == 1, "one report");
  CHECK(reg_read(m, ADDR_COUNTER0 + 4 * CNT_STALE) == 1, "one stale");
  CHECK(reg_read(m, ADDR_IRQ_STATUS) & (1u << IRQ_STALE), "stale cause");

  /* map 2: AC 3000 covers the demand 3000 */
  rbl_dba_model_frame_start(m, 0);
  count = read_map(m, records, &seq);
  CHECK(count == 2 && R_SIZE(records[1]) == 3002, "assured record size %d",
        R_SIZE(records[1]));
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_ENTRY_ASSURED, 1) == 3000, "ga");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_G, 1) == 3000, "G");

  /* map 3: the report is used up and cleared */
  rbl_dba_model_frame_start(m, 0);
  count = read_map(m, records, &seq);
  CHECK(R_SIZE(records[1]) == 2, "DBRu only");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_REPORT_VALID, 1) == 0, "report cleared");

  /* state read back: G 3000, AC back to one rate after the grant */
  rbl_dba_model_quiet(m);
  reg_write(m, ADDR_TBL_INDEX, 1);
  reg_write(m, ADDR_TBL_CMD, 0x10);
  CHECK(reg_read(m, ADDR_TBL_DATA0 + 12) == 3000, "state G %u", reg_read(m, ADDR_TBL_DATA0 + 12));
  CHECK((reg_read(m, ADDR_TBL_DATA0 + 8) >> 16) == 1000, "state AC %u",
        reg_read(m, ADDR_TBL_DATA0 + 8) >> 16);
  rbl_dba_model_free(m);
}

/* Surplus split by weight, one burst */
static void test_surplus(void) {
  void *m = fresh(64, 16, 64);
  uint64_t records[600];
  int seq;
  int count;

  reg_write(m, ADDR_FRAME_WORDS, 1000);
  reg_write(m, ADDR_OVERHEAD0, 0);
  rbl_dba_model_onu_event(m, 0, ONU_ENABLE, 0);
  config_write(m, 0, cfg0(10, 0, 2, 0), cfg1(0, 0, 0, 1), 0xFFFF0000u, 0xFFFF0000u);
  config_write(m, 1, cfg0(11, 0, 2, 0), cfg1(0, 0, 0, 3), 0xFFFF0000u, 0xFFFF0000u);
  rbl_dba_model_frame_start(m, 0);
  count = read_map(m, records, &seq);
  CHECK(count == 2, "count %d", count);
  CHECK(R_START(records[0]) == 0 && R_SIZE(records[0]) == 250, "share 1/4: %d",
        R_SIZE(records[0]));
  CHECK(R_START(records[1]) == 250 && R_SIZE(records[1]) == 750, "share 3/4: %d",
        R_SIZE(records[1]));
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_IDLE, 0) == 0, "no idle word");

  /* weights 1 and 2 over 1000 words: 333 and 666 with rem, then fill */
  config_write(m, 1, cfg0(11, 0, 2, 0), cfg1(0, 0, 0, 2), 0xFFFF0000u, 0xFFFF0000u);
  rbl_dba_model_frame_start(m, 0);
  count = read_map(m, records, &seq);
  CHECK(count == 2 && R_SIZE(records[0]) + R_SIZE(records[1]) == 1000, "fill to the frame");
  rbl_dba_model_free(m);
}

/* Shares above the record size go round again to the entries with room */
static void test_capped_share(void) {
  void *m = fresh(64, 16, 64);
  uint64_t records[600];
  int seq;
  int count;
  int entry;
  static const int weights[4] = {14, 1, 233, 169};

  reg_write(m, ADDR_FRAME_WORDS, 40000);
  for (entry = 0; entry < 4; entry++) {
    rbl_dba_model_onu_event(m, entry, ONU_ENABLE, 0);
    config_write(m, entry, cfg0(40 + entry, entry, 2, 0), cfg1(0, 0, 0, weights[entry]), 0xFFFF0000u,
                 0xFFFF0000u);
  }

  /* Round 1 shares 39,744 words by 417: 1334, 95, 16383 (of 22,207) and
     16107. Round 2 shares 5,825 by 184: 443, 31 and 276 (of 5,350), which
     fills the weight-169 record. Round 3 shares 5,075 by 15: 4737, and the
     338 words left of the 339 wanted, so capacity held the weight-1 entry
     and its remainder is 2^16 - 1. */
  rbl_dba_model_frame_start(m, 0);
  CHECK((unsigned)rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_SHARE, 2) == 6246193u, "first share %d",
        rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_SHARE, 2));
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_REM, 0) == 13362 &&
            rbl_dba_model_stat(m, RBL_DBA_STAT_REM, 1) == 65535 &&
            rbl_dba_model_stat(m, RBL_DBA_STAT_REM, 2) == 5017 &&
            rbl_dba_model_stat(m, RBL_DBA_STAT_REM, 3) == 27162,
        "remainders");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_IDLE, 0) == 0, "no idle word");
  count = read_map(m, records, &seq);
  CHECK(count == 4, "count %d", count);
  CHECK(R_START(records[0]) == 64 && R_SIZE(records[0]) == 6514, "weight 14: %d %d",
        R_START(records[0]), R_SIZE(records[0]));
  CHECK(R_START(records[1]) == 6642 && R_SIZE(records[1]) == 464, "weight 1: %d %d",
        R_START(records[1]), R_SIZE(records[1]));
  CHECK(R_START(records[2]) == 7170 && R_SIZE(records[2]) == 16383, "weight 233: %d %d",
        R_START(records[2]), R_SIZE(records[2]));
  CHECK(R_START(records[3]) == 23617 && R_SIZE(records[3]) == 16383, "weight 169: %d %d",
        R_START(records[3]), R_SIZE(records[3]));
  rbl_dba_model_free(m);
}

/* A fourth round follows the third, which filled a record, so the weight-3
   and weight-1 entries split what the full records leave 3 to 1. The start
   point steps through the five entries whatever the table size, so every
   build gives the same totals over 256 maps. They were worked by
   surplus_calc.py (scenario later_rounds). */
static void test_later_rounds(int num_alloc, long total3, long total4) {
  void *m = fresh(num_alloc, 16, 64);
  uint64_t records[600];
  int seq;
  int count;
  int frame;
  int entry;
  long total[5] = {0, 0, 0, 0, 0};
  static const int weights[5] = {255, 60, 14, 3, 1};

  reg_write(m, ADDR_FRAME_WORDS, 65535);
  for (entry = 0; entry < 5; entry++) {
    rbl_dba_model_onu_event(m, entry, ONU_ENABLE, 0);
    config_write(m, entry, cfg0(50 + entry, entry, 3, 0), cfg1(0, 0, 0, weights[entry]),
                 0xFFFF0000u, 0xFFFF0000u);
  }

  for (frame = 0; frame < 256; frame++) {
    rbl_dba_model_frame_start(m, 0);
    count = read_map(m, records, &seq);
    CHECK(count == 5, "map %d: count %d", frame, count);
    if (count != 5) break;
    for (entry = 0; entry < 5; entry++) total[entry] += R_SIZE(records[entry]);
    CHECK(R_SIZE(records[0]) == 16383 && R_SIZE(records[1]) == 16383 &&
              R_SIZE(records[2]) == 16383,
          "map %d: capped entries %d %d %d", frame, R_SIZE(records[0]), R_SIZE(records[1]),
          R_SIZE(records[2]));
    CHECK(R_SIZE(records[3]) + R_SIZE(records[4]) == 65535 - 5 * 64 - 3 * 16383,
          "map %d: weights 3 and 1 share %d", frame, R_SIZE(records[3]) + R_SIZE(records[4]));
    CHECK(abs(R_SIZE(records[3]) - 3 * R_SIZE(records[4])) <= 2, "map %d: %d and %d", frame,
          R_SIZE(records[3]), R_SIZE(records[4]));
    CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_IDLE, 0) == 0, "map %d: idle words", frame);
    /* map 0 starts with no remainders, as the worked example does */
    if (frame == 0) {
      CHECK(R_SIZE(records[3]) == 12050 && R_SIZE(records[4]) == 4016, "map 0: %d and %d",
            R_SIZE(records[3]), R_SIZE(records[4]));
    }
  }
  CHECK(labs(total[3] - 3 * total[4]) <= 2 * 256, "weights 3 and 1 over 256 maps: %ld and %ld",
        total[3], total[4]);
  CHECK(total[3] == total3 && total[4] == total4, "totals %ld and %ld, expected %ld and %ld",
        total[3], total[4], total3, total4);
  rbl_dba_model_free(m);
}

/* Credit caps C, D, E and F in turn, and a fourth round splits the rest
   between A and B, which a fill pass in list order would give to A. Table
   order is A to F, and the sizes were worked by surplus_calc.py (scenario
   credit_capped). */
static void test_credit_capped(void) {
  void *m = fresh(64, 16, 64);
  uint64_t records[600];
  int seq;
  int count;
  int frame;
  int entry;
  long total[6] = {0, 0, 0, 0, 0, 0};
  static const int weights[6] = {1, 1, 255, 128, 64, 32};
  static const unsigned credit[6] = {0xFFFF, 0xFFFF, 6000, 12000, 14000, 16000};
  static const int map0[6] = {8576, 8575, 6000, 12000, 14000, 16000};
  static const long totals[6] = {2195342, 2195314, 1536000, 3072000, 3584000, 4096000};

  reg_write(m, ADDR_FRAME_WORDS, 65535);
  for (entry = 0; entry < 6; entry++) {
    rbl_dba_model_onu_event(m, entry, ONU_ENABLE, 0);
    config_write(m, entry, cfg0(70 + entry, entry, 3, 0), cfg1(0, 0, 0, weights[entry]),
                 credit[entry] << 16, credit[entry] << 16);
  }

  for (frame = 0; frame < 256; frame++) {
    rbl_dba_model_frame_start(m, 0);
    count = read_map(m, records, &seq);
    CHECK(count == 6, "map %d: count %d", frame, count);
    if (count != 6) break;
    for (entry = 0; entry < 6; entry++) {
      total[entry] += R_SIZE(records[entry]);
      if (frame == 0) {
        CHECK(R_SIZE(records[entry]) == map0[entry], "map 0 entry %d: %d, expected %d", entry,
              R_SIZE(records[entry]), map0[entry]);
      }
    }
    CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_IDLE, 0) == 0, "map %d: idle words", frame);
  }
  for (entry = 0; entry < 6; entry++) {
    CHECK(total[entry] == totals[entry], "entry %d over 256 maps: %ld, expected %ld", entry,
          total[entry], totals[entry]);
  }
  rbl_dba_model_free(m);
}

/* The non-assured class caps an entry in each of rounds 1 to 7 and so spends
   the four rounds after a third that the build has. Best effort 0 caps one in
   its third round but gets no fourth, and its fill pass gives what is left to
   whichever of the weight-3 and weight-1 entries the hold point lists first.
   With a count per class the two would end near 549 and 183. Sizes were
   worked by surplus_calc.py (scenario rounds_in_build). */
static void test_rounds_in_build(void) {
  void *m = fresh(64, 16, 64);
  uint64_t records[600];
  int seq;
  int count;
  int frame;
  int entry;
  long total[2] = {0, 0};
  static const int classes[12] = {1, 1, 1, 1, 1, 1, 1, 2, 2, 2, 2, 2};
  static const int weights[12] = {255, 100, 40, 16, 6, 2, 1, 255, 64, 16, 3, 1};
  static const unsigned credit[12] = {3000, 13400, 12100, 8600, 5300,  2900,
                                      2500, 100,   300,   300,  65535, 65535};
  static const int map0[12] = {3000, 13400, 12100, 8600, 5300, 2900, 2500, 100, 300, 300, 681, 51};

  reg_write(m, ADDR_FRAME_WORDS, 50000);
  for (entry = 0; entry < 12; entry++) {
    rbl_dba_model_onu_event(m, entry, ONU_ENABLE, 0);
    config_write(m, entry, cfg0(80 + entry, entry, classes[entry], 0),
                 cfg1(0, 0, 0, weights[entry]), credit[entry] << 16, credit[entry] << 16);
  }

  for (frame = 0; frame < 256; frame++) {
    rbl_dba_model_frame_start(m, 0);
    count = read_map(m, records, &seq);
    CHECK(count == 12, "map %d: count %d", frame, count);
    if (count != 12) break;
    for (entry = 0; entry < 12; entry++) {
      if (frame == 0) {
        CHECK(R_SIZE(records[entry]) == map0[entry], "map 0 entry %d: %d, expected %d", entry,
              R_SIZE(records[entry]), map0[entry]);
      } else if (entry < 10) {
        CHECK(R_SIZE(records[entry]) == map0[entry], "map %d entry %d: %d", frame, entry,
              R_SIZE(records[entry]));
      }
    }
    total[0] += R_SIZE(records[10]);
    total[1] += R_SIZE(records[11]);
    CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_IDLE, 0) == 0, "map %d: idle words", frame);
  }
  CHECK(total[0] == 147377 && total[1] == 40015, "weights 3 and 1 over 256 maps: %ld and %ld",
        total[0], total[1]);
  rbl_dba_model_free(m);
}

/* A second burst of one ONU is dropped */
static void test_order_error(void) {
  void *m = fresh(64, 16, 64);
  uint64_t records[600];
  int seq;
  int count;

  rbl_dba_model_onu_event(m, 0, ONU_ENABLE, 0);
  rbl_dba_model_onu_event(m, 1, ONU_ENABLE, 0);
  config_write(m, 0, cfg0(1, 0, 0, 0), cfg1(10, 0, 0, 0), 0, 0);
  config_write(m, 1, cfg0(2, 1, 0, 0), cfg1(10, 0, 0, 0), 0, 0);
  config_write(m, 2, cfg0(3, 0, 0, 0), cfg1(10, 0, 0, 0), 0, 0);
  config_write(m, 3, cfg0(4, 1, 0, 0), cfg1(10, 0, 0, 0), 0, 0);
  rbl_dba_model_frame_start(m, 0);
  count = read_map(m, records, &seq);
  CHECK(count == 3, "count %d", count);
  CHECK(R_ALLOC(records[2]) == 4 && R_START(records[2]) == 64 + 10 + 64 + 10, "B continues");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_ORDER_ERROR, 0) == 1, "one order error");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_G, 2) == 0, "dropped G kept");
  rbl_dba_model_quiet(m);
  CHECK(reg_read(m, ADDR_COUNTER0 + 4 * CNT_ORDER_ERROR) == 1, "counter");
  rbl_dba_model_free(m);
}

/* Record limit, directed requests and the skipped map */
static void test_limits(void) {
  void *m = fresh(128, 16, 64);
  uint64_t records[600];
  int seq;
  int count;
  int entry;
  unsigned data;
  int care;

  reg_write(m, ADDR_OVERHEAD0 + 4, 10);
  rbl_dba_model_onu_event(m, 0, ONU_ENABLE, 0);
  for (entry = 0; entry < 128; entry++) {
    config_write(m, entry, cfg0(entry, 0, 0, 0), cfg1(1, 0, 0, 0), 0, 0);
  }
  CHECK(rbl_dba_model_directed(m, 1, 0, 100, 0, 0, 0, 0) == 0, "quiet");
  CHECK(rbl_dba_model_directed(m, 0, 500, 20000, 1, 1, 0, 1) == 0, "alloc");
  CHECK(rbl_dba_model_directed(m, 1, 0, 30000, 0, 0, 0, 0) == 0, "does not fit");
  rbl_dba_model_frame_start(m, 0);
  count = read_map(m, records, &seq);
  CHECK(count == 64, "count %d", count);
  CHECK(R_ALLOC(records[0]) == 500 && R_START(records[0]) == 100 + 10 + 12 &&
            R_SIZE(records[0]) == 16383 && R_DBRU(records[0]) && R_PLOAMU(records[0]),
        "directed record start %d", R_START(records[0]));
  CHECK(R_START(records[1]) == 100 + 10 + 12 + 16383 + 64, "first entry after directed: %d",
        R_START(records[1]));
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_RECORD_CUT, 0) == 65, "cuts %d",
        rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_RECORD_CUT, 0));
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_SHORTFALL, 0) == 0, "no shortfall");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_DIRECTED_QUEUED, 0) == 1, "one left");

  /* two unread maps, the third frame start is skipped */
  CHECK(rbl_dba_model_frame_start(m, 0) == RBL_DBA_FS_BUILT, "first");
  CHECK(rbl_dba_model_frame_start(m, 1) == RBL_DBA_FS_OVERRUN, "overrun");
  CHECK(rbl_dba_model_frame_start(m, 0) == RBL_DBA_FS_BUILT, "second");
  CHECK(rbl_dba_model_frame_start(m, 0) == RBL_DBA_FS_SKIPPED, "skipped");
  rbl_dba_model_apb_read(m, ADDR_COUNTER0 + 4 * CNT_SKIPPED, &data, &care);
  CHECK(data == 1 && care == -1, "skipped counter");
  read_map(m, records, &seq);
  CHECK(seq == 1, "oldest first");
  CHECK(rbl_dba_model_frame_start(m, 0) == RBL_DBA_FS_BUILT, "buffer free again");

  /* refused config write */
  reg_write(m, ADDR_TBL_INDEX, 3);
  reg_write(m, ADDR_TBL_DATA0 + 4, cfg1(16382, 0, 0, 0));
  reg_write(m, ADDR_TBL_CMD, 0x01);
  rbl_dba_model_quiet(m);
  CHECK(reg_read(m, ADDR_TBL_CMD) == (1u << 30), "error bit");
  CHECK(reg_read(m, ADDR_IRQ_STATUS) & (1u << IRQ_TABLE_ERROR), "table error cause");
  rbl_dba_model_free(m);
}

/* PLOAMu, FWI and low power */
static void test_onu_flags(void) {
  void *m = fresh(64, 16, 64);
  uint64_t records[600];
  int seq;
  int count;

  rbl_dba_model_onu_event(m, 0, ONU_ENABLE, 0);
  rbl_dba_model_onu_event(m, 0, ONU_PLOAMU, 0);
  rbl_dba_model_onu_event(m, 0, ONU_FWI_ON, 0);
  rbl_dba_model_onu_event(m, 1, ONU_ENABLE, 0);
  rbl_dba_model_onu_event(m, 1, ONU_SET_PROFILE, 2);
  rbl_dba_model_onu_event(m, 1, ONU_FWI_ON, 0);
  rbl_dba_model_onu_event(m, 2, ONU_ENABLE, 0);
  rbl_dba_model_onu_event(m, 2, ONU_LOW_POWER_IN, 0);
  rbl_dba_model_onu_event(m, 99, ONU_ENABLE, 0);
  reg_write(m, ADDR_OVERHEAD0 + 8, 30);
  config_write(m, 0, cfg0(1, 0, 0, 0), cfg1(50, 0, 0, 0), 0, 0);
  config_write(m, 1, cfg0(2, 1, 0, 1), cfg1(0, 0, 0, 0), 0, 0);
  config_write(m, 2, cfg0(3, 2, 1, 0), cfg1(40, 0, 1, 9), 0xFFFF0000u, 0xFFFF0000u);

  rbl_dba_model_frame_start(m, 0);
  count = read_map(m, records, &seq);
  CHECK(count == 3, "count %d", count);
  CHECK(R_START(records[0]) == 76 && R_SIZE(records[0]) == 50 && R_PLOAMU(records[0]) &&
            R_FWI(records[0]),
        "PLOAMu record start %d", R_START(records[0]));
  CHECK(R_START(records[1]) == 126 + 30 && R_SIZE(records[1]) == 0 && R_FWI(records[1]) &&
            (records[1] & 3) == 2,
        "FWI-only record");
  CHECK(R_SIZE(records[2]) == 2 && R_DBRU(records[2]), "low power gets DBRu only");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_SHORTFALL, 0) == 0, "no shortfall in low power");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_WEIGHT, 1) == 0, "low power not eligible");

  rbl_dba_model_frame_start(m, 0);
  count = read_map(m, records, &seq);
  CHECK(R_START(records[0]) == 64 && !R_PLOAMU(records[0]) && R_FWI(records[0]),
        "PLOAMu cleared");
  rbl_dba_model_free(m);
}

/* Grant counters across their wrap */
static void test_wrap(void) {
  void *m = rbl_dba_model_new(64, 16, 64, 100);
  uint64_t records[600];
  int seq;
  int frame;

  rbl_dba_model_init_done(m);
  reg_write(m, ADDR_CTRL, 1);
  rbl_dba_model_onu_event(m, 0, ONU_ENABLE, 0);
  config_write(m, 0, cfg0(1, 0, 0, 1), cfg1(0, 0, 1, 0), 60000, 60000);
  for (frame = 0; frame < 2; frame++) {
    rbl_dba_model_frame_start(m, 0);
    read_map(m, records, &seq);
  }
  rbl_dba_model_report(m, 0, 0, 500);
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_REPORT_GREF, 0) == 0xFFFFFF - 99, "Gref");
  rbl_dba_model_frame_start(m, 0);
  read_map(m, records, &seq);
  CHECK(R_SIZE(records[0]) == 502, "grant across the wrap %d", R_SIZE(records[0]));
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_G, 0) == 400, "G wrapped");
  rbl_dba_model_frame_start(m, 0);
  read_map(m, records, &seq);
  CHECK(R_SIZE(records[0]) == 2, "report used up");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_REPORT_VALID, 0) == 0, "cleared");
  rbl_dba_model_free(m);
}

/* Don't-care fields while a build or a command is in flight */
static void test_in_flight(void) {
  void *m = fresh(64, 16, 64);
  uint64_t records[600];
  int seq;
  unsigned data;
  int care;

  rbl_dba_model_onu_event(m, 0, ONU_ENABLE, 0);
  config_write(m, 0, cfg0(1, 0, 0, 0), cfg1(50, 0, 0, 0), 0, 0);
  rbl_dba_model_frame_start(m, 0);
  rbl_dba_model_apb_read(m, ADDR_COUNTER0, &data, &care);
  CHECK(care == 0, "maps counter open during the build");
  rbl_dba_model_apb_read(m, ADDR_STATUS, &data, &care);
  CHECK((unsigned)care == ~0xFF06u && data == 1, "status during the build");

  /* a config write waits for the build, and a counter clear meets it */
  config_write(m, 0, cfg0(1, 0, 0, 0), cfg1(70, 0, 0, 0), 0, 0);
  reg_write(m, ADDR_COUNTER0, 0);
  rbl_dba_model_apb_read(m, ADDR_TBL_CMD, &data, &care);
  CHECK(((unsigned)care & (3u << 30)) == 0, "busy and error open");
  read_map(m, records, &seq);
  rbl_dba_model_apb_read(m, ADDR_STATUS, &data, &care);
  CHECK(care == -1 && data == 5, "status after the header 0x%x", data);
  rbl_dba_model_apb_read(m, ADDR_COUNTER0, &data, &care);
  CHECK(care == 0, "cleared while in flight");
  rbl_dba_model_command_done(m);
  reg_write(m, ADDR_COUNTER0, 0);
  rbl_dba_model_apb_read(m, ADDR_COUNTER0, &data, &care);
  CHECK(care == -1 && data == 0, "settled clear");
  rbl_dba_model_frame_start(m, 0);
  read_map(m, records, &seq);
  CHECK(R_SIZE(records[0]) == 70, "new config used %d", R_SIZE(records[0]));
  rbl_dba_model_apb_read(m, ADDR_COUNTER0, &data, &care);
  CHECK(care == -1 && data == 1, "counts again");
  CHECK(rbl_dba_model_apb_read(m, 0x0A4, &data, &care) == 0 && data == 0 && care == -1,
        "directed dropped counter");
  CHECK(rbl_dba_model_apb_read(m, 0x0A8, &data, &care) == 1, "unmapped");
  rbl_dba_model_free(m);
}

/* Read a table entry through a read command */
static void table_read(void *m, int table, int index, unsigned words[4]) {
  int word;
  reg_write(m, ADDR_TBL_INDEX, (unsigned)index);
  reg_write(m, ADDR_TBL_CMD, (unsigned)table << 4);
  for (word = 0; word < 4; word++) words[word] = reg_read(m, ADDR_TBL_DATA0 + 4 * word);
}

/* Surplus share after the burst reserve of each class */
static void test_burst_reserve(void) {
  void *m = fresh(64, 16, 64);
  uint64_t records[600];
  int seq;
  int count;
  int entry;

  /* ONU 0 twice, ONU 1 and ONU 2, which has a fixed record from pass 1 */
  reg_write(m, ADDR_FRAME_WORDS, 1000);
  reg_write(m, ADDR_OVERHEAD0, 40);
  rbl_dba_model_onu_event(m, 0, ONU_ENABLE, 0);
  rbl_dba_model_onu_event(m, 1, ONU_ENABLE, 0);
  rbl_dba_model_onu_event(m, 2, ONU_ENABLE, 0);
  config_write(m, 0, cfg0(10, 0, 1, 0), cfg1(0, 0, 0, 1), 0xFFFF0000u, 0xFFFF0000u);
  config_write(m, 1, cfg0(11, 0, 1, 0), cfg1(0, 0, 0, 1), 0xFFFF0000u, 0xFFFF0000u);
  config_write(m, 2, cfg0(12, 1, 1, 0), cfg1(0, 0, 0, 2), 0xFFFF0000u, 0xFFFF0000u);
  config_write(m, 3, cfg0(13, 2, 1, 0), cfg1(100, 0, 0, 4), 0xFFFF0000u, 0xFFFF0000u);

  /* free 860, reserve 80, share = 780 * 2^16 / 8; shares 97, 97, 195, 390.
     The word left is shared by 8 twice (2^13 each), and only entry 3's
     remainder reaches a word, in the third round. */
  rbl_dba_model_frame_start(m, 0);
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_FREE_PASS1, 0) == 860, "free after pass 1");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_WEIGHT, 1) == 8, "weight sum");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_RESERVE, 1) == 80, "reserve %d",
        rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_RESERVE, 1));
  CHECK((unsigned)rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_SHARE, 1) == 780u * 8192u, "share");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_ELIGIBLE, 1) == 4, "eligible");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_NEED, 1) == 4 * 41, "need");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_OVERHEAD, 1) == 80, "burst words");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_REM, 0) == 49152 &&
            rbl_dba_model_stat(m, RBL_DBA_STAT_REM, 2) == 32768 &&
            rbl_dba_model_stat(m, RBL_DBA_STAT_REM, 3) == 0,
        "remainders");
  count = read_map(m, records, &seq);
  CHECK(count == 4, "count %d", count);
  CHECK(R_START(records[0]) == 40 && R_SIZE(records[0]) == 97, "entry 0: %d %d",
        R_START(records[0]), R_SIZE(records[0]));
  CHECK(R_START(records[1]) == 137 && R_SIZE(records[1]) == 97, "entry 1: %d %d",
        R_START(records[1]), R_SIZE(records[1]));
  CHECK(R_START(records[2]) == 274 && R_SIZE(records[2]) == 195, "entry 2: %d %d",
        R_START(records[2]), R_SIZE(records[2]));
  CHECK(R_START(records[3]) == 509 && R_SIZE(records[3]) == 491, "entry 3: %d %d",
        R_START(records[3]), R_SIZE(records[3]));
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_IDLE, 0) == 0, "no idle word");
  rbl_dba_model_free(m);

  /* PLOAMu words in the reserve, one burst per ONU and class, and a reserve
     above free: share 0 and every burst cost leaves no word */
  m = fresh(64, 16, 64);
  reg_write(m, ADDR_FRAME_WORDS, 1000);
  reg_write(m, ADDR_OVERHEAD0, 40);
  reg_write(m, ADDR_OVERHEAD0 + 4, 30);
  rbl_dba_model_onu_event(m, 0, ONU_ENABLE, 0);
  rbl_dba_model_onu_event(m, 0, ONU_SET_PROFILE, 1);
  rbl_dba_model_onu_event(m, 0, ONU_PLOAMU, 0);
  rbl_dba_model_onu_event(m, 1, ONU_ENABLE, 0);
  config_write(m, 0, cfg0(20, 0, 1, 0), cfg1(0, 0, 0, 1), 0xFFFF0000u, 0xFFFF0000u);
  config_write(m, 1, cfg0(21, 1, 1, 0), cfg1(0, 0, 0, 1), 0xFFFF0000u, 0xFFFF0000u);
  config_write(m, 2, cfg0(22, 0, 1, 0), cfg1(0, 0, 0, 5), 0xFFFF0000u, 0xFFFF0000u);
  config_write(m, 3, cfg0(23, 1, 2, 0), cfg1(0, 0, 0, 7), 0xFFFF0000u, 0xFFFF0000u);
  rbl_dba_model_directed(m, 1, 0, 960, 0, 0, 0, 0);
  rbl_dba_model_frame_start(m, 0);
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_FREE_PASS1, 0) == 40, "PLOAMu record refused");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_RESERVE, 1) == 30 + 12 + 40, "reserve class 1 %d",
        rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_RESERVE, 1));
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_RESERVE, 2) == 40, "reserve class 2");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_SHARE, 1) == 0, "share 0");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_IDLE, 0) == 40, "idle");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_ENTRY_BLOCKED, 0) == RBL_DBA_BLOCKED_OVERHEAD &&
            rbl_dba_model_stat(m, RBL_DBA_STAT_ENTRY_BLOCKED, 1) == RBL_DBA_BLOCKED_OVERHEAD &&
            rbl_dba_model_stat(m, RBL_DBA_STAT_ENTRY_BLOCKED, 3) == RBL_DBA_BLOCKED_OVERHEAD,
        "blocked by the burst overhead");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_IDLE_REASON, 0) == RBL_DBA_IDLE_OVERHEAD,
        "idle reason");
  count = read_map(m, records, &seq);
  CHECK(count == 0, "empty map");
  rbl_dba_model_free(m);

  /* 64 fixed records of ONU 0 fill the map and leave 100 words. Entry 64 of
     ONU 1 wants the 36 words over its reserve, is cut in round 1 and leaves
     the list, so no later round or fill pass visits it and the 100 words stay
     idle. Capacity did not hold it, so it keeps q mod 2^16. */
  m = fresh(128, 16, 64);
  reg_write(m, ADDR_FRAME_WORDS, 64 + 64 + 100);
  rbl_dba_model_onu_event(m, 0, ONU_ENABLE, 0);
  rbl_dba_model_onu_event(m, 1, ONU_ENABLE, 0);
  for (entry = 0; entry < 64; entry++) {
    config_write(m, entry, cfg0(entry + 1, 0, 0, 0), cfg1(1, 0, 0, 0), 0, 0);
  }
  config_write(m, 64, cfg0(65, 1, 1, 0), cfg1(0, 0, 0, 1), 0xFFFF0000u, 0xFFFF0000u);
  rbl_dba_model_frame_start(m, 0);
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_RESERVE, 1) == 64, "reserve of ONU 1");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_SHARE, 1) == 36 << 16, "share %d",
        rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_SHARE, 1));
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_RECORD_CUT, 1) == 1, "cuts %d",
        rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_RECORD_CUT, 1));
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_REM, 64) == 0, "remainder after a cut %d",
        rbl_dba_model_stat(m, RBL_DBA_STAT_REM, 64));
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_IDLE, 0) == 100 &&
            rbl_dba_model_stat(m, RBL_DBA_STAT_ENTRY_BLOCKED, 64) == RBL_DBA_BLOCKED_RECORDS,
        "idle %d, blocked %d", rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_IDLE, 0),
        rbl_dba_model_stat(m, RBL_DBA_STAT_ENTRY_BLOCKED, 64));
  count = read_map(m, records, &seq);
  CHECK(count == 64, "count %d", count);
  rbl_dba_model_free(m);
}

/* Directed PLOAMu words, requests that never fit and the new counter */
static void test_directed(void) {
  void *m = fresh(64, 16, 64);
  uint64_t records[600];
  int seq;
  int count;
  unsigned data;
  int care;

  reg_write(m, ADDR_FRAME_WORDS, 1000);
  reg_write(m, ADDR_OVERHEAD0 + 8, 20);
  reg_write(m, ADDR_IRQ_ENABLE, 0xFF);
  rbl_dba_model_directed(m, 0, 1, 100, 0, 1, 0, 2);
  rbl_dba_model_directed(m, 1, 0, 1200, 0, 0, 0, 0);
  rbl_dba_model_directed(m, 0, 3, 20000, 0, 0, 0, 2);
  rbl_dba_model_directed(m, 0, 4, 50, 1, 0, 1, 2);
  rbl_dba_model_directed(m, 1, 0, 900, 0, 0, 0, 0);
  rbl_dba_model_directed(m, 0, 6, 2000, 0, 1, 0, 2);

  /* 132 words with PLOAMu, two dropped, 70 words, then the window stops */
  rbl_dba_model_frame_start(m, 0);
  count = read_map(m, records, &seq);
  CHECK(count == 2, "count %d", count);
  CHECK(R_ALLOC(records[0]) == 1 && R_START(records[0]) == 32 && R_SIZE(records[0]) == 100 &&
            R_PLOAMU(records[0]),
        "PLOAMu words before the record: start %d", R_START(records[0]));
  CHECK(R_ALLOC(records[1]) == 4 && R_START(records[1]) == 152 && R_SIZE(records[1]) == 50 &&
            R_DBRU(records[1]) && R_FWI(records[1]) && !R_PLOAMU(records[1]),
        "second allocation start %d", R_START(records[1]));
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_DIRECTED_WORDS, 0) == 202, "cursor");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_DIRECTED_TAKEN, 0) == 2, "taken");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_DIRECTED_DROPPED, 0) == 2, "dropped");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_DIRECTED_QUEUED, 0) == 2,
        "window and the one behind it wait");
  rbl_dba_model_quiet(m);
  CHECK(reg_read(m, ADDR_COUNTER0 + 4 * CNT_DIRECTED) == 2, "directed counter");
  rbl_dba_model_apb_read(m, 0x0A4, &data, &care);
  CHECK(data == 2 && care == -1, "dropped counter %u", data);
  CHECK(reg_read(m, ADDR_IRQ_STATUS) == (1u << IRQ_MAP), "no cause for a drop");

  /* the window fits a frame of 950 words, then the 2,032-word request drops */
  reg_write(m, ADDR_FRAME_WORDS, 950);
  rbl_dba_model_frame_start(m, 0);
  count = read_map(m, records, &seq);
  CHECK(count == 0, "window only");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_DIRECTED_WORDS, 0) == 900, "window taken");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_DIRECTED_DROPPED, 0) == 1, "dropped behind it");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_DIRECTED_QUEUED, 0) == 0, "queue empty");

  /* a cost of exactly FRAME_WORDS is placed */
  rbl_dba_model_directed(m, 0, 7, 918, 0, 1, 0, 2);
  rbl_dba_model_directed(m, 1, 0, 0, 0, 0, 0, 0);
  rbl_dba_model_frame_start(m, 0);
  count = read_map(m, records, &seq);
  CHECK(count == 1 && R_START(records[0]) == 32 && R_SIZE(records[0]) == 918, "exact fit");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_DIRECTED_TAKEN, 0) == 2 &&
            rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_DIRECTED_DROPPED, 0) == 0,
        "empty window after a full frame");
  rbl_dba_model_quiet(m);
  CHECK(reg_read(m, ADDR_COUNTER0 + 4 * CNT_DIRECTED_DROPPED) == 3, "dropped counter");
  CHECK(reg_read(m, ADDR_COUNTER0 + 4 * CNT_DIRECTED) == 5, "directed counter");
  reg_write(m, ADDR_COUNTER0 + 4 * CNT_DIRECTED_DROPPED, 0);
  CHECK(reg_read(m, ADDR_COUNTER0 + 4 * CNT_DIRECTED_DROPPED) == 0, "cleared");
  rbl_dba_model_free(m);
}

/* A config write that moves an entry clears its report and snapshots */
static void test_config_move(void) {
  void *m = rbl_dba_model_new(64, 16, 64, 100);
  uint64_t records[600];
  unsigned words[4];
  unsigned data;
  int care;
  int seq;
  int slot;
  int frame;
  int nonzero = 0;

  rbl_dba_model_init_done(m);
  reg_write(m, ADDR_CTRL, 1);
  rbl_dba_model_onu_event(m, 1, ONU_ENABLE, 0);
  rbl_dba_model_onu_event(m, 2, ONU_ENABLE, 0);
  config_write(m, 1, cfg0(101, 1, 0, 1), cfg1(0, 0, 1, 0), 0, 0);
  config_write(m, 2, cfg0(102, 1, 0, 1), cfg1(0, 0, 1, 0), 0, 0);
  rbl_dba_model_command_done(m);
  for (frame = 0; frame < 3; frame++) {
    rbl_dba_model_frame_start(m, 0);
    read_map(m, records, &seq);
  }
  rbl_dba_model_report(m, 1, 0, 3000);
  rbl_dba_model_report(m, 2, 0, 3000);
  rbl_dba_model_quiet(m);
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_REPORT_VALID, 1) == 1, "report applied");
  rbl_dba_model_apb_read(m, ADDR_COUNTER0 + 4 * CNT_REPORTS, &data, &care);
  CHECK(care == -1 && data == 2, "reports counted");

  /* same Alloc-ID and ONU: report and snapshots stay */
  config_write(m, 1, cfg0(101, 1, 0, 1), cfg1(0, 0, 1, 9), 0, 0);
  table_read(m, TABLE_REPORT, 1, words);
  CHECK(words[1] >> 16 == 1 && words[0] == ((0xFFFFFFu - 99) | (3000u & 0xFFu) << 24),
        "report kept 0x%x 0x%x", words[0], words[1]);
  table_read(m, TABLE_SNAPSHOT, 1 * 8 + 1, words);
  CHECK(words[1] == 1 && words[0] == ((0xFFFFFFu - 99) | 1u << 24), "snapshot kept");

  /* a new Alloc-ID clears the report word and all eight slots */
  config_write(m, 1, cfg0(201, 1, 0, 1), cfg1(0, 0, 1, 0), 0, 0);
  CHECK(reg_read(m, ADDR_TBL_CMD) == 0, "write accepted");
  rbl_dba_model_command_done(m);
  table_read(m, TABLE_REPORT, 1, words);
  CHECK(words[0] == 0 && words[1] == 0, "report cleared 0x%x 0x%x", words[0], words[1]);
  for (slot = 0; slot < 8; slot++) {
    table_read(m, TABLE_SNAPSHOT, 1 * 8 + slot, words);
    nonzero |= (int)(words[0] | words[1]);
  }
  CHECK(nonzero == 0, "snapshots cleared");
  table_read(m, TABLE_STATE, 1, words);
  CHECK(words[3] == 0xFFFFFFu - 99, "G kept 0x%x", words[3]);

  /* the old allocation's report on map 1 now fails the snapshot check */
  rbl_dba_model_report(m, 1, 1, 500);
  rbl_dba_model_quiet(m);
  rbl_dba_model_apb_read(m, ADDR_COUNTER0 + 4 * CNT_STALE, &data, &care);
  CHECK(care == -1 && data == 1, "stale after the move");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_REPORT_VALID, 1) == 0, "not applied");

  /* a new ONU also moves the entry, and a report still waiting races it */
  rbl_dba_model_report(m, 2, 1, 700);
  config_write(m, 2, cfg0(102, 2, 0, 1), cfg1(0, 0, 1, 0), 0, 0);
  rbl_dba_model_command_done(m);
  table_read(m, TABLE_REPORT, 2, words);
  CHECK(words[0] == 0 && words[1] == 0, "report of entry 2 cleared");
  rbl_dba_model_quiet(m);
  rbl_dba_model_apb_read(m, ADDR_COUNTER0 + 4 * CNT_REPORTS, &data, &care);
  CHECK(care == 0, "report count open after the race");
  rbl_dba_model_apb_read(m, ADDR_IRQ_STATUS, &data, &care);
  CHECK(!((unsigned)care & (1u << IRQ_STALE)), "stale cause open after the race");
  reg_write(m, ADDR_COUNTER0 + 4 * CNT_REPORTS, 0);
  reg_write(m, ADDR_COUNTER0 + 4 * CNT_STALE, 0);
  reg_write(m, ADDR_IRQ_STATUS, 1u << IRQ_STALE);
  rbl_dba_model_apb_read(m, ADDR_COUNTER0 + 4 * CNT_REPORTS, &data, &care);
  CHECK(care == -1 && data == 0, "settled by a clear");

  /* a report that arrives while the moving write may still be busy */
  config_write(m, 2, cfg0(102, 1, 0, 1), cfg1(0, 0, 1, 0), 0, 0);
  rbl_dba_model_report(m, 2, 1, 700);
  rbl_dba_model_quiet(m);
  rbl_dba_model_apb_read(m, ADDR_COUNTER0 + 4 * CNT_STALE, &data, &care);
  CHECK(care == 0, "stale count open after the race");
  reg_write(m, ADDR_COUNTER0 + 4 * CNT_STALE, 0);
  reg_write(m, ADDR_COUNTER0 + 4 * CNT_REPORTS, 0);

  /* the moved entry makes a fresh DBRu record and reports again */
  for (frame = 0; frame < 3; frame++) {
    rbl_dba_model_frame_start(m, 0);
    read_map(m, records, &seq);
  }
  rbl_dba_model_report(m, 2, 3, 400);
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_REPORT_VALID, 2) == 1, "reports again");
  rbl_dba_model_free(m);
}

/* Figures for the targets: reasons for idle words and the 256-map window */
static void test_target_figures(void) {
  void *m = fresh(128, 16, 64);
  uint64_t records[600];
  int seq;
  int entry;
  int frame;

  /* one entry alone reaches the 14-bit size */
  reg_write(m, ADDR_FRAME_WORDS, 40000);
  rbl_dba_model_onu_event(m, 0, ONU_ENABLE, 0);
  config_write(m, 0, cfg0(1, 0, 1, 0), cfg1(0, 0, 0, 1), 0xFFFF0000u, 0xFFFF0000u);
  rbl_dba_model_frame_start(m, 0);
  read_map(m, records, &seq);
  CHECK(R_SIZE(records[0]) == 16383, "size limit");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_IDLE, 0) == 40000 - 64 - 16383, "idle");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_ENTRY_BLOCKED, 0) == RBL_DBA_BLOCKED_SIZE,
        "blocked by size");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_IDLE_REASON, 0) == RBL_DBA_IDLE_SIZE, "idle reason");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_ENTRY_OVER_GRANT, 0) == 0, "credits bound it");

  /* 64 records fill the map, and entry 64 is cut once in round 1, because a
     refused entry leaves the list */
  for (entry = 1; entry < 64; entry++) {
    config_write(m, entry, cfg0(entry + 1, 0, 0, 0), cfg1(1, 0, 0, 0), 0, 0);
  }
  config_write(m, 64, cfg0(65, 0, 2, 0), cfg1(0, 0, 0, 1), 0xFFFF0000u, 0xFFFF0000u);
  rbl_dba_model_frame_start(m, 0);
  read_map(m, records, &seq);
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_ENTRY_BLOCKED, 64) == RBL_DBA_BLOCKED_RECORDS,
        "blocked by records");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_RECORD_CUT, 2) == 1, "cut once, then unlisted");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_IDLE_REASON, 0) ==
            (RBL_DBA_IDLE_SIZE | RBL_DBA_IDLE_RECORDS),
        "idle reasons %d", rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_IDLE_REASON, 0));
  rbl_dba_model_free(m);

  /* weights 1 and 3 of a 1,000-word frame: 250 and 750 a map, saturated */
  m = fresh(64, 16, 64);
  reg_write(m, ADDR_FRAME_WORDS, 1000);
  reg_write(m, ADDR_OVERHEAD0, 0);
  rbl_dba_model_onu_event(m, 0, ONU_ENABLE, 0);
  config_write(m, 0, cfg0(10, 0, 2, 0), cfg1(0, 0, 0, 1), 0xFFFF0000u, 0xFFFF0000u);
  config_write(m, 1, cfg0(11, 0, 2, 0), cfg1(0, 0, 0, 3), 0xFFFF0000u, 0xFFFF0000u);
  for (frame = 0; frame < 10; frame++) {
    rbl_dba_model_frame_start(m, 0);
    read_map(m, records, &seq);
  }
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_WINDOW_MAPS, 0) == 10, "window of 10");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_WINDOW_ENTRY_SURPLUS, 0) == 2500, "entry 0 over 10");
  for (frame = 10; frame < 300; frame++) {
    rbl_dba_model_frame_start(m, 0);
    read_map(m, records, &seq);
  }
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_WINDOW_MAPS, 0) == 256, "window full");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_WINDOW_ENTRY_SURPLUS, 0) == 256 * 250, "entry 0 %d",
        rbl_dba_model_stat(m, RBL_DBA_STAT_WINDOW_ENTRY_SURPLUS, 0));
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_WINDOW_ENTRY_SURPLUS, 1) == 256 * 750, "entry 1");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_WINDOW_CLASS_SURPLUS, 2) == 256 * 1000, "class");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_WINDOW_CLASS_FREE, 2) == 256 * 1000, "class capacity");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_WINDOW_ENTRY_SATURATED, 0) == 256 &&
            rbl_dba_model_stat(m, RBL_DBA_STAT_WINDOW_ENTRY_SATURATED, 1) == 256,
        "saturated");
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_ENTRY_ELIGIBLE_START, 0) == 1 &&
            rbl_dba_model_stat(m, RBL_DBA_STAT_ENTRY_BLOCKED, 0) == RBL_DBA_BLOCKED_FULL,
        "eligible, frame full");

  rbl_dba_model_reset(m);
  CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_WINDOW_MAPS, 0) == 0, "window cleared by reset");
  rbl_dba_model_free(m);
}

/* Random traffic: the maps keep to the frame, bursts and the 14-bit limit */
static void test_random(int num_alloc, int num_onu, int map_records, unsigned seed) {
  void *m = rbl_dba_model_new(num_alloc, num_onu, map_records, 5000);
  uint64_t records[600];
  int seq;
  int frame;
  int entry;
  int onu;
  long records_total = 0;
  long surplus_total = 0;
  long idle_maps = 0;
  long dropped_total = 0;
  srand(seed);
  rbl_dba_model_init_done(m);
  reg_write(m, ADDR_CTRL, 1);
  reg_write(m, ADDR_FRAME_WORDS, 20000 + (unsigned)(rand() % 45535));
  for (onu = 0; onu < num_onu; onu++) rbl_dba_model_onu_event(m, onu, ONU_ENABLE, 0);
  for (entry = 0; entry < num_alloc; entry++) {
    int onu_of = (entry * num_onu) / num_alloc;
    if (rand() % 8 == 0) onu_of = rand() % num_onu;
    config_write(m, entry, cfg0(entry, onu_of, rand() % 6, rand() % 4 != 0),
                 cfg1(rand() % 4 == 0 ? rand() % 2000 : 0, rand() % 4, rand() % 4, rand() % 256),
                 (unsigned)(rand() % 3000) | ((unsigned)(rand() % 20000) << 16),
                 (unsigned)(rand() % 20000) | ((unsigned)(rand() % 65536) << 16));
  }
  for (frame = 0; frame < 300; frame++) {
    int count;
    int position;
    int event;
    uint32_t frame_words = (uint32_t)rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_FRAME_WORDS, 0);
    for (event = rand() % 8; event > 0; event--) {
      rbl_dba_model_onu_event(m, rand() % num_onu, rand() % 8, rand() % 4);
    }
    for (event = rand() % 3; event > 0; event--) {
      int words = rand() % 16 == 0 ? rand() % 65536 : rand() % 3000;
      rbl_dba_model_directed(m, rand() % 2, rand() % 16384, words, rand() % 2, rand() % 2,
                             rand() % 2, rand() % 4);
    }
    for (event = rand() % 200; event > 0; event--) {
      int builds = rbl_dba_model_stat(m, RBL_DBA_STAT_BUILDS, 0);
      rbl_dba_model_report(m, rand() % num_alloc, (builds - 1 - rand() % 9) & 0xFF,
                           (unsigned)rand() % 100000u);
    }
    if (rand() % 50 == 0) reg_write(m, ADDR_DBRU_WORDS, (unsigned)rand() % 256);
    if (rbl_dba_model_frame_start(m, 0) != RBL_DBA_FS_BUILT) {
      CHECK(0, "not built");
      continue;
    }
    frame_words = (uint32_t)rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_FRAME_WORDS, 0);
    count = read_map(m, records, &seq);
    records_total += count;
    if (rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_IDLE, 0) > 0) idle_maps++;
    for (onu = 1; onu <= NUM_CLASSES; onu++) {
      surplus_total += rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_SURPLUS, onu);
    }
    CHECK(count <= map_records, "record count");
    CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_IDLE, 0) ==
              rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_FREE_END, 0) +
                  rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_DROPPED_WORDS, 0),
          "frame %d: idle words are free words and dropped records", frame);
    CHECK(!(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_IDLE_REASON, 0) & RBL_DBA_IDLE_UNEXPLAINED),
          "frame %d: idle words with an eligible entry that could take them", frame);
    dropped_total += rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_DIRECTED_DROPPED, 0);
    for (position = 0; position < count; position++) {
      uint32_t end = (uint32_t)(R_START(records[position]) + R_SIZE(records[position]));
      CHECK(end <= frame_words, "frame %d record %d ends at %u past %u", frame, position, end,
            frame_words);
      if (position > 0) {
        uint32_t previous_end =
            (uint32_t)(R_START(records[position - 1]) + R_SIZE(records[position - 1]));
        CHECK((uint32_t)R_START(records[position]) >= previous_end, "overlap frame %d record %d",
              frame, position);
      }
    }
    for (entry = 0; entry < num_alloc; entry++) {
      int payload = rbl_dba_model_stat(m, RBL_DBA_STAT_ENTRY_PAYLOAD, entry);
      int demand = rbl_dba_model_stat(m, RBL_DBA_STAT_ENTRY_DEMAND, entry);
      int fixed = rbl_dba_model_stat(m, RBL_DBA_STAT_ENTRY_FIXED, entry);
      if (rbl_dba_model_stat(m, RBL_DBA_STAT_ENTRY_REPORTING, entry)) {
        CHECK(payload <= demand + fixed, "over-grant entry %d", entry);
      }
      CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_ENTRY_OVER_GRANT, entry) == 0, "over-grant entry %d",
            entry);
      if (rbl_dba_model_stat(m, RBL_DBA_STAT_ENTRY_LOW_POWER, entry)) {
        CHECK(payload == 0 || rbl_dba_model_stat(m, RBL_DBA_STAT_ENTRY_SURPLUS, entry) == payload,
              "low power payload");
      }
    }
  }
  rbl_dba_model_quiet(m);
  CHECK(reg_read(m, ADDR_COUNTER0 + 4 * CNT_DIRECTED_DROPPED) == (unsigned)dropped_total,
        "dropped directed requests");
  printf("random %d/%d/%d: records %ld surplus words %ld maps with idle words %ld", num_alloc,
         num_onu, map_records, records_total, surplus_total, idle_maps);
  for (onu = 0; onu < NUM_COUNTERS; onu++) printf(" c%d=%u", onu, reg_read(m, ADDR_COUNTER0 + 4 * onu));
  printf("\n");
  rbl_dba_model_free(m);
}

/* Payload of each entry whose Alloc-ID is base + entry, -1 without a record */
static void payloads(const uint64_t *records, int count, int base, int *payload, int entries) {
  int position;
  int entry;
  for (entry = 0; entry < entries; entry++) payload[entry] = -1;
  for (position = 0; position < count; position++) {
    entry = R_ALLOC(records[position]) - base;
    if (entry >= 0 && entry < entries) payload[entry] = R_SIZE(records[position]);
  }
}

/* Twelve weight-1 entries on their own ONUs at 789 words leave 21 words over
   the reserve, 1.75 words each. In map 0 every entry wants 1. The first round
   grants 1 to each and leaves 9 words, and the second round shares them at
   0.75 a word: with the carried 0.75 each wants 1, the first nine get it and
   the last three are held to 0 and carry 2^16 - 1. In map 1 the first round
   starts at entry 1. Entries 1 to 8 carry 0.5 and want 2, entries 9 to 11
   carry just under 1 and want 2, entry 0 carries 0.5 and wants 2. Each grant
   of 2 lowers free - hold by one, so entries 1 to 9 take 2 and entries 10, 11
   and 0 find 1 word. The totals over 64 maps were worked by surplus_calc.py
   (scenario twelve) and add up to 64 * 21. */
static void test_twelve_entries(void) {
  void *m = fresh(64, 16, 64);
  uint64_t records[600];
  int payload[12];
  long total[12] = {0};
  int seq;
  int count;
  int frame;
  int entry;
  int short_maps = 0;
  static const int map0[12] = {2, 2, 2, 2, 2, 2, 2, 2, 2, 1, 1, 1};
  static const int map1[12] = {1, 2, 2, 2, 2, 2, 2, 2, 2, 2, 1, 1};
  static const long totals[12] = {112, 112, 113, 113, 111, 111, 113, 112, 113, 111, 112, 111};

  reg_write(m, ADDR_FRAME_WORDS, 789);
  reg_write(m, ADDR_OVERHEAD0, 64);
  for (entry = 0; entry < 12; entry++) {
    rbl_dba_model_onu_event(m, entry, ONU_ENABLE, 0);
    config_write(m, entry, cfg0(200 + entry, entry, 3, 0), cfg1(0, 0, 0, 1), 0xFFFF0000u,
                 0xFFFF0000u);
  }

  for (frame = 0; frame < 64; frame++) {
    rbl_dba_model_frame_start(m, 0);
    if (frame == 0) {
      CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_RESERVE, 3) == 12 * 64, "reserve %d",
            rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_RESERVE, 3));
      CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_SHARE, 3) == 7 * 16384, "share %d",
            rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_SHARE, 3));
    }
    CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_FIRST, 3) == frame % 12, "map %d: first %d",
          frame, rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_FIRST, 3));
    CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_IDLE, 0) == 0, "map %d: idle words", frame);
    count = read_map(m, records, &seq);
    CHECK(count == 12, "map %d: count %d", frame, count);
    payloads(records, count, 200, payload, 12);
    for (entry = 0; entry < 12; entry++) {
      if (payload[entry] < 1) short_maps++;
      total[entry] += payload[entry];
      if (frame == 0) {
        CHECK(payload[entry] == map0[entry], "map 0 entry %d: %d", entry, payload[entry]);
      } else if (frame == 1) {
        CHECK(payload[entry] == map1[entry], "map 1 entry %d: %d", entry, payload[entry]);
      }
    }
  }
  CHECK(short_maps == 0, "%d entry maps without a word", short_maps);
  for (entry = 0; entry < 12; entry++) {
    CHECK(total[entry] == totals[entry], "entry %d over 64 maps: %ld, expected %ld", entry,
          total[entry], totals[entry]);
  }
  rbl_dba_model_free(m);
}

/* Weights from 1 to 255. At 520 words each entry finds free - hold at
   exactly one word, because each grant of a word and an overhead lowers free
   by 65 and the hold by 65, so every entry takes 1 word in every map however
   large its share. With 100 words more every entry still gets a word, and the
   rest follows the weights. Those totals over 64 maps were worked by
   surplus_calc.py (scenario weights_wide). */
static void test_unequal_weights(void) {
  static const int weights[8] = {1, 255, 7, 1, 60, 2, 255, 3};
  static const long wide[8] = {64, 2960, 79, 64, 664, 64, 2953, 64};
  uint64_t records[600];
  int payload[8];
  int seq;
  int count;
  int frame;
  int entry;
  int extra;

  for (extra = 0; extra <= 100; extra += 100) {
    void *m = fresh(64, 16, 64);
    long total[8] = {0};
    int short_maps = 0;
    reg_write(m, ADDR_FRAME_WORDS, 8 * 65 + (unsigned)extra);
    for (entry = 0; entry < 8; entry++) {
      rbl_dba_model_onu_event(m, entry, ONU_ENABLE, 0);
      config_write(m, entry, cfg0(300 + entry, entry, 2, 0), cfg1(0, 0, 0, weights[entry]),
                   0xFFFF0000u, 0xFFFF0000u);
    }
    for (frame = 0; frame < 64; frame++) {
      rbl_dba_model_frame_start(m, 0);
      CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_IDLE, 0) == 0, "map %d: idle words", frame);
      count = read_map(m, records, &seq);
      CHECK(count == 8, "extra %d map %d: count %d", extra, frame, count);
      payloads(records, count, 300, payload, 8);
      for (entry = 0; entry < 8; entry++) {
        if (payload[entry] < 1) short_maps++;
        total[entry] += payload[entry];
        if (extra == 0) {
          CHECK(payload[entry] == 1, "map %d entry %d: %d", frame, entry, payload[entry]);
        }
      }
    }
    CHECK(short_maps == 0, "extra %d: %d entry maps without a word", extra, short_maps);
    if (extra > 0) {
      for (entry = 0; entry < 8; entry++) {
        CHECK(total[entry] == wide[entry], "entry %d over 64 maps: %ld, expected %ld", entry,
              total[entry], wide[entry]);
      }
    }
    rbl_dba_model_free(m);
  }
}

/*
 * ONU 0 has an entry in the non-assured class and one in best effort 0, so
 * its first record in the non-assured class takes its overhead out of both
 * reserves. Best effort 0 then begins with 146 words and a reserve of 128
 * (ONUs 2 and 3) in place of the 192 that pass 1 formed, and its share is
 * 18 * 2^16 / 8. In map 0 PLOAMu is pending on ONU 0, so pass 1 makes its
 * record at entry 0 for 76 words and neither reserve counts it. Sizes were
 * worked by surplus_calc.py (scenario shared_onu, and with --quiet 330).
 */
static void test_shared_onu(void) {
  static const int onus[5] = {0, 0, 1, 2, 3};
  static const int classes[5] = {1, 2, 1, 2, 2};
  static const int weights[5] = {3, 5, 1, 2, 1};
  static const unsigned credit[5] = {100, 0xFFFF, 50, 0xFFFF, 0xFFFF};
  static const int sizes[4][5] = {
      {100, 4, 50, 1, 1}, {100, 10, 50, 5, 3}, {100, 12, 50, 4, 2}, {100, 11, 50, 5, 2}};
  static const int quiet_sizes[2][5] = {{-1, -1, 30, -1, -1}, {100, 4, 50, 1, 1}};
  uint64_t records[600];
  int payload[5];
  int seq;
  int count;
  int frame;
  int entry;
  int quiet;

  for (quiet = 0; quiet <= 1; quiet++) {
    void *m = fresh(64, 16, 64);
    reg_write(m, ADDR_FRAME_WORDS, 400);
    reg_write(m, ADDR_OVERHEAD0 + 4, 40);
    for (entry = 0; entry < 4; entry++) rbl_dba_model_onu_event(m, entry, ONU_ENABLE, 0);
    rbl_dba_model_onu_event(m, 1, ONU_SET_PROFILE, 1);
    rbl_dba_model_onu_event(m, 0, ONU_PLOAMU, 0);
    for (entry = 0; entry < 5; entry++) {
      config_write(m, entry, cfg0(400 + entry, onus[entry], classes[entry], 0),
                   cfg1(0, 0, 0, weights[entry]), credit[entry] << 16, credit[entry] << 16);
    }

    /* A quiet window leaves 70 words, below ONU 0's 76, so ONU 0 has no
       record and its PLOAMu words sit in both reserves. */
    if (quiet) rbl_dba_model_directed(m, 1, 0, 330, 0, 0, 0, 0);

    for (frame = 0; frame < (quiet ? 2 : 4); frame++) {
      rbl_dba_model_frame_start(m, 0);
      if (quiet && frame == 0) {
        CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_RESERVE, 1) == 64 + 12 + 40,
              "reserve 1 with PLOAMu %d", rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_RESERVE, 1));
        CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_RESERVE, 2) == 64 + 12 + 128,
              "reserve 2 with PLOAMu %d", rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_RESERVE, 2));
        CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_ENTRY_BLOCKED, 0) == RBL_DBA_BLOCKED_FULL,
              "frame full");
      } else if (frame == quiet) {
        CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_FREE_PASS1, 0) == 400 - 76,
              "PLOAMu record in pass 1");
        CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_RESERVE, 1) == 40, "reserve 1 %d",
              rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_RESERVE, 1));
        CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_RESERVE, 2) == 128, "reserve 2 %d",
              rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_RESERVE, 2));
      } else {
        CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_RESERVE, 1) == 104, "map %d: reserve 1 %d",
              frame, rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_RESERVE, 1));
        CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_FREE, 2) == 146 &&
                  rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_RESERVE, 2) == 128,
              "map %d: best effort 0 begins with %d words and reserve %d", frame,
              rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_FREE, 2),
              rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_RESERVE, 2));
        CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_SHARE, 2) == 18 * 8192, "map %d: share %d",
              frame, rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_SHARE, 2));
      }
      CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_IDLE, 0) == 0, "map %d: idle words", frame);
      count = read_map(m, records, &seq);
      payloads(records, count, 400, payload, 5);
      for (entry = 0; entry < 5; entry++) {
        int expected = quiet ? quiet_sizes[frame][entry] : sizes[frame][entry];
        CHECK(payload[entry] == expected, "quiet %d map %d entry %d: %d, expected %d", quiet, frame,
              entry, payload[entry], expected);
      }
      /* the PLOAMu words come before entry 0's record in its first burst */
      if (count > 0 && frame == quiet) {
        CHECK(R_ALLOC(records[0]) == 400 && R_PLOAMU(records[0]) && R_START(records[0]) == 76,
              "quiet %d: PLOAMu record start %d", quiet, R_START(records[0]));
      }
    }
    rbl_dba_model_free(m);
  }
}

/* With a record for every entry, the hold point of a class whose entries sit
   low in a 1,024-entry table moves one eligible entry a map, where entry
   m mod NUM_ALLOC would begin at entry 3 for maps 0 to 3. Best effort 3 has
   entries 1 and 1023, so its hold point wraps to 0 after entry 1023. Reset
   sets both classes' points to 0, after nine maps that left them at 4 and 2. At
   262 words best effort 2 has 6 words over its reserve, 1.5 each; sizes were
   worked by surplus_calc.py (scenario start_point). */
static void test_start_point(void) {
  void *m = rbl_dba_model_new(1024, 256, 512, 0);
  static const int entries[6] = {3, 5, 9, 12, 1, 1023};
  static const int classes[6] = {4, 4, 4, 4, 5, 5};
  static const int first4[4] = {3, 5, 9, 12};
  uint64_t records[600];
  int payload[1024];
  int seq;
  int count;
  int frame;
  int index;
  int run;

  for (run = 0; run < 2; run++) {
    rbl_dba_model_init_done(m);
    reg_write(m, ADDR_CTRL, 1);
    reg_write(m, ADDR_FRAME_WORDS, 4 * 64 + 6);
    for (index = 0; index < 6; index++) {
      rbl_dba_model_onu_event(m, index, ONU_ENABLE, 0);
      config_write(m, entries[index], cfg0(entries[index], index, classes[index], 0),
                   cfg1(0, 0, 0, 1), 0xFFFF0000u, 0xFFFF0000u);
    }
    for (frame = 0; frame < (run ? 1 : 9); frame++) {
      int even = frame % 2 == 0;
      rbl_dba_model_frame_start(m, 0);
      CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_FIRST, 4) == first4[frame % 4],
            "run %d map %d: best effort 2 begins at %d", run, frame,
            rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_FIRST, 4));
      CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_FIRST, 5) == (even ? 1 : 1023),
            "run %d map %d: best effort 3 begins at %d", run, frame,
            rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_FIRST, 5));
      count = read_map(m, records, &seq);
      payloads(records, count, 0, payload, 1024);
      CHECK(count == 4 && payload[3] == (even ? 2 : 1) && payload[5] == (even ? 2 : 1) &&
                payload[9] == (even ? 1 : 2) && payload[12] == (even ? 1 : 2),
            "run %d map %d: %d records, %d %d %d %d", run, frame, count, payload[3], payload[5],
            payload[9], payload[12]);
    }
    rbl_dba_model_reset(m);
  }
  rbl_dba_model_free(m);
}

/* Eight directed allocations leave 56 records, or 504 in the largest build,
   for the 64 or 640 saturated entries of best effort 1, four or five to an
   ONU, weight 1 for every sixteenth entry from entry 5 and 40 for the rest.
   Each map refuses the entries left over once the records run out, and the
   next map begins with the first of them, so the refusals go round the class
   (every eighth map in the smallest build) and every entry has a record in
   nearly the same number of maps. The refused entries leave the list, so
   their share goes to the others by weight and each entry's words over 256
   maps follow its weight. The totals of the smallest build were worked by
   surplus_calc.py (scenario record_limit). */
static void test_record_rotation(int wide) {
  static const long totals[64] = {
      273028, 273000, 273000, 273000, 272999, 6824, 272999, 272886,
      272291, 272285, 272284, 272284, 272284, 272282, 272282, 272195,
      273008, 273000, 273000, 273001, 273001, 6826, 273001, 272962,
      272289, 272280, 272280, 272279, 272279, 272279, 272281, 272182,
      273019, 273005, 273000, 273000, 273000, 6826, 273000, 272911,
      272293, 272281, 272282, 272282, 272282, 272282, 272280, 272189,
      273019, 273006, 273006, 273006, 273006, 6825, 273006, 272921,
      272286, 272280, 272280, 272280, 272280, 272280, 272280, 272180};
  int num_alloc = wide ? 1024 : 64;
  int entries = wide ? 640 : 64;
  int per_onu = wide ? 5 : 4;
  int table_records = wide ? 512 : 64;
  void *m = fresh(num_alloc, wide ? 256 : 16, table_records);
  static uint64_t records[600];
  static int payload[640];
  static long total[640];
  static int record_maps[640];
  static int weight[640];
  long class_words = 0;
  long weight_sum = 0;
  double worst = 0.0;
  int first;
  int refused_first = 0;
  int least = 256;
  int most = 0;
  int seq;
  int count;
  int frame;
  int entry;
  int request;

  reg_write(m, ADDR_FRAME_WORDS, 65535);
  for (entry = 0; entry < entries / per_onu; entry++) {
    rbl_dba_model_onu_event(m, entry, ONU_ENABLE, 0);
  }
  for (entry = 0; entry < entries; entry++) {
    weight[entry] = entry % 16 == 5 ? 1 : 40;
    weight_sum += weight[entry];
    total[entry] = 0;
    record_maps[entry] = 0;
    config_write(m, entry, cfg0(0x200 + entry, entry / per_onu, 3, 0), cfg1(0, 0, 0, weight[entry]),
                 0xFFFF0000u, 0xFFFF0000u);
  }

  for (frame = 0; frame < 256; frame++) {
    int refused = 0;
    for (request = 0; request < 8; request++) {
      rbl_dba_model_directed(m, 0, 0x3000 + request, 16, 0, 0, 0, 0);
    }
    rbl_dba_model_frame_start(m, 0);
    first = rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_FIRST, 3);
    CHECK(first == refused_first, "map %d: first %d, expected %d", frame, first, refused_first);
    CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_POINT, 3) == RBL_DBA_POINT_RECORD, "map %d: hold point",
          frame);
    CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_IDLE, 0) == 0, "map %d: idle words", frame);
    count = read_map(m, records, &seq);
    payloads(records, count, 0x200, payload, entries);

    /* tally in visit order, keeping the first entry left without a record */
    refused_first = -1;
    for (entry = 0; entry < entries; entry++) {
      int visited = (first + entry) % entries;
      if (payload[visited] >= 0) {
        total[visited] += payload[visited];
        class_words += payload[visited];
        record_maps[visited]++;
      } else {
        if (refused_first < 0) refused_first = visited;
        refused++;
      }
    }
    CHECK(count == table_records && refused == entries - table_records + 8,
          "map %d: %d records, %d refused", frame, count, refused);
    CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_RECORD_CUT, 0) == refused, "map %d: %d cuts",
          frame, rbl_dba_model_stat(m, RBL_DBA_STAT_MAP_RECORD_CUT, 0));
  }

  for (entry = 0; entry < entries; entry++) {
    double expected = (double)class_words * weight[entry] / (double)weight_sum;
    double error = 100.0 * ((double)total[entry] - expected) / expected;
    if (error < 0) error = -error;
    if (error > worst) worst = error;
    if (record_maps[entry] < least) least = record_maps[entry];
    if (record_maps[entry] > most) most = record_maps[entry];
    if (!wide) {
      CHECK(total[entry] == totals[entry], "entry %d over 256 maps: %ld, expected %ld", entry,
            total[entry], totals[entry]);
    }
  }
  CHECK(most - least <= 1, "records in %d to %d maps", least, most);
  CHECK(worst <= 5.0, "worst share %.2f %% off its weight", worst);
  rbl_dba_model_free(m);
}

/* One directed allocation in even maps leaves 63 records for 64 saturated
   weight-1 entries, four to an ONU, and odd maps leave 64. Even maps start from
   the record point, which steps back one entry a map as each map refuses the
   entry before it, and odd maps start from the hold point, which steps on one.
   A single start point would come back to the same place after every odd map
   and refuse the same entry in every even map, leaving it at half its words.
   The totals of maps 0 to 255 were worked by surplus_calc.py (scenario
   alternate_records). Two more maps leave the points at 63 and 1, and after
   reset both maps start at entry 0 again. */
static void test_alternate_records(void) {
  static const long totals[64] = {
      59750, 59744, 59742, 59746, 59740, 59748, 59741, 59742,
      59742, 59745, 59745, 59751, 59748, 59742, 59736, 59743,
      59743, 59753, 59746, 59746, 59741, 59744, 59742, 59746,
      59744, 59748, 59745, 59748, 59744, 59745, 59744, 59745,
      59742, 59746, 59743, 59746, 59742, 59744, 59743, 59744,
      59740, 59743, 59748, 59743, 59744, 59744, 59742, 59743,
      59745, 59744, 59744, 59746, 59744, 59746, 59741, 59739,
      59737, 59738, 59736, 59743, 59740, 59740, 59763, 59744};
  void *m = rbl_dba_model_new(64, 16, 64, 0);
  uint64_t records[600];
  int payload[64];
  long total[64];
  int record_maps[64];
  int seq;
  int count;
  int frame;
  int entry;
  int run;

  for (run = 0; run < 2; run++) {
    rbl_dba_model_init_done(m);
    reg_write(m, ADDR_CTRL, 1);
    reg_write(m, ADDR_FRAME_WORDS, 16000);
    for (entry = 0; entry < 16; entry++) rbl_dba_model_onu_event(m, entry, ONU_ENABLE, 0);
    for (entry = 0; entry < 64; entry++) {
      total[entry] = 0;
      record_maps[entry] = 0;
      config_write(m, entry, cfg0(0x100 + entry, entry / 4, 3, 0), cfg1(0, 0, 0, 1), 0xFFFF0000u,
                   0xFFFF0000u);
    }

    for (frame = 0; frame < (run ? 2 : 258); frame++) {
      int even = frame % 2 == 0;
      int first = even ? (64 - frame / 2 % 64) % 64 : frame / 2 % 64;
      int point = even ? RBL_DBA_POINT_RECORD : RBL_DBA_POINT_HOLD;
      int refused = -1;
      if (even) rbl_dba_model_directed(m, 0, 0x3000, 16, 0, 0, 0, 0);
      rbl_dba_model_frame_start(m, 0);
      CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_UNRECORDED, 3) == 64,
            "run %d map %d: %d entries without a record", run, frame,
            rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_UNRECORDED, 3));
      CHECK(rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_POINT, 3) == point &&
                rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_FIRST, 3) == first,
            "run %d map %d: point %d first %d, expected %d", run, frame,
            rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_POINT, 3), rbl_dba_model_stat(m, RBL_DBA_STAT_CLASS_FIRST, 3),
            first);
      count = read_map(m, records, &seq);
      payloads(records, count, 0x100, payload, 64);
      for (entry = 0; entry < 64; entry++) {
        if (payload[entry] < 0) {
          CHECK(refused < 0, "run %d map %d: entries %d and %d refused", run, frame, refused, entry);
          refused = entry;
        } else if (frame < 256) {
          total[entry] += payload[entry];
          record_maps[entry]++;
        }
      }
      CHECK(refused == (even ? (first + 63) % 64 : -1), "run %d map %d: entry %d refused", run, frame, refused);
    }

    for (entry = 0; entry < 64 && !run; entry++) {
      CHECK(record_maps[entry] == 254 && total[entry] == totals[entry],
            "entry %d over 256 maps: records in %d, %ld words, expected %ld", entry, record_maps[entry],
            total[entry], totals[entry]);
    }
    rbl_dba_model_reset(m);
  }
  rbl_dba_model_free(m);
}

int main(void) {
  test_fixed_and_report();
  test_surplus();
  test_capped_share();
  test_later_rounds(64, 3084690, 1028206);
  test_later_rounds(256, 3084690, 1028206);
  test_later_rounds(1024, 3084690, 1028206);
  test_credit_capped();
  test_rounds_in_build();
  test_order_error();
  test_limits();
  test_onu_flags();
  test_wrap();
  test_in_flight();
  test_burst_reserve();
  test_twelve_entries();
  test_unequal_weights();
  test_shared_onu();
  test_start_point();
  test_record_rotation(0);
  test_record_rotation(1);
  test_alternate_records();
  test_directed();
  test_config_move();
  test_target_figures();
  test_random(64, 16, 64, 1);
  test_random(256, 64, 256, 2);
  test_random(1024, 256, 512, 3);
  printf("%s %d failures\n", failures ? "FAIL" : "PASS", failures);
  return failures != 0;
}
