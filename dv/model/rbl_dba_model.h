/* Reference model of the bandwidth allocation engine, at transaction level */
#ifndef RBL_DBA_MODEL_H
#define RBL_DBA_MODEL_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Frame start outcomes */
enum {
  RBL_DBA_FS_IGNORED = 0,
  RBL_DBA_FS_BUILT = 1,
  RBL_DBA_FS_OVERRUN = 2,
  RBL_DBA_FS_SKIPPED = 3
};

/* Check results */
enum {
  RBL_DBA_MATCH = 0,
  RBL_DBA_MISMATCH = 1,
  RBL_DBA_UNEXPECTED = 2
};

/*
 * Statistics for rbl_dba_model_stat. The MAP, CLASS and ENTRY groups describe
 * the last map built, the WINDOW group the last RBL_DBA_WINDOW maps, and the
 * others give the present state.
 */
enum {
  /* last map, index ignored */
  RBL_DBA_STAT_BUILDS = 0,          /* builds since reset */
  RBL_DBA_STAT_MAP_SEQ = 1,         /* sequence number of the last map */
  RBL_DBA_STAT_MAP_RECORDS = 2,     /* records in the last map */
  RBL_DBA_STAT_MAP_FRAME_WORDS = 3, /* FRAME_WORDS taken at its build start */
  RBL_DBA_STAT_MAP_DIRECTED_WORDS = 4, /* cursor after the directed step */
  RBL_DBA_STAT_MAP_DIRECTED_TAKEN = 5, /* directed requests taken */
  RBL_DBA_STAT_MAP_FREE_PASS1 = 6,  /* free after pass 1 */
  RBL_DBA_STAT_MAP_FREE_END = 7,    /* free after the surplus classes */
  RBL_DBA_STAT_MAP_IDLE = 8,        /* frame words after the last record */
  RBL_DBA_STAT_MAP_ELIGIBLE_LEFT = 9, /* entries still eligible after surplus */
  RBL_DBA_STAT_MAP_SHORTFALL = 10,  /* counter events of the map */
  RBL_DBA_STAT_MAP_RECORD_CUT = 11,
  RBL_DBA_STAT_MAP_ORDER_ERROR = 12,
  RBL_DBA_STAT_MAP_DIRECTED_DROPPED = 13, /* directed requests that never fit */
  RBL_DBA_STAT_MAP_DROPPED_WORDS = 14, /* payload and DBRu words of records
                                          dropped by layout, idle in the frame */
  RBL_DBA_STAT_MAP_IDLE_REASON = 15, /* RBL_DBA_IDLE_* bits */
  /* last map, index = surplus class 1 to 5 */
  RBL_DBA_STAT_CLASS_WEIGHT = 16,   /* weight sum after pass 1 */
  RBL_DBA_STAT_CLASS_SHARE = 17,    /* share, as unsigned bits; 0 without pass */
  RBL_DBA_STAT_CLASS_SURPLUS = 18,  /* words granted in the class */
  RBL_DBA_STAT_CLASS_FREE = 19,     /* free at the start of the class */
  RBL_DBA_STAT_CLASS_RESERVE = 20,  /* burst reserve when the class begins */
  RBL_DBA_STAT_CLASS_ELIGIBLE = 21, /* entries eligible after pass 1 */
  /* one word and the burst cost (overhead, PLOAMu words when pending) of
     every entry eligible after pass 1, whether or not its ONU has a record */
  RBL_DBA_STAT_CLASS_NEED = 22,
  RBL_DBA_STAT_CLASS_RECORD_CUT = 23, /* record cuts in the class's passes */
  RBL_DBA_STAT_CLASS_OVERHEAD = 24, /* burst words spent on new records */
  RBL_DBA_STAT_CLASS_FIRST = 25,    /* entry its first round visited first, -1 */
  RBL_DBA_STAT_CLASS_UNRECORDED = 26, /* entries eligible after pass 1 without a record */
  RBL_DBA_STAT_CLASS_POINT = 27,    /* RBL_DBA_POINT_* its first round used, -1 */
  /* last map, index = entry */
  RBL_DBA_STAT_ENTRY_ACTIVE = 32,
  RBL_DBA_STAT_ENTRY_DEMAND = 33,       /* demand at pass 1 (step 4) */
  RBL_DBA_STAT_ENTRY_FIXED_DUE = 34,    /* wf of pass 1 step 9 */
  RBL_DBA_STAT_ENTRY_ASSURED_DUE = 35,  /* wa of pass 1 step 9 */
  RBL_DBA_STAT_ENTRY_FIXED = 36,        /* gf granted */
  RBL_DBA_STAT_ENTRY_ASSURED = 37,      /* ga granted */
  RBL_DBA_STAT_ENTRY_SURPLUS = 38,      /* surplus words granted */
  RBL_DBA_STAT_ENTRY_PAYLOAD = 39,      /* payload, G advance if placed */
  RBL_DBA_STAT_ENTRY_DEMAND_LEFT = 40,  /* remaining demand after surplus */
  RBL_DBA_STAT_ENTRY_RECORD = 41,       /* 0 none, 1 placed, 2 dropped */
  RBL_DBA_STAT_ENTRY_DBRU = 42,         /* placed record carries DBRu */
  RBL_DBA_STAT_ENTRY_START = 43,        /* start of the placed record */
  RBL_DBA_STAT_ENTRY_SIZE = 44,         /* size of the placed record */
  RBL_DBA_STAT_ENTRY_SHORT = 45,        /* counted a shortfall */
  RBL_DBA_STAT_ENTRY_ELIGIBLE_END = 46, /* still eligible after surplus */
  RBL_DBA_STAT_ENTRY_LOW_POWER = 47,    /* ONU in low power in the map */
  RBL_DBA_STAT_ENTRY_REPORTING = 48,    /* config reporting bit */
  RBL_DBA_STAT_ENTRY_CLASS = 49,        /* surplus class */
  RBL_DBA_STAT_ENTRY_WEIGHT = 50,
  RBL_DBA_STAT_ENTRY_ELIGIBLE_START = 51, /* eligible after pass 1 */
  RBL_DBA_STAT_ENTRY_AC = 52,           /* AC after pass 1 step 2 */
  RBL_DBA_STAT_ENTRY_MC = 53,           /* MC after pass 1 step 2 */
  /* payload above demand + gf for a reporting entry; for the others, ga
     above AC plus surplus above the MC that pass 1 left */
  RBL_DBA_STAT_ENTRY_OVER_GRANT = 54,
  RBL_DBA_STAT_ENTRY_BLOCKED = 55,      /* RBL_DBA_BLOCKED_* after surplus */
  RBL_DBA_STAT_ENTRY_SERVICE_DUE = 56,  /* fixed words due in this map */
  /* present state, index = entry */
  RBL_DBA_STAT_G = 64,
  RBL_DBA_STAT_AC = 65,
  RBL_DBA_STAT_MC = 66,
  RBL_DBA_STAT_REM = 67,
  RBL_DBA_STAT_REPORT_VALID = 68,
  RBL_DBA_STAT_REPORT_OCC = 69,
  RBL_DBA_STAT_REPORT_GREF = 70,
  /* present state, index = ONU: enabled | low power << 1 | FWI << 2 |
     PLOAMu << 3 | profile << 4 */
  RBL_DBA_STAT_ONU = 80,
  /* present state with the events of a build in flight, index = counter
     (unsigned bits) or ignored */
  RBL_DBA_STAT_COUNTER = 96,
  RBL_DBA_STAT_IRQ_STATUS = 97,
  RBL_DBA_STAT_DIRECTED_QUEUED = 98,
  RBL_DBA_STAT_MAPS_UNREAD = 99,    /* built and not read to the last beat */
  /* sums over the last RBL_DBA_WINDOW maps built, fewer after reset */
  RBL_DBA_STAT_WINDOW_MAPS = 112,           /* maps in the window */
  RBL_DBA_STAT_WINDOW_CLASS_SURPLUS = 113,  /* index = class */
  RBL_DBA_STAT_WINDOW_CLASS_FREE = 114,     /* index = class */
  RBL_DBA_STAT_WINDOW_ENTRY_SURPLUS = 115,  /* index = entry */
  /* maps in which the entry was eligible after pass 1 and after surplus */
  RBL_DBA_STAT_WINDOW_ENTRY_SATURATED = 116 /* index = entry */
};

