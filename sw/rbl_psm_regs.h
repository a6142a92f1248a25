/* Rubellite-PSM register map */
#ifndef RBL_PSM_REGS_H
#define RBL_PSM_REGS_H

/*
 * Offsets are bytes from the block's base. A field's MASK is in place, so
 * (reg & MASK) >> SHIFT gives the field. Per-class and per-domain registers
 * exist only below the build's NUM_CLASSES and NUM_DOMAINS, and any other
 * offset answers with a slave error.
 */

/* Register offsets */
#define RBL_PSM_ADDR_ID                 0x000u
#define RBL_PSM_ADDR_CTRL               0x004u
#define RBL_PSM_ADDR_STATUS             0x008u
#define RBL_PSM_ADDR_IRQ_STATUS         0x00Cu
#define RBL_PSM_ADDR_IRQ_ENABLE         0x010u
#define RBL_PSM_ADDR_CAUSE              0x014u
#define RBL_PSM_ADDR_PWR_STATUS         0x018u
#define RBL_PSM_ADDR_PWR_FAULT          0x01Cu
#define RBL_PSM_ADDR_T_HOLD             0x020u
#define RBL_PSM_ADDR_T_AWARE            0x024u
#define RBL_PSM_ADDR_T_LOWPOWER         0x028u
#define RBL_PSM_ADDR_T_SLEEP            0x02Cu
#define RBL_PSM_ADDR_T_LISTEN           0x030u
#define RBL_PSM_ADDR_RETRY              0x034u
#define RBL_PSM_ADDR_GUARD              0x040u
#define RBL_PSM_ADDR_WARMUP             0x044u
#define RBL_PSM_ADDR_GAP                0x048u
#define RBL_PSM_ADDR_URGENT             0x04Cu
#define RBL_PSM_ADDR_EST_GAIN           0x050u
#define RBL_PSM_ADDR_EST_OUTLIER        0x054u
#define RBL_PSM_ADDR_EST_LOCK           0x058u
#define RBL_PSM_ADDR_RATIO_INT          0x05Cu
#define RBL_PSM_ADDR_RATIO_FRAC         0x060u
#define RBL_PSM_ADDR_RATIO_LOAD         0x064u
#define RBL_PSM_ADDR_DRIFT_GUARD        0x068u
#define RBL_PSM_ADDR_WDOG               0x06Cu
#define RBL_PSM_ADDR_PHASE_ERR          0x070u
#define RBL_PSM_ADDR_EST_ERR            0x074u
#define RBL_PSM_ADDR_THRESH_BASE        0x080u
#define RBL_PSM_ADDR_TIMEOUT_BASE       0x0C0u
#define RBL_PSM_ADDR_LOCK_TIME_BASE     0x0E0u
#define RBL_PSM_ADDR_COUNTER_BASE       0x100u

/* Register arrays, by class, domain or counter index */
#define RBL_PSM_ADDR_THRESH(c)          (RBL_PSM_ADDR_THRESH_BASE + 4u * (unsigned)(c))
#define RBL_PSM_ADDR_TIMEOUT(d)         (RBL_PSM_ADDR_TIMEOUT_BASE + 4u * (unsigned)(d))
#define RBL_PSM_ADDR_LOCK_TIME(d)       (RBL_PSM_ADDR_LOCK_TIME_BASE + 4u * (unsigned)(d))
#define RBL_PSM_ADDR_COUNTER(i)         (RBL_PSM_ADDR_COUNTER_BASE + 4u * (unsigned)(i))

/* Build limits */
#define RBL_PSM_MAX_CLASSES             16u
#define RBL_PSM_MAX_DOMAINS             8u

/* ID */
#define RBL_PSM_ID_ID_SHIFT             0u
#define RBL_PSM_ID_ID_MASK              0xFFFFFFFFu
#define RBL_PSM_ID_VALUE                0x52500100u

/* CTRL */
#define RBL_PSM_CTRL_PS_EN_SHIFT        0u
#define RBL_PSM_CTRL_PS_EN_MASK         0x00000001u
#define RBL_PSM_CTRL_MODE_SHIFT         1u
#define RBL_PSM_CTRL_MODE_MASK          0x00000006u
#define RBL_PSM_CTRL_SW_WAKE_SHIFT      8u
#define RBL_PSM_CTRL_SW_WAKE_MASK       0x00000100u

