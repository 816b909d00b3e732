/* ========================================================================== */
/* fw_rim_regs.h : register map of the interference mitigation block         */
/* ========================================================================== */

#ifndef FW_RIM_REGS_H
#define FW_RIM_REGS_H

/* Identification */
#define FW_RIM_REG_ID               0x000u
#define FW_RIM_REG_BUILD            0x004u

/* Settings, written to the shadow and refused while PENDING is set */
#define FW_RIM_REG_MODE             0x008u
#define FW_RIM_REG_CH_EN            0x00Cu
#define FW_RIM_REG_DETECT           0x010u
#define FW_RIM_REG_LEVEL_CTRL       0x014u
#define FW_RIM_REG_LEVEL_INIT       0x018u
#define FW_RIM_REG_THR_MULT         0x01Cu
#define FW_RIM_REG_THR_FLOOR        0x020u
#define FW_RIM_REG_CLIP_LEVEL       0x024u
#define FW_RIM_REG_MASK             0x028u
#define FW_RIM_REG_HEAVY_LIMIT      0x02Cu

/* Control, status and interrupts */
#define FW_RIM_REG_APPLY            0x030u
#define FW_RIM_REG_STATUS           0x034u
#define FW_RIM_REG_IRQ_STATUS       0x038u
#define FW_RIM_REG_IRQ_EN           0x03Cu

/* Event counters, any write clears */
#define FW_RIM_REG_CHIRP_COUNT      0x040u
#define FW_RIM_REG_INTF_COUNT       0x044u
#define FW_RIM_REG_HEAVY_COUNT      0x048u
#define FW_RIM_REG_BURST_COUNT      0x04Cu
#define FW_RIM_REG_MASKED_COUNT     0x050u
#define FW_RIM_REG_TAG_COUNT        0x054u

/* Last chirp report */
#define FW_RIM_REG_RPT_MASKED       0x060u
#define FW_RIM_REG_RPT_BURSTS       0x064u
#define FW_RIM_REG_RPT_FLAGS        0x068u

/* Channel levels */
#define FW_RIM_REG_LEVEL(c)         (0x080u + 4u * (unsigned)(c))

/* ID and BUILD */
#define FW_RIM_ID_MAGIC             0x5249u
#define FW_RIM_ID_MAJOR             0x01u
#define FW_RIM_ID_MINOR             0x01u
#define FW_RIM_BUILD_NUM_RX(v)      ((v) & 7u)

/* MODE */
#define FW_RIM_MODE_BYPASS          0u
#define FW_RIM_MODE_DETECT          1u
#define FW_RIM_MODE_SUPPRESS        2u
#define FW_RIM_MODE(v)              ((v) & 3u)

/* CH_EN */
#define FW_RIM_CH_EN(c)             (1u << (c))

/* DETECT fields */
#define FW_RIM_DETECT_JOINT         (1u << 0)
#define FW_RIM_DETECT_VOTES(v)      (((v) & 7u) << 4)
#define FW_RIM_DETECT_ORDER(v)      (((v) & 3u) << 8)
#define FW_RIM_DETECT_GET_VOTES(v)  (((v) >> 4) & 7u)
#define FW_RIM_DETECT_GET_ORDER(v)  (((v) >> 8) & 3u)

/* LEVEL_CTRL fields */
#define FW_RIM_LEVEL_SHIFT(v)       ((v) & 0xFu)
#define FW_RIM_LEVEL_CARRY          (1u << 8)

/* MASK fields */
#define FW_RIM_MASK_PRE(v)          ((v) & 0x3Fu)
#define FW_RIM_MASK_POST(v)         (((v) & 0xFFu) << 8)
#define FW_RIM_MASK_TAPER(v)        (((v) & 0x3Fu) << 16)
#define FW_RIM_MASK_GAP(v)          (((v) & 0x3Fu) << 24)
#define FW_RIM_MASK_GET_PRE(v)      ((v) & 0x3Fu)
#define FW_RIM_MASK_GET_POST(v)     (((v) >> 8) & 0xFFu)
#define FW_RIM_MASK_GET_TAPER(v)    (((v) >> 16) & 0x3Fu)
#define FW_RIM_MASK_GET_GAP(v)      (((v) >> 24) & 0x3Fu)

/* APPLY */
#define FW_RIM_APPLY                (1u << 0)

