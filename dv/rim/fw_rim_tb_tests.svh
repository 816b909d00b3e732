// ============================================================================
// fw_rim_tb_tests.svh : interference block tests
// ============================================================================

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
// Modes and settings
// ============================================================================

task automatic run_mode(input int unsigned mode, input int rounds);
  for (int r = 0; r < rounds; r++) begin
    settle_settings(random_settings(mode, 20));
    spacing = r % 2 == 0 ? SPACE_DENSE : SPACE_RANDOM;
    random_chirps(int'(rnd_range(3, 8)), 1, 600, 40);
    run_traffic(0);
    wait_drained();
    check_regs();
  end
  check_quiet();
endtask

task automatic test_mode_bypass();
  run_mode(MODE_BYPASS, 3);
endtask

task automatic test_mode_detect();
  run_mode(MODE_DETECT, 6);
endtask

task automatic test_mode_suppress();
  run_mode(MODE_SUPPRESS, 6);
endtask

// Fields at their limits, every taper with the widest and narrowest windows
task automatic test_limits();
  int unsigned tapers[5];
  settings_s   s;
  tapers = '{0, 4, 8, 16, 32};
  foreach (tapers[t]) begin
    for (int k = 0; k < 2; k++) begin
      s       = random_settings(MODE_SUPPRESS, 80);
      s.taper = tapers[t];
      s.pre   = k == 0 ? 63 : 0;
      s.post  = k == 0 ? 0 : 255;
      s.shift = k == 0 ? 3 : 10;
      s.order = 1 + k;
      s.mult  = rnd_chance(50) ? 255 : 0;
      if (rnd_chance(30)) s.mult = rnd_range(4, 40);
      settle_settings(s);
      spacing = SPACE_DENSE;
      random_chirps(3, 1, 400, 50);
      add_white_chirp(int'(rnd_range(100, 300)), 1, 32767);
      wait_drained();
    end
  end
  check_regs();
  check_quiet();
endtask

// One vector a cycle, back-to-back chirps throughout
task automatic test_dense();
  for (int r = 0; r < 4; r++) begin
    settle_settings(random_settings(r == 3 ? MODE_DETECT : MODE_SUPPRESS, 30));
    spacing = SPACE_DENSE;
    random_chirps(int'(rnd_range(4, 10)), 1, 700, 100);
    wait_drained();
  end
  check_regs();
endtask

// Random spacing inside and between chirps
task automatic test_sparse();
  for (int r = 0; r < 4; r++) begin
    settle_settings(random_settings(r == 3 ? MODE_DETECT : MODE_SUPPRESS, 30));
    spacing = r % 2 == 0 ? SPACE_RANDOM : SPACE_SPARSE;
    random_chirps(int'(rnd_range(3, 6)), 1, 400, 20);
    run_traffic(0);
    wait_drained();
  end
  check_regs();
endtask

// ============================================================================
// Short chirps and edge bursts
// ============================================================================

// Chirps of 1 to 40 vectors right after a long chirp and after an idle
// output, and chirps shorter than DELAY
task automatic test_short_chirps();
  settings_s s;
  s       = random_settings(MODE_SUPPRESS, 30);
  s.pre   = 63;
  s.taper = 32;
  s.init  = 32'h3FFFF;
  s.carry = 1;
  s.shift = rnd_range(3, 6);
  settle_settings(s);
  for (int len = 1; len <= 40; len++) begin
    spacing = len % 3 == 0 ? SPACE_RANDOM : SPACE_DENSE;
    add_chirp(int'(rnd_range(200, 400)), random_chirp_gap(50), rnd_chance(50) ? BURST_NONE : random_bursts());
    add_chirp(len, 1, rnd_chance(50) ? BURST_NONE : random_bursts());
    if (len % 4 == 0) begin
      wait_drained();
      idle_cycles(int'(rnd_range(1, 40)));
      add_chirp(41 - len, rnd_range(1, 3), random_bursts());
    end
  end
  wait_drained();
  spacing = SPACE_DENSE;
  for (int i = 0; i < 30; i++) add_chirp(int'(rnd_range(1, DELAY - 1)), 1, random_bursts());
  wait_drained();
  check_regs();
endtask

// Bursts at a chirp's first and last vectors with PRE 63 and TAPER 32
task automatic test_edge_bursts();
  settings_s s;
  burst_e    where[3];
  where = '{BURST_FIRST, BURST_LAST, BURST_EDGES};

  // the review case: an idle output, then 40 vectors with a burst at the end
  s       = default_settings(MODE_SUPPRESS);
  s.joint = 0;
  s.pre   = 30;
  s.taper = 32;
  s.clip  = 16000;
  settle_settings(s);
  wait_drained();
  idle_cycles(20);
  add_chirp(40, 1, BURST_LAST);
  stream_q[$].data[SMP_W-1:0] = 16'h8000;
  wait_drained();

  for (int r = 0; r < 3; r++) begin
    s       = random_settings(MODE_SUPPRESS, 30);
    s.pre   = 63;
    s.taper = 32;
    s.post  = r == 2 ? 255 : rnd_range(0, 8);
    s.mult  = rnd_range(8, 40);
    settle_settings(s);
    spacing = r == 1 ? SPACE_RANDOM : SPACE_DENSE;
    for (int i = 0; i < 16; i++) begin
      int len;
      len = i < 8 ? int'(rnd_range(1, 40)) : int'(rnd_range(41, 300));
      if (rnd_chance(30)) begin
        wait_drained();
        idle_cycles(int'(rnd_range(1, 20)));
      end
      add_chirp(len, random_chirp_gap(60), where[rnd() % 3]);
    end
    wait_drained();
  end
  check_regs();
endtask

// ============================================================================
// Tags
// ============================================================================

// A missing last followed by a first after 0 to 200 idle cycles, strays,
// a last tag on a stray and one-vector chirps
task automatic test_tag_errors();
  settle_settings(random_settings(MODE_SUPPRESS, 20));

  // the review case: 50 vectors without a last tag, the next first 20 cycles on
  add_chirp(50, 1, BURST_LAST, 1'b0);
  add_chirp(30, 21, BURST_NONE);
  wait_drained();
  for (int i = 0; i < 24; i++) begin
    int unsigned idle;
    idle    = i < 4 ? i : rnd_range(0, 200);
    spacing = i % 2 == 0 ? SPACE_DENSE : SPACE_RANDOM;
    case (rnd() % 5)
      0: add_chirp(int'(rnd_range(1, 50)), 1, random_bursts(), 1'b0);
      1: add_chirp(int'(rnd_range(100, 300)), 1, random_bursts(), 1'b0);
      2: add_chirp(int'(rnd_range(1, 300)), 1, BURST_LAST, 1'b0);
      3: add_chirp(1, 1, BURST_NONE);
      default: begin
        add_chirp(int'(rnd_range(1, 200)), 1, random_bursts());
        add_strays(int'(rnd_range(1, 5)), rnd_range(1, 4), 1'b1);
      end
    endcase
    add_chirp(int'(rnd_range(1, 150)), idle + 1, random_bursts(), rnd_chance(70));
    if (rnd_chance(20)) run_traffic(0);
  end
  add_chirp(20, 1, BURST_NONE);
  wait_drained();
  check_regs();

  // an unclosed chirp is held until the next first
  add_chirp(40, 1, BURST_MID, 1'b0);
  wait_stream();
  idle_cycles(300);
  check_quiet();
  add_strays(3, 2);
  add_chirp(10, 50, BURST_NONE);
  wait_drained();
  check_regs();
  check_quiet();
endtask

// ============================================================================
// Settings changes
// ============================================================================

// APPLY commits as fast as the register file takes them, next to short and
// long chirps, with settings writes refused while PENDING
task automatic run_apply(input spacing_e space);
  spacing = space;
  for (int r = 0; r < 3; r++) begin
    for (int i = 0; i < 40; i++)
      add_chirp(int'(rnd_range(1, r == 1 ? 900 : 60)), random_chirp_gap(70), random_bursts());
    traffic_stop = 1'b0;
    fork
      begin
        while (stream_q.size() != 0) idle_cycles(1);
        traffic_stop = 1'b1;
      end
      begin
        while (!traffic_stop) begin
          settings_s s;
          s = random_settings(rnd() % 3, 30);
          if (rnd_chance(50)) write_settings(s);
          else wr(REG_MODE + 4 * (rnd() % 10), rnd());
          wr(REG_APPLY, 1);
          if (rnd_chance(40)) check_reg(REG_STATUS);
          if (rnd_chance(20)) idle_cycles(int'(rnd_range(1, 200)));
        end
      end
    join
    wait_drained();
  end
  add_chirp(200, 1, BURST_MID);
  add_chirp(10, 1, BURST_MID);
  wait_drained();
  check_regs();
endtask

// A change during a chirp of 1,000 vectors, then chirps of 5 vectors back to
// back and a second change during the first of them, at one vector a cycle
// and at one in two cycles. The second change must land on the same chirp.
task automatic test_apply_spacing();
  int        landed[2];
  settings_s s;
  for (int k = 0; k < 2; k++) begin
    int base;
    settle_settings(random_settings(MODE_SUPPRESS, 20));
    wait_drained();
    spacing = k == 0 ? SPACE_DENSE : SPACE_HALF;
    base    = chirp_id + 1;
    add_chirp(1000, k + 1, BURST_MID);
    for (int i = 0; i < 60; i++) add_chirp(5, k + 1, random_bursts());
    while (chirp_id < base || chirp_pos < 300) idle_cycles(1);
    write_settings(random_settings(MODE_DETECT, 20));
    wr(REG_APPLY, 1);
    while (chirp_id < base + 1) idle_cycles(1);
    wait_not_pending();
    s = random_settings(MODE_SUPPRESS, 20);
    wr(REG_MODE, s.mode);
    wr(REG_MASK, s.pre | (s.post << 8) | (s.taper << 16));
    wr(REG_APPLY, 1);
    wait_drained();
    landed[k] = change_chirp - base;
    note($sformatf("second change lands on chirp %0d after the long chirp", landed[k]));
  end
  if (landed[0] != landed[1])
    fail($sformatf("the second change lands on chirp %0d at one vector a cycle and %0d at one in two",
                   landed[0], landed[1]));
endtask

task automatic test_apply_dense();
  run_apply(SPACE_DENSE);
endtask

task automatic test_apply_random();
  run_apply(SPACE_RANDOM);
endtask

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
// Votes and channels
// ============================================================================

// VOTES of zero and above the enabled count, and no channel enabled
task automatic test_votes();
  settings_s s;
  for (int r = 0; r < 6; r++) begin
    s       = random_settings(MODE_SUPPRESS, 20);
    s.joint = 1;
    s.mult  = rnd_range(4, 24);
    case (r)
      0: s.votes = 0;
      1: s.votes = rnd_range(NUM_RX + 1, 7);
      2: s.ch_en = 0;
      3: begin
        s.ch_en = rnd_range(1, CH_ALL - 1);
        s.votes = $countones(s.ch_en) + 1;
      end
      4: begin
        s.votes = 1;
        s.ch_en = 1 << (rnd() % NUM_RX);
      end
      default: begin
        s.ch_en = 0;
        s.joint = 0;
      end
    endcase
    if (r >= 2) s.clip = rnd_range(100, 2000);
    settle_settings(s);
    spacing = SPACE_RANDOM;
    random_chirps(4, 20, 400, 40);
    wait_drained();
    check_quiet();
  end
  check_regs();
endtask

// ============================================================================
// Levels
// ============================================================================

// LEVEL at idle across LEVEL_CARRY, LEVEL_SHIFT, BYPASS chirps in between
// and channel subsets
task automatic test_levels();
  settings_s s;
  for (int r = 0; r < 8; r++) begin
    s       = random_settings(r % 3 == 2 ? MODE_BYPASS : MODE_DETECT, 40);
    s.carry = r % 2;
    s.shift = r < 4 ? 3 : rnd_range(3, 10);
    if (rnd_chance(50)) s.init = rnd_range(0, 300);
    settle_settings(s);
    spacing = SPACE_RANDOM;
    for (int i = 0; i < 4; i++) begin
      add_chirp(int'(rnd_range(1, 300)), 30, random_bursts());
      wait_drained();
      check_quiet();
    end
  end
  check_regs();
endtask

// A level far below the signal, from a low LEVEL_INIT or a step up of the
// signal between chirps with LEVEL_CARRY set, taken back to the largest level
// after STARVE seen vectors without a clean one
task automatic test_starve();
  settings_s s;
  for (int r = 0; r < 4; r++) begin
    s       = random_settings(r % 2 == 0 ? MODE_DETECT : MODE_SUPPRESS, 20);
    s.carry = r != 3;
    s.init  = r < 2 ? rnd_range(0, 20) : 32'h3FFFF;
    s.post  = rnd_range(0, 20);
    s.clip  = 0;
    settle_settings(s);
    spacing = r % 2 == 0 ? SPACE_DENSE : SPACE_RANDOM;
    for (int i = 0; i < 5; i++) begin
      if (r == 2 && i == 2)
        for (int c = 0; c < MAX_RX; c++) scene_sigma[c] = scene_sigma[c] * 20 + 200;
      add_chirp(int'(rnd_range(r == 3 ? 1100 : 200, 1500)), random_chirp_gap(50), random_bursts());
      wait_drained();
      check_quiet();
    end
  end
  check_regs();
endtask

// ============================================================================
// Saturation
// ============================================================================

// A chirp of more than 65,535 vectors, masked on every other vector by the
// clip test, saturates MASKED and BURSTS
task automatic test_saturation();
  settings_s s;
  int        sample[MAX_RX];
  s         = default_settings(MODE_SUPPRESS);
  s.joint   = 0;
  s.pre     = 0;
  s.post    = 0;
  s.clip    = 30000;
  s.mult    = 255;
  s.heavy   = rnd_chance(50) ? 65534 : 1000;
  settle_settings(s);
  for (int i = 0; i < 132_000; i++) begin
    for (int c = 0; c < MAX_RX; c++) sample[c] = rnd_signed(200);
    if (i % 2 == 1) sample[rnd() % NUM_RX] = rnd_chance(50) ? 32000 : -32768;
    push_vector(1, i == 0, i == 131_999, sample);
    if (i % 4096 == 0) idle_cycles(1);
  end
  while (stream_q.size() > 1000) idle_cycles(100);
  wait_drained();
  check_regs();
  add_chirp(50, 1, BURST_MID);
  wait_drained();
  check_regs();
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
// Random
// ============================================================================

task automatic test_random();
  for (int r = 0; r < 8; r++) begin
    settle_settings(random_settings(rnd() % 3, 30));
    case (rnd() % 3)
      0:       spacing = SPACE_DENSE;
      1:       spacing = SPACE_RANDOM;
      default: spacing = SPACE_SPARSE;
    endcase
    random_chirps(int'(rnd_range(2, 6)), 1, 500, 50);
    if (rnd_chance(30)) add_strays(int'(rnd_range(1, 3)), 5);
    if (rnd_chance(30)) add_chirp(int'(rnd_range(1, 100)), 3, random_bursts(), 1'b0);
    if (rnd_chance(30)) add_white_chirp(int'(rnd_range(1, 200)), 2, 32767);
    fork
      run_traffic(1);
      begin
        if (rnd_chance(30)) begin
          idle_cycles(int'(rnd_range(1, 400)));
          wr(REG_MODE + 4 * (rnd() % 10), rnd());
          wr(REG_APPLY, 1);
        end
      end
    join
    wait_drained();
    if (rnd_chance(15)) do_reset(int'(rnd_range(1, 4)));
  end
  add_chirp(30, 1, BURST_NONE);
  wait_drained();
  check_regs();
  check_quiet();
endtask

// ============================================================================
// Dispatch
// ============================================================================

task automatic run_test(input string name);
  case (name)
    "smoke":         test_smoke();
    "regs":          test_regs();
    "apb_errors":    test_apb_errors();
    "mode_bypass":   test_mode_bypass();
    "mode_detect":   test_mode_detect();
    "mode_suppress": test_mode_suppress();
    "limits":        test_limits();
    "dense":         test_dense();
    "sparse":        test_sparse();
    "short_chirps":  test_short_chirps();
    "edge_bursts":   test_edge_bursts();
    "tag_errors":    test_tag_errors();
    "apply_dense":   test_apply_dense();
    "apply_random":  test_apply_random();
    "apply_spacing": test_apply_spacing();
    "pending":       test_pending();
    "status":        test_status();
    "votes":         test_votes();
    "levels":        test_levels();
    "starve":        test_starve();
    "saturation":    test_saturation();
    "irq":           test_irq();
    "reset_mid":     test_reset_mid();
    "random":        test_random();
    default: begin
      fail($sformatf("unknown test %s", name));
      finish_test();
    end
  endcase
endtask
