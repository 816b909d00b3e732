// ============================================================================
// fw_rim_tb_tests_apply.svh : interference block APPLY and random tests
// ============================================================================

`ifdef FW_TB_GROUP_APPLY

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
    wr(REG_MASK, s.pre | (s.post << 8) | (s.taper << 16) | (s.gap << 24));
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

task automatic run_test_apply(input string name, output bit found);
  found = 1'b1;
  case (name)
    "apply_dense":    test_apply_dense();
    "apply_random":   test_apply_random();
    "apply_spacing":  test_apply_spacing();
    "random":         test_random();
    default:          found = 1'b0;
  endcase
endtask

`endif