/* STATUS */
#define RBL_PSM_STATUS_STATE_SHIFT      0u
#define RBL_PSM_STATUS_STATE_MASK       0x0000000Fu
#define RBL_PSM_STATUS_TARGET_SHIFT     4u
#define RBL_PSM_STATUS_TARGET_MASK      0x00000030u
#define RBL_PSM_STATUS_ALLOW_SHIFT      6u
#define RBL_PSM_STATUS_ALLOW_MASK       0x000001C0u
#define RBL_PSM_STATUS_LOCK_SHIFT       9u
#define RBL_PSM_STATUS_LOCK_MASK        0x00000200u
#define RBL_PSM_STATUS_PRED_SHIFT       10u
#define RBL_PSM_STATUS_PRED_MASK        0x00000400u
#define RBL_PSM_STATUS_ARMED_SHIFT      11u
#define RBL_PSM_STATUS_ARMED_MASK       0x00000800u
#define RBL_PSM_STATUS_TB_FAULT_SHIFT   12u
#define RBL_PSM_STATUS_TB_FAULT_MASK    0x00001000u
#define RBL_PSM_STATUS_BURST_SHIFT      13u
#define RBL_PSM_STATUS_BURST_MASK       0x00002000u
#define RBL_PSM_STATUS_DEMAND_SHIFT     14u
#define RBL_PSM_STATUS_DEMAND_MASK      0x00004000u
#define RBL_PSM_STATUS_SYNC_SHIFT       15u
#define RBL_PSM_STATUS_SYNC_MASK        0x00008000u

/* IRQ_STATUS, IRQ_ENABLE, bits by cause below */
#define RBL_PSM_IRQ_STATUS_IRQ_SHIFT    0u
#define RBL_PSM_IRQ_STATUS_IRQ_MASK     0x000000FFu
#define RBL_PSM_IRQ_ENABLE_IRQ_EN_SHIFT 0u
#define RBL_PSM_IRQ_ENABLE_IRQ_EN_MASK  0x000000FFu

/* CAUSE */
#define RBL_PSM_CAUSE_CAUSE_SHIFT       0u
#define RBL_PSM_CAUSE_CAUSE_MASK        0x00000007u

/* PWR_STATUS and PWR_FAULT, one bit per domain */
#define RBL_PSM_PWR_STATUS_REQ_SHIFT    0u
#define RBL_PSM_PWR_STATUS_REQ_MASK     0x000000FFu
#define RBL_PSM_PWR_STATUS_ACK_SHIFT    8u
#define RBL_PSM_PWR_STATUS_ACK_MASK     0x0000FF00u
#define RBL_PSM_PWR_FAULT_FAULT_SHIFT   0u
#define RBL_PSM_PWR_FAULT_FAULT_MASK    0x000000FFu

/* Timers, in frames */
#define RBL_PSM_T_HOLD_FRAMES_SHIFT     0u
#define RBL_PSM_T_HOLD_FRAMES_MASK      0x0000FFFFu
#define RBL_PSM_T_AWARE_FRAMES_SHIFT    0u
#define RBL_PSM_T_AWARE_FRAMES_MASK     0x0000FFFFu
#define RBL_PSM_T_LOWPOWER_FRAMES_SHIFT 0u
#define RBL_PSM_T_LOWPOWER_FRAMES_MASK  0x0000FFFFu
#define RBL_PSM_T_SLEEP_FRAMES_SHIFT    0u
#define RBL_PSM_T_SLEEP_FRAMES_MASK     0x0000FFFFu
#define RBL_PSM_T_LISTEN_FRAMES_SHIFT   0u
#define RBL_PSM_T_LISTEN_FRAMES_MASK    0x0000FFFFu

/* RETRY */
#define RBL_PSM_RETRY_INTERVAL_SHIFT    0u
#define RBL_PSM_RETRY_INTERVAL_MASK     0x0000FFFFu
#define RBL_PSM_RETRY_LIMIT_SHIFT       16u
#define RBL_PSM_RETRY_LIMIT_MASK        0x000F0000u

/* Grants and traffic, in main cycles */
#define RBL_PSM_GUARD_CYCLES_SHIFT      0u
#define RBL_PSM_GUARD_CYCLES_MASK       0x0000FFFFu
#define RBL_PSM_WARMUP_CYCLES_SHIFT     0u
#define RBL_PSM_WARMUP_CYCLES_MASK      0x00FFFFFFu
#define RBL_PSM_GAP_CYCLES_SHIFT        0u
#define RBL_PSM_GAP_CYCLES_MASK         0x00FFFFFFu
#define RBL_PSM_URGENT_CLASS_SHIFT      0u
#define RBL_PSM_URGENT_CLASS_MASK       0x0000000Fu
#define RBL_PSM_URGENT_EN_SHIFT         8u
#define RBL_PSM_URGENT_EN_MASK          0x00000100u

