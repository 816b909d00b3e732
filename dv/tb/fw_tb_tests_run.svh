// ============================================================================
// fw_tb_tests_run.svh : run state, swap and command timing tests
// ============================================================================

`ifdef FW_TB_GROUP_RUN

// ============================================================================
// Constants
// ============================================================================

localparam int unsigned STATUS_RUN_ACTIVE    = 32'h01;
localparam int unsigned STATUS_FRAME_PENDING = 32'h02;
localparam int unsigned STATUS_STOP_PENDING  = 32'h08;
localparam int unsigned STATUS_SWAP_PENDING  = 32'h20;
localparam int unsigned STATUS_RUN_FRAME     = 32'h07;
localparam int unsigned CSYNC_SINGLE         = 32'h1100;
localparam int unsigned CSYNC_MASTER         = 32'h1001;
localparam int unsigned CSYNC_MASTER_LAST    = 32'h1101;
localparam int unsigned CTRL_START_BIT       = 1 << CTRL_START;
localparam int unsigned CTRL_STOP_BIT        = 1 << CTRL_STOP;
localparam int unsigned CTRL_ABORT_BIT       = 1 << CTRL_ABORT;
localparam int unsigned RUN_IDLE             = 12;
localparam int unsigned RUN_STEPS            = 16;
localparam int unsigned RUN_LAG              = 7;
localparam int unsigned CHIRP_CYCLES         = 4 * (RUN_IDLE + RUN_STEPS);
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

function automatic longint frame_cycles(input int unsigned chirps);
  return longint'(chirps) * CHIRP_CYCLES + RUN_LAG;
endfunction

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

// Period whose request comes about gap cycles after the frame end
function automatic int unsigned period_after_end(input int unsigned chirps,
                                                 input int unsigned latency,
                                                 input int unsigned gap);
  return 32'((frame_cycles(chirps) + 32 + latency + gap + 3) / 4);
endfunction

// Checked against the model by rd, and here against the plan
task automatic expect_status(input int unsigned bits, input int unsigned value,
                             input string what);
  int unsigned data;
  rd(REG_STATUS, data);
  if ((data & bits) != value) begin
    fail($sformatf("%s: STATUS 0x%03x, expected 0x%03x under 0x%03x", what, data, value, bits));
  end
endtask

task automatic expect_status_at(input longint first, input int unsigned bits,
                                input int unsigned value, input string what);
  int unsigned data;
  read_at(REG_STATUS, first, data);
  if ((data & bits) != value) begin
    fail($sformatf(
         "%s: STATUS 0x%03x in cycle %0d, expected 0x%03x under 0x%03x",
         what,
         data,
         first,
         value,
         bits
         ));
  end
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

// Between frames, once the model has ended count frames of the run
task automatic wait_frames_ended(input longint count);
  longint start;
  start = cyc;
  while (fw_model_info(INFO_FRAMES_DONE) < count || fw_model_info(INFO_FRAME_BUSY)) begin
    idle_cycles(1);
    if (cyc - start > 200_000) begin
      fail($sformatf("frame %0d of the run did not end in the model", count));
      finish_test();
    end
  end
endtask

// Pin high three cycles ahead of the request
task automatic trigger_request_at(input longint request);
  wait_until_cycle(request - 5);
  trigger_pulse(2);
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
  if (pwr_rise_at[DOM_PLL] != ft0 - wake - PWR_RISE_LEAD) begin
    fail($sformatf(
         "PLL request rose in cycle %0d, expected %0d with WAKE_LAT %0d",
         pwr_rise_at[DOM_PLL],
         ft0 - wake - PWR_RISE_LEAD,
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
// start_stop_idle
// ============================================================================

// STATUS from the fourth cycle after the command to shortly before FE
task automatic watch_stopping_frame(input longint command, input int unsigned value,
                                    input string what);
  longint frame_end;
  int     reads;
  reads     = 0;
  frame_end = fw_model_info(INFO_FRAME_END);
  wait_until_cycle(command + 2);
  while (cyc + 12 < frame_end) begin
    expect_status(STATUS_RUN_ACTIVE | STATUS_STOP_PENDING, value, what);
    reads++;
    idle_cycles(rnd_range(0, 40));
  end
  if (reads == 0) fail($sformatf("%s: no STATUS read while the frame ran", what));
endtask

task automatic start_stop_on_idle(input int unsigned period);
  longint      command;
  longint      frames_before;
  int unsigned latency;

  latency = rnd_range(90, 160);
  note($sformatf("START and STOP in one write after a run of two frames, FRAME_PERIOD %0d",
                 period));
  run_config(latency, 2, period, CSYNC_SINGLE, 3);
  commit_wait();

  // a run of two frames
  start_sw();
  if (period == 0) begin
    wait_frame_done();
    start_sw();
  end
  wait_run_done();
  expect_register(REG_FRAME_STATUS, 32'hFFFF_FFFF, 2, "after a run of two frames");
  wr(REG_IRQ_EN, 1 << IRQ_RUN_END);
  clear_irq(IRQ_ALL);

  // START and STOP, and a frame outside any run
  frames_before = frames_seen;
  wr(REG_CTRL, CTRL_START_BIT | CTRL_STOP_BIT);
  command = cyc + 2;
  note($sformatf("command cycle %0d", command));
  wait_pending();
  watch_stopping_frame(command, 0, "frame outside a run");
  wait_frame_done();
  idle_cycles(period == 0 ? 64 : 8 * period);
  expect_frames(frames_before, 1, "START and STOP on an idle block");
  expect_frame_start(command + 32 + latency, "START and STOP on an idle block");
  expect_register(REG_FRAME_STATUS, 32'hFFFF_FFFF, 2, "after the frame outside a run");
  expect_register(REG_IRQ_RAW, (1 << IRQ_RUN_END) | (1 << IRQ_FRAME_END), 1 << IRQ_FRAME_END,
                  "after the frame outside a run");
  expect_status(STATUS_RUN_ACTIVE | STATUS_STOP_PENDING, 0, "after the frame outside a run");
  check_counters();

  note("a START after it begins a run of its own");
  clear_irq(IRQ_ALL);
  start_sw();
  if (period == 0) begin
    wait_frame_done();
    start_sw();
  end
  wait_run_done();
  expect_register(REG_FRAME_STATUS, 32'hFFFF_FFFF, 2, "after the next run");
  check_counters();
  wr(REG_IRQ_EN, 0);
  clear_irq(IRQ_ALL);
endtask

task automatic start_stop_in_run(input int unsigned period);
  longint      command;
  longint      frames_before;
  longint      request;
  int unsigned latency;

  latency = rnd_range(90, 160);
  note($sformatf("START and STOP in one write between the frames of a run, FRAME_PERIOD %0d",
                 period));
  run_config(latency, period == 0 ? 3 : 0, period, CSYNC_SINGLE, 3);
  commit_wait();
  wr(REG_IRQ_EN, 1 << IRQ_RUN_END);
  clear_irq(IRQ_ALL);

  // first frame of the run
  start_sw();
  wait_pending();
  wait_frames_ended(1);
  expect_status(STATUS_RUN_ACTIVE, STATUS_RUN_ACTIVE, "between the frames of a run");

  // START and STOP clear of the period timer's next request
  request = fw_model_info(INFO_NEXT_PERIOD);
  if (period != 0 && request - cyc < 40) begin
    fail($sformatf("period request in cycle %0d leaves no room for the command", request));
    return;
  end
  frames_before = frames_seen;
  wr(REG_CTRL, CTRL_START_BIT | CTRL_STOP_BIT);
  command = cyc + 2;
  note($sformatf("command cycle %0d", command));
  wait_pending();
  watch_stopping_frame(command, STATUS_RUN_ACTIVE | STATUS_STOP_PENDING, "last frame of the run");
  wait_frame_done();
  idle_cycles(period == 0 ? 64 : 8 * period);
  expect_frames(frames_before, 1, "START and STOP in a run");
  expect_frame_start(command + 32 + latency, "START and STOP in a run");
  expect_register(REG_FRAME_STATUS, 32'hFFFF_FFFF, 2, "after the run");
  expect_register(REG_IRQ_RAW, 1 << IRQ_RUN_END, 1 << IRQ_RUN_END, "after the run");
  expect_status(STATUS_RUN_ACTIVE | STATUS_STOP_PENDING, 0, "after the run");
  check_counters();
  wr(REG_IRQ_EN, 0);
  clear_irq(IRQ_ALL);
endtask

task automatic test_start_stop_idle();
  int unsigned period;
  period = period_after_end(3, 160, 120);
  start_stop_on_idle(0);
  start_stop_in_run(0);
  start_stop_on_idle(period);
  start_stop_in_run(period);
  start_stop_on_idle(0);
endtask

// ============================================================================
// count_lowered
// ============================================================================

// A swap sets FRAME_COUNT to lowered once ended frames of a run of count
// have ended. With in_frame the COMMIT is made during frame ended, and the
// swap waits for the cycle after its end.
task automatic lower_count(input int unsigned count, input int unsigned ended,
                           input int unsigned lowered, input int unsigned period,
                           input bit in_frame);
  longint      done;
  longint      swap;
  longint      rises;
  longint      frames_before;
  longint      next_request;
  int unsigned latency;
  bit          ends;

  latency = rnd_range(90, 140);
  ends    = lowered <= ended;
  note($sformatf(
       "FRAME_COUNT %0d lowered to %0d after %0d frames, FRAME_PERIOD %0d%s",
       count,
       lowered,
       ended,
       period,
       in_frame ? ", COMMIT during the frame" : ""
       ));
  run_config(latency, count, period, CSYNC_SINGLE, 3);
  commit_wait();
  wr(REG_FRAME_COUNT, lowered);
  wr(REG_IRQ_EN, 1 << IRQ_RUN_END);
  clear_irq(IRQ_ALL);

  // frames before the swap
  start_sw();
  wait_pending();
  for (int unsigned frame = 1; frame < ended; frame++) begin
    wait_frames_ended(frame);
    if (period == 0) begin
      start_sw();
      wait_pending();
    end
  end
  if (in_frame) begin
    while (fw_model_info(INFO_FRAMES_DONE) != ended - 1 || !fw_model_info(INFO_FRAME_BUSY) ||
           cyc < frame_ft0()) begin
      idle_cycles(1);
    end
    swap = fw_model_info(INFO_FRAME_END) + 1;
    done = cyc + 6;
    if (done + SWAP_DELAY >= swap) begin
      fail("the verdict comes after the frame end");
      return;
    end
  end else begin
    wait_frames_ended(ended);
    done = cyc + 6;
    swap = done + SWAP_DELAY;
  end
  next_request = fw_model_info(INFO_NEXT_PERIOD);
  if (period != 0 && next_request >= 0 && next_request <= swap + 4) begin
    fail($sformatf("period request in cycle %0d too close to the swap in %0d", next_request, swap));
    return;
  end

  // swap and the cycle after it
  frames_before = frames_seen;
  rises         = irq_rises;
  note($sformatf("COMMIT ends in %0d, swap in %0d", done, swap));
  write_done_at(REG_COMMIT, 1, done);
  expect_status_at(swap - 3, STATUS_RUN_ACTIVE, STATUS_RUN_ACTIVE, "before the swap");
  if (ends) begin
    expect_status_at(swap + 1, STATUS_RUN_ACTIVE, 0, "in the cycle after the swap");
    idle_cycles(4);
    if (irq_rises != rises + 1 || irq_rise_at < swap + 1 || irq_rise_at > swap + 2) begin
      fail($sformatf(
           "RUN_END: %0d o_irq rises, last in cycle %0d, expected one in %0d or %0d",
           irq_rises - rises,
           irq_rise_at,
           swap + 1,
           swap + 2
           ));
    end
  end else begin
    expect_status_at(swap + 1, STATUS_RUN_ACTIVE, STATUS_RUN_ACTIVE, "in the cycle after the swap");
    for (int unsigned frame = ended + 1; frame <= lowered; frame++) begin
      if (period == 0) begin
        start_sw();
        wait_pending();
      end
      wait_frames_ended(frame);
    end
  end

  // no frame of the period timer after the run
  wait_run_done();
  idle_cycles(period == 0 ? 64 : 12 * period);
  expect_frames(frames_before, ends ? 0 : lowered - ended, "frames after the swap");
  expect_register(REG_FRAME_STATUS, 32'hFFFF_FFFF, ends ? ended : lowered, "after the run");
  expect_register(REG_IRQ_RAW, 1 << IRQ_RUN_END, 1 << IRQ_RUN_END, "after the run");
  expect_status(STATUS_RUN_FRAME, 0, "after the run");
  check_counters();

  note("a START after it begins a new run");
  clear_irq(IRQ_ALL);
  frames_before = frames_seen;
  start_sw();
  wait_pending();
  for (int unsigned frame = 1; period == 0 && frame < lowered; frame++) begin
    wait_frames_ended(frame);
    start_sw();
    wait_pending();
  end
  wait_run_done();
  if (period != 0) idle_cycles(12 * period);
  check_counters();
  if (frames_seen - frames_before != lowered) begin
    fail($sformatf("new run of %0d frames played %0d", lowered, frames_seen - frames_before));
  end
  wr(REG_IRQ_EN, 0);
  clear_irq(IRQ_ALL);
endtask

task automatic test_count_lowered();
  int unsigned period;
  period = period_after_end(3, 140, 160);
  lower_count(2, 1, 1, 0, 1'b0);
  lower_count(4, 1, 2, 0, 1'b0);
  lower_count(3, 2, 1, 0, 1'b0);
  lower_count(5, 2, 2, period, 1'b0);
  lower_count(5, 1, 3, period, 1'b0);
  lower_count(4, 2, 2, period, 1'b1);
  lower_count(4, 3, 1, period, 1'b1);
endtask

// ============================================================================
// stop_before_period
// ============================================================================

// STOP or ABORT in a run without end, with command cycle x near the period
// timer's request r. A request in x belongs to the run that ends, so only
// STOP with x >= r plays a frame after the command.
task automatic command_against_period(input int unsigned command, input int offset,
                                      input int unsigned period);
  longint request;
  longint frames_before;
  longint expected;

  note($sformatf(
       "%s with command cycle %0d cycles after the period request",
       command == CTRL_STOP_BIT ? "STOP" : "ABORT",
       offset
       ));
  start_sw();
  wait_pending();
  wait_frames_ended(1 + rnd_range(0, 1));
  request = fw_model_info(INFO_NEXT_PERIOD);
  if (request < 0 || request + offset - 1 - REG_WAIT - 2 <= cyc) begin
    fail($sformatf("period request in cycle %0d leaves no room for the command", request));
    return;
  end
  frames_before = frames_seen;
  note($sformatf("period request in %0d, command cycle %0d", request, request + offset));
  write_done_at(REG_CTRL, command, request + offset - 1);
  wait_run_done();
  idle_cycles(12 * period);
  expected = (command == CTRL_STOP_BIT && offset >= 0) ? 1 : 0;
  expect_frames(frames_before, expected, "frames after the command");
  expect_status(STATUS_RUN_FRAME, 0, "after the command");
  check_counters();
  clear_irq(IRQ_ALL);
endtask

task automatic test_stop_before_period();
  int unsigned latency;
  int unsigned period;
  latency = rnd_range(90, 200);
  period  = period_after_end(3, latency, rnd_range(40, 120));
  run_config(latency, 0, period, CSYNC_SINGLE, 3);
  commit_wait();
  for (int offset = -4; offset <= 3; offset++) begin
    command_against_period(CTRL_STOP_BIT, offset, period);
    command_against_period(CTRL_ABORT_BIT, offset, period);
  end
endtask

// ============================================================================
// abort_then_trigger
// ============================================================================

localparam int unsigned ABORT_PENDING = 0;
localparam int unsigned ABORT_RUNNING = 1;
localparam int unsigned ABORT_IDLE    = 2;

// ABORT with command cycle x finds a frame pending or running, or none, and
// a trigger request follows in x + lag. With commit a swap is pending at x,
// and the frame of a request in x + 1 still plays the old configuration.
task automatic abort_then_trigger(input int unsigned csync, input int unsigned found,
                                  input int unsigned command, input int lag, input bit commit);
  longint      start;
  longint      command_cycle;
  longint      frames_before;
  longint      ft0;
  int unsigned latency;
  int unsigned new_latency;
  int unsigned overruns;
  string       frame_state;

  latency     = rnd_range(150, 220);
  new_latency = latency + rnd_range(8, 40);
  case (found)
    ABORT_PENDING: frame_state = "a frame pending";
    ABORT_RUNNING: frame_state = "a frame running";
    default:       frame_state = "no frame";
  endcase
  note($sformatf(
       "CSYNC_CFG 0x%04x, %sABORT with %s, trigger request %0d cycles later%s",
       csync,
       (command & CTRL_START_BIT) ? "START and " : "",
       frame_state,
       lag,
       commit ? ", swap pending" : ""
       ));
  run_config(latency, 1, 0, csync, 4);
  commit_wait();

  // frame that ABORT finds, COMMIT whose swap waits
  if (commit) begin
    uniform_profiles(RUN_IDLE + 3, RUN_STEPS + 2, 32'hFFFF_FFFF);
    wr(REG_FS_LATENCY, new_latency);
  end
  if (found != ABORT_IDLE) begin
    start_sw();
    start = cyc + 2;
    wait_pending();
    if (commit) wr(REG_COMMIT, 1);
  end
  case (found)
    ABORT_PENDING: begin
      // A master's FS for start + 64 is on the wire until about start + 70
      command_cycle = start + rnd_range(csync == CSYNC_MASTER ? 80 : 8, 32 + latency - 2);
      if (commit) command_cycle = start + 32 + latency - 2;
    end
    ABORT_RUNNING: begin
      command_cycle = start + 32 + latency + rnd_range(0, frame_cycles(4) - 2);
    end
    default: command_cycle = cyc + 12;
  endcase

  // command and trigger
  frames_before = frames_seen;
  note($sformatf("command cycle %0d, trigger request in %0d", command_cycle, command_cycle + lag));
  fork
    trigger_request_at(command_cycle + lag);
    write_done_at(REG_CTRL, command, command_cycle - 1);
  join
  if (commit && lag == 1) begin
    idle_cycles(4);
    expect_status(STATUS_FRAME_PENDING | STATUS_SWAP_PENDING,
                  STATUS_FRAME_PENDING | STATUS_SWAP_PENDING, "swap pending behind the new frame");
  end

  // frame of the trigger, and the START dropped by a running frame
  wait_run_done();
  ft0      = command_cycle + lag + 32 + ((commit && lag >= 2) ? new_latency : latency);
  overruns = (found == ABORT_RUNNING && (command & CTRL_START_BIT) != 0) ? 1 : 0;
  expect_frames(frames_before, found == ABORT_RUNNING ? 2 : 1, "frames after the command");
  expect_frame_start(ft0, "frame of the trigger request");
  expect_register(REG_OVERRUN_COUNT, 32'hFFFF_FFFF, overruns, "dropped requests");
  check_counters();
  wr(REG_OVERRUN_COUNT, 0);

  // swap after the frame
  if (commit && lag == 1) begin
    wait_model_settled();
    frames_before = frames_seen;
    start_sw();
    start = cyc + 2;
    wait_run_done();
    expect_frames(frames_before, 1, "frame after the swap");
    expect_frame_start(start + 32 + new_latency, "frame after the swap");
  end
  wait_model_settled();
  clear_irq(IRQ_ALL);
endtask

// The swap that waits behind an ABORT takes place in x + 2, so the controls
// of a pending swap skip that cycle, which is the swap cycle of a request
// and belongs to swap_request_cycle.
//
// A master without LAST still sends the FS of a START given with ABORT, and
// the FS of a request a few cycles later would follow it on the wire before
// it ends. The specification gives no rule for that meeting, so the master
// of the START and ABORT case has LAST set.
task automatic test_abort_then_trigger();
  int unsigned csync;
  int          swap_lag;
  for (int role = 0; role < 2; role++) begin
    csync = role == 0 ? CSYNC_SINGLE : CSYNC_MASTER;
    for (int lag = 1; lag <= 3; lag++) begin
      swap_lag = lag == 1 ? 1 : lag + 1;
      abort_then_trigger(csync, ABORT_PENDING, CTRL_ABORT_BIT, lag, 1'b0);
      abort_then_trigger(csync, ABORT_RUNNING, CTRL_ABORT_BIT, lag, 1'b0);
      abort_then_trigger(role == 0 ? CSYNC_SINGLE : CSYNC_MASTER_LAST, ABORT_IDLE,
                         CTRL_START_BIT | CTRL_ABORT_BIT, lag, 1'b0);
      abort_then_trigger(csync, ABORT_RUNNING, CTRL_START_BIT | CTRL_ABORT_BIT, lag, 1'b0);
      abort_then_trigger(csync, ABORT_RUNNING, CTRL_ABORT_BIT, swap_lag, 1'b1);
      abort_then_trigger(csync, ABORT_PENDING, CTRL_ABORT_BIT, swap_lag, 1'b1);
    end
  end
endtask

// ============================================================================
// Dispatch
// ============================================================================

task automatic run_test_run(input string name, output bit found);
  found = 1'b1;
  case (name)
    "swap_request_cycle": test_swap_request_cycle();
    "start_stop_idle":    test_start_stop_idle();
    "count_lowered":      test_count_lowered();
    "stop_before_period": test_stop_before_period();
    "abort_then_trigger": test_abort_then_trigger();
    default:              found = 1'b0;
  endcase
endtask

`endif