#define RBL_DBA_WINDOW 256

/*
 * Why an entry that is still eligible after surplus got no more words, in
 * the order they are tested. FULL means no word is left idle for it.
 */
enum {
  RBL_DBA_BLOCKED_NONE = 0, /* not eligible after surplus */
  RBL_DBA_BLOCKED_FULL = 1,
  RBL_DBA_BLOCKED_SIZE = 2,     /* 14-bit size of its record reached */
  RBL_DBA_BLOCKED_RECORDS = 3,  /* needs a new record, record limit reached */
  RBL_DBA_BLOCKED_OVERHEAD = 4, /* burst cost leaves no word of the rest */
  RBL_DBA_BLOCKED_UNEXPLAINED = 5
};

/* Reasons for idle words of the last map, RBL_DBA_STAT_MAP_IDLE_REASON */
enum {
  RBL_DBA_IDLE_DROPPED = 1, /* records dropped by layout */
  RBL_DBA_IDLE_SIZE = 2,
  RBL_DBA_IDLE_RECORDS = 4,
  RBL_DBA_IDLE_OVERHEAD = 8,
  RBL_DBA_IDLE_UNEXPLAINED = 16
};

/* Start point of a class's first share round, RBL_DBA_STAT_CLASS_POINT */
enum { RBL_DBA_POINT_HOLD = 0, RBL_DBA_POINT_RECORD = 1 };