/* Estimator */
#define RBL_PSM_EST_GAIN_KP_SHIFT       0u
#define RBL_PSM_EST_GAIN_KP_MASK        0x0000FFFFu
#define RBL_PSM_EST_GAIN_KI_SHIFT       16u
#define RBL_PSM_EST_GAIN_KI_MASK        0xFFFF0000u
#define RBL_PSM_EST_OUTLIER_THRESH_SHIFT 0u
#define RBL_PSM_EST_OUTLIER_THRESH_MASK 0x0000FFFFu
#define RBL_PSM_EST_OUTLIER_RUN_SHIFT   16u
#define RBL_PSM_EST_OUTLIER_RUN_MASK    0x00FF0000u
#define RBL_PSM_EST_LOCK_BOUND_SHIFT    0u
#define RBL_PSM_EST_LOCK_BOUND_MASK     0x0000FFFFu
#define RBL_PSM_EST_LOCK_RUN_SHIFT      16u
#define RBL_PSM_EST_LOCK_RUN_MASK       0x00FF0000u

/*
 * Ratio, 15.32 cycles per sleep tick. Read RATIO_INT first: the read also
 * captures the fraction that the next RATIO_FRAC read returns. To load a
 * ratio, write RATIO_INT and RATIO_FRAC, then 1 to RATIO_LOAD.
 */
#define RBL_PSM_RATIO_INT_INT_SHIFT     0u
#define RBL_PSM_RATIO_INT_INT_MASK      0x00007FFFu
#define RBL_PSM_RATIO_FRAC_FRAC_SHIFT   0u
#define RBL_PSM_RATIO_FRAC_FRAC_MASK    0xFFFFFFFFu
#define RBL_PSM_RATIO_LOAD_LOAD_SHIFT   0u
#define RBL_PSM_RATIO_LOAD_LOAD_MASK    0x00000001u

/* Timebase */
#define RBL_PSM_DRIFT_GUARD_CYCLES_SHIFT 0u
#define RBL_PSM_DRIFT_GUARD_CYCLES_MASK 0x0000FFFFu
#define RBL_PSM_WDOG_THRESH_SHIFT       0u
#define RBL_PSM_WDOG_THRESH_MASK        0x00FFFFFFu
#define RBL_PSM_WDOG_RUN_SHIFT          24u
#define RBL_PSM_WDOG_RUN_MASK           0xFF000000u
#define RBL_PSM_PHASE_ERR_CYCLES_SHIFT  0u
#define RBL_PSM_PHASE_ERR_CYCLES_MASK   0xFFFFFFFFu
#define RBL_PSM_EST_ERR_CYCLES_SHIFT    0u
#define RBL_PSM_EST_ERR_CYCLES_MASK     0xFFFFFFFFu

/* Per class and per domain */
#define RBL_PSM_THRESH_OCC_SHIFT        0u
#define RBL_PSM_THRESH_OCC_MASK         0x0000FFFFu
#define RBL_PSM_TIMEOUT_CYCLES_SHIFT    0u
#define RBL_PSM_TIMEOUT_CYCLES_MASK     0x00FFFFFFu
#define RBL_PSM_LOCK_TIME_CYCLES_SHIFT  0u
#define RBL_PSM_LOCK_TIME_CYCLES_MASK   0x00FFFFFFu
#define RBL_PSM_COUNTER_COUNT_SHIFT     0u
#define RBL_PSM_COUNTER_COUNT_MASK      0xFFFFFFFFu

/* Field reset values */
#define RBL_PSM_RST_T_HOLD              8u
#define RBL_PSM_RST_T_AWARE             8u
#define RBL_PSM_RST_T_LOWPOWER          160u
#define RBL_PSM_RST_T_SLEEP             1600u
#define RBL_PSM_RST_T_LISTEN            16u
#define RBL_PSM_RST_RETRY_INTERVAL      16u
#define RBL_PSM_RST_RETRY_LIMIT         3u
#define RBL_PSM_RST_GUARD               64u
#define RBL_PSM_RST_WARMUP              31200u
#define RBL_PSM_RST_GAP                 62208u
#define RBL_PSM_RST_KP                  0x4000u
#define RBL_PSM_RST_KI                  0x0100u
#define RBL_PSM_RST_OUTLIER_THRESH      64u
#define RBL_PSM_RST_OUTLIER_RUN         4u
#define RBL_PSM_RST_LOCK_BOUND          8u
#define RBL_PSM_RST_LOCK_RUN            64u
#define RBL_PSM_RST_RATIO_INT           18984u
#define RBL_PSM_RST_RATIO_FRAC          0x60000000u
#define RBL_PSM_RST_DRIFT_GUARD         0x0BAAu
#define RBL_PSM_RST_WDOG_THRESH         60000u
#define RBL_PSM_RST_WDOG_RUN            4u
#define RBL_PSM_RST_THRESH              0xFFFFu
#define RBL_PSM_RST_TIMEOUT             124416u
#define RBL_PSM_RST_LOCK_TIME           12442u

