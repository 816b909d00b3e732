// ============================================================================
// fw_rim_tb_pkg.sv : interference block testbench types and model imports
// ============================================================================

package fw_rim_tb_pkg;

  // ==========================================================================
  // Reference model (DPI-C)
  // ==========================================================================

  import "DPI-C" function void fw_rim_model_init(input int num_rx);
  import "DPI-C" function void fw_rim_model_trace(input int on);
  import "DPI-C" function void fw_rim_model_reset();
  import "DPI-C" function void fw_rim_model_tick(input longint cycle);
  import "DPI-C" function int fw_rim_model_apb(
    input  longint      cycle,
    input  int          write,
    input  int unsigned addr,
    input  int unsigned wdata,
    input  int          strb,
    output int unsigned rdata
  );
  import "DPI-C" function int fw_rim_model_vector(
    input longint cycle,
    input int     first,
    input int     last,
    input int     d0,
    input int     d1,
    input int     d2,
    input int     d3
  );
  import "DPI-C" function int fw_rim_model_pop(
    input  longint cycle,
    output int     first,
    output int     last,
    output int     mask,
    output int     d0,
    output int     d1,
    output int     d2,
    output int     d3,
    output int     masked,
    output int     bursts,
    output int     heavy,
    output int     tag_error
  );
  import "DPI-C" function int fw_rim_model_irq();
  import "DPI-C" function int unsigned fw_rim_model_reg(input int unsigned addr);
  import "DPI-C" function int unsigned fw_rim_model_care(
    input longint      cycle,
    input int unsigned addr
  );
  import "DPI-C" function int fw_rim_model_weight(input int taper, input int d);
  import "DPI-C" function longint fw_rim_model_info(input int what);
  import "DPI-C" function string fw_rim_model_message();

  // ==========================================================================
  // Model constants (fw_rim_model.h)
  // ==========================================================================

  localparam int VEC_ACCEPTED = 'h01;
  localparam int VEC_TAG_ERROR = 'h02;
  localparam int VEC_CLOSES_OPEN = 'h04;
  localparam int VEC_CLOSES_SELF = 'h08;
  localparam int VEC_TOOK_CHANGE = 'h10;
  localparam int VEC_STARTS = 'h20;

  localparam int INFO_ERRORS = 0;
  localparam int INFO_PENDING = 1;
  localparam int INFO_MODE = 2;
  localparam int INFO_OPEN = 3;
  localparam int INFO_HELD = 4;
  localparam int INFO_ACCEPTED = 5;
  localparam int INFO_OUTPUTS = 6;
  localparam int INFO_CHIRPS = 7;
  localparam int INFO_MASKED = 8;
  localparam int INFO_BURSTS = 9;
  localparam int INFO_DETECTIONS = 10;
  localparam int INFO_SEEN = 11;
  localparam int INFO_CHANGES = 12;
  localparam int INFO_APPLY_IDLE = 13;
  localparam int INFO_REFUSED = 14;
  localparam int INFO_TAG_ERRORS = 15;
  localparam int INFO_STRAYS = 16;
  localparam int INFO_TAPERED = 17;
  localparam int INFO_LEVEL_LOADS = 18;
  localparam int INFO_SATURATED = 19;
  localparam int INFO_HEAVY = 20;
  localparam int INFO_CLIPS = 21;
  localparam int INFO_SHADOW_MODE = 22;
  localparam int INFO_OPEN_LENGTH = 23;
  localparam int INFO_APPLY_DUE = 24;
  localparam int INFO_APPLY_IGNORED = 25;
  localparam int INFO_STARVES = 26;
  localparam int INFO_BRIDGED = 27;
  localparam int INFO_HELD_OFF = 28;
  localparam int INFO_GAP = 29;

  // ==========================================================================
  // Register map (fw_rim_regs.h)
  // ==========================================================================

  localparam int unsigned REG_ID = 32'h000;
  localparam int unsigned REG_BUILD = 32'h004;
  localparam int unsigned REG_MODE = 32'h008;
  localparam int unsigned REG_CH_EN = 32'h00C;
  localparam int unsigned REG_DETECT = 32'h010;
  localparam int unsigned REG_LEVEL_CTRL = 32'h014;
  localparam int unsigned REG_LEVEL_INIT = 32'h018;
  localparam int unsigned REG_THR_MULT = 32'h01C;
  localparam int unsigned REG_THR_FLOOR = 32'h020;
  localparam int unsigned REG_CLIP_LEVEL = 32'h024;
  localparam int unsigned REG_MASK = 32'h028;
  localparam int unsigned REG_HEAVY_LIMIT = 32'h02C;
  localparam int unsigned REG_APPLY = 32'h030;
  localparam int unsigned REG_STATUS = 32'h034;
  localparam int unsigned REG_IRQ_STATUS = 32'h038;
  localparam int unsigned REG_IRQ_EN = 32'h03C;
  localparam int unsigned REG_CHIRP_COUNT = 32'h040;
  localparam int unsigned REG_INTF_COUNT = 32'h044;
  localparam int unsigned REG_HEAVY_COUNT = 32'h048;
  localparam int unsigned REG_BURST_COUNT = 32'h04C;
  localparam int unsigned REG_MASKED_COUNT = 32'h050;
  localparam int unsigned REG_TAG_COUNT = 32'h054;
  localparam int unsigned REG_RPT_MASKED = 32'h060;
  localparam int unsigned REG_RPT_BURSTS = 32'h064;
  localparam int unsigned REG_RPT_FLAGS = 32'h068;
  localparam int unsigned REG_LEVEL = 32'h080;

  localparam int unsigned MODE_BYPASS = 0;
  localparam int unsigned MODE_DETECT = 1;
  localparam int unsigned MODE_SUPPRESS = 2;

  localparam int unsigned IRQ_INTERFERED = 0;
  localparam int unsigned IRQ_HEAVY = 1;
  localparam int unsigned IRQ_TAG_ERROR = 2;
  localparam int unsigned IRQ_ALL = 32'h7;

  localparam int MAX_RX = 4;
  localparam int SMP_W = 16;
  localparam int DELAY = 112;
  localparam int OUT_LAT = 14;
  localparam int LAG = 8;
  localparam int APPLY_GAP = 128;
  localparam int REG_WAIT = 2;
  localparam int QUIET = 16;

  // ==========================================================================
  // Stimulus types
  // ==========================================================================

  // One input vector, gap cycles after the previous one
  typedef struct {
    int unsigned gap;
    bit          first;
    bit          last;
    logic [63:0] data;
  } vector_s;

  // Settings registers as written, one word each
  typedef struct {
    int unsigned mode;
    int unsigned ch_en;
    int unsigned joint;
    int unsigned votes;
    int unsigned order;
    int unsigned shift;
    int unsigned carry;
    int unsigned init;
    int unsigned mult;
    int unsigned thr_floor;
    int unsigned clip;
    int unsigned pre;
    int unsigned post;
    int unsigned taper;
    int unsigned gap;
    int unsigned heavy;
  } settings_s;

  // Input spacing of a stream segment
  typedef enum int {
    SPACE_DENSE,
    SPACE_HALF,
    SPACE_RANDOM,
    SPACE_SPARSE
  } spacing_e;

  // Where the bursts of a chirp lie
  typedef enum int {
    BURST_NONE,
    BURST_MID,
    BURST_FIRST,
    BURST_LAST,
    BURST_EDGES,
    BURST_MANY
  } burst_e;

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

  function automatic int rnd_signed(input int magnitude);
    if (magnitude <= 0) return 0;
    return int'(rnd_range(0, 2 * magnitude)) - magnitude;
  endfunction

  function automatic bit rnd_chance(input int unsigned percent);
    return (rnd() % 100) < percent;
  endfunction

  // Sum of four uniform draws, close enough to Gaussian for a noise floor
  function automatic int rnd_noise(input int sigma);
    int sum;
    sum = 0;
    for (int i = 0; i < 4; i++) sum += rnd_signed(sigma);
    return (sum * 7) / 8;
  endfunction

  function automatic int clamp16(input int value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

endpackage
