/* Rubellite-DBA register map */
#ifndef RBL_DBA_REGS_H
#define RBL_DBA_REGS_H

/*
 * Offsets are bytes from the block's base. A field's MASK is in place, so
 * (reg & MASK) >> SHIFT gives the field. Any offset not listed here answers
 * with a slave error. Table entries are reached through TBL_INDEX,
 * TBL_DATA0..3 and TBL_CMD; the CFGn_ fields below are the config entry's
 * layout in TBL_DATAn.
 */

/* Register offsets */
#define RBL_DBA_ADDR_ID                 0x000u
#define RBL_DBA_ADDR_CTRL               0x004u
#define RBL_DBA_ADDR_FRAME_WORDS        0x008u
#define RBL_DBA_ADDR_DBRU_WORDS         0x00Cu
#define RBL_DBA_ADDR_PLOAMU_WORDS       0x010u
#define RBL_DBA_ADDR_OVERHEAD0          0x014u
#define RBL_DBA_ADDR_OVERHEAD1          0x018u
#define RBL_DBA_ADDR_OVERHEAD2          0x01Cu
#define RBL_DBA_ADDR_OVERHEAD3          0x020u
#define RBL_DBA_ADDR_TBL_INDEX          0x030u
#define RBL_DBA_ADDR_TBL_DATA0          0x034u
#define RBL_DBA_ADDR_TBL_DATA1          0x038u
#define RBL_DBA_ADDR_TBL_DATA2          0x03Cu
#define RBL_DBA_ADDR_TBL_DATA3          0x040u
#define RBL_DBA_ADDR_TBL_CMD            0x044u
#define RBL_DBA_ADDR_STATUS             0x050u
#define RBL_DBA_ADDR_BUILD_LAST         0x054u
#define RBL_DBA_ADDR_BUILD_WORST        0x058u
#define RBL_DBA_ADDR_IRQ_STATUS         0x060u
#define RBL_DBA_ADDR_IRQ_ENABLE         0x064u
#define RBL_DBA_ADDR_IRQ_TEST           0x068u
#define RBL_DBA_ADDR_COUNTER0           0x080u

/* Register arrays, by profile, data word or counter index */
#define RBL_DBA_ADDR_OVERHEAD(p)        (RBL_DBA_ADDR_OVERHEAD0 + 4u * (unsigned)(p))
#define RBL_DBA_ADDR_TBL_DATA(w)        (RBL_DBA_ADDR_TBL_DATA0 + 4u * (unsigned)(w))
#define RBL_DBA_ADDR_COUNTER(i)         (RBL_DBA_ADDR_COUNTER0 + 4u * (unsigned)(i))

/* ID */
#define RBL_DBA_ID_VALUE                0x44420100u

/* CTRL */
#define RBL_DBA_CTRL_ENABLE_SHIFT       0u
#define RBL_DBA_CTRL_ENABLE_MASK        0x00000001u

/* Build settings, in upstream words */
#define RBL_DBA_FRAME_WORDS_WORDS_SHIFT 0u
#define RBL_DBA_FRAME_WORDS_WORDS_MASK  0x0000FFFFu
#define RBL_DBA_DBRU_WORDS_WORDS_SHIFT  0u
#define RBL_DBA_DBRU_WORDS_WORDS_MASK   0x000000FFu
#define RBL_DBA_PLOAMU_WORDS_WORDS_SHIFT 0u
#define RBL_DBA_PLOAMU_WORDS_WORDS_MASK 0x000000FFu
#define RBL_DBA_OVERHEAD_WORDS_SHIFT    0u
#define RBL_DBA_OVERHEAD_WORDS_MASK     0x00000FFFu

/* Indirect table access. Write TBL_CMD with byte 0 strobed to start. */
#define RBL_DBA_TBL_INDEX_INDEX_SHIFT   0u
#define RBL_DBA_TBL_INDEX_INDEX_MASK    0x00001FFFu
#define RBL_DBA_TBL_CMD_WRITE_SHIFT     0u
#define RBL_DBA_TBL_CMD_WRITE_MASK      0x00000001u
#define RBL_DBA_TBL_CMD_TABLE_SHIFT     4u
#define RBL_DBA_TBL_CMD_TABLE_MASK      0x00000030u
#define RBL_DBA_TBL_CMD_ERROR_SHIFT     30u
#define RBL_DBA_TBL_CMD_ERROR_MASK      0x40000000u
#define RBL_DBA_TBL_CMD_BUSY_SHIFT      31u
#define RBL_DBA_TBL_CMD_BUSY_MASK       0x80000000u

/* STATUS */
#define RBL_DBA_STATUS_INIT_DONE_SHIFT  0u
#define RBL_DBA_STATUS_INIT_DONE_MASK   0x00000001u
#define RBL_DBA_STATUS_BUILDING_SHIFT   1u
#define RBL_DBA_STATUS_BUILDING_MASK    0x00000002u
#define RBL_DBA_STATUS_PUBLISHED_SHIFT  2u
#define RBL_DBA_STATUS_PUBLISHED_MASK   0x00000004u
#define RBL_DBA_STATUS_SEQ_SHIFT        8u
#define RBL_DBA_STATUS_SEQ_MASK         0x0000FF00u

