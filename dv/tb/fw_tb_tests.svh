// ============================================================================
// fw_tb_tests.svh : top-level tests, included in tb_top
// ============================================================================

// ============================================================================
// Shared steps
// ============================================================================

localparam int unsigned SHADOW_GLOBALS[19] = '{
    REG_FRAME_CFG,
    REG_FRAME_COUNT,
    REG_FRAME_PERIOD,
    REG_TX_TIMING,
    REG_RX_TIMING,
    REG_ADC_CFG,
    REG_CSYNC_CFG,
    REG_FS_LATENCY,
    REG_PWR_LAT_PLL,
    REG_PWR_LAT_TX,
    REG_PWR_LAT_RX,
    REG_PWR_LAT_ADC,
    REG_PWR_HOLD,
    REG_PWR_IDLE,
    REG_PWR_FORCE,
    REG_TIME_LOAD_LO,
    REG_TIME_LOAD_HI,
    REG_TS_CFG,
    REG_IRQ_EN
};

localparam int unsigned COUNTER_REGS[11] = '{
    REG_STATUS,
    REG_CFG_ERR,
    REG_IRQ_RAW,
    REG_IRQ_STATUS,
    REG_LATE_COUNT,
    REG_LATE_CAUSE,
    REG_OVERRUN_COUNT,
    REG_FRAME_STATUS,
    REG_IRQ_EN,
    REG_DEEP_IDLE_FLAG,
    REG_DEEP_IDLE_CNT
};

task automatic check_counters();
  foreach (COUNTER_REGS[i]) check_reg(COUNTER_REGS[i]);
endtask

