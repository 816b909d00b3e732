/* ========================================================================== */
/* fw_rcs_regs.h : register map of the chirp sequencer                       */
/* ========================================================================== */

#ifndef FW_RCS_REGS_H
#define FW_RCS_REGS_H

/* Global registers */
#define FW_REG_ID             0x000u
#define FW_REG_BUILD          0x004u
#define FW_REG_CTRL           0x008u
#define FW_REG_STATUS         0x00Cu
#define FW_REG_COMMIT         0x010u
#define FW_REG_CFG_ERR        0x014u
#define FW_REG_IRQ_RAW        0x018u
#define FW_REG_IRQ_EN         0x01Cu
#define FW_REG_IRQ_STATUS     0x020u
#define FW_REG_LATE_COUNT     0x024u
#define FW_REG_LATE_CAUSE     0x028u
#define FW_REG_OVERRUN_COUNT  0x02Cu
#define FW_REG_FRAME_STATUS   0x030u

/* Frame and event timing (shadowed) */
#define FW_REG_FRAME_CFG      0x040u
#define FW_REG_FRAME_COUNT    0x044u
#define FW_REG_FRAME_PERIOD   0x048u
#define FW_REG_TX_TIMING      0x050u
#define FW_REG_RX_TIMING      0x054u
#define FW_REG_ADC_CFG        0x058u

/* Cascade */
#define FW_REG_CSYNC_CFG      0x060u
#define FW_REG_FS_LATENCY     0x064u
#define FW_REG_CSYNC_STATUS   0x068u
#define FW_REG_CSYNC_PHI      0x06Cu
#define FW_REG_CSYNC_DELAY    0x070u
#define FW_REG_CSYNC_ERR_CNT  0x074u

/* Power */
#define FW_REG_PWR_LAT(d)     (0x080u + 4u * (unsigned)(d))
#define FW_REG_PWR_HOLD       0x090u
#define FW_REG_PWR_IDLE       0x094u
#define FW_REG_PWR_FORCE      0x098u
#define FW_REG_PWR_STATUS     0x09Cu
#define FW_REG_DEEP_IDLE_FLAG 0x0D0u
#define FW_REG_DEEP_IDLE_CNT  0x0D4u

/* Time base and timestamps */
#define FW_REG_TIME_LO        0x0A0u
#define FW_REG_TIME_HI        0x0A4u
#define FW_REG_TIME_FRAC      0x0A8u
#define FW_REG_TIME_LOAD_LO   0x0ACu
#define FW_REG_TIME_LOAD_HI   0x0B0u
#define FW_REG_TS_CFG         0x0B4u
#define FW_REG_TS_STATUS      0x0B8u
#define FW_REG_TS_TIME_LO     0x0BCu
#define FW_REG_TS_TIME_HI     0x0C0u
#define FW_REG_TS_INFO        0x0C4u
#define FW_REG_TS_POP         0x0C8u

/* Sub-frames */
#define FW_REG_SF_RANGE(s)       (0x100u + 16u * (unsigned)(s))
#define FW_REG_SF_REPEAT(s)      (0x104u + 16u * (unsigned)(s))
#define FW_REG_SF_BURST_IDLE(s)  (0x108u + 16u * (unsigned)(s))

/* Profiles */
#define FW_REG_PROFILE(p)     (0x400u + 32u * (unsigned)(p))
#define FW_PRF_START          0x00u
#define FW_PRF_SLOPE          0x04u
#define FW_PRF_TIMING         0x08u
#define FW_PRF_ADC            0x0Cu
#define FW_PRF_RET_SLOPE      0x10u
#define FW_PRF_TX             0x14u
#define FW_PRF_PH_INIT        0x18u
#define FW_PRF_PH_INC         0x1Cu

/* Chirp table */
#define FW_REG_TABLE(i)       (0x800u + 4u * (unsigned)(i))

/* ID */
#define FW_ID_MAGIC           0x4657u
#define FW_ID_MAJOR           0x01u
#define FW_ID_MINOR           0x00u

/* CTRL bits */
#define FW_CTRL_START         (1u << 0)
#define FW_CTRL_STOP          (1u << 1)
#define FW_CTRL_ABORT         (1u << 2)
#define FW_CTRL_ROUND         (1u << 3)

/* STATUS bits */
#define FW_STATUS_RUN_ACTIVE     (1u << 0)
#define FW_STATUS_FRAME_PENDING  (1u << 1)
#define FW_STATUS_FRAME_ACTIVE   (1u << 2)
#define FW_STATUS_STOP_PENDING   (1u << 3)
#define FW_STATUS_COMMIT_BUSY    (1u << 4)
#define FW_STATUS_SWAP_PENDING   (1u << 5)
#define FW_STATUS_TABLE_BUSY     (1u << 6)
#define FW_STATUS_ROUND_ACTIVE   (1u << 8)

