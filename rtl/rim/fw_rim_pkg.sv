// ============================================================================
// fw_rim_pkg.sv : interference mitigation types, limits and registers
// ============================================================================

package fw_rim_pkg;

  // ==========================================================================
  // Build limits, widths
  // ==========================================================================

  localparam int RIM_MAX_RX = 4;
  localparam int RIM_SMP_W = 16;
  localparam int RIM_DEPTH = 128;
  localparam int RIM_IDX_W = 7;
  localparam int RIM_DELAY = 112;
  localparam int RIM_PRE_MAX = 63;
  localparam int RIM_POST_MAX = 255;
  localparam int RIM_TAPER_MAX = 32;
  localparam int RIM_GAP_MAX = 63;
  localparam int RIM_LOOK = RIM_PRE_MAX + RIM_TAPER_MAX;
  localparam int RIM_LOOK_W = 7;

  localparam int RIM_H_W = 18;
  localparam int RIM_LEVEL_W = 18;
  localparam int RIM_SUM_W = 28;
  localparam int RIM_THR_W = 23;
  localparam int RIM_MULT_W = 8;
  localparam int RIM_CLIP_W = 16;
  localparam int RIM_SHIFT_W = 4;
  localparam int RIM_VOTES_W = 3;
  localparam int RIM_PRE_W = 6;
  localparam int RIM_POST_W = 8;
  localparam int RIM_TAPER_W = 6;
  localparam int RIM_GAP_W = 6;
  localparam int RIM_HOLD_W = RIM_POST_W;
  localparam int RIM_DIST_W = 6;
  localparam int RIM_WEIGHT_W = 15;
  localparam int RIM_RPT_W = 16;
  localparam int RIM_COUNT_W = 32;
  localparam int RIM_MODE_W = 2;
  localparam int RIM_APB_ADDR_W = 12;
  localparam int RIM_APB_DATA_W = 32;
  localparam int RIM_APB_WORD_LSB = $clog2(RIM_APB_DATA_W / 8);

  // ==========================================================================
  // Timing constants
  // ==========================================================================

  // Cycles from a presented vector, or from the close, to its output
  localparam int RIM_OUT_LAT = 14;
  // Vectors between a completed level block and its first user
  localparam int RIM_LAG = 8;
  // Seen vectors without a clean one that raise a channel's level
  localparam int RIM_STARVE = 1024;
  localparam int RIM_STARVE_W = 11;
  // Accepted vectors between two settings changes taking effect
  localparam int RIM_APPLY_GAP = 128;
  localparam int RIM_SHIFT_MIN = 3;
  localparam int RIM_SHIFT_MAX = 10;

  // Stage budget inside the block. A vector presented in cycle a leaves
  // fw_rim_in in cycle a + 2, its detection flags leave fw_rim_detect in
  // cycle a + 5, it can be launched from the store in cycle a + 6, its mask
  // leaves fw_rim_mask RIM_MASK_LAT cycles after the launch, together with
  // the RAM data, and fw_rim_out drives it RIM_OUT_STAGES cycles later.
  localparam int RIM_IN_LAT = 2;
  localparam int RIM_DET_LAT = 3;
  localparam int RIM_MASK_LAT = 5;
  localparam int RIM_OUT_STAGES = 3;

  // ==========================================================================
  // Modes
  // ==========================================================================

  typedef enum logic [RIM_MODE_W-1:0] {
    RIM_MODE_BYPASS   = RIM_MODE_W'(0),
    RIM_MODE_DETECT   = RIM_MODE_W'(1),
    RIM_MODE_SUPPRESS = RIM_MODE_W'(2),
    RIM_MODE_RSVD     = RIM_MODE_W'(3)
  } rim_mode_e;

  // ==========================================================================
  // Register map (byte offsets)
  // ==========================================================================

  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_ID = 12'h000;
  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_BUILD = 12'h004;
  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_MODE = 12'h008;
  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_CH_EN = 12'h00C;
  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_DETECT = 12'h010;
  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_LEVEL_CTRL = 12'h014;
  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_LEVEL_INIT = 12'h018;
  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_THR_MULT = 12'h01C;
  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_THR_FLOOR = 12'h020;
  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_CLIP_LEVEL = 12'h024;
  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_MASK = 12'h028;
  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_HEAVY_LIMIT = 12'h02C;
  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_APPLY = 12'h030;
  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_STATUS = 12'h034;
  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_IRQ_STATUS = 12'h038;
  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_IRQ_EN = 12'h03C;

  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_CHIRP_CNT = 12'h040;
  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_INTF_CNT = 12'h044;
  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_HEAVY_CNT = 12'h048;
  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_BURST_CNT = 12'h04C;
  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_MASKED_CNT = 12'h050;
  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_TAG_CNT = 12'h054;

  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_RPT_MASKED = 12'h060;
  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_RPT_BURSTS = 12'h064;
  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_RPT_FLAGS = 12'h068;

  localparam logic [RIM_APB_ADDR_W-1:0] RIM_REG_LEVEL = 12'h080;

  localparam int RIM_ID_MAGIC_W = 16;
  localparam int RIM_VERSION_W = 8;
  localparam logic [RIM_ID_MAGIC_W-1:0] RIM_ID_MAGIC = 16'h5249;
  localparam logic [RIM_VERSION_W-1:0] RIM_ID_MAJOR = 8'h01;
  localparam logic [RIM_VERSION_W-1:0] RIM_ID_MINOR = 8'h01;

  // ==========================================================================
  // Register fields
  // ==========================================================================

  localparam int RIM_DETECT_JOINT = 0;
  localparam int RIM_DETECT_VOTES_LSB = 4;
  localparam int RIM_DETECT_ORDER_LSB = 8;
  localparam int RIM_DETECT_ORDER_W = 2;
  localparam int RIM_LEVEL_SHIFT_LSB = 0;
  localparam int RIM_LEVEL_CARRY = 8;
  localparam int RIM_MASK_PRE_LSB = 0;
  localparam int RIM_MASK_POST_LSB = 8;
  localparam int RIM_MASK_TAPER_LSB = 16;
  localparam int RIM_MASK_GAP_LSB = 24;
  localparam int RIM_APPLY_BIT = 0;
  localparam int RIM_STATUS_PENDING = 0;
  localparam int RIM_STATUS_OPEN = 1;
  localparam int RIM_STATUS_BUSY = 2;
  localparam int RIM_STATUS_MODE_LSB = 4;
  localparam int RIM_FLAGS_HEAVY = 0;
  localparam int RIM_FLAGS_TAG_ERROR = 1;
  localparam int RIM_FLAGS_INTERFERED = 2;
  localparam int RIM_FLAGS_VALID = 31;

  // ==========================================================================
  // Interrupt sources
  // ==========================================================================

  localparam int RIM_NUM_IRQ = 3;
  localparam int RIM_IRQ_INTERFERED = 0;
  localparam int RIM_IRQ_HEAVY = 1;
  localparam int RIM_IRQ_TAG_ERROR = 2;

  // ==========================================================================
  // Settings between units
  // ==========================================================================

  // One copy of the processing settings. The shadow, and each of the two
  // active copies that the chirps in flight take, has this form.
  typedef struct packed {
    rim_mode_e              mode;
    logic [RIM_MAX_RX-1:0]  ch_en;
    logic                   joint;
    logic [RIM_VOTES_W-1:0] votes;
    logic                   diff2;
    logic [RIM_SHIFT_W-1:0] level_shift;
    logic                   level_carry;
    logic [RIM_LEVEL_W-1:0] level_init;
    logic [RIM_MULT_W-1:0]  thr_mult;
    logic [RIM_LEVEL_W-1:0] thr_floor;
    logic [RIM_CLIP_W-1:0]  clip_level;
    logic [RIM_PRE_W-1:0]   pre;
    logic [RIM_POST_W-1:0]  post;
    logic [RIM_TAPER_W-1:0] taper;
    logic [RIM_GAP_W-1:0]   gap;
    logic [RIM_RPT_W-1:0]   heavy_limit;
  } rim_settings_t;

  // ==========================================================================
  // Reset values, the default settings of each build
  // ==========================================================================

  // Builds of up to RIM_SMALL_RX channels take the small build's values
  localparam int RIM_SMALL_RX = 2;

  localparam rim_mode_e RIM_RST_LARGE_MODE = RIM_MODE_BYPASS;
  localparam logic RIM_RST_LARGE_JOINT = 1'b1;
  localparam logic [RIM_VOTES_W-1:0] RIM_RST_LARGE_VOTES = 3'd2;
  localparam logic RIM_RST_LARGE_DIFF2 = 1'b1;
  localparam logic [RIM_SHIFT_W-1:0] RIM_RST_LARGE_LEVEL_SHIFT = 4'd8;
  localparam logic RIM_RST_LARGE_LEVEL_CARRY = 1'b1;
  localparam logic [RIM_LEVEL_W-1:0] RIM_RST_LARGE_LEVEL_INIT = 18'h3FFFF;
  localparam logic [RIM_MULT_W-1:0] RIM_RST_LARGE_THR_MULT = 8'd30;
  localparam logic [RIM_LEVEL_W-1:0] RIM_RST_LARGE_THR_FLOOR = 18'd8;
  localparam logic [RIM_CLIP_W-1:0] RIM_RST_LARGE_CLIP_LEVEL = 16'd0;
  localparam logic [RIM_PRE_W-1:0] RIM_RST_LARGE_PRE = 6'd3;
  localparam logic [RIM_POST_W-1:0] RIM_RST_LARGE_POST = 8'd3;
  localparam logic [RIM_TAPER_W-1:0] RIM_RST_LARGE_TAPER = 6'd8;
  localparam logic [RIM_GAP_W-1:0] RIM_RST_LARGE_GAP = 6'd20;
  localparam logic [RIM_RPT_W-1:0] RIM_RST_LARGE_HEAVY_LIMIT = 16'd64;

  localparam rim_mode_e RIM_RST_SMALL_MODE = RIM_MODE_BYPASS;
  localparam logic RIM_RST_SMALL_JOINT = 1'b1;
  localparam logic [RIM_VOTES_W-1:0] RIM_RST_SMALL_VOTES = 3'd1;
  localparam logic RIM_RST_SMALL_DIFF2 = 1'b1;
  localparam logic [RIM_SHIFT_W-1:0] RIM_RST_SMALL_LEVEL_SHIFT = 4'd8;
  localparam logic RIM_RST_SMALL_LEVEL_CARRY = 1'b1;
  localparam logic [RIM_LEVEL_W-1:0] RIM_RST_SMALL_LEVEL_INIT = 18'h3FFFF;
  localparam logic [RIM_MULT_W-1:0] RIM_RST_SMALL_THR_MULT = 8'd44;
  localparam logic [RIM_LEVEL_W-1:0] RIM_RST_SMALL_THR_FLOOR = 18'd8;
  localparam logic [RIM_CLIP_W-1:0] RIM_RST_SMALL_CLIP_LEVEL = 16'd0;
  localparam logic [RIM_PRE_W-1:0] RIM_RST_SMALL_PRE = 6'd7;
  localparam logic [RIM_POST_W-1:0] RIM_RST_SMALL_POST = 8'd7;
  localparam logic [RIM_TAPER_W-1:0] RIM_RST_SMALL_TAPER = 6'd8;
  localparam logic [RIM_GAP_W-1:0] RIM_RST_SMALL_GAP = 6'd40;
  localparam logic [RIM_RPT_W-1:0] RIM_RST_SMALL_HEAVY_LIMIT = 16'd64;

  // Channel levels until the first seen chirp loads LEVEL_INIT
  localparam logic [RIM_LEVEL_W-1:0] RIM_LEVEL_RESET = '1;

  localparam rim_settings_t RIM_SETTINGS_LARGE = '{
      mode: RIM_RST_LARGE_MODE,
      ch_en: '1,
      joint: RIM_RST_LARGE_JOINT,
      votes: RIM_RST_LARGE_VOTES,
      diff2: RIM_RST_LARGE_DIFF2,
      level_shift: RIM_RST_LARGE_LEVEL_SHIFT,
      level_carry: RIM_RST_LARGE_LEVEL_CARRY,
      level_init: RIM_RST_LARGE_LEVEL_INIT,
      thr_mult: RIM_RST_LARGE_THR_MULT,
      thr_floor: RIM_RST_LARGE_THR_FLOOR,
      clip_level: RIM_RST_LARGE_CLIP_LEVEL,
      pre: RIM_RST_LARGE_PRE,
      post: RIM_RST_LARGE_POST,
      taper: RIM_RST_LARGE_TAPER,
      gap: RIM_RST_LARGE_GAP,
      heavy_limit: RIM_RST_LARGE_HEAVY_LIMIT
  };

  localparam rim_settings_t RIM_SETTINGS_SMALL = '{
      mode: RIM_RST_SMALL_MODE,
      ch_en: '1,
      joint: RIM_RST_SMALL_JOINT,
      votes: RIM_RST_SMALL_VOTES,
      diff2: RIM_RST_SMALL_DIFF2,
      level_shift: RIM_RST_SMALL_LEVEL_SHIFT,
      level_carry: RIM_RST_SMALL_LEVEL_CARRY,
      level_init: RIM_RST_SMALL_LEVEL_INIT,
      thr_mult: RIM_RST_SMALL_THR_MULT,
      thr_floor: RIM_RST_SMALL_THR_FLOOR,
      clip_level: RIM_RST_SMALL_CLIP_LEVEL,
      pre: RIM_RST_SMALL_PRE,
      post: RIM_RST_SMALL_POST,
      taper: RIM_RST_SMALL_TAPER,
      gap: RIM_RST_SMALL_GAP,
      heavy_limit: RIM_RST_SMALL_HEAVY_LIMIT
  };

  // Reset settings of a build. CH_EN holds every channel here, and the
  // register unit trims it to the build's own channels.
  function automatic rim_settings_t rim_settings_reset(input int num_rx);
    return (num_rx > RIM_SMALL_RX) ? RIM_SETTINGS_LARGE : RIM_SETTINGS_SMALL;
  endfunction

  // ==========================================================================
  // Vector stream between units
  // ==========================================================================

  // An accepted vector. first and last are the input tags after the tag
  // checks; err_close, with first, says that this vector closed the open
  // chirp, whose last vector is the one accepted before it.
  typedef struct packed {
    logic                 valid;
    logic                 first;
    logic                 last;
    logic                 err_close;
    logic                 sel;
    logic [RIM_IDX_W-1:0] idx;
  } rim_vec_t;

  // A vector launched from the store, one a cycle and in order. last is set
  // on the last vector of every closed chirp, whichever way it was closed,
  // and tag_error with it when the next first closed it. ahead counts the
  // vectors of the same chirp after this one whose flags are in the
  // history, saturated at RIM_LOOK.
  typedef struct packed {
    logic                  valid;
    logic                  first;
    logic                  last;
    logic                  tag_error;
    logic                  sel;
    logic [RIM_IDX_W-1:0]  idx;
    logic [RIM_LOOK_W-1:0] ahead;
  } rim_launch_t;

  // Per-vector result of the mask unit, with the chirp report on the last
  // vector of a chirp
  typedef struct packed {
    logic                 valid;
    logic                 first;
    logic                 last;
    logic                 tag_error;
    logic                 sel;
    logic [RIM_RPT_W-1:0] rpt_masked;
    logic [RIM_RPT_W-1:0] rpt_bursts;
    logic                 rpt_heavy;
  } rim_mask_info_t;

  // ==========================================================================
  // Events toward the registers
  // ==========================================================================

  // Tag errors of the input, each a one-cycle pulse
  typedef struct packed {
    logic stray;
    logic early_first;
  } rim_tag_events_t;

endpackage
