// ============================================================================
// fw_rlc_tb_tests.svh : calibration engine tests
// ============================================================================

// ============================================================================
// Registers and APB
// ============================================================================

// Reset values, pass-through in BYPASS and a first applied profile
task automatic test_smoke();
  check_regs();
  check_table(0);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);

  add_ramp(0, 20, TICK, 32'h1000_0000, 32'h0000_1000);
  add_untagged(3, 9);
  add_ramp(1, 17, TICK + 1, 32'hFFFF_FF00, 32'h10);
  wait_settled();

  wr(REG_PROF_EN, PROF_ALL);
  wr(REG_CTRL, MODE_APPLY);
  add_ramp(0, 40, 30, 32'h2000_0000, 32'h0000_0100);
  wait_settled();

  fill_table(0, 3);
  add_ramp(0, 70, 30, 32'h3000_0000, 32'h0000_0100);
  add_ramp(0, 33, TICK, 32'h3100_0000, 32'hFFFF_FF00);
  wait_settled();
  check_table(0);
  check_regs();
endtask

// Field widths, access types, unmapped and misaligned addresses and strobes
task automatic test_regs();
  int unsigned rw_regs[8];
  bit          err;

  rw_regs = '{REG_CTRL, REG_PROF_EN, REG_MEAS_LAT, REG_LEAD, REG_GAIN_SHIFT, REG_NODE_LIMIT,
              REG_CONV_THRESH, REG_IRQ_EN};
  check_regs();
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);

  foreach (rw_regs[i]) begin
    wr(rw_regs[i], 32'hFFFF_FFFF);
    check_reg(rw_regs[i]);
    wr(rw_regs[i], rnd());
    check_reg(rw_regs[i]);
    wr(rw_regs[i], 0);
  end
  for (int unsigned value = 0; value < 8; value++) begin
    wr(REG_CTRL, value | (rnd() & 32'hFFFF_FFF8));
    check_reg(REG_CTRL);
  end
  wr(REG_CTRL, MODE_BYPASS);

  for (int q = 0; q < 16; q++) begin
    for (int unsigned value = 0; value < 16; value++) begin
      wr(REG_SEG_SHIFT + 4 * q, value);
      check_reg(REG_SEG_SHIFT + 4 * q);
    end
    wr(REG_SEG_SHIFT + 4 * q, rnd_range(SEG_MIN, SEG_MAX) | (rnd() & 32'hFFFF_FFF0));
    check_reg(REG_SEG_SHIFT + 4 * q);
  end

  // read-only and write-only registers
  wr(REG_ID, rnd());
  wr(REG_BUILD, rnd());
  wr(REG_STATUS, rnd());
  wr(REG_RESIDUAL, rnd());
  wr(REG_RESID_INFO, rnd());
  wr(REG_CMD, 0);
  check_reg(REG_CMD);
  wr(REG_IRQ_STATUS, IRQ_ALL);
  for (int unsigned a = REG_LEARN_COUNT; a <= REG_TAG_COUNT; a += 4) wr(a, rnd());

  // strobes
  for (int strb = 0; strb < 15; strb++) begin
    wr_strb(REG_CTRL, MODE_APPLY, 4'(strb));
    wr_strb(REG_MEAS_LAT, rnd(), 4'(strb));
    wr_strb(table_addr(0, int'(rnd() % NODES)), rnd(), 4'(strb));
    wr_strb(REG_IRQ_STATUS, IRQ_ALL, 4'(strb));
  end
  check_regs();

  // unmapped and misaligned
  begin
    int unsigned bad[17];
    bad = '{32'h03C, 32'h058, 32'h05C, 32'h07C, 32'h0C0, 32'h100, 32'h7FC, 32'h800, 32'hFFC,
            32'h001, 32'h002, 32'h003, 32'h009, 32'h083, 32'h1001, 32'h1FFE, 32'h1FFF};
    foreach (bad[i]) begin
      check_reg(bad[i]);
      wr(bad[i], rnd());
    end
  end

  // table words, stored as 24 bits and read sign-extended
  for (int i = 0; i < 64; i++) begin
    int q;
    int k;
    q = int'(rnd() % 16);
    k = int'(rnd() % NODES);
    wr(table_addr(q, k), rnd());
    check_reg(table_addr(q, k));
  end
  wr(table_addr(0, 0), 32'h0080_0000);
  wr(table_addr(0, 1), 32'h7F7F_FFFF);
  wr(table_addr(0, 2), 32'hFFFF_FFFF);
  check_table(0);
  wr_err(REG_CTRL, 3, err);
  check_regs();
endtask

// Every refusal of the APB section, with the engine busy in each way
task automatic test_apb_errors();
  bit err;

  // post-reset clear, also on a profile that the small build lacks
  check_reg(table_addr(0, 5));
  wr(table_addr(1, 3), 32'h1234);
  check_reg(table_addr(15, 9));
  wr(table_addr(15, 9), 32'h4321);
  wr(REG_SEG_SHIFT + 4 * 15, 2);
  wr(REG_CMD, 1);
  check_reg(REG_STATUS);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  check_table(1);

  // commanded clear
  fill_table(2, 1);
  wr(REG_CMD, 1);
  check_reg(REG_STATUS);
  check_reg(table_addr(2, 0));
  wr(table_addr(2, 1), 32'h55);
  wr(REG_CMD, 1);
  wr(REG_MEAS_LAT, 7);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  check_table(2);

  // CLEAR outside BYPASS, by the shadow and by the active mode
  wr(REG_PROF_EN, PROF_ALL);
  wr(REG_CTRL, MODE_APPLY);
  wr(REG_CMD, 1);
  wr(REG_CTRL, MODE_BYPASS);
  wr(REG_CMD, 1);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  wr(REG_CTRL, MODE_APPLY);
  add_ramp(0, 60, TICK, random_fcw(), random_slope());
  while (stream_sent == 0 || !info(INFO_RAMP_OPEN)) idle_cycles(1);
  idle_cycles(20);
  wr(REG_CTRL, MODE_BYPASS);
  wr(REG_CMD, 1);
  check_reg(REG_STATUS);
  wait_settled();
  wr(REG_CMD, 1);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);

  // LEARN_BUSY from the mode alone
  wr(REG_CTRL, MODE_LEARN);
  idle_cycles(3);
  check_reg(REG_STATUS);
  wr(REG_MEAS_LAT, 9);
  wr(REG_LEAD, 9);
  wr(REG_GAIN_SHIFT, 3);
  wr(REG_NODE_LIMIT, 1000);
  wr(REG_CONV_THRESH, 1000);
  wr(table_addr(0, 0), 77);
  wr(table_addr(15, 0), 77);
  wr(REG_SEG_SHIFT + 4 * 15, 13);
  wr(REG_CMD, 1);
  wr(REG_CMD, 0);
  check_reg(table_addr(0, 0));
  wr(REG_PROF_EN, PROF_ALL);
  wr(REG_SEG_SHIFT, 5);

  // LEARN_BUSY from ramps in flight after the mode has left LEARN
  set_errors(ERR_EVERY, VAL_SMALL, 100);
  add_ramp(0, 40, TICK, random_fcw(), random_slope());
  wait_stream();
  wr(REG_CTRL, MODE_BYPASS);
  while (info(INFO_LEARN_BUSY)) begin
    wr(REG_MEAS_LAT, rnd());
    wr(table_addr(0, int'(rnd() % 4)), rnd());
    wr(REG_CMD, 1);
    check_reg(REG_STATUS);
  end
  set_errors(ERR_OFF, VAL_ZERO, 0);
  wr(REG_MEAS_LAT, 0);
  wr_err(REG_CMD, 1, err);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  check_regs();
endtask

// ============================================================================
// Playback
// ============================================================================

task automatic test_bypass();
  wr(REG_PROF_EN, PROF_ALL);
  random_seg_shifts(SEG_MIN, SEG_MAX);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  for (int q = 0; q < NUM_PROFILES; q++) fill_table(q, 2);
  random_ramps(40, 0, 1, 120, 40, 30, 10);
  run_traffic(0);
  wait_settled();
  check_regs();
endtask

task automatic test_apply();
  wr(REG_PROF_EN, rnd() & PROF_ALL | 1);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  for (int round = 0; round < 3; round++) begin
    random_seg_shifts(SEG_MIN, round == 2 ? SEG_MAX : 7);
    for (int q = 0; q < NUM_PROFILES; q++) fill_table(q, int'(rnd() % 4));
    wr(REG_CTRL, MODE_APPLY);
    random_ramps(25, 0, 1, round == 2 ? 3000 : 300, 40, 20, 5);
    run_traffic(0);
    wait_settled();
    wr(REG_CTRL, MODE_BYPASS);
  end
  check_regs();
endtask

// Back-to-back ramps with one-tick idles in APPLY and LEARN
task automatic test_b2b();
  wr(REG_PROF_EN, PROF_ALL);
  random_seg_shifts(SEG_MIN, 6);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  for (int q = 0; q < NUM_PROFILES; q++) fill_table(q, 3);
  wr(REG_CTRL, MODE_APPLY);
  random_ramps(40, 0, 1, 100, 100, 0, 0);
  wait_settled();
  set_learning(int'(rnd_range(0, 40)), int'(rnd_range(0, 80)), 5, NODE_MAX, 0);
  set_errors(ERR_EVERY, VAL_SMALL, 300);
  wr(REG_CTRL, MODE_LEARN);
  random_ramps(40, 0, 16, 100, 100, 0, 0);
  wait_stream();
  leave_learn();
  check_tables();
  check_regs();
endtask

// Words pushed past either end of the FCW range
task automatic test_fcw_sat();
  wr(REG_PROF_EN, PROF_ALL);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  wr(REG_IRQ_EN, IRQ_ALL);
  for (int k = 0; k < NODES; k++) begin
    wr(table_addr(0, k), 32'(k % 2 ? NODE_MAX : -NODE_MAX));
    wr(table_addr(1, k), 32'(rnd_signed(NODE_MAX)));
  end
  wr(REG_CTRL, MODE_APPLY);
  add_ramp(0, 80, TICK, 32'h0000_0100, 32'h0000_8000);
  add_ramp(1, 80, TICK, 32'hFFFF_F000, 32'hFFFF_E000);
  add_ramp(0, 80, 20, 32'hFFC0_0000, 32'h0000_1000);
  wait_settled();
  check_reg(REG_FSAT_COUNT);
  check_reg(REG_IRQ_STATUS);
  wr(REG_IRQ_STATUS, 1 << IRQ_FCW_SAT);
  check_reg(REG_IRQ_STATUS);

  // samples at saturated words are not used
  set_learning(3, 11, 4, NODE_MAX, 0);
  set_errors(ERR_EVERY, VAL_SMALL, 500);
  wr(REG_CTRL, MODE_LEARN);
  add_ramp(0, 90, TICK, 32'h0000_0100, 32'h0000_4000);
  add_ramp(1, 90, TICK, 32'hFFFF_F000, 32'hFFFF_E000);
  wait_stream();
  leave_learn();
  check_table(0);
  check_table(1);
  check_regs();
endtask

// ============================================================================
// Learning
// ============================================================================

task automatic test_learn();
  int unsigned mask;
  mask = rnd() & PROF_ALL | 1;
  wr(REG_PROF_EN, mask);
  random_seg_shifts(SEG_MIN, 7);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  for (int q = 0; q < NUM_PROFILES; q++) fill_table(q, int'(rnd() % 4));
  for (int round = 0; round < 3; round++) begin
    set_learning(int'(rnd_range(0, MEAS_LAT_MAX)), int'(rnd_range(0, LEAD_MAX)),
                 int'(rnd_range(0, 10)), int'(rnd_range(1000, NODE_MAX)), rnd_range(0, 5000));
    set_errors(err_rate_e'(rnd_range(1, 4)), rnd_chance(80) ? VAL_SMALL : VAL_FULL,
               int'(rnd_range(1, 2000)));
    err_percent = int'(rnd_range(5, 95));
    wr(REG_IRQ_EN, rnd() & IRQ_ALL);
    wr(REG_CTRL, MODE_LEARN);
    random_ramps(20, mask, 8, 260, 40, 20, 5);
    run_traffic(0);
    wait_stream();
    leave_learn();
    check_tables();
    check_regs();
  end
endtask

// Samples every cycle, every 15 cycles and in bursts
task automatic test_err_rates();
  wr(REG_PROF_EN, PROF_ALL);
  random_seg_shifts(SEG_MIN, 6);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  for (int q = 0; q < NUM_PROFILES; q++) fill_table(q, 1);
  for (int rate = 1; rate <= 4; rate++) begin
    set_learning(int'(rnd_range(0, 60)), int'(rnd_range(0, 120)), int'(rnd_range(2, 8)), NODE_MAX,
                 0);
    set_errors(err_rate_e'(rate), VAL_SMALL, 1000);
    err_period  = 15;
    err_percent = 10;
    wr(REG_CTRL, MODE_LEARN);
    random_ramps(12, 0, 16, 200, 50, 20, 0);
    wait_stream();
    leave_learn();
    check_tables();
  end
  check_regs();
endtask

// Mode, enable and segment changes in the middle of ramps
task automatic test_mid_ramp();
  wr(REG_PROF_EN, PROF_ALL);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  for (int q = 0; q < NUM_PROFILES; q++) fill_table(q, 3);
  set_learning(int'(rnd_range(0, 30)), int'(rnd_range(0, 60)), 5, NODE_MAX, 100);
  set_errors(ERR_RANDOM, VAL_SMALL, 400);
  err_percent = 50;
  wr(REG_CTRL, MODE_APPLY);
  random_ramps(60, 0, 16, 150, 50, 20, 5);
  run_traffic(2);
  wait_stream();
  leave_learn(MODE_BYPASS);
  check_tables();
  check_regs();
endtask

// APB table writes meeting playback, and table reads meeting learning
task automatic test_table_traffic();
  int q;
  wr(REG_PROF_EN, PROF_ALL);
  random_seg_shifts(SEG_MIN, 5);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  wr(REG_CTRL, MODE_APPLY);

  // writes to the first nodes of a profile whose short ramps read them
  q = int'(rnd() % NUM_PROFILES);
  wr(REG_SEG_SHIFT + 4 * q, SEG_MIN);
  for (int i = 0; i < 150; i++) add_ramp(q, int'(rnd_range(2, 10)), TICK, random_fcw(), 1);
  apb_random_idle = 1'b0;
  while (stream_q.size() != 0) wr(table_addr(q, int'(rnd() % 3)), 32'(rnd_signed(1 << 22)));
  apb_random_idle = 1'b1;
  wait_settled();
  if (info(INFO_AMBIGUOUS) == 0) fail("no table write met a playback read of its node");

  random_ramps(40, 0, 16, 200, 50, 10, 0);
  run_traffic(1);
  wait_settled();
  wr(REG_CTRL, MODE_BYPASS);
  set_learning(int'(rnd_range(0, 80)), int'(rnd_range(0, 200)), 4, NODE_MAX, 0);
  set_errors(ERR_EVERY, VAL_SMALL, 200);
  wr(REG_CTRL, MODE_LEARN);
  random_ramps(30, 0, 16, 200, 50, 10, 0);
  run_traffic(0);
  wait_stream();
  leave_learn();
  check_tables();
  $display("METRIC rlc_table_ambiguous=%0d", info(INFO_AMBIGUOUS));
endtask

// Short ramps back to back with the largest delays reach the in-flight limit
task automatic test_skipped();
  wr(REG_PROF_EN, PROF_ALL);
  random_seg_shifts(SEG_MIN, SEG_MIN);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  wr(REG_IRQ_EN, 1 << IRQ_SKIPPED);
  set_learning(MEAS_LAT_MAX, LEAD_MAX, 2, NODE_MAX, 0);
  set_errors(ERR_EVERY, VAL_SMALL, 50);
  wr(REG_CTRL, MODE_LEARN);
  random_ramps(80, 0, 1, 12, 100, 0, 0);
  fork
    begin
      while (stream_q.size() != 0) begin
        check_reg(REG_STATUS);
        check_reg(REG_SKIP_COUNT);
      end
    end
  join
  wait_stream();
  leave_learn();
  check_tables();
  check_regs();
  if (info(INFO_SKIPPED) == 0) fail("no ramp reached the in-flight limit");
endtask

// Orphan continuations, profiles the build lacks and a continuation after reset
task automatic test_tag_error();
  wr(REG_PROF_EN, PROF_ALL);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  wr(REG_IRQ_EN, 1 << IRQ_TAG_ERROR);
  fill_table(0, 2);
  wr(REG_CTRL, MODE_LEARN);
  set_errors(ERR_EVERY, VAL_SMALL, 100);
  add_orphan(10);
  add_ramp(0, 20, 10, random_fcw(), random_slope());
  push_update(TICK + 1, 1'b0, 1'b1, 0, rnd());
  push_update(TICK, 1'b0, 1'b1, 0, rnd());
  add_ramp(15, 20, TICK, random_fcw(), random_slope());
  add_ramp(NUM_PROFILES % 16, 24, TICK, random_fcw(), random_slope());
  add_untagged(2, TICK);
  push_update(TICK, 1'b0, 1'b1, 0, rnd());
  wait_stream();
  check_reg(REG_TAG_COUNT);
  check_reg(REG_IRQ_STATUS);
  wr(REG_IRQ_STATUS, 1 << IRQ_TAG_ERROR);
  leave_learn();
  check_table(0);

  // a ramp cut by reset continues as a tag error
  add_ramp(0, 30, TICK, random_fcw(), random_slope());
  while (stream_q.size() > 12) idle_cycles(1);
  do_reset(3);
  wait_settled();
  check_reg(REG_TAG_COUNT);
  check_regs();
endtask

// Reset alone in mid-traffic, with an APB access in the first cycle after it
task automatic test_reset_mid();
  for (int round = 0; round < 4; round++) begin
    int unsigned data;
    wr(REG_PROF_EN, PROF_ALL);
    while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
    fill_table(0, 1);
    fill_table(1, 3);
    set_learning(int'(rnd_range(0, 40)), int'(rnd_range(0, 90)), 4, NODE_MAX, 0);
    set_errors(ERR_EVERY, VAL_SMALL, 200);
    wr(REG_CTRL, round % 2 ? MODE_LEARN : MODE_APPLY);
    random_ramps(10, 3, 16, 80, 50, 10, 5);
    idle_cycles(int'(rnd_range(100, 1200)));
    fork
      do_reset(int'(rnd_range(1, 6)));
      begin
        wait (rst_n === 1'b0);
        case (round)
          0:       rd(REG_STATUS, data);
          1:       rd(table_addr(0, 0), data);
          2:       wr(REG_CTRL, MODE_APPLY);
          default: rd(REG_ID, data);
        endcase
        if (apb_first_access != 1)
          fail($sformatf("the access after reset started in cycle %0d, not 1", apb_first_access));
      end
    join
    check_regs();
    wait_settled();
    check_regs();
  end
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  check_tables();
endtask

// Post-reset clear and the CLEAR command, with ramps meeting both
task automatic test_clear();
  wr(REG_PROF_EN, PROF_ALL);
  wr(REG_CTRL, MODE_APPLY);
  add_ramp(0, 30, TICK, random_fcw(), random_slope());
  check_reg(table_addr(0, 0));
  check_reg(REG_STATUS);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  wait_settled();
  wr(REG_CTRL, MODE_BYPASS);
  for (int q = 0; q < NUM_PROFILES; q++) fill_table(q, 2);
  wr(REG_CMD, 1);
  wr(REG_CTRL, MODE_APPLY);
  add_ramp(0, 30, TICK, random_fcw(), random_slope());
  for (int i = 0; i < 6; i++) begin
    check_reg(REG_STATUS);
    check_reg(table_addr(int'(rnd() % NUM_PROFILES), int'(rnd() % NODES)));
  end
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  add_ramp(0, 30, TICK, random_fcw(), random_slope());
  wait_settled();
  check_tables();

  // back-to-back table accesses across the end of a clear, one phase each
  wr(REG_CTRL, MODE_BYPASS);
  apb_random_idle = 1'b0;
  for (int phase = 0; phase < 4; phase++) begin
    wr(table_addr(0, 1), 32'h0012_3456);
    wr(REG_CMD, 1);
    idle_cycles(phase);
    while (info(INFO_CLEAR_BUSY)) begin
      if (rnd_chance(50)) check_reg(table_addr(0, 1));
      else wr(table_addr(0, 1), rnd());
    end
    repeat (3) check_reg(table_addr(0, 1));
  end
  apb_random_idle = 1'b1;
  check_regs();
endtask

// Every interrupt source, W1C and counter clears at random times
task automatic test_irq();
  wr(REG_PROF_EN, PROF_ALL);
  random_seg_shifts(SEG_MIN, 5);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  for (int q = 0; q < NUM_PROFILES; q++) fill_table(q, 2);
  wr(REG_IRQ_EN, IRQ_ALL);
  set_learning(int'(rnd_range(0, 20)), int'(rnd_range(0, 40)), 1, 30000, 1 << 20);
  set_errors(ERR_BURST, VAL_FULL, 0);
  wr(REG_CTRL, MODE_LEARN);
  for (int i = 0; i < 30; i++) begin
    if (rnd_chance(20)) add_orphan(rnd_range(TICK + 1, 20));
    add_ramp(random_profile(0), int'(rnd_range(2, 90)), random_gap(60), random_fcw(),
             random_slope());
  end
  traffic_stop = 1'b0;
  fork
    begin
      while (stream_q.size() != 0) idle_cycles(1);
      traffic_stop = 1'b1;
    end
    begin
      while (!traffic_stop) begin
        case (rnd() % 5)
          0:       wr(REG_IRQ_STATUS, rnd() & IRQ_ALL);
          1:       wr(REG_LEARN_COUNT + 4 * (rnd() % 6), rnd());
          2:       wr(REG_IRQ_EN, rnd() & IRQ_ALL);
          3:       check_reg(REG_IRQ_STATUS);
          default: check_reg(REG_LEARN_COUNT + 4 * (rnd() % 6));
        endcase
      end
    end
  join
  wait_stream();
  leave_learn();
  check_regs();
  check_tables();
endtask

// SEG_SHIFT, MEAS_LAT, LEAD, GAIN_SHIFT and NODE_LIMIT at their limits
task automatic test_limits();
  wr(REG_PROF_EN, PROF_ALL);
  wr(REG_SEG_SHIFT + 0, SEG_MIN);
  wr(REG_SEG_SHIFT + 4, SEG_MAX);
  wr(REG_SEG_SHIFT + 8, SEG_MIN);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  fill_table(0, 3);
  fill_table(1, 2);
  fill_table(2, 1);

  // ramps past node 63 with the largest delays, one without samples in
  // window 63, with the flight and the counters polled
  wr(REG_IRQ_EN, IRQ_ALL);
  set_learning(MEAS_LAT_MAX, LEAD_MAX, 6, NODE_MAX, 0);
  set_errors(ERR_EVERY, VAL_SMALL, 3000);
  wr(REG_CTRL, MODE_LEARN);
  add_ramp(0, 1100, TICK, random_fcw(), random_slope());
  add_ramp(2, 1040, TICK, random_fcw(), random_slope());
  while (stream_q.size() > 200) idle_cycles(1);
  set_errors(ERR_OFF, VAL_ZERO, 0);
  while (stream_q.size() != 0 || info(INFO_IN_FLIGHT) != 0) begin
    check_reg(REG_STATUS);
    check_reg(REG_LEARN_COUNT);
    check_reg(REG_MISS_COUNT);
  end
  leave_learn();
  check_table(0);
  check_table(2);

  // the longest segment
  set_learning(0, 0, 31, NODE_MAX, 0);
  set_errors(ERR_PERIOD, VAL_FULL, 0);
  err_period = 7;
  wr(REG_CTRL, MODE_LEARN);
  add_ramp(1, 9000, TICK, random_fcw(), random_slope());
  wait_stream();
  leave_learn();
  check_table(1);

  // no gain and the tightest node limits
  for (int limit = 0; limit < 3; limit++) begin
    set_learning(int'(rnd_range(0, 9)), int'(rnd_range(0, 9)), 0, limit * 7, 0);
    set_errors(ERR_EVERY, VAL_SMALL, 5);
    wr(REG_IRQ_EN, IRQ_ALL);
    wr(REG_CTRL, MODE_LEARN);
    add_ramp(2, 200, TICK, random_fcw(), random_slope());
    wait_stream();
    leave_learn();
    check_table(2);
  end

  // windows without a sample
  set_errors(ERR_OFF, VAL_ZERO, 0);
  wr(REG_CTRL, MODE_LEARN);
  add_ramp(2, 100, TICK, random_fcw(), random_slope());
  wait_stream();
  leave_learn();
  check_table(2);
  check_regs();
endtask

// A ramp of the same profile reads node 0 around the cycle from which the
// previous ramp's update of it is visible
task automatic test_node_visibility();
  int meas_lat;
  int lead;
  int length;
  int half;
  meas_lat = int'(rnd_range(60, 120));
  lead     = int'(rnd_range(0, 30));
  length   = 20;
  half     = 8;
  wr(REG_PROF_EN, PROF_ALL);
  wr(REG_SEG_SHIFT, SEG_MIN);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  fill_table(0, 1);
  set_learning(meas_lat, lead, 0, NODE_MAX, 0);
  set_errors(ERR_EVERY, VAL_SMALL, 50);
  wr(REG_CTRL, MODE_LEARN);

  // Window 0 of the first ramp closes 4 + 4 x L/2 + MEAS_LAT + LEAD cycles
  // after its start, and the second ramp reads node 0 one cycle after its
  // own. LEAD stays short, so that the first ramp's windows get samples.
  for (int offset = 4; offset <= 10; offset++) begin
    int unsigned gap;
    gap = 32'(TICK + TICK * half + meas_lat + lead + offset - TICK * (length - 1));
    add_ramp(0, length, 300, random_fcw(), random_slope());
    add_ramp(0, length, gap, random_fcw(), random_slope());
    wait_stream();
    idle_cycles(meas_lat + lead + 40);
    check_table(0);
  end
  leave_learn();
  check_table(0);
  if (info(INFO_NODE_WRITES) == 0) fail("no node was learned");
endtask

// The same ramp three times from the same nodes, with CONV_THRESH at zero,
// at the residual and one below it
task automatic test_converged_edge();
  int          values[NODES];
  int unsigned residual;
  int unsigned thresh;
  wr(REG_PROF_EN, PROF_ALL);
  wr(REG_SEG_SHIFT, SEG_MIN + 1);
  wr(REG_IRQ_EN, 1 << IRQ_CONVERGED);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  for (int k = 0; k < NODES; k++) values[k] = rnd_signed(30000);
  set_errors(ERR_EVERY, VAL_ZERO, 0);
  residual = 0;
  for (int pass = 0; pass < 3; pass++) begin
    for (int k = 0; k < NODES; k++) wr(table_addr(0, k), 32'(values[k]));
    thresh = pass == 0 ? 0 : residual - 32'(pass - 1);
    set_learning(40, 60, 7, NODE_MAX, thresh);
    wr(REG_IRQ_STATUS, IRQ_ALL);
    wr(REG_CTRL, MODE_LEARN);
    add_ramp(0, 200, 40, 32'h6000_0000, 32'h0000_0800);
    wait_stream();
    leave_learn();
    check_reg(REG_RESIDUAL);
    check_reg(REG_IRQ_STATUS);
    if (pass == 0) residual = int'(info(INFO_RESIDUAL));
    else if (info(INFO_RESIDUAL) != residual) fail("the repeated ramp gave another residual");
  end
  if (info(INFO_CONVERGED) != 1) fail("CONVERGED expected once, at the equal threshold");
endtask

task automatic test_random();
  int unsigned mask;
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  for (int round = 0; round < 5; round++) begin
    int mode;
    mask = rnd() & PROF_ALL | (1 << (rnd() % NUM_PROFILES));
    wr(REG_PROF_EN, mask);
    random_seg_shifts(SEG_MIN, rnd_chance(20) ? 9 : 6);
    if (rnd_chance(50)) for (int q = 0; q < NUM_PROFILES; q++) fill_table(q, int'(rnd() % 4));
    set_learning(int'(rnd_range(0, MEAS_LAT_MAX)), int'(rnd_range(0, LEAD_MAX)),
                 int'(rnd_range(0, 12)), int'(rnd_range(0, NODE_MAX)), rnd_range(0, 1 << 16));
    set_errors(err_rate_e'(rnd_range(0, 4)), err_value_e'(rnd_range(0, 2)),
               int'(rnd_range(1, 4000)));
    err_period  = int'(rnd_range(1, 20));
    err_percent = int'(rnd_range(1, 99));
    wr(REG_IRQ_EN, rnd() & IRQ_ALL);
    mode = int'(rnd() % 3);
    wr(REG_CTRL, mode);
    random_ramps(int'(rnd_range(5, 25)), mask, 1, rnd_chance(20) ? 1500 : 200,
                 int'(rnd_range(0, 100)), 20, 10);
    run_traffic(int'(rnd() % 3));
    wait_stream();
    if (rnd_chance(15)) begin
      do_reset(int'(rnd_range(1, 5)));
      while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
    end else begin
      leave_learn(MODE_BYPASS);
      if (rnd_chance(30)) clear_table_cmd();
    end
    check_tables();
    check_regs();
  end
endtask

// ============================================================================
// Design-review findings
// ============================================================================

// Back-to-back ramps of different profiles must stay two ramps
task automatic test_b2b_profiles();
  int a;
  int b;
  a = int'(rnd() % NUM_PROFILES);
  b = (a + 1 + int'(rnd() % (NUM_PROFILES - 1))) % NUM_PROFILES;
  wr(REG_PROF_EN, PROF_ALL);
  wr(REG_SEG_SHIFT + 4 * a, SEG_MIN);
  wr(REG_SEG_SHIFT + 4 * b, SEG_MIN + 1);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  fill_table(a, 3);
  fill_table(b, 1);

  wr(REG_CTRL, MODE_APPLY);
  for (int i = 0; i < 12; i++)
    add_ramp(i % 2 ? b : a, int'(rnd_range(16, 90)), TICK, random_fcw(), random_slope());
  wait_settled();

  set_learning(int'(rnd_range(1, 30)), int'(rnd_range(1, 60)), 5, NODE_MAX, 0);
  set_errors(ERR_EVERY, VAL_SMALL, 600);
  wr(REG_CTRL, MODE_LEARN);
  for (int i = 0; i < 16; i++)
    add_ramp(i % 2 ? b : a, int'(rnd_range(16, 90)), TICK, random_fcw(), random_slope());
  wait_stream();
  leave_learn();
  check_table(a);
  check_table(b);
  check_regs();
endtask

// The window sums take c at the measurement instant, not at the window instant
task automatic test_meas_vs_lead();
  int meas_lat[3];
  int lead[3];
  meas_lat = '{37, 0, 200};
  lead     = '{101, 173, 0};
  wr(REG_PROF_EN, PROF_ALL);
  wr(REG_SEG_SHIFT, SEG_MIN + 1);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  for (int i = 0; i < 3; i++) begin
    for (int k = 0; k < NODES; k++) wr(table_addr(0, k), 32'(((k * 37) % 23) * 400 - 4000 + k * 50));
    set_learning(meas_lat[i], lead[i], SEG_MIN + 1 + 2, NODE_MAX, 0);
    set_errors(ERR_EVERY, VAL_ZERO, 0);
    wr(REG_CTRL, MODE_LEARN);
    add_ramp(0, 8 * 32 + 5, 30, 32'h4000_0000, 32'h0000_2000);
    if (i == 0) add_ramp(0, 3 * 32, TICK, 32'h4800_0000, 32'h0000_1000);
    wait_stream();
    leave_learn();
    check_table(0);
    wr(REG_CTRL, MODE_BYPASS);
  end
  if (info(INFO_SAMPLES) == 0) fail("no sample used");
endtask

// Learning outlives LEARN, and its busy flag refuses writes until it ends
task automatic test_busy_refusal();
  int          refused;
  int          accepted;
  bit          err;
  int unsigned data;
  wr(REG_PROF_EN, PROF_ALL);
  wr(REG_SEG_SHIFT, SEG_MIN);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  fill_table(0, 3);
  set_learning(MEAS_LAT_MAX - 5, LEAD_MAX - 6, 5, NODE_MAX, 0);
  set_errors(ERR_EVERY, VAL_SMALL, 800);
  wr(REG_CTRL, MODE_LEARN);
  add_ramp(0, 300, TICK, random_fcw(), random_slope());
  add_ramp(0, 200, TICK, random_fcw(), random_slope());
  while (stream_q.size() > 300) idle_cycles(1);
  wr(REG_CTRL, MODE_APPLY);

  refused  = 0;
  accepted = 0;
  while (accepted < 4 && refused < 4000) begin
    wr_err(table_addr(0, int'(rnd() % 8)), 32'(rnd_signed(1 << 20)), err);
    if (err) refused++;
    wr_err(REG_CMD, 1, err);
    wr_err(REG_MEAS_LAT, MEAS_LAT_MAX - 5, err);
    if (!err) accepted++;
  end
  if (refused == 0) fail("no table write was refused while learning ran");
  wait_settled();
  check_table(0);
  wr(REG_CTRL, MODE_BYPASS);
  idle_cycles(4);
  wr(REG_CMD, 1);
  rd(REG_STATUS, data);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  check_table(0);
  check_regs();
  $display("METRIC rlc_busy_refused=%0d", refused);
endtask

// Same-profile ramps in flight update from stale node values, and a static
// plant still converges
task automatic test_stale_updates();
  int          length;
  int          shift;
  int          ramps;
  int unsigned first_residual;
  int unsigned last_residual;
  longint      retired;
  shift  = SEG_MIN;
  length = 48;
  ramps  = 150;
  wr(REG_PROF_EN, PROF_ALL);
  wr(REG_SEG_SHIFT, shift);
  while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  wr(REG_IRQ_EN, 1 << IRQ_CONVERGED);
  set_learning(MEAS_LAT_MAX, LEAD_MAX, shift + 2, NODE_MAX, 64 * 40);
  plant_length = length;
  set_errors(ERR_EVERY, VAL_PLANT, 0);
  wr(REG_CTRL, MODE_LEARN);
  for (int i = 0; i < ramps; i++) add_ramp(0, length, TICK, 32'h5000_0000, 32'h0000_0400);

  first_residual = 0;
  retired        = 0;
  traffic_stop   = 1'b0;
  fork
    begin
      while (stream_q.size() != 0) idle_cycles(1);
      traffic_stop = 1'b1;
    end
    begin
      while (!traffic_stop) begin
        for (int k = 0; k <= (length + 8) / 16 + 1; k++) check_reg(table_addr(0, k));
        if (retired == 0 && info(INFO_RETIRED) != 0) begin
          retired        = info(INFO_RETIRED);
          first_residual = int'(info(INFO_RESIDUAL));
        end
      end
    end
  join
  wait_stream();
  leave_learn();
  check_table(0);
  check_regs();
  last_residual = int'(info(INFO_RESIDUAL));
  $display("METRIC rlc_stale_residual first=%0d last=%0d retired=%0d", first_residual,
           last_residual, info(INFO_RETIRED));
  if (last_residual > 64 * 40) fail($sformatf("residual %0d did not converge", last_residual));
  if ((info(INFO_IRQ_STATUS) & 1) == 0) fail("CONVERGED never raised");
endtask

// ============================================================================
// Dispatch
// ============================================================================

task automatic run_test(input string name);
  case (name)
    "smoke":             test_smoke();
    "regs":              test_regs();
    "apb_errors":        test_apb_errors();
    "bypass":            test_bypass();
    "apply":             test_apply();
    "b2b":               test_b2b();
    "fcw_sat":           test_fcw_sat();
    "learn":             test_learn();
    "err_rates":         test_err_rates();
    "mid_ramp":          test_mid_ramp();
    "table_traffic":     test_table_traffic();
    "skipped":           test_skipped();
    "tag_error":         test_tag_error();
    "reset_mid":         test_reset_mid();
    "clear":             test_clear();
    "irq":               test_irq();
    "limits":            test_limits();
    "random":            test_random();
    "node_visibility":   test_node_visibility();
    "converged_edge":    test_converged_edge();
    "rlc_b2b_profiles":  test_b2b_profiles();
    "rlc_meas_vs_lead":  test_meas_vs_lead();
    "rlc_busy_refusal":  test_busy_refusal();
    "rlc_stale_updates": test_stale_updates();
    default:             fail($sformatf("unknown test %s", name));
  endcase
endtask