/* Build time, in cycles */
#define RBL_DBA_BUILD_LAST_CYCLES_SHIFT 0u
#define RBL_DBA_BUILD_LAST_CYCLES_MASK  0x0001FFFFu
#define RBL_DBA_BUILD_WORST_CYCLES_SHIFT 0u
#define RBL_DBA_BUILD_WORST_CYCLES_MASK 0x0001FFFFu

/* Field reset values that are not 0 */
#define RBL_DBA_RESET_FRAME_WORDS       38880u
#define RBL_DBA_RESET_DBRU_WORDS        2u
#define RBL_DBA_RESET_PLOAMU_WORDS      12u
#define RBL_DBA_RESET_OVERHEAD          64u

/* Interrupt causes, bit numbers in IRQ_STATUS, IRQ_ENABLE and IRQ_TEST */
#define RBL_DBA_IRQ_MAP                 0u
#define RBL_DBA_IRQ_OVERRUN             1u
#define RBL_DBA_IRQ_SKIPPED             2u
#define RBL_DBA_IRQ_SHORTFALL           3u
#define RBL_DBA_IRQ_RECORD_CUT          4u
#define RBL_DBA_IRQ_ORDER_ERROR         5u
#define RBL_DBA_IRQ_STALE               6u
#define RBL_DBA_IRQ_TABLE_ERROR         7u
#define RBL_DBA_NUM_IRQ                 8u

/* Event counters, index into COUNTER */
#define RBL_DBA_CNT_MAPS                0u
#define RBL_DBA_CNT_OVERRUNS            1u
#define RBL_DBA_CNT_REPORTS             2u
#define RBL_DBA_CNT_STALE               3u
#define RBL_DBA_CNT_SHORTFALL           4u
#define RBL_DBA_CNT_RECORD_CUT          5u
#define RBL_DBA_CNT_ORDER_ERROR         6u
#define RBL_DBA_CNT_SKIPPED             7u
#define RBL_DBA_CNT_DIRECTED            8u
#define RBL_DBA_CNT_DIRECTED_DROPPED    9u
#define RBL_DBA_NUM_COUNTERS            10u

/* Tables in TBL_CMD.TABLE */
#define RBL_DBA_TABLE_CONFIG            0u
#define RBL_DBA_TABLE_STATE             1u
#define RBL_DBA_TABLE_REPORT            2u
#define RBL_DBA_TABLE_SNAPSHOT          3u

/* Config entry, data word 0 */
#define RBL_DBA_CFG0_ALLOC_ID_SHIFT     0u
#define RBL_DBA_CFG0_ALLOC_ID_MASK      0x00003FFFu
#define RBL_DBA_CFG0_ONU_SHIFT          16u
#define RBL_DBA_CFG0_ONU_MASK           0x00FF0000u
#define RBL_DBA_CFG0_CLASS_SHIFT        24u
#define RBL_DBA_CFG0_CLASS_MASK         0x07000000u
#define RBL_DBA_CFG0_REPORTING_SHIFT    30u
#define RBL_DBA_CFG0_REPORTING_MASK     0x40000000u
#define RBL_DBA_CFG0_ENABLE_SHIFT       31u
#define RBL_DBA_CFG0_ENABLE_MASK        0x80000000u

/* Config entry, data word 1. SERVICE_INTERVAL holds the interval minus 1. */
#define RBL_DBA_CFG1_FIXED_WORDS_SHIFT  0u
#define RBL_DBA_CFG1_FIXED_WORDS_MASK   0x00003FFFu
#define RBL_DBA_CFG1_SERVICE_INTERVAL_SHIFT 16u
#define RBL_DBA_CFG1_SERVICE_INTERVAL_MASK 0x000F0000u
#define RBL_DBA_CFG1_DBRU_PERIOD_SHIFT  20u
#define RBL_DBA_CFG1_DBRU_PERIOD_MASK   0x00F00000u
#define RBL_DBA_CFG1_WEIGHT_SHIFT       24u
#define RBL_DBA_CFG1_WEIGHT_MASK        0xFF000000u

/* Config entry, data words 2 and 3, in words a frame and words */
#define RBL_DBA_CFG2_ASSURED_RATE_SHIFT 0u
#define RBL_DBA_CFG2_ASSURED_RATE_MASK  0x0000FFFFu
#define RBL_DBA_CFG2_MAX_RATE_SHIFT     16u
#define RBL_DBA_CFG2_MAX_RATE_MASK      0xFFFF0000u
#define RBL_DBA_CFG3_ASSURED_BUCKET_SHIFT 0u
#define RBL_DBA_CFG3_ASSURED_BUCKET_MASK 0x0000FFFFu
#define RBL_DBA_CFG3_MAX_BUCKET_SHIFT   16u
#define RBL_DBA_CFG3_MAX_BUCKET_MASK    0xFFFF0000u

/* Surplus classes in CFG0.CLASS, in priority order after NONE */
#define RBL_DBA_CLASS_NONE              0u
#define RBL_DBA_CLASS_NA                1u
#define RBL_DBA_CLASS_BE0               2u
#define RBL_DBA_CLASS_BE1               3u
#define RBL_DBA_CLASS_BE2               4u
#define RBL_DBA_CLASS_BE3               5u

/* Largest record size; a config write needs fixed words + DBRU_WORDS at most this */
#define RBL_DBA_GRANT_MAX               16383u

#endif /* RBL_DBA_REGS_H */