/* Life cycle */
void *rbl_dba_model_new(int num_alloc, int num_onu, int map_records, int g_start);
void rbl_dba_model_free(void *m);
/* Reset: registers, counters, ONU state, queues and maps cleared, tables as
   after the init walk, init walk not done yet */
void rbl_dba_model_reset(void *m);
/* The init walk is done (STATUS.INIT_DONE seen) */
void rbl_dba_model_init_done(void *m);

/*
 * Call order within one cycle: APB write, report, ONU event and directed
 * request transfers, then rbl_dba_model_frame_start, then
 * rbl_dba_model_check_beat. A buffer whose last beat is taken in the cycle of
 * a frame start is not free for that frame start.
 */

/* An APB write the design accepted without PSLVERR */
void rbl_dba_model_apb_write(void *m, int addr, unsigned data, int strb);
/*
 * Expected read data and care mask (1 = bit must match); returns 1 when the
 * address answers PSLVERR. Bits left out of the mask: TBL_CMD.BUSY always,
 * BUILD_LAST and BUILD_WORST once a build has started, STATUS bits 2:1 and
 * 15:8 and the counters and causes a build changes until the build is known
 * done, CNT_REPORTS, CNT_STALE and IRQ_STALE while reports may wait in the
 * FIFO, TBL_DATAn and TBL_CMD.ERROR while a command may be busy, and a
 * counter or cause cleared while its events were in flight, until its next
 * clear at a settled point. CNT_REPORTS, CNT_STALE and IRQ_STALE are left out
 * the same way after a config write that moves an entry met a report for it
 * that may still have been waiting.
 */
int rbl_dba_model_apb_read(void *m, int addr, unsigned *data, int *care);

/* Accepted transfers */
void rbl_dba_model_report(void *m, int entry, int seq, unsigned occupancy);
void rbl_dba_model_onu_event(void *m, int onu, int event, int profile);
/* Returns 1 when the model's own queue already held 8 requests */
int rbl_dba_model_directed(void *m, int kind, int alloc_id, int words, int dbru,
                           int ploamu, int fwi, int profile);

/* A frame start; build_running tells whether the design's build of the
   previous map is still running. Returns RBL_DBA_FS_* */
int rbl_dba_model_frame_start(void *m, int build_running);

/* Settling points, which make the don't-care fields of reads exact again:
   the build in flight has published its map */
void rbl_dba_model_build_done(void *m);
/* no build is running, every accepted report has been applied and no table
   command is busy */
void rbl_dba_model_quiet(void *m);
/* TBL_CMD.BUSY was read clear after a command; a command that waited for a
   build then tells that the build is done too */
void rbl_dba_model_command_done(void *m);

/* One map beat taken by the framer (data: 49 bits, record_t or header_t).
   Returns RBL_DBA_MATCH, RBL_DBA_MISMATCH or RBL_DBA_UNEXPECTED */
int rbl_dba_model_check_beat(void *m, int header, int last, const svBitVecVal *data);
/* Text of the last mismatch */
const char *rbl_dba_model_message(void *m);

/* Expected o_irq: 0, 1, or 2 when not known at this point */
int rbl_dba_model_irq(void *m);

/* Statistics, RBL_DBA_STAT_* */
int rbl_dba_model_stat(void *m, int what, int index);

#ifdef __cplusplus
}
#endif

#endif