/* Interrupt causes, bit numbers in IRQ_STATUS and IRQ_ENABLE */
#define RBL_PSM_IRQ_WAKE                0u
#define RBL_PSM_IRQ_ENTRY               1u
#define RBL_PSM_IRQ_PWR_FAULT           2u
#define RBL_PSM_IRQ_REQ_FAIL            3u
#define RBL_PSM_IRQ_OSC_FAULT           4u
#define RBL_PSM_IRQ_GRANT_MISS          5u
#define RBL_PSM_IRQ_EST_REINIT          6u
#define RBL_PSM_IRQ_PHASE_ERR           7u
#define RBL_PSM_NUM_IRQS                8u

/* Event counters, index into COUNTER */
#define RBL_PSM_CNT_WAKE_FORCED         0u
#define RBL_PSM_CNT_WAKE_REMOTE         1u
#define RBL_PSM_CNT_WAKE_TRAFFIC        2u
#define RBL_PSM_CNT_WAKE_SOFTWARE       3u
#define RBL_PSM_CNT_WAKE_TIMEBASE       4u
#define RBL_PSM_CNT_ENTRY_DOZE          5u
#define RBL_PSM_CNT_ENTRY_CYCLIC        6u
#define RBL_PSM_CNT_ENTRY_WATCH         7u
#define RBL_PSM_CNT_GRANT_MISS          8u
#define RBL_PSM_CNT_PWR_TIMEOUT         9u
#define RBL_PSM_CNT_PWR_DROP            10u
#define RBL_PSM_CNT_REQ_RETRY           11u
#define RBL_PSM_CNT_REQ_SUPERSEDE       12u
#define RBL_PSM_CNT_REQ_FAIL            13u
#define RBL_PSM_CNT_ACK_MISMATCH        14u
#define RBL_PSM_CNT_EST_OUTLIER         15u
#define RBL_PSM_CNT_OSC_FAULT           16u
#define RBL_PSM_CNT_GRANT_SERVED        17u
#define RBL_PSM_NUM_COUNTERS            18u

/* Engine states in STATUS.STATE */
#define RBL_PSM_ST_ACTIVE_HELD          0u
#define RBL_PSM_ST_ACTIVE_FREE          1u
#define RBL_PSM_ST_DOZE_AWARE           2u
#define RBL_PSM_ST_DOZE                 3u
#define RBL_PSM_ST_SLEEP_AWARE          4u
#define RBL_PSM_ST_ASLEEP               5u
#define RBL_PSM_ST_LISTEN               6u
#define RBL_PSM_ST_WATCH_AWARE          7u
#define RBL_PSM_ST_WATCH_OFF            8u
#define RBL_PSM_ST_WATCH_ON             9u

/* Power targets in STATUS.TARGET */
#define RBL_PSM_TGT_OFF                 0u
#define RBL_PSM_TGT_RX                  1u
#define RBL_PSM_TGT_FULL                2u

/* Modes in CTRL.MODE, also bit numbers of STATUS.ALLOW */
#define RBL_PSM_MODE_DOZE               0u
#define RBL_PSM_MODE_CYCLIC             1u
#define RBL_PSM_MODE_WATCH              2u
#define RBL_PSM_MODE_NONE               3u

/* Wake causes in CAUSE */
#define RBL_PSM_CAUSE_NONE              0u
#define RBL_PSM_CAUSE_FORCED            1u
#define RBL_PSM_CAUSE_REMOTE            2u
#define RBL_PSM_CAUSE_TRAFFIC           3u
#define RBL_PSM_CAUSE_SOFTWARE          4u
#define RBL_PSM_CAUSE_TIMEBASE          5u
#define RBL_PSM_CAUSE_REQ_FAIL          6u

#endif /* RBL_PSM_REGS_H */
