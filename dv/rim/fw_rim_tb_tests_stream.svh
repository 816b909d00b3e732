// ============================================================================
// fw_rim_tb_tests_stream.svh : interference block sample stream tests
// ============================================================================

`ifdef FW_TB_GROUP_STREAM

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
// Threshold floor
// ============================================================================

// Next sample of a walk whose first difference is step, toward the middle
// where both directions fit. A step that fits neither way first moves the
// walk to the rail, and that vector may hit.
function automatic int floor_walk(input int previous, input int step);
  bit down;
  down = previous >= 0;
  if (rnd_chance(25)) down = !down;
  if (down && previous - step >= -32768) return previous - step;
  if (previous + step <= 32767) return previous + step;
  if (previous - step >= -32768) return previous - step;
  return previous >= 0 ? -32768 : 32767;
endfunction

// First differences equal to THR_FLOOR on most vectors and one above it on
// some, with THR_MULT 0 so that the floor alone is the threshold
task automatic test_thr_floor_edge();
  int unsigned floors[10];
  settings_s   s;
  int          sample[MAX_RX];
  int          step;
  int          roll;
  floors = '{0, 1, rnd_range(2, 64), rnd_range(65, 4000), rnd_range(4001, 32766), 32767, 32768,
             rnd_range(32769, 65533), 65534, 65535};
  foreach (floors[r]) begin
    s           = random_settings(r % 2 == 0 ? MODE_DETECT : MODE_SUPPRESS, 20);
    s.order     = 1;
    s.mult      = 0;
    s.thr_floor = floors[r];
    s.clip      = 0;
    s.ch_en     = CH_ALL;
    s.joint     = r % 3 == 2;
    s.votes     = 1;
    if (r % 3 != 1) begin
      s.pre  = 0;
      s.post = 0;
    end
    settle_settings(s);

    spacing = r % 2 == 0 ? SPACE_DENSE : SPACE_RANDOM;
    for (int k = 0; k < 3; k++) begin
      int n;
      n = int'(rnd_range(60, 400));
      for (int c = 0; c < MAX_RX; c++) sample[c] = rnd_signed(32767);
      for (int i = 0; i < n; i++) begin
        for (int c = 0; c < MAX_RX; c++) begin
          roll = int'(rnd() % 100);
          if (roll < 60) step = floors[r];
          else if (roll < 72) step = floors[r] + 1;
          else if (roll < 82) step = floors[r] > 0 ? floors[r] - 1 : 0;
          else step = int'(rnd_range(0, floors[r]));
          sample[c] = floor_walk(sample[c], step);
        end
        push_vector(i == 0 ? random_chirp_gap(40) : vector_gap(), i == 0, i == n - 1, sample);
      end
    end
    wait_drained();
    check_quiet();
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
// Dispatch
// ============================================================================

task automatic run_test_stream(input string name, output bit found);
  found = 1'b1;
  case (name)
    "mode_bypass":    test_mode_bypass();
    "mode_detect":    test_mode_detect();
    "mode_suppress":  test_mode_suppress();
    "limits":         test_limits();
    "dense":          test_dense();
    "sparse":         test_sparse();
    "short_chirps":   test_short_chirps();
    "edge_bursts":    test_edge_bursts();
    "tag_errors":     test_tag_errors();
    "votes":          test_votes();
    "levels":         test_levels();
    "starve":         test_starve();
    "thr_floor_edge": test_thr_floor_edge();
    "saturation":     test_saturation();
    default:          found = 1'b0;
  endcase
endtask

`endif
