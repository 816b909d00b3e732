// ============================================================================
// tb_rlc_conv.sv : calibration engine convergence testbench with a PLL
// ============================================================================

module tb_rlc_conv
  import fw_rlc_pkg::*;
  import fw_tb_rlc_pkg::*;
#(
    parameter int NUM_PROFILES = 16
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  // verilog_format: off
  localparam int  HALF_PERIOD  = 833;
  localparam int  MAX_ERRORS   = 20;
  localparam int  LOCK_TICKS   = 24;
  localparam int  CLEAR_WAIT   = 2 * RLC_MAX_PROFILES * RLC_NODES + 64;
  localparam int  TONE_PERIODS = 6;
  localparam real TONE_UNITS   = 2000.0;
  localparam int  STEP_UNITS   = 20000;
  // verilog_format: on

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic               clk;
  logic               rst_n;
  logic               psel;
  logic               penable;
  logic               pwrite;
  logic        [12:0] paddr;
  logic        [31:0] pwdata;
  logic        [ 3:0] pstrb;
  logic        [ 2:0] pprot;
  logic        [31:0] prdata;
  logic               pready;
  logic               pslverr;
  logic               irq;
  logic        [31:0] fcw_in;
  logic               fcw_in_valid;
  logic               fcw_in_start;
  logic               fcw_in_ramp;
  logic        [ 3:0] fcw_in_profile;
  logic        [31:0] fcw_out;
  logic               fcw_out_valid;
  logic signed [15:0] err;
  logic               err_valid;
  logic               pll_lock;
  real                pll_freq;
  logic               pll_freq_valid;
  logic               pll_freq_clipped;

  // ==========================================================================
  // Design under test and its surroundings
  // ==========================================================================

  fw_rlc_top #(
      .NUM_PROFILES(NUM_PROFILES)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (pprot),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_irq        (irq),
      .i_fcw        (fcw_in),
      .i_fcw_valid  (fcw_in_valid),
      .i_fcw_start  (fcw_in_start),
      .i_fcw_ramp   (fcw_in_ramp),
      .i_fcw_profile(fcw_in_profile),
      .o_fcw        (fcw_out),
      .o_fcw_valid  (fcw_out_valid),
      .i_err        (err),
      .i_err_valid  (err_valid)
  );

  fw_tb_pll u_pll (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_fcw         (fcw_out),
      .i_lock        (pll_lock),
      .o_err         (err),
      .o_err_valid   (err_valid),
      .o_freq        (pll_freq),
      .o_freq_valid  (pll_freq_valid),
      .o_freq_clipped(pll_freq_clipped)
  );

  fw_tb_rlc_meter u_meter (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_fcw         (fcw_in),
      .i_fcw_valid   (fcw_in_valid),
      .i_fcw_start   (fcw_in_start),
      .i_fcw_ramp    (fcw_in_ramp),
      .i_fcw_profile (fcw_in_profile),
      .i_freq        (pll_freq),
      .i_freq_valid  (pll_freq_valid),
      .i_freq_clipped(pll_freq_clipped)
  );

  fw_tb_apb u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  // ==========================================================================
  // Clock and run state
  // ==========================================================================

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  string              test_name;
  int unsigned        seed;
  longint             cyc;
  longint             total_cycles;
  longint             watchdog_limit;
  int                 errors;
  string              first_error;
  bit                 irq_seen;
  ramp_cfg_s          ramp_a;
  ramp_cfg_s          ramp_b;
  bit                 stream_done;
  longint             learn_from;

  // PLL samples of the loop characterization
  bit                 collect;
  longint             sample_cycle   [$];
  real                sample_freq    [$];
  real                sample_word    [$];
  logic        [31:0] fcw_out_prev;

  `include "fw_tb_rlc_common.svh"

  task automatic finish_test();
    $display("METRIC %s pll_clipped=%0d of %0d", test_name, u_pll.clipped, u_pll.measurements);
    if (errors == 0) begin
      $display("RESULT PASS %s seed=%0d", test_name, seed);
      $finish;
    end else begin
      $display("RESULT FAIL %s seed=%0d %s", test_name, seed, first_error);
      $fatal(1, "%s failed: %s", test_name, first_error);
    end
  endtask

  // ==========================================================================
  // Monitor
  // ==========================================================================

  always @(negedge clk) begin
    total_cycles++;
    if (total_cycles > watchdog_limit) begin
      fail($sformatf("watchdog after %0d cycles", total_cycles));
      finish_test();
    end
    if (!rst_n) begin
      cyc = -1;
    end else begin
      cyc++;
      if (irq === 1'b1 && !irq_seen) begin
        irq_seen = 1'b1;
        fail("o_irq raised, NODE_SAT is its only enabled source");
      end
      if (collect && pll_freq_valid) begin
        sample_cycle.push_back(cyc - 1);
        sample_freq.push_back(pll_freq);
        sample_word.push_back(real'(fcw_out_prev));
      end
    end
    fcw_out_prev = fcw_out;
    if (errors > MAX_ERRORS) finish_test();
  end

  // ==========================================================================
  // Update stream
  // ==========================================================================

  // One update every fourth cycle, driven 1 unit after the edge
  task automatic drive_update(input int unsigned word, input bit start, input bit ramp,
                              input int profile);
    @(posedge clk);
    #1;
    fcw_in         = word;
    fcw_in_valid   = 1'b1;
    fcw_in_start   = start;
    fcw_in_ramp    = ramp;
    fcw_in_profile = 4'(profile);
    @(posedge clk);
    #1;
    fcw_in_valid = 1'b0;
    fcw_in_start = 1'b0;
    fcw_in_ramp  = 1'b0;
    @(posedge clk);
    @(posedge clk);
  endtask

  // The idle updates carry the ramp's start word, as after a return fast
  // enough to land in the first idle tick
  task automatic play_ramp(input ramp_cfg_s r);
    for (int i = 0; i < r.idle; i++) drive_update(r.start, 1'b0, 1'b0, 0);
    for (int p = 0; p <= r.steps; p++) begin
      drive_update(ramp_word(r.start, r.slope, p), p == 0, 1'b1, r.profile);
    end
  endtask

  task automatic lock_pll(input int unsigned word);
    for (int i = 0; i < LOCK_TICKS; i++) begin
      drive_update(word, 1'b0, 1'b0, 0);
      pll_lock = (i >= 4 && i < LOCK_TICKS - 4);
    end
    pll_lock = 1'b0;
  endtask

  task automatic play_pairs(input int pairs);
    stream_done = 1'b0;
    lock_pll(ramp_a.start);
    for (int i = 0; i < pairs; i++) begin
      play_ramp(ramp_a);
      play_ramp(ramp_b);
    end
    for (int i = 0; i < 8; i++) drive_update(ramp_a.start, 1'b0, 1'b0, 0);
    stream_done = 1'b1;
  endtask

  // ==========================================================================
  // Convergence run
  // ==========================================================================

  task automatic wait_ramps(input int count);
    while (u_meter.done_count < count) idle_cycles(64);
  endtask

  task automatic check_no_saturation(input string when);
    int unsigned nsat;
    int unsigned status;
    rd(32'(RLC_REG_NSAT_CNT), nsat);
    rd(32'(RLC_REG_IRQ_STATUS), status);
    if (nsat != 0) fail($sformatf("%s: NSAT_COUNT %0d, expected 0", when, nsat));
    if (status[RLC_IRQ_NODE_SAT]) fail($sformatf("%s: NODE_SAT set in IRQ_STATUS", when));
  endtask

  task automatic run_convergence(input learn_cfg_s c);
    int    warm_ramps;
    int    checked;
    string label;

    configure_pll(c);
    plan_profiles(c);
    program_engine(c, RLC_MODE_BYPASS);

    warm_ramps = 2 * c.warm_pairs;
    fork
      play_pairs(c.warm_pairs + c.learn_pairs);
    join_none

    // LEARN is written in the middle of the last warm ramp
    while (u_meter.ramps.size() < warm_ramps) idle_cycles(16);
    idle_cycles(2 * ramp_b.steps);
    wr(32'(RLC_REG_CTRL), RLC_MODE_LEARN);
    learn_from = cyc;
    if (u_meter.ramps.size() != warm_ramps) fail("LEARN written after the last warm ramp ended");
    note("LEARN written");

    // Checkpoints count learned ramps of both profiles
    checked = 0;
    while (checked < c.learn_pairs) begin
      checked += c.check_every;
      if (checked > c.learn_pairs) checked = c.learn_pairs;
      wait_ramps(warm_ramps + 2 * checked);
      if (checked < c.learn_pairs) begin
        label = $sformatf("checkpoint_%0d", 2 * checked);
        judge(label, ramp_a.profile, checked);
        judge(label, ramp_b.profile, checked);
        check_no_saturation($sformatf("after %0d learned ramps", 2 * checked));
        report_nodes(label);
      end
    end
    while (!stream_done) idle_cycles(64);
    idle_cycles(c.meas_lat + c.lead + 256);

    u_meter.report_progress(ramp_a.profile, learn_from);
    u_meter.report_progress(ramp_b.profile, learn_from);
    judge("final", ramp_a.profile, c.learn_pairs);
    judge("final", ramp_b.profile, c.learn_pairs);
    check_learn_counters(2 * c.learn_pairs);
    if (c.noise_hz > 0.0) check_no_saturation("at the end");
  endtask

  // ==========================================================================
  // Loop characterization
  // ==========================================================================

  function automatic void clear_samples();
    sample_cycle.delete();
    sample_freq.delete();
    sample_word.delete();
  endfunction

  // Complex gain from the word in effect to the PLL output at one tone, both
  // taken about the tone's centre word
  function automatic void tone_gain(input real hz, input real centre, output real gain_db,
                                    output real phase_rad);
    real omega;
    real angle;
    real in_re;
    real in_im;
    real out_re;
    real out_im;
    omega  = 6.283185307179586 * hz / CLOCK_HZ;
    in_re  = 0.0;
    in_im  = 0.0;
    out_re = 0.0;
    out_im = 0.0;
    for (int i = 0; i < sample_cycle.size(); i++) begin
      angle = omega * real'(sample_cycle[i]);
      in_re += (sample_word[i] - centre) * $cos(angle);
      in_im -= (sample_word[i] - centre) * $sin(angle);
      out_re += (sample_freq[i] - centre) * $cos(angle);
      out_im -= (sample_freq[i] - centre) * $sin(angle);
    end
    gain_db = 10.0 * $log10((out_re * out_re + out_im * out_im) / (in_re * in_re + in_im * in_im));
    phase_rad = $atan2(out_im * in_re - out_re * in_im, out_re * in_re + out_im * in_im);
  endfunction

  // Settles for as many periods as it then measures
  task automatic play_tone(input int unsigned centre, input real hz, output real gain_db,
                           output real phase_rad);
    int  ticks;
    real omega;
    ticks = int'(CLOCK_HZ / hz * TONE_PERIODS) / TICK_CYCLES;
    omega = 6.283185307179586 * hz / CLOCK_HZ;
    for (int t = 0; t < 2 * ticks; t++) begin
      if (t == ticks) begin
        clear_samples();
        collect = 1'b1;
      end
      drive_update(centre + int'($floor(TONE_UNITS * $sin(omega * real'(cyc)) + 0.5)), 1'b0, 1'b0,
                   0);
    end
    collect = 1'b0;
    tone_gain(hz, real'(centre), gain_db, phase_rad);
  endtask

  task automatic play_step(input int unsigned from, input int ticks, output real overshoot);
    real peak;
    clear_samples();
    collect = 1'b1;
    for (int t = 0; t < ticks; t++) drive_update(from + STEP_UNITS, 1'b0, 1'b0, 0);
    collect = 1'b0;
    peak    = 0.0;
    foreach (sample_freq[i])
      if (sample_freq[i] - real'(from) > peak) peak = sample_freq[i] - real'(from);
    overshoot = 100.0 * (peak / real'(STEP_UNITS) - 1.0);
  endtask

  // The loop alone, without the modulator's errors: -3 dB at the nominal
  // bandwidth, and the peaking and step overshoot of a 0.707 damping
  task automatic run_pll_check();
    pll_cfg_s    pll;
    int unsigned centre;
    real         hz;
    real         gain_bw;
    real         gain_peak;
    real         gain_low;
    real         phase;
    real         phase_low;
    real         overshoot;
    real         delay;
    wr(32'(RLC_REG_CTRL), RLC_MODE_BYPASS);
    centre = int'(BAND_START_HZ / UNIT_HZ) + rnd_range(0, 32'h0040_0000);
    for (int b = 0; b < 3; b++) begin
      pll           = pll_preset(pll_bw_e'(b));
      pll.inl_amp   = 0.0;
      pll.skew      = 0.0;
      pll.ref_phase = int'(rnd() % REF_CYCLES);
      hz            = pll_bandwidth_hz(pll_bw_e'(b));
      u_pll.configure(pll);
      lock_pll(centre);
      play_step(centre, int'(40.0 * CLOCK_HZ / hz) / TICK_CYCLES, overshoot);
      lock_pll(centre);
      play_tone(centre, hz, gain_bw, phase);
      play_tone(centre, 0.37 * hz, gain_peak, phase);
      play_tone(centre, hz / 8.0, gain_low, phase_low);
      delay = -phase_low / (6.283185307179586 * hz / 8.0) * CLOCK_HZ;
      $display(
          "METRIC %s bw_hz=%.0f gain_db_at_bw=%.2f gain_db_at_0.37bw=%.2f gain_db_at_bw/8=%.2f delay_cycles_at_bw/8=%.0f step_overshoot_pct=%.1f",
          test_name, hz, gain_bw, gain_peak, gain_low, delay, overshoot);
      if (gain_bw < -3.31 || gain_bw > -2.71)
        fail($sformatf(
             "%.0f Hz loop: %.2f dB at its bandwidth, expected -3.01 +- 0.3 dB", hz, gain_bw));
      if (gain_peak < 1.8 || gain_peak > 2.5)
        fail($sformatf(
             "%.0f Hz loop: %.2f dB peaking near 0.37 of its bandwidth, expected 1.8 to 2.5 dB",
             hz,
             gain_peak
             ));
      if (overshoot < 18.0 || overshoot > 25.0)
        fail($sformatf("%.0f Hz loop: step overshoot %.1f %%, expected 18 to 25 %%", hz, overshoot
             ));
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic run_test(input string name);
    learn_cfg_s c;
    case (name)
      "rlc_conv_300k": c = learn_preset(PLL_BW_300K);
      "rlc_conv_1m":   c = learn_preset(PLL_BW_1M);
      "rlc_conv_2m":   c = learn_preset(PLL_BW_2M);
      "rlc_conv_noise": begin
        c             = learn_preset(PLL_BW_1M);
        c.noise_hz    = 100.0e3;
        c.learn_pairs = 500;
        c.check_every = 50;
      end
      "rlc_conv_pll": begin
        run_pll_check();
        return;
      end
      default: begin
        fail($sformatf("unknown test %s", name));
        return;
      end
    endcase
    learn_override(c);
    run_convergence(c);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    rst_n          = 1'b0;
    fcw_in         = '0;
    fcw_in_valid   = 1'b0;
    fcw_in_start   = 1'b0;
    fcw_in_ramp    = 1'b0;
    fcw_in_profile = '0;
    pll_lock       = 1'b0;
    cyc            = -1;
    total_cycles   = 0;
    errors         = 0;
    irq_seen       = 1'b0;
    collect        = 1'b0;
    stream_done    = 1'b0;
    learn_from     = 64'h7FFF_FFFF_FFFF_FFFF;
    fcw_out_prev   = '0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rlc_conv_1m";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 4_000_000;
    rnd_seed(seed);
    $display("TEST %s seed=%0d build NUM_PROFILES=%0d", test_name, seed, NUM_PROFILES);

    do_reset(int'(rnd_range(2, 8)));
    run_test(test_name);
    idle_cycles(16);
    finish_test();
  end

endmodule
