/* Reference model of grant scheduling, at transaction level */
#ifndef RBL_PSM_GRANT_MODEL_H
#define RBL_PSM_GRANT_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Outcomes: the miss reasons as on o_miss_reason, and served */
enum {
  RBL_GM_ORDER = 0,
  RBL_GM_PAST = 1,
  RBL_GM_LEAD = 2,
  RBL_GM_STATE = 3,
  RBL_GM_LATE = 4,
  RBL_GM_SYNC = 5,
  RBL_GM_SERVED = 6,
  RBL_GM_PENDING = 7,
  RBL_GM_NUM_OUTCOMES = 7
};

/*
 * Step inputs, one int each, sampled at a rising edge of i_clk. Every value
 * is the one the port held in the cycle that ends at this edge, except
 * TX_ACKED and TX_PORT, which the testbench forms from the PMU's true state.
 * A TX domain is up when its PMU is idle with the acknowledgment high, so a
 * domain that still finishes a power-down after a reversal is not up.
 * TX_ACKED is every TX request high with every TX domain up as a two-flop
 * synchronizer shows it, which is the acknowledgment of the latest rising leg.
 */
enum {
  RBL_GM_IN_RST_N = 0,
  RBL_GM_IN_LOCAL_TIME,
  RBL_GM_IN_ACCEPT,     /* i_grant_valid and o_grant_ready */
  RBL_GM_IN_START,
  RBL_GM_IN_SIZE,
  RBL_GM_IN_TAG,
  RBL_GM_IN_READY,      /* o_grant_ready */
  RBL_GM_IN_TX_ACKED,   /* transmitter acknowledged, synchronized view */
  RBL_GM_IN_TX_PORT,    /* every TX request high and every TX domain up now */
  RBL_GM_IN_TX_REQ,     /* number of TX requests high */
  RBL_GM_IN_STATE,      /* o_state */
  RBL_GM_IN_RX_SYNC,    /* i_rx_sync */
  RBL_GM_IN_MISS_VALID,
  RBL_GM_IN_MISS_TAG,
  RBL_GM_IN_MISS_REASON,
  RBL_GM_IN_APB_WRITE,  /* a write completes at this edge */
  RBL_GM_IN_APB_ADDR,
  RBL_GM_IN_APB_WDATA,
  RBL_GM_IN_APB_STRB,
  RBL_GM_IN_WORDS
};

/* Statistics, rbl_psm_grant_model_stat */
enum {
  RBL_GM_ST_ACCEPTED = 0,     /* records accepted since the last reset */
  RBL_GM_ST_SERVED,           /* resolved without a miss report */
  RBL_GM_ST_MISSED,           /* miss reports seen */
  RBL_GM_ST_REACHABLE,        /* reachable records resolved (the number checked) */
  RBL_GM_ST_REACH_NOT_SERVED, /* reachable records missed or without the transmitter at start */
  RBL_GM_ST_REACH_MISS,       /* of those, the ones the design reported missed */
  RBL_GM_ST_REACH_PORT_OFF,   /* of those, the ones whose transmitter was off at the ports */
  RBL_GM_ST_GUARD_CHECKED,    /* reachable records with lead of at least warm-up plus guard */
  RBL_GM_ST_GUARD_MISSED,     /* of those, transmitter not acknowledged by start minus guard */
  RBL_GM_ST_DROPPED,          /* records lost to a main reset */
  RBL_GM_ST_OPEN,             /* records still unresolved or not yet ended */
  RBL_GM_ST_MISS_BASE         /* misses by reason, RBL_GM_ST_MISS_BASE + reason */
};
#define RBL_GM_NUM_STATS (RBL_GM_ST_MISS_BASE + 6)

void *rbl_psm_grant_model_new(int grant_depth, int tx_domains);
void rbl_psm_grant_model_free(void *handle);

/* One rising edge. Returns 0, or 1 with a message on a mismatch. */
int rbl_psm_grant_model_step(void *handle, const int *in);
const char *rbl_psm_grant_model_message(void *handle);

/* Steps since the model was made; the step of the edge last passed in */
long long rbl_psm_grant_model_now(void *handle);

/*
 * A STATUS read sampled somewhere in steps first..last: its DEMAND and BURST
 * bits are compared with the expectation once the model has passed last.
 */
void rbl_psm_grant_model_status_read(void *handle, long long first, long long last, int demand, int burst);

/* Outcome of the newest record with this tag, RBL_GM_PENDING while open, -1 if none or lost to a reset */
int rbl_psm_grant_model_outcome(void *handle, int tag);
/* Step at which that record was accepted, and its lead */
long long rbl_psm_grant_model_accept_step(void *handle, int tag);
int rbl_psm_grant_model_lead(void *handle, int tag);

int rbl_psm_grant_model_stat(void *handle, int which);
int rbl_psm_grant_model_config(void *handle, int which); /* 0 guard, 1 warm-up, 2 gap */

/*
 * The least warm-up that covers the transmitter. A record taken with a smaller
 * WARMUP is not held to being served; its outcome is still checked.
 */
void rbl_psm_grant_model_warmup_floor(void *handle, int cycles);

/* First reachable record not served, as text, or "" */
const char *rbl_psm_grant_model_first_unserved(void *handle);

/* Print the records, for debugging */
void rbl_psm_grant_model_dump(void *handle);

/* End of test: every record must be resolved. Returns 0, or 1 with a message. */
int rbl_psm_grant_model_finish(void *handle);

#ifdef __cplusplus
}
#endif

#endif
