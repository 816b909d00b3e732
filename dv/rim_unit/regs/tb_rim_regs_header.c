/* ========================================================================== */
/* tb_rim_regs_header.c : register header reset values for the testbench      */
/* ========================================================================== */

#include "../../../sw/fw_rim_regs.h"

/* Reset value of the register at addr in a build of num_rx channels, or
   all ones for an address that the header gives no reset value */
unsigned int tb_rim_header_reset(unsigned int addr, unsigned int num_rx) {
  switch (addr) {
    case FW_RIM_REG_ID:          return FW_RIM_ID_RESET;
    case FW_RIM_REG_MODE:        return FW_RIM_RESET(MODE, num_rx);
    case FW_RIM_REG_CH_EN:       return FW_RIM_CH_EN_RESET(num_rx);
    case FW_RIM_REG_DETECT:      return FW_RIM_RESET(DETECT, num_rx);
    case FW_RIM_REG_LEVEL_CTRL:  return FW_RIM_RESET(LEVEL_CTRL, num_rx);
    case FW_RIM_REG_LEVEL_INIT:  return FW_RIM_RESET(LEVEL_INIT, num_rx);
    case FW_RIM_REG_THR_MULT:    return FW_RIM_RESET(THR_MULT, num_rx);
    case FW_RIM_REG_THR_FLOOR:   return FW_RIM_RESET(THR_FLOOR, num_rx);
    case FW_RIM_REG_CLIP_LEVEL:  return FW_RIM_RESET(CLIP_LEVEL, num_rx);
    case FW_RIM_REG_MASK:        return FW_RIM_RESET(MASK, num_rx);
    case FW_RIM_REG_HEAVY_LIMIT: return FW_RIM_RESET(HEAVY_LIMIT, num_rx);
    default:
      if (addr >= FW_RIM_REG_LEVEL(0) && addr < FW_RIM_REG_LEVEL(FW_RIM_MAX_RX)) {
        return FW_RIM_LEVEL_RESET;
      }
      return 0xFFFFFFFFu;
  }
}

/* Fields of the MASK register as the header packs them */
unsigned int tb_rim_header_mask(unsigned int pre, unsigned int post, unsigned int taper,
                                unsigned int gap) {
  return FW_RIM_MASK_PRE(pre) | FW_RIM_MASK_POST(post) | FW_RIM_MASK_TAPER(taper) |
         FW_RIM_MASK_GAP(gap);
}

/* GAP field of a MASK word as the header reads it */
unsigned int tb_rim_header_gap(unsigned int word) {
  return FW_RIM_MASK_GET_GAP(word);
}
