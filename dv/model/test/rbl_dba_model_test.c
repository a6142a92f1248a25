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
  CHECK(R_ALLOC(records[0]) == 500 && R_START(records[0]) == 110 && R_SIZE(records[0]) == 16383 &&
            R_DBRU(records[0]) && R_PLOAMU(records[0]),
        "directed record");
  CHECK(R_START(records[1]) == 100 + 10 + 16383 + 64, "first entry after directed: %d",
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
  rbl_dba_model_apb_read(m, 0x0A4, &data, &care);
  CHECK(rbl_dba_model_apb_read(m, 0x0A4, &data, &care) == 1, "unmapped");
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
      rbl_dba_model_directed(m, rand() % 2, rand() % 16384, rand() % 3000, rand() % 2, rand() % 2,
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
      CHECK(payload <= demand + fixed, "over-grant entry %d", entry);
      if (rbl_dba_model_stat(m, RBL_DBA_STAT_ENTRY_LOW_POWER, entry)) {
        CHECK(payload == 0 || rbl_dba_model_stat(m, RBL_DBA_STAT_ENTRY_SURPLUS, entry) == payload,
              "low power payload");
      }
    }
  }
  rbl_dba_model_quiet(m);
  printf("random %d/%d/%d: records %ld surplus words %ld maps with idle words %ld", num_alloc,
         num_onu, map_records, records_total, surplus_total, idle_maps);
  for (onu = 0; onu < NUM_COUNTERS; onu++) printf(" c%d=%u", onu, reg_read(m, ADDR_COUNTER0 + 4 * onu));
  printf("\n");
  rbl_dba_model_free(m);
}

int main(void) {
  test_fixed_and_report();
  test_surplus();
  test_order_error();
  test_limits();
  test_onu_flags();
  test_wrap();
  test_in_flight();
  test_random(64, 16, 64, 1);
  test_random(256, 64, 256, 2);
  test_random(1024, 256, 512, 3);
  printf("%s %d failures\n", failures ? "FAIL" : "PASS", failures);
  return failures != 0;
}
