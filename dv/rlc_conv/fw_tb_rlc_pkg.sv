// ============================================================================
// fw_tb_rlc_pkg.sv : PLL presets, ramps and settings of the calibration benches
// ============================================================================

package fw_tb_rlc_pkg;

  // ==========================================================================
  // Units and targets
  // ==========================================================================

  // verilog_format: off
  localparam int  REF_CYCLES    = 15;
  localparam int  TICK_CYCLES   = 4;
  localparam int  OUT_LAT       = 4;
  localparam real CLOCK_HZ      = 600.0e6;
  localparam real BAND_START_HZ = 76.0e9;

  // One FCW unit is f_ref / 2^20 at the synthesizer, times four at the antenna
  localparam real UNIT_HZ       = 152.587890625;
  localparam int  ERR_MAX       = 32767;

  localparam real TARGET_DB     = 20.0;
  localparam int  LEARN_RAMPS   = 64;
  localparam int  NODE_LIMIT    = 32'h18000;
  // verilog_format: on

  // ==========================================================================
  // Random source
  // ==========================================================================

  // xorshift64*, so every choice is reproducible from +SEED in any simulator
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
  // PLL model
  // ==========================================================================

  typedef enum int {
    PLL_BW_300K,
    PLL_BW_1M,
    PLL_BW_2M
  } pll_bw_e;

  typedef struct {
    real kp;
    real ki;
    int  mod_delay;
    real inl_amp;
    real inl_period;
    real skew;
    int  meas_lat;
    real noise_rms;
    int  ref_phase;
  } pll_cfg_s;

  // The gains put the -3 dB point of the sampled loop itself on the nominal
  // bandwidth, at a damping of 0.707
  function automatic pll_cfg_s pll_preset(input pll_bw_e bw);
    pll_cfg_s cfg;
    case (bw)
      PLL_BW_300K: begin
        cfg.kp = 0.031769;
        cfg.ki = 0.0005048;
      end
      PLL_BW_1M: begin
        cfg.kp = 0.10133;
        cfg.ki = 0.0051351;
      end
      default: begin
        cfg.kp = 0.19032;
        cfg.ki = 0.018117;
      end
    endcase
    cfg.mod_delay  = 2;
    cfg.inl_amp    = 300.0e3 / UNIT_HZ;
    cfg.inl_period = real'(1 << 19);
    cfg.skew       = 0.8;
    cfg.meas_lat   = 40;
    cfg.noise_rms  = 0.0;
    cfg.ref_phase  = 0;
    return cfg;
  endfunction

  function automatic real pll_bandwidth_hz(input pll_bw_e bw);
    case (bw)
      PLL_BW_300K: return 300.0e3;
      PLL_BW_1M:   return 1.0e6;
      default:     return 2.0e6;
    endcase
  endfunction

  // ==========================================================================
  // Ramps
  // ==========================================================================

  // One profile as the sequencer plays it
  typedef struct {
    int          profile;
    int unsigned start;
    int          slope;
    int          steps;
    int          idle;
    int          seg_shift;
  } ramp_cfg_s;

  // SLOPE register value of a sweep rate at the antenna
  function automatic int slope_word(input real mhz_per_us);
    real units_per_tick;
    units_per_tick = mhz_per_us * 1.0e12 * real'(TICK_CYCLES) / CLOCK_HZ / UNIT_HZ;
    return int'($floor(units_per_tick * 65536.0 + 0.5));
  endfunction

  // Word of a ramp position, from the sequencer's 48-bit accumulator
  function automatic int unsigned ramp_word(input int unsigned start, input int slope,
                                            input int position);
    logic [47:0] acc;
    acc = {start, 16'h0} + 48'(longint'(slope) * longint'(position));
    return acc[47:16];
  endfunction

  // Nominal frequency at an offset into a ramp's output span: the straight
  // line through the tick centres of the nominal words
  function automatic real ramp_nominal(input int unsigned start, input int slope,
                                       input longint offset);
    return real'(start) + real'(slope) / 65536.0 * ((real'(offset) - 1.5) / real'(TICK_CYCLES));
  endfunction

  function automatic real to_db(input real ratio);
    return 20.0 * $log10(ratio);
  endfunction

  // ==========================================================================
  // Learning runs
  // ==========================================================================

  typedef struct {
    pll_bw_e bw;
    int      meas_lat;
    int      lead;
    int      gain_shift;
    real     noise_hz;
    real     rate_a;
    real     rate_b;
    int      steps_a;
    int      idle_a;
    int      idle_b;
    int      shift_a;
    int      shift_b;
    int      warm_pairs;
    int      learn_pairs;
    int      check_every;
  } learn_cfg_s;

  // Rates follow the loop, so that the start transient and the correction
  // stay inside the 16-bit error range
  function automatic learn_cfg_s learn_preset(input pll_bw_e bw);
    learn_cfg_s c;
    c.bw          = bw;
    c.noise_hz    = 0.0;
    c.warm_pairs  = 2;
    c.learn_pairs = LEARN_RAMPS;
    c.check_every = LEARN_RAMPS;
    case (bw)
      PLL_BW_300K: begin
        c.meas_lat   = 32;
        c.lead       = 180;
        c.gain_shift = 4;
        c.rate_a     = 3.0;
        c.rate_b     = -2.0;
        c.steps_a    = 900;
        c.idle_a     = 64;
        c.idle_b     = 80;
        c.shift_a    = 5;
        c.shift_b    = 5;
      end
      PLL_BW_1M: begin
        c.meas_lat   = 40;
        c.lead       = 90;
        c.gain_shift = 4;
        c.rate_a     = 8.0;
        c.rate_b     = -10.0;
        c.steps_a    = 600;
        c.idle_a     = 40;
        c.idle_b     = 32;
        c.shift_a    = 4;
        c.shift_b    = 5;
      end
      default: begin
        c.meas_lat   = 25;
        c.lead       = 80;
        c.gain_shift = 4;
        c.rate_a     = 18.0;
        c.rate_b     = -14.0;
        c.steps_a    = 500;
        c.idle_a     = 40;
        c.idle_b     = 32;
        c.shift_a    = 4;
        c.shift_b    = 4;
      end
    endcase
    return c;
  endfunction

  // Plusargs override the presets, to explore beyond them
  function automatic void learn_override(inout learn_cfg_s c);
    void'($value$plusargs("MEAS_LAT=%d", c.meas_lat));
    void'($value$plusargs("LEAD=%d", c.lead));
    void'($value$plusargs("GAIN_SHIFT=%d", c.gain_shift));
    void'($value$plusargs("NOISE_HZ=%f", c.noise_hz));
    void'($value$plusargs("RATE_A=%f", c.rate_a));
    void'($value$plusargs("RATE_B=%f", c.rate_b));
    void'($value$plusargs("STEPS_A=%d", c.steps_a));
    void'($value$plusargs("IDLE_A=%d", c.idle_a));
    void'($value$plusargs("IDLE_B=%d", c.idle_b));
    void'($value$plusargs("SHIFT_A=%d", c.shift_a));
    void'($value$plusargs("SHIFT_B=%d", c.shift_b));
    void'($value$plusargs("LEARN_PAIRS=%d", c.learn_pairs));
    void'($value$plusargs("CHECK_EVERY=%d", c.check_every));
  endfunction

endpackage