task automatic check_reset_registers();
  check_reg(REG_ID);
  check_reg(REG_BUILD);
  foreach (SHADOW_GLOBALS[i]) check_reg(SHADOW_GLOBALS[i]);
  check_counters();
  for (int s = 0; s < MAX_SUBFRAMES; s++) begin
    for (int w = 0; w < 3; w++) check_reg(32'(REG_SF_BASE) + 16 * s + 4 * w);
  end
endtask

task automatic check_profiles(input int count);
  for (int p = 0; p < count; p++) begin
    for (int w = 0; w < 8; w++) check_reg(32'(REG_PROFILE_BASE) + 32 * p + 4 * w);
  end
endtask

task automatic check_table(input int first, input int count);
  for (int i = first; i < first + count; i++) check_reg(32'(REG_TABLE_BASE) + 4 * i);
endtask

// Writes every profile with a random legal set for timing t.
task automatic random_profiles(input timing_s t, input int unsigned max_steps,
                               input int unsigned extra_idle, input int fast_percent);
  for (int p = 0; p < NUM_PROFILES; p++) begin
    write_profile(p, random_profile(t, max_steps, extra_idle, rnd() % 100 < fast_percent));
  end
endtask

task automatic random_table(input int first, input int count);
  for (int i = first; i < first + count; i++) begin
    wr(32'(REG_TABLE_BASE) + 4 * i, table_entry(rnd(), rnd(), rnd()) | (rnd() & 32'hFFFF_F000));
  end
endtask

// A short frame of the current active configuration, checked by the scoreboard
task automatic play_frame();
  longint frames_before;
  frames_before = frames_seen;
  start_sw();
  wait_frame_done();
  if (frames_seen != frames_before + 1) fail("frame did not start");
endtask

task automatic expect_activity(input longint min_words);
  if (fcw_words < min_words) begin
    fail($sformatf("only %0d FCW words seen, expected at least %0d", fcw_words, min_words));
  end
endtask

task automatic wait_frame_running();
  while (fw_model_info(
      INFO_FRAME_FT0
  ) < 0 || cyc < fw_model_info(
      INFO_FRAME_FT0
  ) + 50) begin
    idle_cycles(1);
  end
endtask

`ifdef FW_TB_GROUP_CHIRP

// ============================================================================
// smoke
// ============================================================================

task automatic test_smoke();
  timing_s  t;
  profile_s x;

  check_reset_registers();
  check_profiles(NUM_PROFILES < 16 ? NUM_PROFILES + 1 : NUM_PROFILES);
  check_table(0, 2);
  check_table(TABLE_DEPTH - 1, 1);

  t = '{tx_lead: 8, tx_lag: 4, rx_lead: 6, rx_lag: 2, adc_div: 2};
  x = '{
      start: 32'h1234_5678,
      slope: 32'h0001_8000,
      idle: 20,
      steps: 40,
      adc_start: 16,
      adc_count: 50,
      ret_slope: 32'h0100_0000,
      tx_mask: TX_ALL,
      ph_init: 32'h0A14_1E28,
      ph_inc: 32'h0102_0304
  };
  write_timing(t);
  write_profile(0, x);
  wr(REG_TABLE_BASE, table_entry(0, 4'hF, 4'b0101));
  check_profiles(1);
  check_table(0, 1);
  commit_wait();
  play_frame();
  check_counters();
  if (fcw_words != 1 + (20 + 40)) fail($sformatf("%0d FCW words, expected 61", fcw_words));
  if (tx_rises != NUM_TX) fail($sformatf("%0d transmitter rises, expected %0d", tx_rises, NUM_TX));
  if (adc_samples != 50) fail($sformatf("%0d ADC samples, expected 50", adc_samples));
endtask

// ============================================================================
// apb_errors
// ============================================================================

localparam int unsigned UNMAPPED[16] = '{
    13'h034,
    13'h038,
    13'h03C,
    13'h04C,
    13'h05C,
    13'h078,
    13'h07C,
    13'h0CC,
    13'h0FC,
    13'h10C,
    13'h13C,
    13'h140,
    13'h3FC,
    13'h600,
    13'h7FC,
    13'h1000
};

localparam int unsigned READ_ONLY[12] = '{
    REG_ID,
    REG_BUILD,
    REG_STATUS,
    REG_CFG_ERR,
    REG_IRQ_RAW,
    REG_FRAME_STATUS,
    REG_CSYNC_STATUS,
    REG_CSYNC_PHI,
    REG_PWR_STATUS,
    REG_TIME_LO,
    REG_TS_STATUS,
    REG_TS_INFO
};

task automatic test_apb_errors();
  int unsigned data;
  bit          err;
  int unsigned addr;

  note("register access in the first cycle after reset");
  do_reset(3);
  apb_xfer(1'b0, REG_ID, 0, 4'h0, data, err, 1'b1);
  if (err || last_access != REG_WAIT + 1)
    fail("first access after reset not served in 2 wait states");

  note("table access in the first cycle after reset waits for the clear");
  do_reset(3);
  apb_xfer(1'b0, REG_TABLE_BASE + 4, 0, 4'h0, data, err, 1'b1);
  if (last_access < TABLE_DEPTH / 2) begin
    fail($sformatf(
         "table read after reset served after %0d access cycles, during the clear", last_access));
  end
  check_reset_registers();

  note("unmapped and unaligned addresses");
  foreach (UNMAPPED[i]) begin
    check_reg(UNMAPPED[i]);
    wr(UNMAPPED[i], rnd());
  end
  for (int i = 0; i < 12; i++) begin
    addr = (rnd() % 13'h1000) | rnd_range(1, 3);
    check_reg(addr);
    wr(addr, rnd());
  end
  for (int i = 0; i < 8; i++) begin
    addr = rnd_range(13'h1000, 13'h1FFF) & ~32'h3;
    check_reg(addr);
    wr(addr, rnd());
  end

  note("read-only registers refuse writes and keep their value");
  foreach (READ_ONLY[i]) begin
    wr(READ_ONLY[i], rnd());
    check_reg(READ_ONLY[i]);
  end

  note("write-only registers read as zero");
  check_reg(REG_CTRL);
  check_reg(REG_COMMIT);
  check_reg(REG_TS_POP);

  note("byte lanes on registers");
  for (int i = 0; i < 24; i++) begin
    case (rnd() % 6)
      0: addr = REG_FRAME_PERIOD;
      1: addr = REG_TX_TIMING;
      2: addr = REG_IRQ_EN;
      3: addr = 32'(REG_PROFILE_BASE) + 32 * rnd_range(0, 15) + 4 * rnd_range(0, 7);
      4: addr = 32'(REG_SF_BASE) + 16 * rnd_range(0, 3) + 4 * rnd_range(0, 2);
      default: addr = REG_TIME_LOAD_HI;
    endcase
    wr_strb(addr, rnd(), 4'(rnd()));
    check_reg(addr);
  end
  check_reg(REG_STATUS);

  note("table writes need every strobe");
  for (int i = 0; i < 8; i++) begin
    addr = 32'(REG_TABLE_BASE) + 4 * rnd_range(0, 511);
    wr_strb(addr, rnd(), 4'(rnd_range(0, 14)));
    check_reg(addr);
    wr(addr, rnd());
    check_reg(addr);
  end

  note("entries and profiles beyond a small build");
  wr(32'(REG_TABLE_BASE) + 4 * (TABLE_DEPTH - 1), 32'hA5A5_A5A5);
  check_reg(32'(REG_TABLE_BASE) + 4 * (TABLE_DEPTH - 1));
  wr(32'hFFC, 32'h5A5A_5A5A);
  check_reg(32'hFFC);
  wr(32'(REG_PROFILE_BASE) + 32 * 15, 32'h1234_5678);
  check_reg(32'(REG_PROFILE_BASE) + 32 * 15);

  note("clearing writes to counters");
  wr(REG_LATE_COUNT, 0);
  wr(REG_OVERRUN_COUNT, 32'hFFFF_FFFF);
  wr(REG_LATE_CAUSE, 32'hFFFF_FFFF);
  wr(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  check_counters();

  note("back-to-back transfers without idle cycles");
  apb_random = 1'b0;
  for (int i = 0; i < 16; i++) begin
    addr = 32'(REG_PROFILE_BASE) + 4 * rnd_range(0, 63);
    if (rnd() % 2) wr(addr, rnd());
    else check_reg(addr);
  end
  apb_random = 1'b1;
  check_profiles(2);
endtask

// ============================================================================
// fcw_exact
// ============================================================================

task automatic test_fcw_exact();
  timing_s     t;
  profile_s    x;
  int unsigned len;
  int unsigned start;
  longint      starts;

  for (int f = 0; f < 3; f++) begin
    t = random_timing(24);
    write_timing(t);
    random_profiles(t, 64, 24, 50);
    len   = rnd_range(4, 10);
    start = rnd_range(0, TABLE_DEPTH - len);
    random_table(start, len);
    write_subframe(0, start, len, rnd_range(1, 2), rnd_range(1, 2), rnd_range(0, 40));
    commit_wait();
    play_frame();
    check_counters();
  end

  // Ramps back to back: with IDLE = 1 the ramp of chirp n + 1 starts one
  // tick after the end of chirp n, and only o_fcw_start marks it. Each start
  // word is the previous end word, so no return is needed.
  t = '{tx_lead: 0, tx_lag: 0, rx_lead: 0, rx_lag: 0, adc_div: 1};
  write_timing(t);
  x = random_profile(t, MIN_STEPS, 0, 1'b0);
  x.idle      = 1;
  x.steps     = rnd_range(MIN_STEPS, 40);
  x.slope     = rnd_range(1, 255) << 16;
  x.adc_start = 0;
  x.adc_count = 0;
  write_profile(0, x);
  x.start = x.start + (x.slope >> 16) * x.steps;
  x.slope = -x.slope;
  write_profile(NUM_PROFILES - 1, x);
  for (int i = 0; i < 4; i++) begin
    wr(32'(REG_TABLE_BASE) + 4 * i, table_entry((i % 2 == 0) ? 0 : NUM_PROFILES - 1, 0, 0));
  end
  write_subframe(0, 0, 4, 2, 1, 0);
  commit_wait();
  starts = fcw_starts;
  play_frame();
  check_counters();
  if (fcw_starts - starts != 8) fail($sformatf("%0d ramp starts in 8 chirps", fcw_starts - starts));
  expect_activity(100);
endtask

// ============================================================================
// b2b_1000
// ============================================================================

task automatic test_b2b_1000();
  timing_s     t;
  profile_s    x;
  int unsigned len;
  int unsigned late;
  longint      chirps;

  t = '{tx_lead: 40, tx_lag: 20, rx_lead: 30, rx_lag: 10, adc_div: 1};
  write_timing(t);
  for (int p = 0; p < NUM_PROFILES; p++) begin
    x      = random_profile(t, 48, 0, 1'b1);
    x.idle = 300;
    if (x.tx_mask == 0) x.tx_mask = TX_ALL;
    write_profile(p, x);
  end
  len = (TABLE_DEPTH >= 100) ? 100 : 50;
  for (int i = 0; i < len; i++) begin
    wr(32'(REG_TABLE_BASE) + 4 * i, table_entry(i % NUM_PROFILES, 4'hF, rnd()));
  end
  write_subframe(0, 0, len, 1000 / len, 1, 0);
  commit_wait();
  start_sw();
  while (fw_model_info(INFO_FRAME_FT0) < 0 || cyc < fw_model_info(INFO_FRAME_FT0)) idle_cycles(1);
  chirps = fw_model_info(INFO_CHIRPS);
  wait_run_done();
  rd(REG_LATE_COUNT, late);
  check_counters();
  $display("METRIC b2b_late_events=%0d chirps=%0d", late, chirps);
  if (chirps != 1000) fail($sformatf("frame has %0d chirps, expected 1000", chirps));
  if (late != 0) fail($sformatf("%0d late events in back-to-back chirps", late));
  expect_activity(1000 * 316);
endtask

// ============================================================================
// phases_alt
// ============================================================================

task automatic test_phases_alt();
  timing_s  t;
  profile_s a;
  profile_s b;

  t = '{
      tx_lead: rnd_range(2, 12),
      tx_lag: rnd_range(2, 12),
      rx_lead: 4,
      rx_lag: 4,
      adc_div: 1
  };
  write_timing(t);
  a = random_profile(t, 24, 4, 1'b0);
  b = random_profile(t, 24, 4, 1'b0);
  a.tx_mask = TX_ALL;
  b.tx_mask = TX_ALL;
  for (int k = 0; k < 4; k++) begin
    a.ph_init[8*k+:6] = 6'(rnd());
    a.ph_inc[8*k+:6]  = 6'(rnd_range(1, 63));
    b.ph_init[8*k+:6] = a.ph_init[8*k+:6] ^ 6'(rnd_range(1, 63));
    b.ph_inc[8*k+:6]  = a.ph_inc[8*k+:6] ^ 6'(rnd_range(1, 63));
  end
  write_profile(0, a);
  write_profile(1, b);
  for (int i = 0; i < 4; i++) begin
    wr(32'(REG_TABLE_BASE) + 4 * i, table_entry(i % 2, rnd_range(1, 15), rnd()));
  end
  write_subframe(0, 0, 4, 18, 1, 0);
  write_subframe(1, 1, 2, 3, 2, 10);
  write_frame_cfg(1'b1, 1'b0, 1, 1, 0);
  commit_wait();
  play_frame();
  expect_activity(95 * 16);
endtask

// ============================================================================
// mid_frame_write
// ============================================================================

task automatic random_shadow_writes(input int count);
  int unsigned addr;
  for (int i = 0; i < count; i++) begin
    case (rnd() % 4)
      0: addr = 32'(REG_PROFILE_BASE) + 4 * rnd_range(0, 8 * NUM_PROFILES - 1);
      1: addr = 32'(REG_TABLE_BASE) + 4 * rnd_range(0, TABLE_DEPTH - 1);
      2: addr = 32'(REG_SF_BASE) + 16 * rnd_range(0, 3) + 4 * rnd_range(0, 2);
      default: addr = (rnd() % 2) ? REG_TX_TIMING : REG_ADC_CFG;
    endcase
    wr(addr, rnd());
  end
endtask

task automatic test_mid_frame_write();
  timing_s t;

  t = random_timing(16);
  write_timing(t);
  random_profiles(t, 40, 8, 30);
  random_table(0, 8);
  write_subframe(0, 0, 8, 4, 1, 0);
  commit_wait();

  note("writes without commit leave this frame and the next unchanged");
  start_sw();
  wait_frame_running();
  random_shadow_writes(40);
  check_reg(REG_STATUS);
  wait_run_done();
  play_frame();

  note("a commit in mid-frame swaps after the frame end");
  t = random_timing(16);
  start_sw();
  wait_frame_running();
  write_timing(t);
  random_profiles(t, 40, 8, 30);
  random_table(0, 8);
  for (int s = 0; s < 4; s++) write_subframe(s, 0, 8, 4, 1, 0);
  wr(REG_COMMIT, 1);
  idle_cycles(NUM_PROFILES + 24);
  check_reg(REG_STATUS);
  wait_run_done();
  while (!fw_model_info(INFO_CFG_SETTLED) || !fw_model_info(INFO_TABLE_SETTLED)) idle_cycles(1);
  check_reg(REG_STATUS);
  if (fw_model_info(INFO_SWAPS) != 2) fail("swap count in the model differs from the test plan");
  play_frame();
  check_table(0, 8);
endtask

// ============================================================================
// commit_busy
// ============================================================================

task automatic test_commit_busy();
  timing_s     t;
  int unsigned addr;
  bit          err;
  bit          accepted;
  longint      irq_rise;
  longint      done     [$];
  bit          resp     [$];
  int unsigned addrs    [$];

  t = random_timing(12);
  write_timing(t);
  random_profiles(t, 40, 8, 50);
  random_table(0, 6);
  write_subframe(0, 0, 6, 3, 1, 0);
  commit_wait();

  note("commit in mid-frame: every shadow, table and COMMIT write is refused");
  start_sw();
  wait_frame_running();
  random_profiles(t, 40, 8, 50);
  wr(REG_COMMIT, 1);
  apb_random = 1'b0;
  for (int i = 0; i < 40; i++) begin
    case (rnd() % 5)
      0: addr = 32'(REG_PROFILE_BASE) + 4 * rnd_range(0, 8 * NUM_PROFILES - 1);
      1: addr = 32'(REG_TABLE_BASE) + 4 * rnd_range(0, TABLE_DEPTH - 1);
      2: addr = 32'(REG_SF_BASE) + 16 * rnd_range(0, 3) + 4 * rnd_range(0, 2);
      3: addr = REG_COMMIT;
      default: addr = SHADOW_GLOBALS[rnd_range(0, 17)];
    endcase
    wr_err(addr, rnd(), err);
    if (!err) fail($sformatf("write 0x%03x accepted while the commit waits", addr));
  end
  apb_random = 1'b1;
  check_reg(REG_STATUS);
  wait_run_done();
  while (!fw_model_info(INFO_CFG_SETTLED) || !fw_model_info(INFO_TABLE_SETTLED)) idle_cycles(1);
  play_frame();
  check_profiles(NUM_PROFILES);

  note("commit while idle: writes every cycle until CFG_APPLIED");
  wr(REG_IRQ_STATUS, 32'hFFF);
  wr(REG_IRQ_EN, 1 << IRQ_CFG_APPLIED);
  random_profiles(t, 40, 8, 50);
  apb_random = 1'b0;
  irq_rise   = -1;
  wr(REG_COMMIT, 1);
  fork
    begin
      while (!irq) @(negedge clk);
      irq_rise = cyc;
    end
    begin
      for (int i = 0; i < NUM_PROFILES + 24; i++) begin
        addr = (i % 2) ? 32'(REG_TABLE_BASE) + 4 * rnd_range(0, 5) :
            32'(REG_PROFILE_BASE) + 4 * rnd_range(0, 8 * NUM_PROFILES - 1);
        wr_err(addr, rnd(), err);
        done.push_back(cyc + 1);
        resp.push_back(err);
        addrs.push_back(addr);
      end
    end
  join
  apb_random = 1'b1;
  accepted   = 1'b0;
  foreach (done[i]) begin
    if (!resp[i]) accepted = 1'b1;
    if (accepted && resp[i])
      fail($sformatf("write 0x%03x refused in cycle %0d after one was accepted", addrs[i], done[i]
           ));
    // A write whose first access cycle is the swap cycle is still refused, and
    // CFG_APPLIED reaches o_irq one cycle after the swap
    if (resp[i] && irq_rise >= 0 && done[i] > irq_rise + 2) begin
      fail($sformatf(
           "write 0x%03x refused in cycle %0d after CFG_APPLIED at %0d", addrs[i], done[i], irq_rise
           ));
    end
    if (!resp[i] && (irq_rise < 0 || done[i] < irq_rise - 3)) begin
      fail($sformatf(
           "write 0x%03x accepted in cycle %0d before CFG_APPLIED at %0d",
           addrs[i],
           done[i],
           irq_rise
           ));
    end
  end
  if (irq_rise < 0) fail("no CFG_APPLIED interrupt");
  while (!fw_model_info(INFO_CFG_SETTLED) || !fw_model_info(INFO_TABLE_SETTLED)) idle_cycles(1);
  wr(REG_IRQ_EN, 0);
  play_frame();
  check_profiles(NUM_PROFILES);
  check_table(0, 6);
endtask

// ============================================================================
// mirror_swap
// ============================================================================

task automatic test_mirror_swap();
  timing_s     t;
  int unsigned len;
  longint      frame_cycles;
  int unsigned period;
  int          swaps;

  t = random_timing(8);
  write_timing(t);
  for (int p = 0; p < NUM_PROFILES; p++) begin
    profile_s x;
    x       = random_profile(t, 16, 0, 1'b0);
    x.idle  = 16;
    x.steps = 16;
    write_profile(p, x);
  end
  len = 20;
  random_table(0, TABLE_DEPTH);
  write_subframe(0, rnd_range(0, TABLE_DEPTH - len), len, 1, 1, 0);

  note("128-cycle chirps, and a gap of 48 cycles between a frame end and the next request");
  frame_cycles = len * 128 + 12;
  period       = int'((frame_cycles + 32 + 128 + 48 + 3) / 4);
  write_frame_cfg(1'b1, 1'b0, 0, 6, period);
  commit_wait();
  start_sw();

  note("commit during frame 1, swap at its end");
  wait_frame_running();
  random_table(0, TABLE_DEPTH);
  write_subframe(0, rnd_range(0, TABLE_DEPTH - len), len, 1, 1, 0);
  wr(REG_COMMIT, 1);

  note("commit during the mirror that follows");
  swaps = int'(fw_model_info(INFO_SWAPS));
  while (fw_model_info(INFO_SWAPS) == swaps) idle_cycles(1);
  wr(32'(REG_PROFILE_BASE) + 32'(PRF_START), rnd());
  wr(32'(REG_PROFILE_BASE) + 32 + 32'(PRF_SLOPE), rnd());
  check_reg(REG_STATUS);
  wr(REG_COMMIT, 1);

  note("table edits after the second swap");
  while (fw_model_info(INFO_SWAPS) == swaps + 1) idle_cycles(1);
  random_table(0, 32);
  wr(REG_COMMIT, 1);
  wait_run_done();
  while (!fw_model_info(INFO_CFG_SETTLED) || !fw_model_info(INFO_TABLE_SETTLED)) idle_cycles(1);
  if (fw_model_info(INFO_SWAPS) != swaps + 3) fail("swaps in the model differ from the test plan");
  check_table(0, TABLE_DEPTH);
  if (frames_seen != 6) fail($sformatf("%0d frames, expected 6", frames_seen));
endtask

// ============================================================================
// commit_rules
// ============================================================================

task automatic violate(input int rule, input int index);
  int unsigned prf;
  int unsigned sf;
  prf = 32'(REG_PROFILE_BASE) + 32 * index;
  sf  = 32'(REG_SF_BASE) + 16 * index;
  case (rule)
    1: wr(prf + 32'(PRF_TIMING), (rnd_range(0, 15) << 16) | 16);
    2: begin
      wr(REG_TX_TIMING, lead_lag(40, 24));
      wr(REG_RX_TIMING, lead_lag(0, 0));
      for (int p = 0; p < NUM_PROFILES; p++)
      wr(32'(REG_PROFILE_BASE) + 32 * p + 32'(PRF_TIMING), (16 << 16) | (p == index ? 16 : 17));
    end
    3: begin
      wr(REG_RX_TIMING, lead_lag(63, 1));
      wr(REG_TX_TIMING, lead_lag(0, 0));
      for (int p = 0; p < NUM_PROFILES; p++)
      wr(32'(REG_PROFILE_BASE) + 32 * p + 32'(PRF_TIMING), (16 << 16) | (p == index ? 16 : 17));
    end
    4: wr(prf + 32'(PRF_ADC), (2 << 16) | 63);
    5: wr(sf + 32'(SF_RANGE), (rnd() % 2) ? 32'(TABLE_DEPTH - 3) | (4 << 16) : 32'h0);
    6: wr(sf + 32'(SF_REPEAT), (rnd() % 2) ? 32'h0001_0000 : 32'h0000_0001);
    7: begin
      case (rnd() % 4)
        0: wr(REG_CSYNC_CFG, 32'h1103);
        1: wr(REG_CSYNC_CFG, 32'h1110);
        2: wr(REG_CSYNC_CFG, 32'h1102);
        default:
        wr(REG_CSYNC_CFG, 32'h1101 | (32'(MAX_DEV % 8) << 4) | ((MAX_DEV == 8) ? 32'h10 : 0));
      endcase
    end
    8: begin
      wr(REG_PWR_LAT_TX, 100);
      wr(REG_FS_LATENCY, 166);
    end
    9: wr(REG_FRAME_PERIOD, 40);
    default: wr(REG_ADC_CFG, 0);
  endcase
endtask

task automatic base_config();
  for (int p = 0; p < NUM_PROFILES; p++) begin
    wr(32'(REG_PROFILE_BASE) + 32 * p + 32'(PRF_TIMING), (16 << 16) | 16);
    wr(32'(REG_PROFILE_BASE) + 32 * p + 32'(PRF_ADC), 0);
    wr(32'(REG_PROFILE_BASE) + 32 * p + 32'(PRF_START), rnd());
  end
  for (int s = 0; s < 4; s++) write_subframe(s, s, 2, 1, 1, 0);
  wr(REG_TX_TIMING, lead_lag(8, 8));
  wr(REG_RX_TIMING, lead_lag(8, 8));
  wr(REG_ADC_CFG, 1);
  wr(REG_CSYNC_CFG, 32'h1100);
  wr(REG_FS_LATENCY, 128);
  wr(REG_PWR_LAT_TX, 0);
  wr(REG_FRAME_PERIOD, 0);
  write_frame_cfg(1'b1, 1'b0, 3, 1, 0);
endtask

task automatic test_commit_rules();
  int index;

  wr(REG_IRQ_EN, (1 << IRQ_CFG_ERROR) | (1 << IRQ_CFG_APPLIED));
  base_config();
  commit_wait();
  for (int rule = 1; rule <= 10; rule++) begin
    index = (rule <= 4) ? rnd_range(0, NUM_PROFILES - 1) : (rule <= 6) ? rnd_range(0, 3) : 0;
    violate(rule, index);
    wr(32'(REG_PROFILE_BASE) + 32'(PRF_START), rnd());
    commit_wait();
    if (fw_model_info(INFO_CFG_ERR) != (64'(rule) | (64'(index) << 8) | 64'h8000_0000)) begin
      fail($sformatf(
           "model CFG_ERR 0x%08x for rule %0d index %0d", fw_model_info(INFO_CFG_ERR), rule, index
           ));
    end
    check_reg(REG_IRQ_RAW);
    wr(REG_IRQ_STATUS, 1 << IRQ_CFG_ERROR);
    check_reg(REG_IRQ_RAW);
    play_frame();
    base_config();
    commit_wait();
    wr(REG_IRQ_STATUS, 32'hFFF);
  end

  note("the first failure in rule order is recorded");
  wr(32'(REG_PROFILE_BASE) + 32 * 1 + 32'(PRF_ADC), (4 << 16) | 62);
  wr(32'(REG_PROFILE_BASE) + 32 * (NUM_PROFILES - 1) + 32'(PRF_TIMING), (3 << 16) | 16);
  wr(REG_ADC_CFG, 0);
  wr(REG_SF_BASE + 32'(SF_REPEAT), 0);
  commit_wait();
  base_config();
  commit_wait();

  note("sub-frames past LAST_SUBFRAME are not checked");
  write_frame_cfg(1'b1, 1'b0, 1, 1, 0);
  wr(32'(REG_SF_BASE) + 32 + 32'(SF_REPEAT), 0);
  wr(32'(REG_SF_BASE) + 48 + 32'(SF_RANGE), 0);
  commit_wait();
  play_frame();
  check_counters();
endtask

// ============================================================================
// sched_struct
// ============================================================================

task automatic test_sched_struct();
  timing_s     t;
  profile_s    x;
  int unsigned period;
  longint      chirp_cycles;

  t = random_timing(8);
  write_timing(t);
  for (int p = 0; p < NUM_PROFILES; p++) begin
    x = random_profile(t, 24, 4, 1'b0);
    write_profile(p, x);
  end
  random_table(0, 16);

  note("sub-frames, bursts, loops and burst idle");
  write_subframe(0, 0, 3, 2, 2, 7);
  write_subframe(1, 3, 2, 1, 3, 0);
  write_subframe(2, 5, 1, 3, 2, 25);
  write_subframe(3, 6, 4, 1, 1, 3);
  write_frame_cfg(1'b1, 1'b0, 3, 1, 0);
  commit_wait();
  play_frame();
  check_counters();

  note("FRAME_COUNT of three, one start each, then a new run");
  write_subframe(0, 0, 2, 1, 1, 0);
  write_frame_cfg(1'b1, 1'b0, 0, 3, 0);
  commit_wait();
  for (int f = 0; f < 4; f++) begin
    play_frame();
    check_counters();
  end
  wr(REG_CTRL, 1 << CTRL_STOP);
  check_counters();

  note("periodic frames, started exactly one period apart");
  chirp_cycles = 0;
  for (int p = 0; p < NUM_PROFILES; p++) begin
    x       = random_profile(t, 24, 4, 1'b0);
    x.idle  = 20;
    x.steps = 24;
    write_profile(p, x);
  end
  period = (2 * 176 + 32 + 32 + 128 + 40) / 4;
  write_frame_cfg(1'b1, 1'b0, 0, 3, period);
  commit_wait();
  check_counters();
  start_sw();
  wait_run_done();
  check_counters();

  note("unlimited periodic run ended by STOP");
  write_frame_cfg(1'b1, 1'b0, 0, 0, period);
  commit_wait();
  check_counters();
  start_sw();
  idle_cycles(int'(4 * period) * 2 + 50);
  wr(REG_CTRL, 1 << CTRL_STOP);
  check_reg(REG_STATUS);
  wait_run_done();
  check_counters();

  note("ABORT in mid-frame");
  write_subframe(0, 0, 8, 2, 1, 0);
  write_frame_cfg(1'b1, 1'b0, 0, 0, 0);
  commit_wait();
  start_sw();
  wait_frame_running();
  idle_cycles(rnd_range(100, 900));
  wr(REG_CTRL, 1 << CTRL_ABORT);
  idle_cycles(8);
  wait_run_done();
  check_counters();

  note("ABORT of a pending frame");
  start_sw();
  idle_cycles(40);
  wr(REG_CTRL, 1 << CTRL_ABORT);
  idle_cycles(300);
  check_counters();

  note("trigger start, software start ignored");
  write_subframe(0, 0, 2, 1, 1, 0);
  write_frame_cfg(1'b0, 1'b1, 0, 0, 0);
  commit_wait();
  start_sw();
  idle_cycles(400);
  check_counters();
  trigger_pulse(rnd_range(1, 5));
  wait_frame_done();

  note("overrun by a trigger while pending and while running");
  trigger_pulse(2);
  idle_cycles(20);
  trigger_pulse(3);
  wait_frame_running();
  trigger_pulse(1);
  wait_frame_done();
  check_counters();
  wr(REG_CTRL, 1 << CTRL_STOP);
  check_counters();

  note("software overrun, and the period timer dropping a request");
  write_subframe(0, 0, 6, 2, 1, 0);
  write_frame_cfg(1'b1, 1'b0, 0, 2, period);
  commit_wait();
  start_sw();
  wait_frame_running();
  start_sw();
  wait_run_done(2_000_000);
  check_counters();
endtask

// ============================================================================
// irq
// ============================================================================

task automatic test_irq();
  timing_s  t;
  profile_s x;

  t = random_timing(8);
  write_timing(t);
  for (int p = 0; p < NUM_PROFILES; p++) begin
    x           = random_profile(t, 24, 4, 1'b0);
    x.ret_slope = 0;
    write_profile(p, x);
  end
  wr(REG_TABLE_BASE, table_entry(0, 4'hF, 0));
  wr(REG_TABLE_BASE + 4, table_entry(1, 4'hF, 0));
  write_subframe(0, 0, 2, 2, 1, 0);

  note("every chirp-path source raised with its enable set");
  wr(REG_IRQ_EN, 32'h83F);
  commit_wait();
  check_counters();
  start_sw();
  wait_frame_running();
  start_sw();
  wait_run_done();
  check_counters();

  note("clear each bit alone");
  for (int b = 0; b < 12; b++) begin
    wr(REG_IRQ_STATUS, 1 << b);
    check_reg(REG_IRQ_RAW);
    check_reg(REG_IRQ_STATUS);
  end

  note("raw bits latch with every enable clear, and the pin follows the enable");
  wr(REG_IRQ_EN, 0);
  wr(REG_FRAME_PERIOD, 40);
  commit_wait();
  play_frame();
  check_counters();
  wr(REG_IRQ_EN, 1 << IRQ_FRAME_END);
  idle_cycles(8);
  check_counters();
  wr(REG_IRQ_EN, 32'hFFF);
  idle_cycles(8);
  wr(REG_IRQ_STATUS, 32'hFFF);
  idle_cycles(8);
  check_counters();
  wr(REG_LATE_CAUSE, 1 << LATE_RETURN);
  wr(REG_LATE_COUNT, 0);
  check_counters();
endtask

// ============================================================================
// reset_mid
// ============================================================================

task automatic test_reset_mid();
  timing_s     t;
  int unsigned data;
  bit          err;

  t = random_timing(12);
  write_timing(t);
  random_profiles(t, 40, 8, 50);
  random_table(0, 8);
  write_subframe(0, 0, 8, 3, 1, 0);
  wr(REG_IRQ_EN, 32'hFFF);
  commit_wait();
  start_sw();
  wait_frame_running();
  idle_cycles(rnd_range(10, 400));

  note("reset in the access phase of a transfer");
  fork
    apb_xfer(1'b1, 32'(REG_PROFILE_BASE) + 4, rnd(), 4'hF, data, err);
    begin
      idle_cycles(2);
      do_reset(rnd_range(2, 6));
    end
  join
  apb_xfer(1'b0, REG_STATUS, 0, 4'h0, data, err, 1'b1);
  check_reset_registers();
  check_profiles(2);
  check_table(0, 2);

  note("a clean frame after reset");
  write_timing(t);
  random_profiles(t, 40, 8, 50);
  random_table(0, 4);
  write_subframe(0, 0, 4, 1, 1, 0);
  commit_wait();
  play_frame();
  check_counters();
endtask

// ============================================================================
// random
// ============================================================================

task automatic test_random();
  timing_s     t;
  int unsigned len;
  int unsigned start;
  int unsigned last_sf;
  int unsigned count;

  for (int round = 0; round < 4; round++) begin
    t = random_timing(rnd() % 2 ? 8 : 40);
    write_timing(t);
    random_profiles(t, 48, 12, 40);
    last_sf = rnd_range(0, 2);
    for (int s = 0; s <= int'(last_sf); s++) begin
      len   = rnd_range(1, 5);
      start = rnd_range(0, TABLE_DEPTH - len);
      random_table(start, len);
      write_subframe(s, start, len, rnd_range(1, 3), rnd_range(1, 2), rnd_range(0, 20));
    end
    count = rnd_range(1, 2);
    write_frame_cfg(1'b1, 1'b0, last_sf, count, 0);
    if (rnd() % 2) wr(REG_IRQ_EN, rnd() & 32'h83F);
    commit_wait();
    for (int f = 0; f < int'(count); f++) begin
      start_sw();
      if (rnd() % 2) begin
        wait_frame_running();
        random_shadow_writes(rnd_range(1, 10));
      end
      wait_frame_done();
    end
    wait_run_done();
    check_counters();
  end
  expect_activity(50);
endtask

// ============================================================================
// period_latency
// ============================================================================

// Periodic runs whose FS_LATENCY is not a whole number of ticks, so the period
// timer's request falls on every phase of the tick
task automatic test_period_latency();
  timing_s     t;
  profile_s    x;
  int unsigned period;

  t = random_timing(8);
  write_timing(t);
  for (int p = 0; p < NUM_PROFILES; p++) begin
    x       = random_profile(t, 24, 4, 1'b0);
    x.idle  = 20;
    x.steps = 24;
    write_profile(p, x);
  end
  random_table(0, 4);
  write_subframe(0, 0, 2, 1, 1, 0);
  period = (2 * 176 + 32 + 32 + 136 + 40) / 4;
  for (int extra = 1; extra < 4; extra++) begin
    note($sformatf("periodic run with FS_LATENCY %0d", 128 + extra));
    wr(REG_FS_LATENCY, 128 + extra);
    write_frame_cfg(1'b1, 1'b0, 0, 3, period);
    commit_wait();
    check_counters();
    start_sw();
    wait_run_done();
    check_counters();
  end
endtask

// ============================================================================
// Dispatch
// ============================================================================

task automatic run_test_chirp(input string name, output bit found);
  found = 1'b1;
  case (name)
    "smoke":           test_smoke();
    "apb_errors":      test_apb_errors();
    "fcw_exact":       test_fcw_exact();
    "b2b_1000":        test_b2b_1000();
    "phases_alt":      test_phases_alt();
    "mid_frame_write": test_mid_frame_write();
    "commit_busy":     test_commit_busy();
    "mirror_swap":     test_mirror_swap();
    "commit_rules":    test_commit_rules();
    "sched_struct":    test_sched_struct();
    "irq":             test_irq();
    "reset_mid":       test_reset_mid();
    "random":          test_random();
    "period_latency":  test_period_latency();
    default:           found = 1'b0;
  endcase
endtask

`endif
