// ============================================================================
// fw_tb_pkg.sv : testbench types, random source and model imports
// ============================================================================

package fw_tb_pkg;

  // ==========================================================================
  // Reference model (DPI-C)
  // ==========================================================================

  import "DPI-C" function void fw_model_init(
    input int num_tx,
    input int max_dev,
    input int num_profiles,
    input int table_depth,
    input int ts_depth
  );
  import "DPI-C" function void fw_model_reset();
  import "DPI-C" function int fw_model_step(
    input  longint      cycle,
    output int unsigned fcw,
    output int unsigned phase,
    output int unsigned flags,
    output int unsigned care,
    output int unsigned alt_fcw,
    output int unsigned alt_phase
  );
  import "DPI-C" function int unsigned fw_model_fcw_tag(output int unsigned alt_tag);
  import "DPI-C" function void fw_model_observe(
    input int unsigned fcw,
    input int unsigned phase,
    input int unsigned tag
  );
  import "DPI-C" function void fw_model_deep_idle(
    input longint cycle,
    input int     deep_idle
  );
  import "DPI-C" function int fw_model_write(
    input longint      cycle,
    input int unsigned addr,
    input int unsigned data,
    input int unsigned strb,
    input int          observed_error
  );
  import "DPI-C" function int fw_model_read(
    input  longint      cycle,
    input  int unsigned addr,
    output int unsigned expected,
    output int unsigned mask
  );
  import "DPI-C" function void fw_model_request(input longint cycle);
  import "DPI-C" function longint fw_model_info(input int what);
  import "DPI-C" function string fw_model_message();

  // ==========================================================================
  // Model constants (fw_model.h)
  // ==========================================================================

  localparam int unsigned OUT_FCW_VALID = 32'h0000_0001;
  localparam int unsigned OUT_RX_EN = 32'h0000_0002;
  localparam int unsigned OUT_ADC_WIN = 32'h0000_0004;
  localparam int unsigned OUT_ADC_SAMPLE = 32'h0000_0008;
  localparam int unsigned OUT_FS_STROBE = 32'h0000_0010;
  localparam int unsigned OUT_IRQ = 32'h0000_0020;
  localparam int OUT_TX_SHIFT = 8;
  localparam int unsigned OUT_FCW = 32'h0001_0000;
  localparam int unsigned OUT_PHASE = 32'h0002_0000;

  localparam int unsigned TAG_START = 32'h0000_0001;
  localparam int unsigned TAG_RAMP = 32'h0000_0002;
  localparam int TAG_PROFILE_SHIFT = 4;

  localparam int RESP_OKAY = 0;
  localparam int RESP_ERROR = 1;
  localparam int RESP_EITHER = 2;

  localparam int INFO_FRAME_BUSY = 0;
  localparam int INFO_RUN_ACTIVE = 1;
  localparam int INFO_CFG_SETTLED = 2;
  localparam int INFO_ERRORS = 3;
  localparam int INFO_LATE_COUNT = 4;
  localparam int INFO_FRAMES_DONE = 5;
  localparam int INFO_FRAME_FT0 = 6;
  localparam int INFO_FRAME_END = 7;
  localparam int INFO_CHIRPS = 8;
  localparam int INFO_CFG_ERR = 9;
  localparam int INFO_OVERRUNS = 10;
  localparam int INFO_IRQ_RAW = 11;
  localparam int INFO_FRAMES_STARTED = 12;
  localparam int INFO_TABLE_SETTLED = 13;
  localparam int INFO_SWAPS = 14;
  localparam int INFO_LAST_FS_CYCLE = 15;
  localparam int INFO_LAST_FE_CYCLE = 16;
  localparam int INFO_DEEP_IDLE_EN = 17;
  localparam int INFO_NEXT_PERIOD = 18;
  localparam int INFO_DEEP_ENTRIES = 19;

  // ==========================================================================
  // Random source
  // ==========================================================================

  // xorshift64* keeps every choice reproducible from +SEED in any simulator
  longint unsigned rnd_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic void rnd_seed(input int unsigned seed);
    rnd_state = 64'h9E37_79B9_7F4A_7C15 ^ {32'h0, seed} ^ ({32'h0, seed} << 29);
    if (rnd_state == 0) rnd_state = 64'h1;
  endfunction

  function automatic int unsigned rnd();
    rnd_state = rnd_state ^ (rnd_state >> 12);
    rnd_state = rnd_state ^ (rnd_state << 25);
    rnd_state = rnd_state ^ (rnd_state >> 27);
    return 32'(((rnd_state * 64'h2545_F491_4F6C_DD1D) >> 32));
  endfunction

  function automatic int unsigned rnd_range(input int unsigned low, input int unsigned high);
    if (high <= low) return low;
    return low + (rnd() % (high - low + 1));
  endfunction

  // ==========================================================================
  // Profile record
  // ==========================================================================

  typedef struct {
    int unsigned start;
    int unsigned slope;
    int unsigned idle;
    int unsigned steps;
    int unsigned adc_start;
    int unsigned adc_count;
    int unsigned ret_slope;
    int unsigned tx_mask;
    int unsigned ph_init;
    int unsigned ph_inc;
  } profile_s;

  typedef struct {
    int unsigned tx_lead;
    int unsigned tx_lag;
    int unsigned rx_lead;
    int unsigned rx_lag;
    int unsigned adc_div;
  } timing_s;

  function automatic int unsigned lead_lag(input int unsigned lead, input int unsigned lag);
    return (lead & 32'hFFF) | ((lag & 32'hFFF) << 16);
  endfunction

  function automatic int unsigned table_entry(input int unsigned profile, input int unsigned tx_en,
                                              input int unsigned bpm);
    return (profile & 32'hF) | ((tx_en & 32'hF) << 4) | ((bpm & 32'hF) << 8);
  endfunction

  // ==========================================================================
  // Power sequencing model (DPI-C) and power controller modes
  // ==========================================================================

  import "DPI-C" function void fw_model_pwr_enable(
    input int gate,
    input int timing
  );
  import "DPI-C" function string fw_model_pwr_sample(
    input longint cycle,
    input int     req,
    input int     sync_ack,
    input int     psel,
    input int     trigger_sync,
    input int     deep_idle
  );
  import "DPI-C" function void fw_model_pwr_abort(input longint command_cycle);
  import "DPI-C" function int fw_model_pwr_status(
    input  longint      cycle,
    output int unsigned expected,
    output int unsigned mask
  );
  import "DPI-C" function longint fw_model_pwr_info(input int what);

  localparam int PWR_INFO_MAX_EARLY = 0;
  localparam int PWR_INFO_RISES = 1;
  localparam int PWR_INFO_INTERVALS = 2;
  localparam int PWR_INFO_DEEP_CYCLES = 3;
  localparam int PWR_INFO_DEEP_ENTRIES = 4;
  localparam int PWR_INFO_TIMEOUTS = 5;
  localparam int PWR_INFO_LATE_RISES = 6;

  typedef enum int {
    PWR_EXACT,
    PWR_RANDOM,
    PWR_SLOW_DROP,
    PWR_NEVER
  } pwr_mode_e;

endpackage