/* DEEP_IDLE_FLAG bits */
#define FW_DEEP_IDLE_ENTERED     (1u << 0)

/* CFG_ERR fields */
#define FW_CFG_ERR_RULE(v)    ((v) & 0xFu)
#define FW_CFG_ERR_INDEX(v)   (((v) >> 8) & 0xFu)
#define FW_CFG_ERR_FAILED     (1u << 31)

/* Commit rules */
#define FW_RULE_NONE          0u
#define FW_RULE_STEPS         1u
#define FW_RULE_TX_IDLE       2u
#define FW_RULE_RX_IDLE       3u
#define FW_RULE_ADC_WINDOW    4u
#define FW_RULE_SF_RANGE      5u
#define FW_RULE_SF_REPEAT     6u
#define FW_RULE_ROLE          7u
#define FW_RULE_FS_LATENCY    8u
#define FW_RULE_PERIOD        9u
#define FW_RULE_ADC_DIV       10u

/* Interrupt bits */
#define FW_IRQ_FRAME_START    (1u << 0)
#define FW_IRQ_FRAME_END      (1u << 1)
#define FW_IRQ_CFG_APPLIED    (1u << 2)
#define FW_IRQ_CFG_ERROR      (1u << 3)
#define FW_IRQ_LATE           (1u << 4)
#define FW_IRQ_TRIG_OVERRUN   (1u << 5)
#define FW_IRQ_CSYNC_DONE     (1u << 6)
#define FW_IRQ_CSYNC_ERROR    (1u << 7)
#define FW_IRQ_PWR_ERROR      (1u << 8)
#define FW_IRQ_TS_LEVEL       (1u << 9)
#define FW_IRQ_TS_OVERFLOW    (1u << 10)
#define FW_IRQ_RUN_END        (1u << 11)

/* Late causes */
#define FW_LATE_DESC          (1u << 0)
#define FW_LATE_RETURN        (1u << 1)
#define FW_LATE_PLL           (1u << 2)
#define FW_LATE_TX            (1u << 3)
#define FW_LATE_RX            (1u << 4)
#define FW_LATE_ADC           (1u << 5)

/* Field packing */
#define FW_FRAME_CFG(src_sw, src_trig, last_sf) \
  (((src_sw) & 1u) | (((src_trig) & 1u) << 1) | (((last_sf) & 3u) << 4))
#define FW_LEAD_LAG(lead, lag)      (((lead) & 0xFFFu) | (((lag) & 0xFFFu) << 16))
#define FW_CSYNC_CFG(role, pos, last, auto_round, rounds) \
  (((role) & 3u) | (((pos) & 7u) << 4) | (((last) & 1u) << 8) | \
   (((auto_round) & 1u) << 9) | (((rounds) & 0xFu) << 12))
#define FW_PWR_LAT(wake, off)       (((wake) & 0xFFFFu) | (((off) & 0xFFFFu) << 16))
#define FW_TS_CFG(frame_en, chirp_en, align, level) \
  (((frame_en) & 1u) | (((chirp_en) & 1u) << 1) | (((align) & 1u) << 2) | \
   (((level) & 0x1Fu) << 8))
#define FW_PRF_TIMING_VAL(idle, steps)   (((idle) & 0xFFFFu) | (((steps) & 0xFFFFu) << 16))
#define FW_PRF_ADC_VAL(start, count)     (((start) & 0xFFFFu) | (((count) & 0xFFFFu) << 16))
#define FW_SF_RANGE_VAL(start, len)      (((start) & 0xFFFFu) | (((len) & 0xFFFFu) << 16))
#define FW_SF_REPEAT_VAL(loops, bursts)  (((loops) & 0xFFFFu) | (((bursts) & 0xFFFFu) << 16))
#define FW_TABLE_ENTRY(profile, tx_en, bpm) \
  (((profile) & 0xFu) | (((tx_en) & 0xFu) << 4) | (((bpm) & 0xFu) << 8))

/* Roles and domains */
#define FW_ROLE_SINGLE        0u
#define FW_ROLE_MASTER        1u
#define FW_ROLE_SLAVE         2u
#define FW_DOM_PLL            0u
#define FW_DOM_TX             1u
#define FW_DOM_RX             2u
#define FW_DOM_ADC            3u

/* Time constants */
#define FW_TICK_CYCLES        4u
#define FW_FS_GUARD           32u
#define FW_HOP_CYCLES         32u
#define FW_SYNC_ALLOW         3u

#endif
