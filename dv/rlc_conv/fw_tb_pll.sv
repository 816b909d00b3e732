// ============================================================================
// fw_tb_pll.sv : sampled type-II PLL with modulator errors
// ============================================================================

module fw_tb_pll
  import fw_tb_rlc_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic        [31:0] i_fcw,
    input  logic               i_lock,
    output logic signed [15:0] o_err,
    output logic               o_err_valid,
    output real                o_freq,
    output logic               o_freq_valid,
    output logic               o_freq_clipped
);

  // ==========================================================================
  // Settings and state
  // ==========================================================================

  localparam int HISTORY = 8;

  typedef struct {
    longint      due;
    logic [15:0] value;
  } report_s;

  pll_cfg_s        cfg;
  int              ref_count;
  longint          cycle;
  real             command      [HISTORY];
  real             drive;
  real             phase;
  real             integral;
  real             freq;
  report_s         reports      [      $];
  longint unsigned noise_state;
  longint          measurements;
  longint          clipped;

  // The noise source has a seed of its own, so turning noise on leaves the
  // bench's own draws unchanged
  initial begin
    int unsigned seed;
    cfg = pll_preset(PLL_BW_1M);
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    noise_state = 64'hC2B2_AE3D_27D4_EB4F ^ {32'h0, seed} ^ ({32'h0, seed} << 31);
    if (noise_state == 0) noise_state = 64'h1;
    measurements = 0;
    clipped      = 0;
  end

  function automatic void configure(input pll_cfg_s settings);
    cfg       = settings;
    ref_count = cfg.ref_phase % REF_CYCLES;
  endfunction

  // ==========================================================================
  // Measurement noise
  // ==========================================================================

  function automatic real uniform();
    noise_state = noise_state ^ (noise_state >> 12);
    noise_state = noise_state ^ (noise_state << 25);
    noise_state = noise_state ^ (noise_state >> 27);
    return (real'((noise_state * 64'h2545_F491_4F6C_DD1D) >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  // Box-Muller, one draw per measurement
  function automatic real gaussian();
    real radius;
    real angle;
    radius = $sqrt(-2.0 * $ln(uniform()));
    angle  = 6.283185307179586 * uniform();
    return radius * $cos(angle);
  endfunction

  // ==========================================================================
  // Modulator
  // ==========================================================================

  // Frequency the loop is asked for by a word that left the modulator
  // pipeline: a periodic INL of the word and a slope term from the skew of
  // its two modulation paths
  function automatic real modulator(input real word, input real previous);
    real position;
    position = word - cfg.inl_period * $floor(word / cfg.inl_period);
    return word + cfg.inl_amp * $sin(
        6.283185307179586 * position / cfg.inl_period
    ) + cfg.skew * (word - previous);
  endfunction

  function automatic void lock(input real word);
    for (int i = 0; i < HISTORY; i++) command[i] = word;
    drive    = modulator(word, word);
    phase    = 0.0;
    integral = drive;
    freq     = drive;
  endfunction

  // ==========================================================================
  // Loop, one step per reference edge
  // ==========================================================================

  function automatic void reference_edge(input real word);
    for (int i = HISTORY - 1; i > 0; i--) command[i] = command[i-1];
    command[0] = word;
    phase      = phase + drive - freq;
    integral   = integral + cfg.ki * phase;
    freq       = integral + cfg.kp * phase;
    drive      = modulator(command[cfg.mod_delay], command[cfg.mod_delay+1]);
  endfunction

  function automatic logic [15:0] measure(input real word, output bit clip);
    real    error;
    longint rounded;
    error = freq - word;
    if (cfg.noise_rms > 0.0) error = error + cfg.noise_rms * gaussian();
    rounded = longint'($floor(error + 0.5));
    clip    = rounded > ERR_MAX || rounded < -ERR_MAX - 1;
    measurements++;
    if (clip) clipped++;
    if (rounded > ERR_MAX) rounded = ERR_MAX;
    if (rounded < -ERR_MAX - 1) rounded = -ERR_MAX - 1;
    return 16'(rounded);
  endfunction

  // The word on i_fcw at an edge is the one in effect in the cycle that the
  // edge ends. A report due in cycle t is driven from the edge before it.
  always @(posedge i_clk) begin
    report_s report;
    bit      clip;
    if (!i_rst_n) begin
      ref_count = cfg.ref_phase % REF_CYCLES;
      cycle     = 0;
      o_err          <= '0;
      o_err_valid    <= 1'b0;
      o_freq         <= 0.0;
      o_freq_valid   <= 1'b0;
      o_freq_clipped <= 1'b0;
      reports.delete();
      lock(real'(i_fcw));
    end else begin
      if (i_lock) lock(real'(i_fcw));
      o_freq_valid <= 1'b0;
      if (ref_count == 0) begin
        reference_edge(real'(i_fcw));
        report.due   = cycle + longint'(cfg.meas_lat);
        report.value = measure(real'(i_fcw), clip);
        reports.push_back(report);
        o_freq         <= freq;
        o_freq_valid   <= 1'b1;
        o_freq_clipped <= clip;
      end
      ref_count = (ref_count == REF_CYCLES - 1) ? 0 : ref_count + 1;
      o_err_valid <= 1'b0;
      if (reports.size() != 0 && reports[0].due == cycle + 1) begin
        report = reports.pop_front();
        o_err       <= report.value;
        o_err_valid <= 1'b1;
      end
      cycle++;
    end
  end

endmodule
