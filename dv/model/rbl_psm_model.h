/* Reference model of the power-state engine, negotiation and power sequencer */
#ifndef RBL_PSM_MODEL_H
#define RBL_PSM_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Engine states, as on o_state */
enum {
  RBL_ST_ACTIVE_HELD = 0,
  RBL_ST_ACTIVE_FREE = 1,
  RBL_ST_DOZE_AWARE = 2,
  RBL_ST_DOZE = 3,
  RBL_ST_SLEEP_AWARE = 4,
  RBL_ST_ASLEEP = 5,
  RBL_ST_LISTEN = 6,
  RBL_ST_WATCH_AWARE = 7,
  RBL_ST_WATCH_OFF = 8,
  RBL_ST_WATCH_ON = 9,
  RBL_NUM_STATES = 10
};

/* Recorded wake causes, as in CAUSE */
enum {
  RBL_CAUSE_NONE = 0,
  RBL_CAUSE_FORCED = 1,
  RBL_CAUSE_REMOTE = 2,
  RBL_CAUSE_TRAFFIC = 3,
  RBL_CAUSE_SOFTWARE = 4,
  RBL_CAUSE_TIMEBASE = 5,
  RBL_CAUSE_REQ_FAIL = 6
};

/* Request types and OLT events */
enum { RBL_REQ_AWAKE = 0, RBL_REQ_DOZE = 1, RBL_REQ_SLEEP = 2, RBL_REQ_WATCH = 3 };
enum { RBL_OLT_ALLOW_ON = 0, RBL_OLT_ALLOW_OFF = 1, RBL_OLT_ACK = 2, RBL_OLT_OS_LOST = 3 };

/* Domain kinds */
enum { RBL_DK_PLL = 0, RBL_DK_RX = 1, RBL_DK_CDR = 2, RBL_DK_SERDES = 3, RBL_DK_TX = 4 };

/* Counters and interrupt bits */
enum {
  RBL_CNT_WAKE_FORCED = 0,
  RBL_CNT_WAKE_REMOTE = 1,
  RBL_CNT_WAKE_TRAFFIC = 2,
  RBL_CNT_WAKE_SOFTWARE = 3,
  RBL_CNT_WAKE_TIMEBASE = 4,
  RBL_CNT_ENTRY_DOZE = 5,
  RBL_CNT_ENTRY_CYCLIC = 6,
  RBL_CNT_ENTRY_WATCH = 7,
  RBL_CNT_GRANT_MISS = 8,
  RBL_CNT_PWR_TIMEOUT = 9,
  RBL_CNT_PWR_DROP = 10,
  RBL_CNT_REQ_RETRY = 11,
  RBL_CNT_REQ_SUPERSEDE = 12,
  RBL_CNT_REQ_FAIL = 13,
  RBL_CNT_ACK_MISMATCH = 14,
  RBL_CNT_EST_OUTLIER = 15,
  RBL_CNT_OSC_FAULT = 16,
  RBL_CNT_GRANT_SERVED = 17,
  RBL_NUM_COUNTERS = 18
};

enum {
  RBL_IRQ_WAKE = 0,
  RBL_IRQ_ENTRY = 1,
  RBL_IRQ_PWR_FAULT = 2,
  RBL_IRQ_REQ_FAIL = 3,
  RBL_IRQ_OSC_FAULT = 4,
  RBL_IRQ_GRANT_MISS = 5,
  RBL_IRQ_EST_REINIT = 6,
  RBL_IRQ_PHASE_ERR = 7
};

/* Three-valued hint: known low, known high, or unknown to the testbench */
enum { RBL_X0 = 0, RBL_X1 = 1, RBL_XX = 2 };

/* Hints, two bits each in RBL_IN_HINTS */
enum {
  RBL_HINT_ARMED = 0,
  RBL_HINT_LOCK = 1,
  RBL_HINT_TB_FAULT = 2,
  RBL_HINT_TIMED_WAKE = 3,
  RBL_HINT_BURST = 4,
  RBL_HINT_QUEUED = 5,
  RBL_HINT_DEMAND = 6,
  RBL_NUM_HINTS = 7
};

/* Frame strobe while out of sync: none, open window, last cycle of window */
enum { RBL_STROBE_NONE = 0, RBL_STROBE_WINDOW = 1, RBL_STROBE_WINDOW_END = 2 };