/* STATUS fields */
#define FW_RIM_STATUS_PENDING       (1u << 0)
#define FW_RIM_STATUS_OPEN          (1u << 1)
#define FW_RIM_STATUS_BUSY          (1u << 2)
#define FW_RIM_STATUS_MODE(v)       (((v) >> 4) & 3u)

/* RPT_FLAGS fields */
#define FW_RIM_RPT_HEAVY            (1u << 0)
#define FW_RIM_RPT_TAG_ERROR        (1u << 1)
#define FW_RIM_RPT_INTERFERED       (1u << 2)
#define FW_RIM_RPT_VALID            (1u << 31)

/* Interrupt bits */
#define FW_RIM_IRQ_INTERFERED       (1u << 0)
#define FW_RIM_IRQ_HEAVY            (1u << 1)
#define FW_RIM_IRQ_TAG_ERROR        (1u << 2)
#define FW_RIM_IRQ_ALL              0x7u

/* Reset values common to both builds */
#define FW_RIM_ID_RESET             0x52490101u
#define FW_RIM_LEVEL_RESET          0x3FFFFu
#define FW_RIM_CH_EN_RESET(n)       ((1u << (n)) - 1u)

/* Reset values of the large build (4 channels) */
#define FW_RIM_LARGE_MODE_RESET        0x0u
#define FW_RIM_LARGE_DETECT_RESET      0x221u
#define FW_RIM_LARGE_LEVEL_CTRL_RESET  0x108u
#define FW_RIM_LARGE_LEVEL_INIT_RESET  0x3FFFFu
#define FW_RIM_LARGE_THR_MULT_RESET    30u
#define FW_RIM_LARGE_THR_FLOOR_RESET   8u
#define FW_RIM_LARGE_CLIP_LEVEL_RESET  0u
#define FW_RIM_LARGE_MASK_RESET        0x14080303u
#define FW_RIM_LARGE_HEAVY_LIMIT_RESET 64u

/* Reset values of the small build (2 channels) */
#define FW_RIM_SMALL_MODE_RESET        0x0u
#define FW_RIM_SMALL_DETECT_RESET      0x211u
#define FW_RIM_SMALL_LEVEL_CTRL_RESET  0x108u
#define FW_RIM_SMALL_LEVEL_INIT_RESET  0x3FFFFu
#define FW_RIM_SMALL_THR_MULT_RESET    44u
#define FW_RIM_SMALL_THR_FLOOR_RESET   8u
#define FW_RIM_SMALL_CLIP_LEVEL_RESET  0u
#define FW_RIM_SMALL_MASK_RESET        0x28080707u
#define FW_RIM_SMALL_HEAVY_LIMIT_RESET 64u

/* Reset value of a settings register in a build of n channels, where NAME
   is MODE, DETECT, LEVEL_CTRL, LEVEL_INIT, THR_MULT, THR_FLOOR, CLIP_LEVEL,
   MASK or HEAVY_LIMIT */
#define FW_RIM_SMALL_RX             2u
#define FW_RIM_RESET(NAME, n)       ((n) > FW_RIM_SMALL_RX ? FW_RIM_LARGE_##NAME##_RESET \
                                                           : FW_RIM_SMALL_##NAME##_RESET)

/* Field limits */
#define FW_RIM_MAX_RX               4u
#define FW_RIM_VOTES_MAX            7u
#define FW_RIM_ORDER_MIN            1u
#define FW_RIM_ORDER_MAX            2u
#define FW_RIM_LEVEL_SHIFT_MIN      3u
#define FW_RIM_LEVEL_SHIFT_MAX      10u
#define FW_RIM_LEVEL_MASK           0x3FFFFu
#define FW_RIM_THR_MULT_MAX         0xFFu
#define FW_RIM_CLIP_LEVEL_MAX       0xFFFFu
#define FW_RIM_PRE_MAX              63u
#define FW_RIM_POST_MAX             255u
#define FW_RIM_TAPER_MAX            32u
#define FW_RIM_GAP_MAX              63u
#define FW_RIM_TAPER_VALID(t)       ((t) == 0u || (t) == 4u || (t) == 8u || (t) == 16u || (t) == 32u)
#define FW_RIM_HEAVY_LIMIT_MAX      0xFFFFu

/* Stream timing */
#define FW_RIM_DEPTH                128u
#define FW_RIM_DELAY                112u
#define FW_RIM_OUT_LAT              14u
#define FW_RIM_LAG                  8u
#define FW_RIM_APPLY_GAP            128u

/* Transfer timing in wait states */
#define FW_RIM_REG_WAIT             2u

#endif
