/* ========================================================================== */
/* fw_rlc_regs.h : register map of the calibration engine                    */
/* ========================================================================== */

#ifndef FW_RLC_REGS_H
#define FW_RLC_REGS_H

/* Control and status */
#define FW_RLC_REG_ID               0x000u
#define FW_RLC_REG_BUILD            0x004u
#define FW_RLC_REG_CTRL             0x008u
#define FW_RLC_REG_CMD              0x00Cu
#define FW_RLC_REG_STATUS           0x010u
#define FW_RLC_REG_PROF_EN          0x014u

/* Learning settings, refused while LEARN_BUSY is set */
#define FW_RLC_REG_MEAS_LAT         0x018u
#define FW_RLC_REG_LEAD             0x01Cu
#define FW_RLC_REG_GAIN_SHIFT       0x020u
#define FW_RLC_REG_NODE_LIMIT       0x024u
#define FW_RLC_REG_CONV_THRESH      0x028u

/* Residual and interrupts */
#define FW_RLC_REG_RESIDUAL         0x02Cu
#define FW_RLC_REG_RESID_INFO       0x030u
#define FW_RLC_REG_IRQ_STATUS       0x034u
#define FW_RLC_REG_IRQ_EN           0x038u

/* Event counters, any write clears */
#define FW_RLC_REG_LEARN_COUNT      0x040u
#define FW_RLC_REG_SKIP_COUNT       0x044u
#define FW_RLC_REG_MISS_COUNT       0x048u
#define FW_RLC_REG_NSAT_COUNT       0x04Cu
#define FW_RLC_REG_FSAT_COUNT       0x050u
#define FW_RLC_REG_TAG_COUNT        0x054u

/* Profiles and node table */
#define FW_RLC_REG_SEG_SHIFT(q)     (0x080u + 4u * (unsigned)(q))
#define FW_RLC_REG_TABLE(a)         (0x1000u + 4u * (unsigned)(a))
#define FW_RLC_REG_NODE(q, k)       FW_RLC_REG_TABLE(64u * (unsigned)(q) + (unsigned)(k))

/* ID and BUILD */
#define FW_RLC_ID_MAGIC             0x524Cu
#define FW_RLC_ID_MAJOR             0x01u
#define FW_RLC_ID_MINOR             0x00u
#define FW_RLC_BUILD_PROFILES(v)    ((v) & 0x1Fu)

/* CTRL modes */
#define FW_RLC_MODE_BYPASS          0u
#define FW_RLC_MODE_APPLY           1u
#define FW_RLC_MODE_LEARN           2u
#define FW_RLC_CTRL_MODE(v)         ((v) & 3u)

/* CMD bits */
#define FW_RLC_CMD_CLEAR            (1u << 0)

/* STATUS fields */
#define FW_RLC_STATUS_LEARN_BUSY    (1u << 0)
#define FW_RLC_STATUS_CLEAR_BUSY    (1u << 1)
#define FW_RLC_STATUS_MODE(v)       (((v) >> 4) & 3u)
#define FW_RLC_STATUS_IN_FLIGHT(v)  (((v) >> 8) & 0x1Fu)

/* RESID_INFO fields */
#define FW_RLC_RESID_PROFILE(v)     ((v) & 0xFu)
#define FW_RLC_RESID_WRITTEN        (1u << 31)

/* Interrupt bits */
#define FW_RLC_IRQ_CONVERGED        (1u << 0)
#define FW_RLC_IRQ_NODE_SAT         (1u << 1)
#define FW_RLC_IRQ_FCW_SAT          (1u << 2)
#define FW_RLC_IRQ_MISSING          (1u << 3)
#define FW_RLC_IRQ_SKIPPED          (1u << 4)
#define FW_RLC_IRQ_TAG_ERROR        (1u << 5)
#define FW_RLC_IRQ_ALL              0x3Fu

/* Field limits */
#define FW_RLC_NODES                64u
#define FW_RLC_MAX_PROFILES         16u
#define FW_RLC_SEG_SHIFT_MIN        4u
#define FW_RLC_SEG_SHIFT_MAX        12u
#define FW_RLC_SEG_SHIFT_RESET      4u
#define FW_RLC_MEAS_LAT_MAX         0xFFu
#define FW_RLC_LEAD_MAX             0x1FFu
#define FW_RLC_GAIN_SHIFT_MAX       0x1Fu
#define FW_RLC_NODE_LIMIT_MAX       0x7FFFFFu
#define FW_RLC_NODE_MASK            0xFFFFFFu

/* Transfer timing in wait states */
#define FW_RLC_REG_WAIT             2u
#define FW_RLC_TABLE_WAIT_MAX       16u

#endif