/*
 * Step inputs, one int each, sampled at a rising edge of i_clk. DUT outputs
 * are the values they held in the cycle that ends at this edge.
 */
enum {
  RBL_IN_RST_N = 0,
  RBL_IN_OLT_VALID,
  RBL_IN_OLT_READY,
  RBL_IN_OLT_EVENT,
  RBL_IN_OLT_MASK,
  RBL_IN_OLT_ACK_TYPE,
  RBL_IN_REQ_VALID,
  RBL_IN_REQ_READY,
  RBL_IN_REQ_TYPE,
  RBL_IN_GRANT_VALID,
  RBL_IN_GRANT_READY,
  RBL_IN_GRANT_FORCED,
  RBL_IN_RX_SYNC,
  RBL_IN_FRAME_SYNC,
  RBL_IN_STROBE_OOS,
  RBL_IN_PWR_REQ,
  RBL_IN_PWR_ACK,
  RBL_IN_STATE,
  RBL_IN_IRQ,
  RBL_IN_APB_WRITE,
  RBL_IN_APB_ADDR,
  RBL_IN_APB_WDATA,
  RBL_IN_APB_STRB,
  RBL_IN_HINTS,
  RBL_IN_MISS_VALID,
  RBL_IN_OCC,
  RBL_IN_WORDS = RBL_IN_OCC + 16
};

/* Step results */
enum { RBL_OK = 0, RBL_MISMATCH = 1 };

/* Model options, rbl_psm_model_set_option */
enum {
  RBL_OPT_CHECK_STATE = 0,  /* compare o_state */
  RBL_OPT_CHECK_REQ = 1,    /* compare the PLOAM request port */
  RBL_OPT_CHECK_PWR = 2,    /* check the power request walk */
  RBL_OPT_CHECK_IRQ = 3,    /* compare o_irq */
  RBL_OPT_REQ_LATENCY = 4,  /* cycles allowed from hand-over to o_req_valid */
  RBL_OPT_SEQ_SLACK = 5,    /* extra cycles allowed before a walk step */
  RBL_OPT_TIMEOUT_SLACK = 6, /* cycles of doubt around a power timeout */
  RBL_OPT_FRAC_WIDTH = 7     /* fraction bits of the ratio, 24 to 32 (0 reads as 32) */
};

typedef struct rbl_psm_model rbl_psm_model;

void *rbl_psm_model_new(int num_classes, int num_domains, int domain_kinds);
void rbl_psm_model_free(void *handle);
void rbl_psm_model_set_option(void *handle, int option, int value);

/* One rising edge. Returns RBL_OK or RBL_MISMATCH with a message. */
int rbl_psm_model_step(void *handle, const int *in);
const char *rbl_psm_model_message(void *handle);

/* Register expectation: value and the bits that are known */
int rbl_psm_model_read_check(void *handle, int addr, int data);
int rbl_psm_model_expected(void *handle, int addr);
int rbl_psm_model_expected_care(void *handle, int addr);
int rbl_psm_model_mapped(void *handle, int addr);
void rbl_psm_model_note_read(void *handle, int addr);

/* Engine view for the testbench */
int rbl_psm_model_state(void *handle);
int rbl_psm_model_target(void *handle);
int rbl_psm_model_allow_mask(void *handle);
int rbl_psm_model_cause(void *handle);
int rbl_psm_model_pwr_fault(void *handle);
int rbl_psm_model_in_reset(void *handle);
int rbl_psm_model_wake_pending(void *handle);
int rbl_psm_model_counter_lo(void *handle, int index);
int rbl_psm_model_counter_hi(void *handle, int index);
long long rbl_psm_model_cycle(void *handle);

/* Events that other models see and this one does not */
void rbl_psm_model_count(void *handle, int index, int lo_add, int hi_add);
void rbl_psm_model_counter_unknown(void *handle, int index);
void rbl_psm_model_irq_unknown(void *handle, int bit);
void rbl_psm_model_ratio_unknown(void *handle);

/*
 * Rising edge of the sleep clock with the sleep reset it samples, reported
 * between two steps. The model derives the timebase fault from these edges
 * as the watchdog and the link do, unless the fault hint says otherwise.
 */
void rbl_psm_model_sleep_edge(void *handle, int sleep_rst_n);

#ifdef __cplusplus
}
#endif

#endif
