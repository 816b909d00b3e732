// ============================================================================
// fw_pkg.sv : shared types, widths and register map
// ============================================================================

package fw_pkg;

  // ==========================================================================
  // Build limits (large build), widths
  // ==========================================================================

  localparam int MAX_TX = 4;
  localparam int MAX_PROFILES = 16;
  localparam int MAX_TABLE = 512;
  localparam int MAX_DEVICES = 8;
  localparam int MAX_SUBFRAMES = 4;
  localparam int MAX_TS_DEPTH = 16;

  localparam int PROFILE_IDX_W = 4;
  localparam int TABLE_IDX_W = 9;
  localparam int POSITION_W = 3;
  localparam int SUBFRAME_W = 2;
  localparam int FRAME_IDX_W = 8;
  localparam int CHIRP_IDX_W = 32;

  localparam int FCW_W = 32;
  localparam int ACC_W = 48;
  localparam int ACC_FRAC_W = ACC_W - FCW_W;
  localparam int SLOPE_W = 32;
  localparam int PHASE_W = 6;
  localparam int FT_W = 32;
  localparam int TIME_W = 64;
  localparam int TIME_FRAC_W = 6;
  localparam int LEAD_W = 12;
  localparam int TICKS_W = 16;
  localparam int CYC16_W = 16;
  localparam int ADC_DIV_W = 8;
  localparam int LAT_W = 16;
  localparam int APB_ADDR_W = 13;
  localparam int APB_DATA_W = 32;
  localparam int APB_WORD_LSB = $clog2(APB_DATA_W / 8);
  localparam int THERM_W = 8;
  localparam int CODE_W = 6;
  localparam int PHI_W = 9;
  localparam int DELAY_W = 16;
  localparam int COUNT_W = 32;
  localparam int PERIOD_W = 32;
  localparam int SF_START_W = 16;
  localparam int SF_COUNT_W = 16;
  localparam int BURST_IDLE_W = 32;
  localparam int ROUNDS_W = 4;
  localparam int IDLE_MIN_W = 24;
  localparam int TS_LEVEL_W = 5;
  localparam int ENTRY_RSVD_W = APB_DATA_W - 2 * MAX_TX - PROFILE_IDX_W;

  // ==========================================================================
  // Timing constants
  // ==========================================================================

  localparam int TICK_CYCLES = 4;
  localparam int TICK_PHASE_W = $clog2(TICK_CYCLES);
  localparam int SYNC_ALLOW = 3;
  localparam int PROBE_SLOT = 32;
  localparam int HOP_CYCLES = 32;
  localparam int FS_GUARD = PROBE_SLOT;
  localparam int FS_MARGIN = 80;
  localparam int MIN_STEPS = 16;
  localparam int REG_WAIT = 2;

  // ==========================================================================
  // Power domains
  // ==========================================================================

  localparam int NUM_DOMAINS = 4;
  localparam int DOMAIN_W = $clog2(NUM_DOMAINS);

  typedef enum logic [DOMAIN_W-1:0] {
    DOM_PLL = DOMAIN_W'(0),
    DOM_TX  = DOMAIN_W'(1),
    DOM_RX  = DOMAIN_W'(2),
    DOM_ADC = DOMAIN_W'(3)
  } domain_e;

  // ==========================================================================
  // Cascade roles
  // ==========================================================================

  localparam int ROLE_W = 2;

  typedef enum logic [ROLE_W-1:0] {
    ROLE_SINGLE = ROLE_W'(0),
    ROLE_MASTER = ROLE_W'(1),
    ROLE_SLAVE  = ROLE_W'(2),
    ROLE_RSVD   = ROLE_W'(3)
  } role_e;

  // ==========================================================================
  // Register map (byte offsets)
  // ==========================================================================

  localparam logic [APB_ADDR_W-1:0] REG_ID = 13'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 13'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 13'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 13'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT = 13'h010;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_ERR = 13'h014;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_RAW = 13'h018;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_EN = 13'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 13'h020;
  localparam logic [APB_ADDR_W-1:0] REG_LATE_COUNT = 13'h024;
  localparam logic [APB_ADDR_W-1:0] REG_LATE_CAUSE = 13'h028;
  localparam logic [APB_ADDR_W-1:0] REG_OVERRUN_COUNT = 13'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_STATUS = 13'h030;

  localparam logic [APB_ADDR_W-1:0] REG_FRAME_CFG = 13'h040;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_COUNT = 13'h044;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_PERIOD = 13'h048;
  localparam logic [APB_ADDR_W-1:0] REG_TX_TIMING = 13'h050;
  localparam logic [APB_ADDR_W-1:0] REG_RX_TIMING = 13'h054;
  localparam logic [APB_ADDR_W-1:0] REG_ADC_CFG = 13'h058;

  localparam logic [APB_ADDR_W-1:0] REG_CSYNC_CFG = 13'h060;
  localparam logic [APB_ADDR_W-1:0] REG_FS_LATENCY = 13'h064;
  localparam logic [APB_ADDR_W-1:0] REG_CSYNC_STATUS = 13'h068;
  localparam logic [APB_ADDR_W-1:0] REG_CSYNC_PHI = 13'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_CSYNC_DELAY = 13'h070;
  localparam logic [APB_ADDR_W-1:0] REG_CSYNC_ERR_CNT = 13'h074;

  localparam logic [APB_ADDR_W-1:0] REG_PWR_LAT_PLL = 13'h080;
  localparam logic [APB_ADDR_W-1:0] REG_PWR_LAT_TX = 13'h084;
  localparam logic [APB_ADDR_W-1:0] REG_PWR_LAT_RX = 13'h088;
  localparam logic [APB_ADDR_W-1:0] REG_PWR_LAT_ADC = 13'h08C;
  localparam logic [APB_ADDR_W-1:0] REG_PWR_HOLD = 13'h090;
  localparam logic [APB_ADDR_W-1:0] REG_PWR_IDLE = 13'h094;
  localparam logic [APB_ADDR_W-1:0] REG_PWR_FORCE = 13'h098;
  localparam logic [APB_ADDR_W-1:0] REG_PWR_STATUS = 13'h09C;

  localparam logic [APB_ADDR_W-1:0] REG_TIME_LO = 13'h0A0;
  localparam logic [APB_ADDR_W-1:0] REG_TIME_HI = 13'h0A4;
  localparam logic [APB_ADDR_W-1:0] REG_TIME_FRAC = 13'h0A8;
  localparam logic [APB_ADDR_W-1:0] REG_TIME_LOAD_LO = 13'h0AC;
  localparam logic [APB_ADDR_W-1:0] REG_TIME_LOAD_HI = 13'h0B0;
  localparam logic [APB_ADDR_W-1:0] REG_TS_CFG = 13'h0B4;
  localparam logic [APB_ADDR_W-1:0] REG_TS_STATUS = 13'h0B8;
  localparam logic [APB_ADDR_W-1:0] REG_TS_TIME_LO = 13'h0BC;
  localparam logic [APB_ADDR_W-1:0] REG_TS_TIME_HI = 13'h0C0;
  localparam logic [APB_ADDR_W-1:0] REG_TS_INFO = 13'h0C4;
  localparam logic [APB_ADDR_W-1:0] REG_TS_POP = 13'h0C8;

  localparam logic [APB_ADDR_W-1:0] REG_DEEP_IDLE_FLAG = 13'h0D0;
  localparam logic [APB_ADDR_W-1:0] REG_DEEP_IDLE_CNT = 13'h0D4;

  localparam logic [APB_ADDR_W-1:0] REG_SF_BASE = 13'h100;
  localparam int SF_STRIDE = 16;
  localparam int SF_ADDR_W = $clog2(SF_STRIDE);
  localparam logic [SF_ADDR_W-1:0] SF_RANGE = 4'h0;
  localparam logic [SF_ADDR_W-1:0] SF_REPEAT = 4'h4;
  localparam logic [SF_ADDR_W-1:0] SF_BURST_IDLE = 4'h8;

  localparam logic [APB_ADDR_W-1:0] REG_PROFILE_BASE = 13'h400;
  localparam int PROFILE_STRIDE = 32;
  localparam int PRF_ADDR_W = $clog2(PROFILE_STRIDE);
  localparam logic [PRF_ADDR_W-1:0] PRF_START = 5'h00;
  localparam logic [PRF_ADDR_W-1:0] PRF_SLOPE = 5'h04;
  localparam logic [PRF_ADDR_W-1:0] PRF_TIMING = 5'h08;
  localparam logic [PRF_ADDR_W-1:0] PRF_ADC = 5'h0C;
  localparam logic [PRF_ADDR_W-1:0] PRF_RET_SLOPE = 5'h10;
  localparam logic [PRF_ADDR_W-1:0] PRF_TX = 5'h14;
  localparam logic [PRF_ADDR_W-1:0] PRF_PH_INIT = 5'h18;
  localparam logic [PRF_ADDR_W-1:0] PRF_PH_INC = 5'h1C;

  localparam logic [APB_ADDR_W-1:0] REG_TABLE_BASE = 13'h800;

  localparam int ID_MAGIC_W = 16;
  localparam int VERSION_W = 8;
  localparam logic [ID_MAGIC_W-1:0] ID_MAGIC = 16'h4657;
  localparam logic [VERSION_W-1:0] ID_MAJOR = 8'h01;
  localparam logic [VERSION_W-1:0] ID_MINOR = 8'h00;

  // ==========================================================================
  // Register fields
  // ==========================================================================

  localparam int HALF_WORD_W = APB_DATA_W / 2;

  localparam int BUILD_TABLE_W = 16;
  localparam int BUILD_PROFILES_W = 8;
  localparam int BUILD_DEVICES_W = 4;
  localparam int BUILD_TX_W = 4;

  localparam int CFG_ERR_INDEX_LSB = 8;

  localparam int FRAME_LAST_SF_LSB = 4;

  localparam int CSYNC_POSITION_LSB = 4;
  localparam int CSYNC_LAST = 8;
  localparam int CSYNC_AUTO_ROUND = 9;
  localparam int CSYNC_ROUNDS_LSB = 12;

  localparam int TS_LEVEL_LSB = 8;
  localparam int TS_STATUS_OVERFLOW = 8;

  localparam int TS_CHIRP_W = 16;
  localparam int TS_KIND_W = 2;

  // ==========================================================================
  // CTRL command bits
  // ==========================================================================

  localparam int CTRL_START = 0;
  localparam int CTRL_STOP = 1;
  localparam int CTRL_ABORT = 2;
  localparam int CTRL_ROUND = 3;

  // ==========================================================================
  // Interrupt sources
  // ==========================================================================

  localparam int NUM_IRQ = 12;
  localparam int IRQ_FRAME_START = 0;
  localparam int IRQ_FRAME_END = 1;
  localparam int IRQ_CFG_APPLIED = 2;
  localparam int IRQ_CFG_ERROR = 3;
  localparam int IRQ_LATE = 4;
  localparam int IRQ_TRIG_OVERRUN = 5;
  localparam int IRQ_CSYNC_DONE = 6;
  localparam int IRQ_CSYNC_ERROR = 7;
  localparam int IRQ_PWR_ERROR = 8;
  localparam int IRQ_TS_LEVEL = 9;
  localparam int IRQ_TS_OVERFLOW = 10;
  localparam int IRQ_RUN_END = 11;

  // ==========================================================================
  // Commit check rules
  // ==========================================================================

  localparam int RULE_W = 4;
  localparam int ERR_INDEX_W = 4;

  typedef enum logic [RULE_W-1:0] {
    RULE_NONE       = RULE_W'(0),
    RULE_STEPS      = RULE_W'(1),
    RULE_TX_IDLE    = RULE_W'(2),
    RULE_RX_IDLE    = RULE_W'(3),
    RULE_ADC_WINDOW = RULE_W'(4),
    RULE_SF_RANGE   = RULE_W'(5),
    RULE_SF_REPEAT  = RULE_W'(6),
    RULE_ROLE       = RULE_W'(7),
    RULE_FS_LATENCY = RULE_W'(8),
    RULE_PERIOD     = RULE_W'(9),
    RULE_ADC_DIV    = RULE_W'(10)
  } rule_e;

  // ==========================================================================
  // Late-event causes
  // ==========================================================================

  localparam int NUM_LATE = 6;
  localparam int LATE_DESC = 0;
  localparam int LATE_RETURN = 1;
  localparam int LATE_PLL = 2;
  localparam int LATE_TX = 3;
  localparam int LATE_RX = 4;
  localparam int LATE_ADC = 5;

  // ==========================================================================
  // Configuration types
  // ==========================================================================

  typedef logic [MAX_TX-1:0][PHASE_W-1:0] phase_vec_t;

  typedef struct packed {
    logic [FCW_W-1:0]   start;
    logic [SLOPE_W-1:0] slope;
    logic [TICKS_W-1:0] idle;
    logic [TICKS_W-1:0] steps;
    logic [CYC16_W-1:0] adc_start;
    logic [CYC16_W-1:0] adc_count;
    logic [FCW_W-1:0]   ret_slope;
    logic [MAX_TX-1:0]  tx_mask;
    phase_vec_t         ph_init;
    phase_vec_t         ph_inc;
  } profile_t;

  typedef struct packed {
    logic [SF_START_W-1:0]   start;
    logic [SF_COUNT_W-1:0]   len;
    logic [SF_COUNT_W-1:0]   loops;
    logic [SF_COUNT_W-1:0]   bursts;
    logic [BURST_IDLE_W-1:0] burst_idle;
  } subframe_t;

  typedef struct packed {
    logic                  src_sw;
    logic                  src_trig;
    logic [SUBFRAME_W-1:0] last_subframe;
    logic [COUNT_W-1:0]    frame_count;
    logic [PERIOD_W-1:0]   frame_period;
  } frame_cfg_t;

  typedef struct packed {
    logic [LEAD_W-1:0]    tx_lead;
    logic [LEAD_W-1:0]    tx_lag;
    logic [LEAD_W-1:0]    rx_lead;
    logic [LEAD_W-1:0]    rx_lag;
    logic [ADC_DIV_W-1:0] adc_div;
  } txrx_cfg_t;

  typedef struct packed {
    role_e                 role;
    logic [POSITION_W-1:0] position;
    logic                  last;
    logic                  auto_round;
    logic [ROUNDS_W-1:0]   rounds;
    logic [CYC16_W-1:0]    fs_latency;
  } csync_cfg_t;

  typedef struct packed {
    logic [NUM_DOMAINS-1:0][LAT_W-1:0] wake_lat;
    logic [NUM_DOMAINS-1:0][LAT_W-1:0] off_lat;
    logic [LAT_W-1:0]                  hold_min;
    logic [LAT_W-1:0]                  ack_timeout;
    logic [IDLE_MIN_W-1:0]             deep_idle_min;
    logic                              deep_idle_en;
    logic [NUM_DOMAINS-1:0]            force_on;
  } pwr_cfg_t;

  typedef struct packed {
    logic [TIME_W-1:0]     time_load;
    logic                  ts_frame_en;
    logic                  ts_chirp_en;
    logic                  time_align;
    logic [TS_LEVEL_W-1:0] ts_level;
  } tbase_cfg_t;

  typedef struct packed {
    frame_cfg_t                    frame;
    subframe_t [MAX_SUBFRAMES-1:0] sf;
    txrx_cfg_t                     txrx;
    csync_cfg_t                    csync;
    pwr_cfg_t                      pwr;
    tbase_cfg_t                    tbase;
  } cfg_t;

  // ==========================================================================
  // Chirp table entry
  // ==========================================================================

  typedef struct packed {
    logic [ENTRY_RSVD_W-1:0]  rsvd;
    logic [MAX_TX-1:0]        bpm;
    logic [MAX_TX-1:0]        tx_en;
    logic [PROFILE_IDX_W-1:0] profile;
  } table_entry_t;

  // ==========================================================================
  // Chirp descriptor (scheduler to ramp and event sequencer)
  // ==========================================================================

  typedef struct packed {
    logic [CHIRP_IDX_W-1:0]   idx;
    logic [PROFILE_IDX_W-1:0] profile;
    logic [SUBFRAME_W-1:0]    subframe;
    logic [FT_W-1:0]          t_start;
    logic [FT_W-1:0]          t_ramp;
    logic [FT_W-1:0]          t_end;
    logic [FT_W-1:0]          t_tx_on;
    logic [FT_W-1:0]          t_tx_off;
    logic [FT_W-1:0]          t_rx_on;
    logic [FT_W-1:0]          t_rx_off;
    logic [FT_W-1:0]          t_adc_on;
    logic [FT_W-1:0]          t_adc_off;
    logic                     adc_used;
    logic [MAX_TX-1:0]        tx_en;
    phase_vec_t               tx_phase;
    logic [FCW_W-1:0]         start_word;
    logic [SLOPE_W-1:0]       slope;
    logic [TICKS_W-1:0]       steps;
    logic [FCW_W-1:0]         ret_slope;
    logic                     first_of_frame;
    logic                     last_of_burst;
    logic                     last_of_subframe;
    logic                     last_of_frame;
  } chirp_desc_t;

  // ==========================================================================
  // Wake descriptor (look-ahead cursor to power sequencer)
  // ==========================================================================

  typedef struct packed {
    logic [FT_W-1:0] t_start;
    logic [FT_W-1:0] t_end;
    logic            tx_used;
    logic [FT_W-1:0] t_tx_on;
    logic [FT_W-1:0] t_tx_off;
    logic            rx_used;
    logic [FT_W-1:0] t_rx_on;
    logic [FT_W-1:0] t_rx_off;
    logic            adc_used;
    logic [FT_W-1:0] t_adc_on;
    logic [FT_W-1:0] t_adc_off;
    logic            last_of_frame;
  } wake_desc_t;

  // ==========================================================================
  // Unit status into the register file
  // ==========================================================================

  typedef struct packed {
    logic               phi_valid;
    logic               delay_valid;
    logic               round_busy;
    logic               err_up;
    logic               err_dn;
    logic [PHI_W-1:0]   phi;
    logic [DELAY_W-1:0] delay;
  } csync_status_t;

  typedef struct packed {
    logic [NUM_DOMAINS-1:0] req;
    logic [NUM_DOMAINS-1:0] ack;
    logic [NUM_DOMAINS-1:0] settled;
    logic [NUM_DOMAINS-1:0] error;
    logic                   deep_idle_entry;
  } pwr_status_t;

  typedef struct packed {
    logic [APB_DATA_W-1:0]  time_lo;
    logic [APB_DATA_W-1:0]  time_hi;
    logic [TIME_FRAC_W-1:0] time_frac;
    logic [APB_DATA_W-1:0]  ts_time_lo;
    logic [APB_DATA_W-1:0]  ts_time_hi;
    logic [APB_DATA_W-1:0]  ts_info;
    logic [TS_LEVEL_W-1:0]  ts_level;
    logic                   ts_overflow;
  } tbase_status_t;

  typedef struct packed {
    logic               run_active;
    logic               frame_pending;
    logic               frame_active;
    logic               stop_pending;
    logic [COUNT_W-1:0] frames_done;
  } sched_status_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [PHASE_W-1:0] phase_code(input logic [PHASE_W-1:0] init,
                                                    input logic [PHASE_W-1:0] inc,
                                                    input logic [PHASE_W-1:0] m,  // chirp count
                                                    input logic bpm);
    logic [2*PHASE_W-1:0] product;
    product = m * inc;
    return init + product[PHASE_W-1:0] + {bpm, {(PHASE_W - 1) {1'b0}}};
  endfunction

endpackage
