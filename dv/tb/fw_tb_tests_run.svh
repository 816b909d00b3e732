// ============================================================================
// fw_tb_tests_run.svh : run state, swap and command timing tests
// ============================================================================

`ifdef FW_TB_GROUP_RUN

// ============================================================================
// Constants
// ============================================================================

localparam int unsigned CSYNC_SINGLE         = 32'h1100;
localparam int unsigned CSYNC_MASTER         = 32'h1001;
localparam int unsigned CTRL_START_BIT       = 1 << CTRL_START;
localparam int unsigned RUN_IDLE             = 12;
localparam int unsigned RUN_STEPS            = 16;
localparam int          SWAP_DELAY           = NUM_PROFILES + 6;

// ============================================================================
// First frequency word monitor
// ============================================================================

// Sampled at the rising edge, where cyc still names the cycle that ends there
longint first_valid_from = -1;
longint first_valid_at = -1;

always @(posedge clk) begin
  if (rst_n && first_valid_from >= 0 && cyc >= first_valid_from && first_valid_at < 0 && fcw_valid)
    first_valid_at = cyc;
end

// ============================================================================
// Shared steps
// ============================================================================

// One sub-frame of chirps of one length
task automatic run_config(input int unsigned latency, input int unsigned count,
                          input int unsigned period, input int unsigned csync,
                          input int unsigned chirps);
  uniform_profiles(RUN_IDLE, RUN_STEPS, 32'hFFFF_FFFF);
  random_table(0, chirps);
  write_subframe(0, 0, chirps, 1, 1, 0);
  write_frame_cfg(1'b1, 1'b1, 0, count, period);
  wr(REG_FS_LATENCY, latency);
  wr(REG_CSYNC_CFG, csync);
endtask

task automatic expect_register(input int unsigned addr, input int unsigned bits,
                               input int unsigned value, input string what);
  int unsigned data;
  rd(addr, data);
  if ((data & bits) != value) begin
    fail($sformatf(
         "%s: register 0x%03x reads 0x%08x, expected 0x%08x under 0x%08x",
         what,
         addr,
         data,
         value,
         bits
         ));
  end
endtask

task automatic expect_frames(input longint seen_before, input longint count, input string what);
  if (frames_seen - seen_before != count) begin
    fail($sformatf("%s: %0d frames, expected %0d", what, frames_seen - seen_before, count));
  end
endtask

task automatic expect_frame_start(input longint cycle, input string what);
  if (fs_cycle != cycle) begin
    fail($sformatf("%s: o_fs_strobe in cycle %0d, expected %0d", what, fs_cycle, cycle));
  end
endtask

// ============================================================================
// swap_request_cycle
// ============================================================================

localparam int unsigned LATENCY_A  = 100;
localparam int unsigned LATENCY_B  = 300;
localparam int unsigned PLL_WAKE_B = 200;

// B's COMMIT ends in P, so its swap cycle is w = P + NUM_PROFILES + 6. A
// request in w or later plays B, one before w plays A and holds the swap.
task automatic swap_against_request(input int unsigned csync, input int offset);
  longint      done;
  longint      swap;
  longint      request;
  longint      ft0;
  longint      frames_before;
  int unsigned latency;
  int unsigned wake;

  note($sformatf("CSYNC_CFG 0x%04x, request %0d cycles after the swap cycle", csync, offset));

  // configuration A
  pwr_latency(DOM_PLL, 0, 0);
  run_config(LATENCY_A, 1, 0, csync, 4);
  commit_wait();

  // configuration B in the shadow copy
  uniform_profiles(RUN_IDLE + 2, RUN_STEPS + 4, 32'hFFFF_FFFF);
  random_table(0, 3);
  write_subframe(0, 0, 3, 1, 1, 0);
  wr(REG_FS_LATENCY, LATENCY_B);
  wr(REG_PWR_LAT_PLL, PLL_WAKE_B);

  // COMMIT, then START around the swap
  latency              = offset >= 0 ? LATENCY_B : LATENCY_A;
  wake                 = offset >= 0 ? PLL_WAKE_B : 0;
  frames_before        = frames_seen;
  pwr_rise_at[DOM_PLL] = -1;
  first_valid_at       = -1;
  done                 = cyc + 6;
  swap                 = done + SWAP_DELAY;
  request              = swap + offset;
  ft0                  = request + 32 + latency;
  first_valid_from     = request;
  note($sformatf("COMMIT ends in %0d, swap in %0d, request in %0d", done, swap, request));
  write_done_at(REG_COMMIT, 1, done);
  write_done_at(REG_CTRL, CTRL_START_BIT, request - 1);

  // The controller follows the WAKE_LAT of the configuration that plays, so
  // a late PLL request shows as a late event as well
  pwr_wake_lat[DOM_PLL] = wake;
  idle_cycles(2);
  if (frame_ft0() != ft0) begin
    fail($sformatf("the model starts the frame in cycle %0d, the plan in %0d", frame_ft0(), ft0));
  end

  // frame start, first word and PLL request
  wait_run_done();
  expect_frames(frames_before, 1, "request near the swap");
  expect_frame_start(ft0, $sformatf("FS_LATENCY %0d", latency));
  if (first_valid_at != ft0) begin
    fail($sformatf("first o_fcw_valid in cycle %0d, expected %0d", first_valid_at, ft0));
  end
  if (pwr_rise_at[DOM_PLL] != ft0 - wake - 3) begin
    fail($sformatf(
         "PLL request rose in cycle %0d, expected %0d with WAKE_LAT %0d",
         pwr_rise_at[DOM_PLL],
         ft0 - wake - 3,
         wake
         ));
  end
  first_valid_from = -1;
  wait_model_settled();
  check_counters();
endtask

task automatic test_swap_request_cycle();
  fw_model_pwr_enable(1, 1);
  foreach (pwr_wake_lat[d]) pwr_latency(d, 0, 0);
  for (int role = 0; role < 2; role++) begin
    for (int offset = -3; offset <= 3; offset++) begin
      swap_against_request(role == 0 ? CSYNC_SINGLE : CSYNC_MASTER, offset);
    end
  end
  expect_register(REG_LATE_COUNT, 32'hFFFF_FFFF, 0, "late events");
  pwr_report_early();
endtask

// ============================================================================
// Dispatch
// ============================================================================

task automatic run_test_run(input string name, output bit found);
  found = 1'b1;
  case (name)
    "swap_request_cycle": test_swap_request_cycle();
    default:              found = 1'b0;
  endcase
endtask

`endif
