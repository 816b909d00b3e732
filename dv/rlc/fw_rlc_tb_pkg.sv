// ============================================================================
// fw_rlc_tb_pkg.sv : calibration engine testbench types and model imports
// ============================================================================

package fw_rlc_tb_pkg;

  // ==========================================================================
  // Reference model (DPI-C)
  // ==========================================================================

  import "DPI-C" function void fw_rlc_model_init(input int num_profiles);
  import "DPI-C" function void fw_rlc_model_trace(input int on);
  import "DPI-C" function void fw_rlc_model_reset();
  import "DPI-C" function int fw_rlc_model_cycle(
    input longint      cycle,
    input int unsigned fcw,
    input int          fcw_valid,
    input int          fcw_start,
    input int          fcw_ramp,
    input int          fcw_profile,
    input int          err,
    input int          err_valid,
    input int          psel,
    input int          penable,
    input int          pwrite,
    input int unsigned paddr,
    input int unsigned pwdata,
    input int          pstrb,
    input int unsigned out_fcw,
    input int          out_fcw_valid,
    input int          irq,
    input int unsigned prdata,
    input int          pready,
    input int          pslverr
  );
  import "DPI-C" function string fw_rlc_model_message();
  import "DPI-C" function longint fw_rlc_model_info(input int what);
  import "DPI-C" function int unsigned fw_rlc_model_reg(input int unsigned addr);
  import "DPI-C" function int fw_rlc_model_node(
    input  int profile,
    input  int node,
    output int candidates
  );

  // ==========================================================================
  // Model constants (fw_rlc_model.h)
  // ==========================================================================

  localparam int RESP_OKAY = 0;
  localparam int RESP_ERROR = 1;
  localparam int RESP_EITHER = 2;

  localparam int INFO_ERRORS = 0;
  localparam int INFO_LEARN_BUSY = 1;
  localparam int INFO_CLEAR_BUSY = 2;
  localparam int INFO_IN_FLIGHT = 3;
  localparam int INFO_ACTIVE_MODE = 4;
  localparam int INFO_SHADOW_MODE = 5;
  localparam int INFO_VERDICT = 6;
  localparam int INFO_REFUSED = 7;
  localparam int INFO_TRANSFERS = 8;
  localparam int INFO_OUTPUTS = 9;
  localparam int INFO_SAMPLES = 10;
  localparam int INFO_WINDOWS = 11;
  localparam int INFO_NODE_WRITES = 12;
  localparam int INFO_RETIRED = 13;
  localparam int INFO_RESIDUAL = 14;
  localparam int INFO_IRQ_STATUS = 15;
  localparam int INFO_LEARNED = 16;
  localparam int INFO_SKIPPED = 17;
  localparam int INFO_APPLIED = 18;
  localparam int INFO_FCW_SAT = 19;
  localparam int INFO_TAG_ERRORS = 20;
  localparam int INFO_MISSING = 21;
  localparam int INFO_SETTLED = 22;
  localparam int INFO_NODE_SAT = 23;
  localparam int INFO_AMBIGUOUS = 24;
  localparam int INFO_CONVERGED = 25;
  localparam int INFO_RAMP_OPEN = 26;
  localparam int INFO_WAIT_STATES = 27;
  localparam int INFO_CYCLE = 28;
  localparam int INFO_TABLE_WAIT_MAX = 29;
  localparam int INFO_OPEN_REFUSED = 30;
  localparam int INFO_OPEN_ACCEPTED = 31;

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam int unsigned REG_ID = 32'h000;
  localparam int unsigned REG_BUILD = 32'h004;
  localparam int unsigned REG_CTRL = 32'h008;
  localparam int unsigned REG_CMD = 32'h00C;
  localparam int unsigned REG_STATUS = 32'h010;
  localparam int unsigned REG_PROF_EN = 32'h014;
  localparam int unsigned REG_MEAS_LAT = 32'h018;
  localparam int unsigned REG_LEAD = 32'h01C;
  localparam int unsigned REG_GAIN_SHIFT = 32'h020;
  localparam int unsigned REG_NODE_LIMIT = 32'h024;
  localparam int unsigned REG_CONV_THRESH = 32'h028;
  localparam int unsigned REG_RESIDUAL = 32'h02C;
  localparam int unsigned REG_RESID_INFO = 32'h030;
  localparam int unsigned REG_IRQ_STATUS = 32'h034;
  localparam int unsigned REG_IRQ_EN = 32'h038;
  localparam int unsigned REG_LEARN_COUNT = 32'h040;
  localparam int unsigned REG_SKIP_COUNT = 32'h044;
  localparam int unsigned REG_MISS_COUNT = 32'h048;
  localparam int unsigned REG_NSAT_COUNT = 32'h04C;
  localparam int unsigned REG_FSAT_COUNT = 32'h050;
  localparam int unsigned REG_TAG_COUNT = 32'h054;
  localparam int unsigned REG_SEG_SHIFT = 32'h080;
  localparam int unsigned REG_TABLE = 32'h1000;

  localparam int unsigned MODE_BYPASS = 0;
  localparam int unsigned MODE_APPLY = 1;
  localparam int unsigned MODE_LEARN = 2;

  localparam int STATUS_LEARN_BUSY = 0;
  localparam int STATUS_CLEAR_BUSY = 1;

  localparam int IRQ_CONVERGED = 0;
  localparam int IRQ_NODE_SAT = 1;
  localparam int IRQ_FCW_SAT = 2;
  localparam int IRQ_MISSING = 3;
  localparam int IRQ_SKIPPED = 4;
  localparam int IRQ_TAG_ERROR = 5;
  localparam int unsigned IRQ_ALL = 32'h3F;

  localparam int NODES = 64;
  localparam int SEG_MIN = 4;
  localparam int SEG_MAX = 12;
  localparam int MEAS_LAT_MAX = 255;
  localparam int LEAD_MAX = 511;
  localparam int NODE_MAX = 32'h7F_FFFF;
  localparam int TICK = 4;
  localparam int REG_WAIT = 2;
  localparam int TABLE_WAIT_MAX = 16;

  // ==========================================================================
  // Stimulus types
  // ==========================================================================

  // One input update, gap cycles after the previous one
  typedef struct {
    int unsigned gap;
    bit          start;
    bit          ramp;
    logic [3:0]  profile;
    int unsigned fcw;
  } update_s;

  typedef enum int {
    ERR_OFF,
    ERR_EVERY,
    ERR_PERIOD,
    ERR_BURST,
    ERR_RANDOM
  } err_rate_e;

  typedef enum int {
    VAL_ZERO,
    VAL_SMALL,
    VAL_FULL,
    VAL_PLANT
  } err_value_e;

  // ==========================================================================
  // Random source
  // ==========================================================================

  // xorshift64* keeps every choice reproducible from +SEED in any simulator
  longint unsigned rnd_state = 64'h6A09_E667_F3BC_C908;

  function automatic void rnd_seed(input int unsigned seed);
    rnd_state = 64'h6A09_E667_F3BC_C908 ^ {32'h0, seed} ^ ({32'h0, seed} << 31);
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

  function automatic int rnd_signed(input int magnitude);
    if (magnitude <= 0) return 0;
    return int'(rnd_range(0, 2 * magnitude)) - magnitude;
  endfunction

  function automatic bit rnd_chance(input int unsigned percent);
    return (rnd() % 100) < percent;
  endfunction

endpackage
