// ============================================================================
// fw_csync_pkg.sv : cascade synchronizer types and constants
// ============================================================================

package fw_csync_pkg;

  // ==========================================================================
  // Local time
  // ==========================================================================

  // Local cycle numbers wrap at 2^20. Every interval the unit compares is
  // shorter than 2^19 cycles (FS_LATENCY is 16 bits), so equality and
  // difference tests stay exact across the wrap.
  localparam int CYCLE_W = 20;
  localparam int FRAC_W = 9;
  localparam int LTIME_W = CYCLE_W + FRAC_W;
  localparam int TAP_SHIFT = FRAC_W - fw_pkg::CODE_W;

  // ==========================================================================
  // PHY and link constants
  // ==========================================================================

  localparam int PHY_TX_LAT = 2;
  localparam int PHY_RX_LAT = 2;
  localparam int PHY_LOOP = 128;
  localparam int LAUNCH_LEAD = PHY_TX_LAT + 1;

  localparam int WIDTH_PROBE = 2;
  localparam int WIDTH_ROUND = 4;
  localparam int WIDTH_FS = 6;
  localparam int WIDTH_TOL = 256;
  localparam int PULSE_W = 14;
  localparam int LAUNCH_WIDTH_W = $clog2(WIDTH_FS + 1);

  // ==========================================================================
  // Round timing, relative to the round reference instant
  // ==========================================================================

  localparam int NUM_PROBES = 64;
  localparam int SLOT_CYCLES = 32;
  localparam int ROUND_END = 2112;
  localparam int ROUND_PERIOD = 2176;
  localparam int ROUND_ISSUE = -40;
  localparam int PROBE_CALC = 6;
  localparam int ECHO_CLOSE = 28;
  localparam int ECHO_WINDOW = 6144;
  localparam int UP_WINDOW = 8192;
  localparam int RT_W = 13;

  // ==========================================================================
  // Estimates and sums
  // ==========================================================================

  localparam int SAMPLE_W = 17;
  localparam int SUM_W = 24;
  localparam int MEAN_SHIFT = 7;
  localparam int OFFSET_W = 16;
  localparam int OFFSET_FRAC_W = FRAC_W + 1;
  localparam int OFFSET_TAP_SHIFT = OFFSET_FRAC_W - fw_pkg::CODE_W;
  localparam int QCYC_W = 6;

  // ==========================================================================
  // Errors
  // ==========================================================================

  // FS reject, upstream symbol or stuck wire, stuck echo, failed round
  localparam int ERROR_SOURCES = 4;
  localparam int ERROR_COUNT_W = $clog2(ERROR_SOURCES + 1);

  // ==========================================================================
  // Symbols
  // ==========================================================================

  localparam int SYM_W = 2;

  typedef enum logic [SYM_W-1:0] {
    SYM_PROBE = SYM_W'(0),
    SYM_ROUND = SYM_W'(1),
    SYM_FS    = SYM_W'(2),
    SYM_BAD   = SYM_W'(3)
  } sym_e;

  typedef struct packed {
    logic               valid;
    sym_e               kind;
    logic [LTIME_W-1:0] rise;
    logic [PULSE_W-1:0] width;
  } symbol_t;

  typedef struct packed {
    logic                      valid;
    logic [CYCLE_W-1:0]        target;
    logic [fw_pkg::CODE_W-1:0] code;
    logic [LAUNCH_WIDTH_W-1:0] width;
  } launch_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [CYCLE_W-1:0] cycle_offset(input logic signed [QCYC_W-1:0] value);
    return {{(CYCLE_W - QCYC_W) {value[QCYC_W-1]}}, value};
  endfunction

endpackage
