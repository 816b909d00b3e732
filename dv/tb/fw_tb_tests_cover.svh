// ============================================================================
// fw_tb_tests_cover.svh : focused tests for coverage closure
// ============================================================================

`ifdef FW_TB_GROUP_COVER

// ============================================================================
// abort_pending
// ============================================================================

// The trigger pin rises in cycle k and requests in r = k + 3. An ABORT write
// whose setup cycle is k + lag - 1 ends with PREADY in r + lag - 1, so its
// command cycle is r + lag.
task automatic abort_against_trigger(input int lag);
  int unsigned rdata;
  bit          err;
  longint      setup;
  longint      frames_before;

  note($sformatf("ABORT with a lag of %0d cycles after a trigger request", lag));
  frames_before = frames_seen;
  setup = cyc + 8;
  fork
    begin
      wait_until_cycle(setup - 2);
      trigger_pulse(2);
    end
    begin
      wait_until_cycle(setup - 2 + lag);
      apb_xfer(1'b1, REG_CTRL, 1 << CTRL_ABORT, 4'hF, rdata, err, 1'b1);
    end
  join
  wait_run_done();
  check_counters();
  check_reg(REG_STATUS);

  // ABORT acts from the cycle after its command cycle, and a request in the
  // command cycle belongs to the run that it ends
  if (lag < 0 && frames_seen != frames_before + 1) begin
    fail($sformatf("ABORT %0d cycles before the request: no frame", -lag));
  end
  if (lag >= 0 && frames_seen != frames_before) begin
    fail($sformatf("ABORT %0d cycles after the request: the frame played", lag));
  end
endtask

task automatic abort_config();
  timing_s t;
  t = random_timing(8);
  write_timing(t);
  random_profiles(t, 24, 4, 0);
  random_table(0, 4);
  write_subframe(0, 0, 4, 1, 1, 0);
  write_frame_cfg(1'b0, 1'b1, 0, 1, 0);
  commit_wait();
  check_counters();
endtask

// ABORT while the frame is pending, and clear of the request on either side
task automatic test_abort_pending();
  abort_config();
  for (int round = 0; round < 2; round++) begin
    for (int lag = -4; lag <= 4; lag++) begin
      if (lag == -1 || lag == 0) continue;
      abort_against_trigger(lag);
      idle_cycles(rnd_range(1, 40));
    end
  end
  expect_activity(1);
endtask

// ABORT whose flush meets the request, and ABORT in the request cycle
task automatic test_abort_request_cycle();
  abort_config();
  abort_against_trigger(-1);
  idle_cycles(rnd_range(1, 40));
  abort_against_trigger(0);
endtask

// ============================================================================
// Dispatch
// ============================================================================

task automatic run_test_cover(input string name, output bit found);
  found = 1'b1;
  case (name)
    "abort_pending":       test_abort_pending();
    "abort_request_cycle": test_abort_request_cycle();
    default:               found = 1'b0;
  endcase
endtask

`endif
