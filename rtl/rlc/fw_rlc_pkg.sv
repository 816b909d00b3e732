// ============================================================================
// fw_rlc_pkg.sv : calibration engine types, limits and register map
// ============================================================================

package fw_rlc_pkg;

  // ==========================================================================
  // Build limits, widths
  // ==========================================================================

  localparam int RLC_MAX_PROFILES = 16;
  localparam int RLC_PROFILE_W = 4;
  localparam int RLC_NODES = 64;
  localparam int RLC_NODE_IDX_W = 6;
  localparam int RLC_TABLE_ADDR_W = RLC_PROFILE_W + RLC_NODE_IDX_W;

  localparam int RLC_FCW_W = 32;
  localparam int RLC_NODE_W = 24;
  localparam int RLC_WORD_W = 32;
  localparam int RLC_ERR_W = 16;
  localparam int RLC_SAMPLE_W = RLC_NODE_W + 1;
  localparam int RLC_SUM_W = 40;
  localparam int RLC_POS_W = 18;
  localparam int RLC_SHIFT_W = 4;
  localparam int RLC_MODE_W = 2;
  localparam int RLC_MEAS_LAT_W = 8;
  localparam int RLC_LEAD_W = 9;
  localparam int RLC_GAIN_W = 5;
  localparam int RLC_LIMIT_W = 23;
  localparam int RLC_COUNT_W = 32;
  localparam int RLC_APB_ADDR_W = 13;
  localparam int RLC_APB_DATA_W = 32;
  localparam int RLC_APB_WORD_LSB = $clog2(RLC_APB_DATA_W / 8);

  // ==========================================================================
  // Timing constants and queue sizes
  // ==========================================================================

  localparam int RLC_TICK_CYCLES = 4;
  localparam int RLC_OUT_LAT = 4;
  localparam int RLC_UPDATE_LAT = 8;
  localparam int RLC_REG_WAIT = 2;
  localparam int RLC_APB_MAX_WAIT = 16;
  localparam int RLC_SHIFT_MIN = 4;
  localparam int RLC_SHIFT_MAX = 12;
  localparam int RLC_SHIFT_RESET = 4;
  localparam int RLC_RECORD_DEPTH = 16;
  localparam int RLC_NODE_FIFO_DEPTH = 64;
  localparam int RLC_WRITE_BUF_DEPTH = 4;
  localparam int RLC_IN_FLIGHT_W = $clog2(RLC_RECORD_DEPTH + 1);

  // ==========================================================================
  // Modes
  // ==========================================================================

  typedef enum logic [RLC_MODE_W-1:0] {
    RLC_MODE_BYPASS = RLC_MODE_W'(0),
    RLC_MODE_APPLY  = RLC_MODE_W'(1),
    RLC_MODE_LEARN  = RLC_MODE_W'(2),
    RLC_MODE_RSVD   = RLC_MODE_W'(3)
  } rlc_mode_e;

  // ==========================================================================
  // Register map (byte offsets)
  // ==========================================================================

  localparam logic [RLC_APB_ADDR_W-1:0] RLC_REG_ID = 13'h000;
  localparam logic [RLC_APB_ADDR_W-1:0] RLC_REG_BUILD = 13'h004;
  localparam logic [RLC_APB_ADDR_W-1:0] RLC_REG_CTRL = 13'h008;
  localparam logic [RLC_APB_ADDR_W-1:0] RLC_REG_CMD = 13'h00C;
  localparam logic [RLC_APB_ADDR_W-1:0] RLC_REG_STATUS = 13'h010;
  localparam logic [RLC_APB_ADDR_W-1:0] RLC_REG_PROF_EN = 13'h014;
  localparam logic [RLC_APB_ADDR_W-1:0] RLC_REG_MEAS_LAT = 13'h018;
  localparam logic [RLC_APB_ADDR_W-1:0] RLC_REG_LEAD = 13'h01C;
  localparam logic [RLC_APB_ADDR_W-1:0] RLC_REG_GAIN_SHIFT = 13'h020;
  localparam logic [RLC_APB_ADDR_W-1:0] RLC_REG_NODE_LIMIT = 13'h024;
  localparam logic [RLC_APB_ADDR_W-1:0] RLC_REG_CONV_THRESH = 13'h028;
  localparam logic [RLC_APB_ADDR_W-1:0] RLC_REG_RESIDUAL = 13'h02C;
  localparam logic [RLC_APB_ADDR_W-1:0] RLC_REG_RESID_INFO = 13'h030;
  localparam logic [RLC_APB_ADDR_W-1:0] RLC_REG_IRQ_STATUS = 13'h034;
  localparam logic [RLC_APB_ADDR_W-1:0] RLC_REG_IRQ_EN = 13'h038;

  localparam logic [RLC_APB_ADDR_W-1:0] RLC_REG_LEARN_CNT = 13'h040;
  localparam logic [RLC_APB_ADDR_W-1:0] RLC_REG_SKIP_CNT = 13'h044;
  localparam logic [RLC_APB_ADDR_W-1:0] RLC_REG_MISS_CNT = 13'h048;
  localparam logic [RLC_APB_ADDR_W-1:0] RLC_REG_NSAT_CNT = 13'h04C;
  localparam logic [RLC_APB_ADDR_W-1:0] RLC_REG_FSAT_CNT = 13'h050;
  localparam logic [RLC_APB_ADDR_W-1:0] RLC_REG_TAG_CNT = 13'h054;

  localparam logic [RLC_APB_ADDR_W-1:0] RLC_REG_SEG_SHIFT = 13'h080;
  localparam logic [RLC_APB_ADDR_W-1:0] RLC_REG_TABLE = 13'h1000;

  localparam int RLC_ID_MAGIC_W = 16;
  localparam int RLC_VERSION_W = 8;
  localparam logic [RLC_ID_MAGIC_W-1:0] RLC_ID_MAGIC = 16'h524C;
  localparam logic [RLC_VERSION_W-1:0] RLC_ID_MAJOR = 8'h01;
  localparam logic [RLC_VERSION_W-1:0] RLC_ID_MINOR = 8'h00;

  // ==========================================================================
  // Register fields
  // ==========================================================================

  localparam int RLC_CMD_CLEAR = 0;

  localparam int RLC_STATUS_LEARN_BUSY = 0;
  localparam int RLC_STATUS_CLEAR_BUSY = 1;
  localparam int RLC_STATUS_MODE_LSB = 4;
  localparam int RLC_STATUS_FLIGHT_LSB = 8;

  localparam int RLC_RESID_PROFILE_LSB = 0;
  localparam int RLC_RESID_VALID = 31;

  // ==========================================================================
  // Interrupt sources
  // ==========================================================================

  localparam int RLC_NUM_IRQ = 6;
  localparam int RLC_IRQ_CONVERGED = 0;
  localparam int RLC_IRQ_NODE_SAT = 1;
  localparam int RLC_IRQ_FCW_SAT = 2;
  localparam int RLC_IRQ_MISSING = 3;
  localparam int RLC_IRQ_SKIPPED = 4;
  localparam int RLC_IRQ_TAG_ERROR = 5;

  // ==========================================================================
  // Settings between units
  // ==========================================================================

  // Shadow copy of the settings that a ramp takes at its start
  typedef struct packed {
    rlc_mode_e                                    mode;
    logic [RLC_MAX_PROFILES-1:0]                  prof_en;
    logic [RLC_MAX_PROFILES-1:0][RLC_SHIFT_W-1:0] seg_shift;
  } rlc_shadow_t;

  // Learning settings, written only while LEARN_BUSY is clear
  typedef struct packed {
    logic [RLC_MEAS_LAT_W-1:0] meas_lat;
    logic [RLC_LEAD_W-1:0]     lead;
    logic [RLC_GAIN_W-1:0]     gain_shift;
    logic [RLC_LIMIT_W-1:0]    node_limit;
  } rlc_learn_cfg_t;

  // ==========================================================================
  // Events and status toward the registers
  // ==========================================================================

  // Playback events, each a one-cycle pulse in the cycle after the output
  // update that carries it
  typedef struct packed {
    logic fcw_sat;
    logic tag_error;
    logic skipped;
  } rlc_play_events_t;

  // Learning events, each a one-cycle pulse in the cycle that the
  // specification gives
  typedef struct packed {
    logic                     node_sat;
    logic                     missing;
    logic                     retired;
    logic                     resid_valid;
    logic [RLC_COUNT_W-1:0]   residual;
    logic [RLC_PROFILE_W-1:0] resid_profile;
  } rlc_learn_events_t;

  // ==========================================================================
  // Table ports
  // ==========================================================================

  // APB table access, held until acknowledged
  typedef struct packed {
    logic                        req;
    logic                        write;
    logic [RLC_TABLE_ADDR_W-1:0] addr;
    logic [RLC_NODE_W-1:0]       wdata;
  } rlc_apb_table_req_t;

  // Learning write, always accepted, visible to playback reads from the
  // next cycle
  typedef struct packed {
    logic                        valid;
    logic [RLC_TABLE_ADDR_W-1:0] addr;
    logic [RLC_NODE_W-1:0]       data;
  } rlc_learn_write_t;

  // ==========================================================================
  // Playback to learning
  // ==========================================================================

  // Learned ramps only. learn_start comes in the cycle of the start update,
  // the word fields in the cycle of the output update, and the profile and
  // segment shift with word_start. Every node value read is pushed in read
  // order, three cycles after its read.
  typedef struct packed {
    logic                     learn_start;
    logic                     word;
    logic                     word_start;
    logic                     word_sat;
    logic [RLC_PROFILE_W-1:0] profile;
    logic [RLC_SHIFT_W-1:0]   seg_shift;
    logic                     node_push;
    logic [RLC_NODE_W-1:0]    node_value;
  } rlc_play_to_learn_t;

  // Room for one more learned ramp
  typedef struct packed {logic room;} rlc_learn_to_play_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [RLC_TABLE_ADDR_W-1:0] rlc_node_addr(
      input logic [RLC_PROFILE_W-1:0] profile, input logic [RLC_NODE_IDX_W-1:0] node);
    return {profile, node};
  endfunction

endpackage
