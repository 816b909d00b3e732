// ============================================================================
// fw_tb_rlc_common.svh : tasks shared by the calibration benches
// ============================================================================

// Included in a bench top, whose clk, rst_n, cyc, errors, first_error,
// test_name, learn_from, ramp_a, ramp_b, MAX_ERRORS, CLEAR_WAIT and engine-side
// instances u_apb, u_pll and u_meter it uses

// ============================================================================
// Reporting
// ============================================================================

function automatic void fail(input string reason);
  errors++;
  if (errors == 1) first_error = reason;
  if (errors <= MAX_ERRORS) $display("ERROR cycle %0d: %s", cyc, reason);
endfunction

function automatic void note(input string step);
  $display("cycle %0d: %s", cyc, step);
endfunction

// ============================================================================
// Clock and engine registers
// ============================================================================

task automatic idle_cycles(input int n);
  repeat (n) begin
    @(posedge clk);
    #1;
  end
endtask

task automatic do_reset(input int cycles);
  @(posedge clk);
  #1;
  rst_n = 1'b0;
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
  #1;
endtask

task automatic wr(input int unsigned addr, input int unsigned data);
  int unsigned rdata;
  bit          error;
  u_apb.access(1'b1, addr, data, rdata, error);
  if (error) fail($sformatf("engine write 0x%03x = 0x%08x refused", addr, data));
endtask

task automatic rd(input int unsigned addr, output int unsigned data);
  bit error;
  u_apb.access(1'b0, addr, 0, data, error);
  if (error) fail($sformatf("engine read 0x%03x refused", addr));
endtask

task automatic expect_reg(input int unsigned addr, input int unsigned value, input string name);
  int unsigned data;
  rd(addr, data);
  if (data != value) fail($sformatf("%s %0d, expected %0d", name, data, value));
endtask

task automatic wait_clear();
  int unsigned status;
  int          polls;
  polls = 0;
  do begin
    rd(32'(RLC_REG_STATUS), status);
    polls++;
  end while (status[RLC_STATUS_CLEAR_BUSY] && polls < CLEAR_WAIT);
  if (status[RLC_STATUS_CLEAR_BUSY]) fail("engine table clear did not end");
endtask

// ============================================================================
// Profiles, loop and engine
// ============================================================================

// An up chirp and a down chirp over about the same band, so that the return
// between them stays small next to the loop's range
function automatic void plan_profiles(input learn_cfg_s c);
  int  first;
  int  second;
  real span;
  real units_b;
  first            = int'(rnd() % NUM_PROFILES);
  second           = int'((first + 1 + rnd() % (NUM_PROFILES - 1)) % NUM_PROFILES);

  ramp_a.profile   = first;
  ramp_a.start     = int'(BAND_START_HZ / UNIT_HZ) + rnd_range(0, 32'h0040_0000);
  ramp_a.slope     = slope_word(c.rate_a);
  ramp_a.steps     = c.steps_a;
  ramp_a.idle      = c.idle_a;
  ramp_a.seg_shift = c.shift_a;

  span             = real'(ramp_a.slope) / 65536.0 * real'(c.steps_a);
  units_b          = real'(slope_word(c.rate_b)) / 65536.0;
  ramp_b.profile   = second;
  ramp_b.start     = ramp_word(ramp_a.start, ramp_a.slope, c.steps_a) + rnd_range(4000, 6000);
  ramp_b.slope     = slope_word(c.rate_b);
  ramp_b.steps     = int'(span / (units_b < 0.0 ? -units_b : units_b));
  ramp_b.idle      = c.idle_b;
  ramp_b.seg_shift = c.shift_b;

  u_meter.set_profile(ramp_a.profile, ramp_a.start, ramp_a.slope, ramp_a.seg_shift);
  u_meter.set_profile(ramp_b.profile, ramp_b.start, ramp_b.slope, ramp_b.seg_shift);
  u_meter.set_lead(c.lead);
  $display("profile %0d: start 0x%08x, %.1f MHz/us, %0d steps, idle %0d, SEG_SHIFT %0d",
           ramp_a.profile, ramp_a.start, c.rate_a, ramp_a.steps, ramp_a.idle, ramp_a.seg_shift);
  $display("profile %0d: start 0x%08x, %.1f MHz/us, %0d steps, idle %0d, SEG_SHIFT %0d",
           ramp_b.profile, ramp_b.start, c.rate_b, ramp_b.steps, ramp_b.idle, ramp_b.seg_shift);
endfunction

function automatic void configure_pll(input learn_cfg_s c);
  pll_cfg_s pll;
  pll           = pll_preset(c.bw);
  pll.meas_lat  = c.meas_lat;
  pll.noise_rms = c.noise_hz / UNIT_HZ;
  pll.ref_phase = int'(rnd() % REF_CYCLES);
  u_pll.configure(pll);
  $display(
      "METRIC %s settings bw_hz=%.0f meas_lat=%0d lead=%0d gain_shift=%0d noise_hz=%.0f idle=%0d,%0d",
      test_name, pll_bandwidth_hz(c.bw), c.meas_lat, c.lead, c.gain_shift, c.noise_hz, c.idle_a,
      c.idle_b);
endfunction

task automatic program_engine(input learn_cfg_s c, input int mode);
  wait_clear();
  wr(32'(RLC_REG_MEAS_LAT), c.meas_lat);
  wr(32'(RLC_REG_LEAD), c.lead);
  wr(32'(RLC_REG_GAIN_SHIFT), c.gain_shift);
  wr(32'(RLC_REG_NODE_LIMIT), NODE_LIMIT);
  wr(32'(RLC_REG_SEG_SHIFT) + 4 * ramp_a.profile, ramp_a.seg_shift);
  wr(32'(RLC_REG_SEG_SHIFT) + 4 * ramp_b.profile, ramp_b.seg_shift);
  wr(32'(RLC_REG_PROF_EN), (1 << ramp_a.profile) | (1 << ramp_b.profile));
  wr(32'(RLC_REG_IRQ_EN), 1 << RLC_IRQ_NODE_SAT);
  wr(32'(RLC_REG_CTRL), mode);
endtask

// ============================================================================
// Figures
// ============================================================================

function automatic void judge(input string label, input int profile, input int ramps_needed);
  string failure;
  failure = u_meter.judge(test_name, label, profile, ramps_needed, learn_from, TARGET_DB);
  if (failure != "") fail(failure);
endfunction

// Largest learned node of the two profiles, against NODE_LIMIT
task automatic report_nodes(input string label);
  int unsigned word;
  int          value;
  int          largest;
  int          profiles[2];
  profiles = '{ramp_a.profile, ramp_b.profile};
  largest  = 0;
  foreach (profiles[p]) begin
    for (int k = 0; k < RLC_NODES; k++) begin
      rd(32'(RLC_REG_TABLE) + 4 * (RLC_NODES * profiles[p] + k), word);
      value = int'(word);
      if (value < 0) value = -value;
      if (value > largest) largest = value;
    end
  end
  $display("METRIC %s %s node_max=%0d node_limit=%0d", test_name, label, largest, NODE_LIMIT);
endtask

task automatic check_learn_counters(input int learned_ramps);
  int unsigned miss;
  int unsigned nsat;
  string       failure;
  expect_reg(32'(RLC_REG_LEARN_CNT), learned_ramps, "LEARN_COUNT");
  expect_reg(32'(RLC_REG_SKIP_CNT), 0, "SKIP_COUNT");
  expect_reg(32'(RLC_REG_TAG_CNT), 0, "TAG_COUNT");
  expect_reg(32'(RLC_REG_FSAT_CNT), 0, "FSAT_COUNT");
  rd(32'(RLC_REG_MISS_CNT), miss);
  rd(32'(RLC_REG_NSAT_CNT), nsat);
  $display("METRIC %s counters missing=%0d node_sat=%0d", test_name, miss, nsat);
  failure = u_meter.check_stream();
  if (failure != "") fail(failure);
  report_nodes("final");
endtask
