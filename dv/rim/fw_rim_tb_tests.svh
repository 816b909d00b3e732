// ============================================================================
// fw_rim_tb_tests.svh : interference block register and control tests
// ============================================================================

`ifdef FW_TB_GROUP_CTRL

// ============================================================================
// Registers and APB
// ============================================================================

// Reset values, pass-through in BYPASS and the default settings
task automatic test_smoke();
  check_regs();
  check_quiet();
  add_chirp(150, 1, BURST_MID);
  add_chirp(20, 1, BURST_NONE);
  wait_drained();
  check_regs();

  settle_settings(default_settings());
  add_chirp(400, 1, BURST_MID);
  add_chirp(130, 5, BURST_LAST);
  spacing = SPACE_RANDOM;
  add_chirp(300, 1, BURST_MANY);
  wait_drained();
  check_regs();
  check_quiet();
endtask

// Field widths, access types, reset values and write refusals of bad values
task automatic test_regs();
  int unsigned settings[10];
  bit          err;

  settings = '{REG_MODE, REG_CH_EN, REG_DETECT, REG_LEVEL_CTRL, REG_LEVEL_INIT, REG_THR_MULT,
               REG_THR_FLOOR, REG_CLIP_LEVEL, REG_MASK, REG_HEAVY_LIMIT};
  check_regs();

  // every settings register with ones, zeros and random words
  foreach (settings[i]) begin
    wr(settings[i], 32'hFFFF_FFFF);
    check_reg(settings[i]);
    wr(settings[i], 0);
    check_reg(settings[i]);
    repeat (4) begin
      wr(settings[i], rnd());
      check_reg(settings[i]);
    end
  end

  // each bad field value alone
  for (int unsigned v = 0; v < 4; v++) begin
    wr(REG_MODE, v | (rnd() & 32'hFFFF_FFFC));
    check_reg(REG_MODE);
    wr(REG_DETECT, (v << 8) | (rnd() & 32'hFFFF_FCFF));
    check_reg(REG_DETECT);
  end
  for (int unsigned v = 0; v < 16; v++) begin
    wr(REG_LEVEL_CTRL, v | (rnd() & 32'hFFFF_FFF0));
    check_reg(REG_LEVEL_CTRL);
  end
  for (int unsigned v = 0; v < 64; v++) begin
    wr(REG_MASK, (v << 16) | (rnd() & 32'hFFC0_FFFF));
    check_reg(REG_MASK);
  end

  // every GAP, with a valid TAPER
  for (int unsigned v = 0; v < 64; v++) begin
    wr(REG_MASK, (v << 24) | (random_taper() << 16) | (rnd() & 32'hC0C0_FFFF));
    check_reg(REG_MASK);
  end

  // read-only, write-only and clear-on-write registers
  wr(REG_ID, rnd());
  wr(REG_BUILD, rnd());
  wr(REG_STATUS, rnd());
  for (int unsigned a = REG_RPT_MASKED; a <= REG_RPT_FLAGS; a += 4) wr(a, rnd());
  for (int c = 0; c < MAX_RX; c++) wr(REG_LEVEL + 4 * c, rnd());
  check_reg(REG_APPLY);
  wr(REG_APPLY, 32'hFFFF_FFFE);
  check_reg(REG_STATUS);
  wr(REG_IRQ_EN, 32'hFFFF_FFFF);
  check_reg(REG_IRQ_EN);
  wr(REG_IRQ_EN, 0);
  wr(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  for (int unsigned a = REG_CHIRP_COUNT; a <= REG_TAG_COUNT; a += 4) wr(a, rnd());

  // strobes
  for (int strb = 0; strb < 15; strb++) begin
    wr_strb(REG_MODE, MODE_SUPPRESS, 4'(strb));
    wr_strb(REG_MASK, 32'h0020_3F3F, 4'(strb));
    wr_strb(REG_IRQ_EN, IRQ_ALL, 4'(strb));
    wr_strb(REG_APPLY, 1, 4'(strb));
    wr_strb(REG_CHIRP_COUNT, 0, 4'(strb));
  end
  check_regs();

  // unmapped and misaligned
  begin
    int unsigned bad[16];
    bad = '{32'h058, 32'h05C, 32'h06C, 32'h070, 32'h07C, 32'h090, 32'h094, 32'h100, 32'h7FC,
            32'hFFC, 32'h001, 32'h002, 32'h003, 32'h00A, 32'h083, 32'h03F};
    foreach (bad[i]) begin
      check_reg(bad[i]);
      wr(bad[i], rnd());
    end
    repeat (20) begin
      int unsigned a;
      a = rnd() & 32'hFFF;
      check_reg(a);
      wr(a, rnd());
    end
  end
  check_regs();

  // the shadow reads back, the block stays in BYPASS until APPLY
  write_settings(random_settings(MODE_SUPPRESS, 50));
  add_chirp(50, 1, BURST_MID);
  wait_drained();
  wr(REG_APPLY, 1);
  check_reg(REG_STATUS);
  wr_err(REG_MODE, MODE_DETECT, err);
  check_reg(REG_MODE);
  add_chirp(60, 1, BURST_MID);
  wait_drained();

  // a GAP committed by APPLY, and a MASK write refused while it is pending
  wait_not_pending();
  wr(REG_MASK, 32'h2A08_0303);
  wr(REG_APPLY, 1);
  wr_err(REG_MASK, 32'h1508_0303, err);
  if (!err) fail("MASK write accepted while PENDING");
  check_reg(REG_MASK);
  wait_not_pending();
  if (info(INFO_GAP) != 42) fail($sformatf("GAP %0d in effect after APPLY, expected 42",
                                          info(INFO_GAP)));
  check_reg(REG_MASK);
  add_chirp(60, 1, BURST_MID);
  wait_drained();
  check_regs();
  check_quiet();
endtask

// Refusals next to traffic, back-to-back transfers and writes while PENDING
task automatic test_apb_errors();
  settings_s s;
  apb_random_idle = 1'b0;
  s = random_settings(MODE_SUPPRESS, 30);
  write_settings(s);
  wr(REG_APPLY, 1);
  for (int i = 0; i < 10; i++) wr(REG_MODE + 4 * (rnd() % 10), rnd());
  wr(REG_APPLY, 1);
  check_regs();
  spacing = SPACE_RANDOM;
  random_chirps(20, 1, 300, 40);
  fork
    run_traffic(1);
    begin
      while (stream_q.size() != 0) begin
        int unsigned a;
        case (rnd() % 6)
          0:       a = rnd() & 32'hFFF;
          1:       a = REG_MODE + 4 * (rnd() % 10);
          2:       a = REG_APPLY;
          3:       a = REG_ID + 4 * (rnd() % 2);
          4:       a = REG_RPT_MASKED + 4 * (rnd() % 4) + (rnd() % 4);
          default: a = REG_LEVEL + 4 * (rnd() % 8);
        endcase
        if (rnd_chance(50)) check_reg(a);
        else if (rnd_chance(80)) wr(a, rnd());
        else wr_strb(a, rnd(), 4'(rnd()));
      end
    end
  join
  wait_drained();
  check_regs();
endtask

// ============================================================================
// Status
// ============================================================================

// PENDING and STATUS.MODE read in every cycle around the APPLY and the chirp
// start that takes it
task automatic test_pending();
  settings_s s;
  apb_random_idle = 1'b0;
  for (int phase = 0; phase < 8; phase++) begin
    s = random_settings(1 + phase % 2, 20);
    write_settings(s);
    idle_cycles(phase % 4);
    fork
      wr(REG_APPLY, 1);
      begin
        idle_cycles(int'(rnd_range(0, 6)));
        add_chirp(int'(rnd_range(1, 20)), 1, BURST_NONE);
      end
    join
    repeat (6) check_reg(REG_STATUS);
    wait_drained();
    add_chirp(int'(rnd_range(APPLY_GAP, APPLY_GAP + 10)), 1, BURST_NONE);
    wait_drained();
  end
  check_regs();
endtask

// STATUS read back to back through drains, idle gaps and held chirps, where
// OPEN and BUSY are exact once the input has been idle for 16 cycles
task automatic test_status();
  apb_random_idle = 1'b0;
  settle_settings(random_settings(rnd() % 3, 20));
  for (int i = 0; i < 12; i++) begin
    spacing = i % 2 == 0 ? SPACE_DENSE : SPACE_RANDOM;
    add_chirp(int'(rnd_range(1, 300)), int'(rnd_range(1, 30)), random_bursts(), i % 4 != 3);
    wait_stream();
    idle_cycles(int'(rnd_range(0, 3)));
    repeat (int'(rnd_range(20, 60))) check_reg(REG_STATUS);
    if (i % 4 == 3) check_quiet();
  end
  add_chirp(5, 3, BURST_NONE);
  wait_drained();
  check_quiet();
endtask

// ============================================================================
// Interrupts and counters
// ============================================================================

// The cycle in which the last vector in flight leaves, once every ready
// cycle is known
function automatic longint last_out_cycle();
  longint at;
  at = last_out;
  foreach (flight_q[i]) begin
    if (flight_q[i].ready < 0) return -1;
    at = flight_q[i].ready > at + 1 ? flight_q[i].ready : at + 1;
  end
  return at;
endfunction

// A write posted now has its o_pready five cycles on, with no idle cycles
// between transfers
task automatic wr_at(input int unsigned addr, input int unsigned data, input longint w);
  while (cyc + 5 < w) idle_cycles(1);
  if (cyc + 5 != w) note($sformatf("write to 0x%03x misses cycle %0d", addr, w));
  wr(addr, data);
endtask

// Clears and enable changes placed in the cycles around reports and tag
// errors
task automatic test_irq();
  settings_s s;
  s       = random_settings(MODE_SUPPRESS, 20);
  s.heavy = rnd_range(0, 5);
  s.mult  = rnd_range(8, 24);
  s.clip  = rnd_range(8000, 16000);
  settle_settings(s);
  wr(REG_IRQ_EN, IRQ_ALL);
  clear_counters();
  apb_random_idle = 1'b0;
  for (int offset = -1; offset <= 1; offset++) begin
    for (int kind = 0; kind < 4; kind++) begin
      longint report_at;
      add_chirp(int'(rnd_range(DELAY + 1, 200)), 1, BURST_MID);
      wait_stream();
      report_at = last_out_cycle();
      case (kind)
        0:       wr_at(REG_IRQ_STATUS, IRQ_ALL, report_at + offset);
        1:       wr_at(REG_CHIRP_COUNT + 4 * (rnd() % 5), 0, report_at + offset);
        2:       wr_at(REG_IRQ_EN, rnd() & IRQ_ALL, report_at + offset);
        default: wr_at(REG_IRQ_STATUS, 1 << IRQ_INTERFERED, report_at + offset);
      endcase
      wait_drained();
      check_regs();
    end
  end

  // a tag error counts two cycles after its vector
  for (int k = 0; k < 4; k++) begin
    int offset;
    offset = k < 3 ? k : 1;
    fork
      wr(k == 3 ? REG_IRQ_STATUS : REG_TAG_COUNT, k == 3 ? 1 << IRQ_TAG_ERROR : 0);
      begin
        idle_cycles(offset);
        add_strays(1, 1);
      end
    join
    note($sformatf("clear in cycle %0d, tag error counted in cycle %0d", apb_first + REG_WAIT,
                   stream_last + 2));
    check_reg(REG_TAG_COUNT);
    check_reg(REG_IRQ_STATUS);
    wr(REG_IRQ_STATUS, IRQ_ALL);
  end
  apb_random_idle = 1'b1;

  spacing = SPACE_RANDOM;
  random_chirps(12, 1, 400, 40);
  add_strays(2, 3);
  fork
    begin
      while (stream_q.size() != 0) begin
        wr(REG_IRQ_EN, rnd() & IRQ_ALL);
        if (rnd_chance(50)) wr(REG_IRQ_STATUS, rnd() & IRQ_ALL);
        check_reg(REG_IRQ_STATUS);
        idle_cycles(int'(rnd_range(0, 40)));
      end
    end
    run_traffic(1);
  join
  wait_drained();
  check_regs();
  wr(REG_IRQ_STATUS, IRQ_ALL);
  check_regs();
endtask

// ============================================================================
// Reset
// ============================================================================

// Reset alone in mid-traffic or mid-drain, and an access and a vector in the
// first cycle after it
task automatic reset_with_access(input int cycles, input bit stray);
  int sample[MAX_RX];
  note($sformatf("reset for %0d cycles", cycles));
  rst_n = 1'b0;
  repeat (cycles) @(posedge clk);
  #(TEST_SKEW);
  stream_q.delete();
  for (int c = 0; c < MAX_RX; c++) sample[c] = rnd_signed(32767);
  push_vector(1, !stray, 1'b0, sample);
  apb_request.write = rnd() & 1;
  apb_request.addr  = rnd_chance(50) ? REG_STATUS : REG_MODE + 4 * (rnd() % 10);
  apb_request.wdata = rnd();
  apb_request.strb  = 4'hF;
  apb_posted++;
  @(posedge clk);
  rst_n <= 1'b1;
  #(TEST_SKEW);
  wait (apb_served == apb_posted);
endtask

task automatic test_reset_mid();
  for (int r = 0; r < 6; r++) begin
    settle_settings(random_settings(rnd() % 3, 20));
    spacing = r % 2 == 0 ? SPACE_DENSE : SPACE_RANDOM;
    random_chirps(4, 100, 400, 60);
    if (r % 2 == 0) begin
      idle_cycles(int'(rnd_range(50, 600)));
    end else begin
      wait_stream();
      idle_cycles(int'(rnd_range(1, DELAY + OUT_LAT)));
    end
    fork
      reset_with_access(int'(rnd_range(1, 5)), r % 3 == 0);
      run_traffic(0);
    join
    add_chirp(int'(rnd_range(1, 200)), 1, BURST_MID);
    wait_drained();
    check_regs();
    check_quiet();
  end
endtask

// ============================================================================
// Dispatch
// ============================================================================

task automatic run_test_ctrl(input string name, output bit found);
  found = 1'b1;
  case (name)
    "smoke":       test_smoke();
    "regs":        test_regs();
    "apb_errors":  test_apb_errors();
    "pending":     test_pending();
    "status":      test_status();
    "irq":         test_irq();
    "reset_mid":   test_reset_mid();
    default:       found = 1'b0;
  endcase
endtask

`endif
