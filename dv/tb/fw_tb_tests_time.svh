// ============================================================================
// fw_tb_tests_time.svh : time base, timestamp and interrupt tests
// ============================================================================

// ============================================================================
// Model imports
// ============================================================================

import "DPI-C" function void fw_ts_enable(input int depth);
import "DPI-C" function void fw_model_event(
  input longint cycle,
  input int     index
);
import "DPI-C" function longint fw_ts_info(input int what);
import "DPI-C" function longint fw_ts_time(input longint cycle);

localparam int TS_INFO_LEVEL = 0;
localparam int TS_INFO_OVERFLOW = 1;
localparam int TS_INFO_PUSHES = 2;
localparam int TS_INFO_DROPS = 3;
localparam int TS_INFO_POPS = 4;
localparam int TS_INFO_ERRORS = 6;

localparam int unsigned TS_FRAME_EN = 32'h1;
localparam int unsigned TS_CHIRP_EN = 32'h2;
localparam int unsigned TS_ALIGN = 32'h4;
localparam int unsigned TS_OVERFLOW_BIT = 32'h100;
localparam int unsigned IRQ_ALL = 32'hFFF;
localparam int unsigned ROUND_CYCLES = 2176;
localparam int unsigned ROUND_END = 2112;
localparam int unsigned PWR_ERROR_SHIFT = 12;

// ============================================================================
// Pin monitors
// ============================================================================

// Sampled at the rising edge, where cyc still names the cycle that ends there
longint irq_rises = 0;
longint irq_falls = 0;
longint irq_rise_at = -1;
longint irq_fall_at = -1;
logic irq_before = 1'b0;
longint req_rise_at[NUM_DOMAINS] = '{default: -1};
logic [NUM_DOMAINS-1:0] req_before = '0;

always @(posedge clk) begin
  if (rst_n && cyc >= 0) begin
    if (irq && !irq_before) begin
      irq_rises++;
      irq_rise_at = cyc;
    end
    if (!irq && irq_before) begin
      irq_falls++;
      irq_fall_at = cyc;
    end
    for (int d = 0; d < NUM_DOMAINS; d++) if (pwr_req[d] && !req_before[d]) req_rise_at[d] = cyc;
    irq_before = irq;
    req_before = pwr_req;
  end else begin
    irq_before = 1'b0;
    req_before = '0;
  end
end

// ============================================================================
// Shared steps
// ============================================================================

// Starts a transfer whose first access cycle is the given one, so a write
// ends with PREADY two cycles later.
task automatic xfer_at(input bit write, input int unsigned addr, input int unsigned data,
                       input longint first, output int unsigned rdata);
  bit err;
  rdata = 0;
  if (cyc > first - 2) begin
    fail($sformatf("transfer to 0x%03x planned for cycle %0d, too late at %0d", addr, first, cyc));
    return;
  end
  wait_until_cycle(first - 2);
  apb_xfer(write, addr, data, 4'hF, rdata, err, 1'b1);
  if (cyc + 1 != first + REG_WAIT) fail($sformatf("transfer to 0x%03x ended off plan", addr));
endtask

task automatic read_at(input int unsigned addr, input longint first, output int unsigned data);
  xfer_at(1'b0, addr, 0, first, data);
endtask

task automatic write_done_at(input int unsigned addr, input int unsigned data, input longint done);
  int unsigned rdata;
  xfer_at(1'b1, addr, data, done - REG_WAIT, rdata);
endtask

function automatic longint frame_ft0();
  return fw_model_info(INFO_FRAME_FT0);
endfunction

// Returns once the model has accepted the request of the last START
task automatic wait_pending();
  longint start;
  start = cyc;
  while (!fw_model_info(
      INFO_FRAME_BUSY
  )) begin
    idle_cycles(1);
    if (cyc - start > 16) begin
      fail("frame request not accepted by the model");
      return;
    end
  end
endtask

task automatic wait_model_settled();
  while (!fw_model_info(INFO_CFG_SETTLED) || !fw_model_info(INFO_TABLE_SETTLED)) idle_cycles(1);
endtask

task automatic expect_irq_rise(input longint rises_before, input longint cycle, input string what,
                               input longint limit = 100_000);
  longint start;
  start = cyc;
  while (irq_rises == rises_before && cyc - start < limit) idle_cycles(1);
  if (irq_rises == rises_before) begin
    fail($sformatf("%s: o_irq did not rise", what));
  end else if (irq_rise_at != cycle) begin
    fail($sformatf("%s: o_irq rose in cycle %0d, expected %0d", what, irq_rise_at, cycle));
  end
endtask

task automatic expect_irq_level(input bit level, input string what);
  if (irq !== level) fail($sformatf("%s: o_irq %0b, expected %0b", what, irq, level));
endtask

// Clears every raw bit and checks that o_irq falls in the cycle after PREADY
task automatic clear_irq(input int unsigned bits);
  longint falls;
  longint done;

  // let a change from the previous access reach the monitor first
  idle_cycles(2);
  falls = irq_falls;
  wr(REG_IRQ_STATUS, bits);
  done = cyc + 1;
  idle_cycles(2);
  if (irq_falls != falls && irq_fall_at != done + 1) begin
    fail($sformatf("o_irq fell in cycle %0d, expected %0d after the clear", irq_fall_at, done + 1));
  end
endtask

// Every profile gets the same length, so chirp n starts 4 x (idle + steps) x n
// cycles into a sub-frame without burst idle.
task automatic uniform_profiles(input int unsigned idle, input int unsigned steps,
                                input int unsigned ret_slope);
  timing_s  t;
  profile_s x;
  t = '{tx_lead: 6, tx_lag: 5, rx_lead: 4, rx_lag: 7, adc_div: rnd_range(1, 3)};
  write_timing(t);
  for (int p = 0; p < NUM_PROFILES; p++) begin
    x           = random_profile(t, steps, 0, 1'b0);
    x.idle      = idle;
    x.steps     = steps;
    x.ret_slope = ret_slope;
    if (x.adc_count * t.adc_div + x.adc_start > 4 * steps) x.adc_count = 0;
    write_profile(p, x);
  end
endtask

task automatic write_time_load(input longint unsigned load);
  wr(REG_TIME_LOAD_LO, load[31:0]);
  wr(REG_TIME_LOAD_HI, load[63:32]);
endtask

task automatic ts_config(input int unsigned enables, input int unsigned level);
  wr(REG_TS_CFG, enables | ((level & 32'h1F) << 8));
endtask

// Reads the head entry and pops it; the model checks every word
task automatic pop_entry(output int unsigned info);
  int unsigned data;
  rd(REG_TS_TIME_LO, data);
  rd(REG_TS_TIME_HI, data);
  rd(REG_TS_INFO, info);
  wr(REG_TS_POP, rnd());
endtask

task automatic drain_fifo(output int count);
  int unsigned status;
  int unsigned info;
  count = 0;
  rd(REG_TS_STATUS, status);
  while ((status & 32'h1F) != 0) begin
    pop_entry(info);
    count++;
    rd(REG_TS_STATUS, status);
    if (count > 4 * TS_DEPTH) begin
      fail("timestamp FIFO does not drain");
      return;
    end
  end
endtask

task automatic expect_model_entries(input longint pushes, input longint drops);
  if (fw_ts_info(TS_INFO_PUSHES) != pushes || fw_ts_info(TS_INFO_DROPS) != drops) begin
    fail($sformatf(
         "model holds %0d pushes and %0d drops, the test plans %0d and %0d",
         fw_ts_info(
             TS_INFO_PUSHES
         ),
         fw_ts_info(
             TS_INFO_DROPS
         ),
         pushes,
         drops
         ));
  end
endtask

task automatic check_time_regs();
  check_reg(REG_TIME_LO);
  check_reg(REG_TIME_HI);
  check_reg(REG_TIME_FRAC);
endtask

task automatic check_ts_regs();
  check_reg(REG_TS_STATUS);
  check_reg(REG_TS_TIME_LO);
  check_reg(REG_TS_TIME_HI);
  check_reg(REG_TS_INFO);
endtask

`ifdef FW_TB_GROUP_TIME

// ============================================================================
// time_read
// ============================================================================

task automatic test_time_read();
  int unsigned     data;
  int unsigned     high;
  longint          first;
  longint          fs;
  longint          wrap_cycle;
  longint unsigned load;

  note("time after reset, and TIME_HI and TIME_FRAC before any TIME_LO read");
  check_reg(REG_TIME_HI);
  check_reg(REG_TIME_FRAC);
  first = cyc + 4;
  read_at(REG_TIME_LO, first, data);
  if (data != 32'(first)) fail($sformatf("TIME_LO 0x%08x in cycle %0d", data, first));
  check_reg(REG_TIME_HI);
  check_reg(REG_TIME_FRAC);

  note("TIME_HI and TIME_FRAC hold the values latched by TIME_LO");
  for (int i = 0; i < 6; i++) begin
    check_reg(REG_TIME_LO);
    idle_cycles(rnd_range(0, 40));
    check_reg(REG_TIME_HI);
    check_reg(REG_TS_STATUS);
    check_reg(REG_TIME_FRAC);
    check_reg(REG_TIME_HI);
  end

  uniform_profiles(16, 16, 32'hFFFF_FFFF);
  random_table(0, 4);
  write_subframe(0, 0, 4, 1, 1, 0);

  for (int round = 0; round < 3; round++) begin
    case (round)
      0: load = {32'(rnd()), 32'hFFFF_FFFF - 32'(rnd_range(60, 200))};
      1: load = 64'hFFFF_FFFF_FFFF_FFFF - 64'(rnd_range(60, 200));
      default: load = {32'h0000_0000, 32'hFFFF_FFFF - 32'(rnd_range(60, 200))};
    endcase
    note($sformatf("carry from the low to the high word, TIME_LOAD 0x%016x", load));
    write_time_load(load);
    ts_config(TS_ALIGN, 0);
    commit_wait();
    start_sw();
    wait_pending();
    fs    = frame_ft0();
    wrap_cycle = fs + longint'(33'h1_0000_0000 - 33'(load[31:0]));

    read_at(REG_TIME_LO, wrap_cycle - 5, data);
    read_at(REG_TIME_LO, wrap_cycle - 1, data);
    if (data != 32'hFFFF_FFFF) fail($sformatf("TIME_LO 0x%08x one cycle before the carry", data));
    rd(REG_TIME_HI, high);
    if (high != load[63:32]) fail($sformatf("TIME_HI 0x%08x latched before the carry", high));
    check_reg(REG_TIME_FRAC);

    read_at(REG_TIME_LO, wrap_cycle + 40, data);
    rd(REG_TIME_HI, high);
    if (high != 32'(load[63:32] + 1)) fail($sformatf("TIME_HI 0x%08x after the carry", high));

    first = wrap_cycle + 80 + rnd_range(0, 3);
    read_at(REG_TIME_LO, first - 4, data);
    read_at(REG_TIME_LO, first, data);
    check_reg(REG_TIME_HI);
    wait_frame_done();
  end

  note("the exact carry cycle");
  load = {32'(rnd()), 32'hFFFF_FFFF - 32'(rnd_range(80, 120))};
  write_time_load(load);
  commit_wait();
  start_sw();
  wait_pending();
  wrap_cycle = frame_ft0() + longint'(33'h1_0000_0000 - 33'(load[31:0]));
  read_at(REG_TIME_LO, wrap_cycle, data);
  rd(REG_TIME_HI, high);
  if (data != 0 || high != 32'(load[63:32] + 1)) begin
    fail($sformatf("time 0x%08x_%08x in the carry cycle", high, data));
  end
  wait_frame_done();
  check_time_regs();
endtask

// ============================================================================
// time_align
// ============================================================================

task automatic test_time_align();
  int unsigned     data;
  int unsigned     high;
  longint          fs;
  longint unsigned load;
  longint unsigned next_load;
  longint          aligned_at;
  int              count;

  uniform_profiles(12, 20, 32'hFFFF_FFFF);
  random_table(0, 3);
  write_subframe(0, 0, 3, 2, 1, 0);
  write_frame_cfg(1'b1, 1'b0, 0, 0, 0);
  load = {32'(rnd()), 32'(rnd())};
  write_time_load(load);
  ts_config(TS_ALIGN | TS_FRAME_EN, 0);
  commit_wait();

  note("the time equals TIME_LOAD in the strobe cycle of every frame");
  for (int f = 0; f < 4; f++) begin
    start_sw();
    wait_pending();
    fs = frame_ft0();
    case (f % 3)
      0: begin
        read_at(REG_TIME_LO, fs, data);
        rd(REG_TIME_HI, high);
        if ({high, data} != load) fail($sformatf("time 0x%08x_%08x at frame start", high, data));
      end
      1: read_at(REG_TIME_LO, fs - 1, data);
      default: begin
        read_at(REG_TIME_LO, fs + 1, data);
        if (data != 32'(load[31:0] + 1)) fail("time does not advance from TIME_LOAD");
      end
    endcase
    check_reg(REG_TIME_HI);
    check_reg(REG_TIME_FRAC);
    idle_cycles(rnd_range(50, 300));
    check_time_regs();
    wait_frame_done();
    check_time_regs();
    drain_fifo(count);
  end
  wr(REG_CTRL, 1 << CTRL_STOP);

  note("a TIME_LOAD committed in mid-frame takes effect at the next frame");
  next_load = {32'(rnd()), 32'(rnd())};
  start_sw();
  wait_pending();
  write_time_load(next_load);
  wr(REG_COMMIT, 1);
  fs = frame_ft0();
  read_at(REG_TIME_LO, fs, data);
  if (data != load[31:0]) fail("the pending commit changed the alignment of this frame");
  check_time_regs();
  wait_frame_done();
  wait_model_settled();
  check_reg(REG_STATUS);
  check_time_regs();
  start_sw();
  wait_pending();
  fs = frame_ft0();
  read_at(REG_TIME_LO, fs, data);
  rd(REG_TIME_HI, high);
  if ({high, data} != next_load) fail($sformatf("time 0x%08x_%08x after the commit", high, data));
  wait_frame_done();
  drain_fifo(count);

  note("TIME_ALIGN cleared: the time runs on through the frame start");
  ts_config(TS_FRAME_EN, 0);
  commit_wait();
  aligned_at = fs;
  start_sw();
  wait_pending();
  fs = frame_ft0();
  read_at(REG_TIME_LO, fs, data);
  if (data != 32'(next_load[31:0] + 32'(fs - aligned_at))) begin
    fail("time realigned with TIME_ALIGN clear");
  end
  wait_frame_done();
  drain_fifo(count);
  wr(REG_CTRL, 1 << CTRL_STOP);
  check_time_regs();
endtask

// ============================================================================
// ts_frames
// ============================================================================

// Pops entries while the frames run, so reads meet pushes in every phase
task automatic drain_while_busy(output int count, output int frame_entries,
                                output int chirp_order_errors);
  int unsigned status;
  int unsigned info;
  int          expected_chirp;
  count              = 0;
  frame_entries      = 0;
  chirp_order_errors = 0;
  expected_chirp     = 0;
  rd(REG_TS_STATUS, status);
  while (fw_model_info(
      INFO_FRAME_BUSY
  ) || fw_model_info(
      INFO_RUN_ACTIVE
  ) || (status & 32'h1F) != 0) begin
    if ((status & 32'h1F) != 0) begin
      pop_entry(info);
      count++;
      if (info[7:6] == 2'd0) begin
        frame_entries++;
        expected_chirp = 0;
        if (info[31:16] != 0) chirp_order_errors++;
      end else begin
        if (info[31:16] != 0 && int'(info[31:16]) != expected_chirp) chirp_order_errors++;
        expected_chirp = int'(info[31:16]) + 1;
      end
    end else begin
      idle_cycles(rnd_range(0, 12));
    end
    rd(REG_TS_STATUS, status);
  end
endtask

task automatic test_ts_frames();
  int unsigned enables;
  int unsigned status;
  int unsigned period;
  int          chirps;
  int          frames;
  int          count;
  int          frame_entries;
  int          order_errors;
  longint      pushes;
  int unsigned info;

  uniform_profiles(10, 18, 32'hFFFF_FFFF);
  random_table(0, 6);
  write_subframe(0, 0, 3, 2, 2, 5);
  write_subframe(1, 3, 2, 1, 1, 0);
  chirps = 3 * 2 * 2 + 2;
  frames = 3;
  period = (chirps * 4 * 28 + 4 * 5 * 2 + 32 + 128 + 64) / 4;
  write_frame_cfg(1'b1, 1'b0, 1, frames, period);
  pushes = 0;

  for (int mode = 1; mode <= 3; mode++) begin
    enables = (mode == 1) ? TS_FRAME_EN : (mode == 2) ? TS_CHIRP_EN : TS_FRAME_EN | TS_CHIRP_EN;
    note($sformatf("TS_CFG enables 0x%0x, %0d frames of %0d chirps", enables, frames, chirps));
    ts_config(enables | (rnd() % 2 ? TS_ALIGN : 0), 0);
    write_time_load({32'(rnd()), 32'(rnd())});
    commit_wait();
    start_sw();
    wait_pending();
    read_at(REG_TS_STATUS, frame_ft0() + 1, status);
    drain_while_busy(count, frame_entries, order_errors);
    pushes += frames * (((enables & TS_FRAME_EN) != 0 ? 1 : 0) +
                        ((enables & TS_CHIRP_EN) != 0 ? chirps : 0));
    if (count != frames * (((enables & TS_FRAME_EN) != 0 ? 1 : 0) +
                           ((enables & TS_CHIRP_EN) != 0 ? chirps : 0))) begin
      fail($sformatf("%0d timestamps popped in mode %0d", count, mode));
    end
    if ((enables & TS_FRAME_EN) != 0 && frame_entries != frames) begin
      fail($sformatf("%0d frame-start entries for %0d frames", frame_entries, frames));
    end
    if (order_errors != 0) fail($sformatf("%0d entries out of chirp order", order_errors));
    expect_model_entries(pushes, 0);
    check_ts_regs();
    check_counters();
  end

  note("frame numbers wrap at 256");
  uniform_profiles(16, 16, 32'hFFFF_FFFF);
  write_subframe(0, 0, 1, 1, 1, 0);
  write_frame_cfg(1'b1, 1'b0, 0, 258, (128 + 12 + 32 + 128 + 40) / 4);
  ts_config(TS_FRAME_EN, 0);
  commit_wait();
  start_sw();
  for (int f = 0; f < 258; f++) begin
    while (fw_ts_info(TS_INFO_PUSHES) == pushes + f) idle_cycles(1);
    pop_entry(info);
    if (int'(info[15:8]) != f % 256) fail($sformatf("frame %0d stamped as %0d", f, info[15:8]));
  end
  wait_run_done();
  check_ts_regs();
endtask

// ============================================================================
// ts_overflow
// ============================================================================

task automatic test_ts_overflow();
  int          chirps;
  int          chirp_cycles;
  int          level;
  int          count;
  longint      fs;
  longint      rises;
  longint      push_at;
  int unsigned data;

  chirps       = TS_DEPTH + 3;
  chirp_cycles = 4 * (12 + 20);
  uniform_profiles(12, 20, 32'hFFFF_FFFF);
  random_table(0, chirps);
  write_subframe(0, 0, chirps, 1, 1, 0);
  write_frame_cfg(1'b1, 1'b0, 0, 1, 0);
  level = rnd_range(3, TS_DEPTH - 1);

  note($sformatf("TS_LEVEL %0d, then the FIFO fills and drops the newest entries", level));
  ts_config(TS_FRAME_EN | TS_CHIRP_EN, level);
  wr(REG_IRQ_EN, 1 << IRQ_TS_LEVEL);
  commit_wait();
  rises = irq_rises;
  start_sw();
  wait_pending();
  fs = frame_ft0();

  // frame start, chirp 0 one cycle later, then one entry per chirp
  push_at = fs + longint'(level - 2) * chirp_cycles;
  expect_irq_rise(rises, push_at + 2, "TS_LEVEL");
  check_reg(REG_TS_STATUS);
  clear_irq(1 << IRQ_TS_LEVEL);
  wr(REG_IRQ_EN, 1 << IRQ_TS_OVERFLOW);
  rises   = irq_rises;
  push_at = fs + longint'(TS_DEPTH - 2) * chirp_cycles;
  read_at(REG_TS_STATUS, push_at, data);
  if (data != TS_DEPTH - 1) fail($sformatf("TS_STATUS 0x%03x before the last free slot", data));
  read_at(REG_TS_STATUS, push_at + 4, data);
  if (data != TS_DEPTH) fail($sformatf("TS_STATUS 0x%03x with the FIFO full", data));
  read_at(REG_IRQ_RAW, push_at + chirp_cycles + 2, data);
  if (!data[IRQ_TS_OVERFLOW]) fail("IRQ_RAW lacks TS_OVERFLOW in the cycle after the drop");
  expect_irq_rise(rises, push_at + chirp_cycles + 2, "TS_OVERFLOW");
  check_reg(REG_TS_STATUS);
  check_reg(REG_IRQ_RAW);
  wait_frame_done();
  expect_model_entries(TS_DEPTH, chirps + 1 - TS_DEPTH);

  note("the oldest entries survive, the overflow flag is sticky");
  drain_fifo(count);
  if (count != TS_DEPTH) fail($sformatf("%0d entries in a full FIFO", count));
  check_ts_regs();
  check_reg(REG_IRQ_RAW);

  note("IRQ_STATUS bit 10 clears the flag only under its own byte strobe");
  wr_strb(REG_IRQ_STATUS, 1 << IRQ_TS_OVERFLOW, 4'b1101);
  check_reg(REG_TS_STATUS);
  expect_irq_level(1'b1, "overflow cleared without its strobe");
  clear_irq(1 << IRQ_TS_OVERFLOW);
  rd(REG_TS_STATUS, data);
  if ((data & TS_OVERFLOW_BIT) != 0) fail("TS_STATUS overflow not cleared by IRQ_STATUS bit 10");
  check_reg(REG_IRQ_RAW);

  note("a pop and a push in one cycle: both act, and the level is not reached again");
  wr(REG_IRQ_EN, (1 << IRQ_TS_LEVEL) | (1 << IRQ_TS_OVERFLOW));
  ts_config(TS_CHIRP_EN, 2);
  commit_wait();
  rises = irq_rises;
  start_sw();
  wait_pending();
  fs = frame_ft0();
  expect_irq_rise(rises, fs + chirp_cycles + 2, "TS_LEVEL at two entries");
  clear_irq(1 << IRQ_TS_LEVEL);
  write_done_at(REG_TS_POP, rnd(), fs + 2 * chirp_cycles - 1);
  read_at(REG_TS_STATUS, fs + 2 * chirp_cycles + 1, data);
  if (data != 2) fail($sformatf("TS_STATUS 0x%03x after a pop and a push in one cycle", data));
  check_reg(REG_IRQ_RAW);
  expect_irq_level(1'b0, "pop and push in one cycle");

  note("a pop in the cycle of a push into a full FIFO frees the slot");
  while (fw_ts_info(TS_INFO_LEVEL) < TS_DEPTH) idle_cycles(1);
  push_at = fs + longint'(TS_DEPTH + 1) * chirp_cycles;
  write_done_at(REG_TS_POP, rnd(), push_at - 1);
  read_at(REG_TS_STATUS, push_at + 1, data);
  if (data != TS_DEPTH) fail($sformatf("TS_STATUS 0x%03x, push lost beside a pop", data));
  wait_frame_done();
  check_reg(REG_IRQ_RAW);
  drain_fifo(count);
  clear_irq(IRQ_ALL);
  wr(REG_IRQ_EN, 0);
  check_ts_regs();
endtask

// ============================================================================
// irq_all
// ============================================================================

// Each source: raised with its enable clear (raw bit only), then enabled
// (o_irq follows at once), cleared, and raised again with the exact rise.
task automatic masked_then_enabled(input int index);
  longint done;
  check_reg(REG_IRQ_RAW);
  check_reg(REG_IRQ_STATUS);
  expect_irq_level(1'b0, $sformatf("bit %0d raised while masked", index));
  wr(REG_IRQ_EN, 1 << index);
  done = cyc + 1;
  idle_cycles(2);
  if (!irq || irq_rise_at != done + 1) begin
    fail($sformatf("bit %0d: o_irq rose in cycle %0d after IRQ_EN in %0d", index, irq_rise_at, done
         ));
  end
  check_reg(REG_IRQ_STATUS);
  wr(REG_IRQ_EN, 0);
  idle_cycles(1);
  expect_irq_level(1'b0, "IRQ_EN cleared");
  wr(REG_IRQ_EN, 1 << index);
  clear_irq(1 << index);
  check_reg(REG_IRQ_RAW);
endtask

task automatic frame_sources();
  longint fs;
  longint fe;
  longint rises;
  longint done;

  uniform_profiles(12, 16, 32'hFFFF_FFFF);
  random_table(0, 4);
  write_subframe(0, 0, 4, 1, 1, 0);
  write_frame_cfg(1'b1, 1'b0, 0, 1, 0);
  wr(REG_IRQ_EN, 0);
  commit_wait();
  clear_irq(IRQ_ALL);

  note("FRAME_START, FRAME_END and RUN_END while masked");
  play_frame();
  masked_then_enabled(IRQ_FRAME_START);
  masked_then_enabled(IRQ_FRAME_END);
  masked_then_enabled(IRQ_RUN_END);

  for (int index = 0; index < 2; index++) begin
    note($sformatf("bit %0d enabled: o_irq rises in the cycle after the event", index));
    clear_irq(IRQ_ALL);
    wr(REG_IRQ_EN, 1 << index);
    rises = irq_rises;
    start_sw();
    wait_pending();
    fs = frame_ft0();
    fe = fw_model_info(INFO_FRAME_END);
    expect_irq_rise(rises, (index == IRQ_FRAME_START ? fs : fe) + 1, "frame event");
    wait_frame_done();
    clear_irq(1 << index);
  end

  note("RUN_END of a STOP that finds no frame");
  write_frame_cfg(1'b1, 1'b0, 0, 0, 0);
  wr(REG_IRQ_EN, 0);
  commit_wait();
  play_frame();
  clear_irq(IRQ_ALL);
  wr(REG_IRQ_EN, 1 << IRQ_RUN_END);
  rises = irq_rises;
  wr(REG_CTRL, 1 << CTRL_STOP);
  done = cyc + 1;
  expect_irq_rise(rises, done + 1 + 2 + 1, "RUN_END after STOP");
  clear_irq(IRQ_ALL);

  note("an event and its clear in one cycle: the bit stays set");
  wr(REG_IRQ_EN, (1 << IRQ_FRAME_START) | (1 << IRQ_FRAME_END));
  start_sw();
  wait_pending();
  fs = frame_ft0();
  fe = fw_model_info(INFO_FRAME_END);
  write_done_at(REG_IRQ_STATUS, 1 << IRQ_FRAME_START, fs - 1);
  idle_cycles(1);
  write_done_at(REG_IRQ_STATUS, IRQ_ALL, fe);
  for (int i = 0; i < 4; i++) begin
    idle_cycles(1);
    expect_irq_level(1'b1, "FRAME_END and its clear in one cycle");
  end
  check_reg(REG_IRQ_RAW);
  wr(REG_CTRL, 1 << CTRL_STOP);
  idle_cycles(4);
  clear_irq(IRQ_ALL);
  start_sw();
  wait_pending();
  fs = frame_ft0();
  write_done_at(REG_IRQ_STATUS, 1 << IRQ_FRAME_START, fs);
  idle_cycles(2);
  expect_irq_level(1'b1, "FRAME_START and its clear in one cycle");
  check_reg(REG_IRQ_RAW);
  wait_frame_done();
  wr(REG_CTRL, 1 << CTRL_STOP);
  clear_irq(IRQ_ALL);

  note("TRIG_OVERRUN from a START while the frame runs");
  write_frame_cfg(1'b1, 1'b0, 0, 1, 0);
  commit_wait();
  wr(REG_IRQ_EN, 1 << IRQ_TRIG_OVERRUN);
  start_sw();
  wait_frame_running();
  rises = irq_rises;
  start_sw();
  done = cyc + 1;
  expect_irq_rise(rises, done + 3, "TRIG_OVERRUN");
  wait_frame_done();
  clear_irq(IRQ_ALL);
  wr(REG_IRQ_EN, 0);
  start_sw();
  wait_pending();
  start_sw();
  wait_frame_done();
  masked_then_enabled(IRQ_TRIG_OVERRUN);
  clear_irq(IRQ_ALL);
endtask

task automatic commit_sources();
  longint rises;
  longint done;

  wr(REG_IRQ_EN, 0);
  wait_model_settled();
  clear_irq(IRQ_ALL);

  note("CFG_APPLIED and CFG_ERROR while masked");
  wr(REG_ADC_CFG, 0);
  commit_wait();
  masked_then_enabled(IRQ_CFG_ERROR);
  wr(REG_ADC_CFG, 1);
  commit_wait();
  masked_then_enabled(IRQ_CFG_APPLIED);

  note("CFG_ERROR is visible with the verdict, CFG_APPLIED follows the swap");
  wr(REG_IRQ_EN, 1 << IRQ_CFG_ERROR);
  wr(REG_ADC_CFG, 0);
  rises = irq_rises;
  wr(REG_COMMIT, 1);
  done = cyc + 1;
  expect_irq_rise(rises, done + NUM_PROFILES + 6, "CFG_ERROR");
  wait_model_settled();
  check_reg(REG_CFG_ERR);
  clear_irq(IRQ_ALL);
  wr(REG_ADC_CFG, 1);
  wr(REG_IRQ_EN, 1 << IRQ_CFG_APPLIED);
  rises = irq_rises;
  wr(REG_COMMIT, 1);
  done = cyc + 1;
  expect_irq_rise(rises, done + NUM_PROFILES + 7, "CFG_APPLIED");
  wait_model_settled();
  clear_irq(IRQ_ALL);
endtask

task automatic late_source();
  longint fs;
  longint rises;

  note("LATE from a return slope of zero");
  uniform_profiles(12, 16, 0);
  for (int p = 0; p < NUM_PROFILES; p++) begin
    wr(32'(REG_PROFILE_BASE) + 32 * p + 32'(PRF_SLOPE), 32'h0001_0000);
  end
  write_frame_cfg(1'b1, 1'b0, 0, 1, 0);
  wr(REG_IRQ_EN, 0);
  commit_wait();
  clear_irq(IRQ_ALL);
  play_frame();
  masked_then_enabled(IRQ_LATE);
  wr(REG_IRQ_EN, 1 << IRQ_LATE);
  rises = irq_rises;
  start_sw();
  wait_pending();
  fs = frame_ft0();
  expect_irq_rise(rises, fs + 4 * (12 + 16) + 4 * 12 + 1, "LATE at R(1)");
  wait_frame_done();
  check_counters();
  clear_irq(IRQ_ALL);
  wr(REG_LATE_COUNT, 0);
  wr(REG_LATE_CAUSE, 32'hFF);
  uniform_profiles(12, 16, 32'hFFFF_FFFF);
  commit_wait();
endtask

task automatic ts_sources();
  longint fs;
  longint rises;
  int     count;

  uniform_profiles(12, 16, 32'hFFFF_FFFF);
  random_table(0, TS_DEPTH + 2);
  write_subframe(0, 0, TS_DEPTH + 2, 1, 1, 0);
  ts_config(TS_FRAME_EN | TS_CHIRP_EN, 2);
  wr(REG_IRQ_EN, 0);
  commit_wait();
  clear_irq(IRQ_ALL);

  note("TS_LEVEL and TS_OVERFLOW while masked");
  play_frame();
  masked_then_enabled(IRQ_TS_LEVEL);
  check_reg(REG_TS_STATUS);
  masked_then_enabled(IRQ_TS_OVERFLOW);
  check_reg(REG_TS_STATUS);
  drain_fifo(count);

  note("TS_LEVEL at the chirp 0 entry, one cycle after the frame start");
  wr(REG_IRQ_EN, 1 << IRQ_TS_LEVEL);
  rises = irq_rises;
  start_sw();
  wait_pending();
  fs = frame_ft0();
  expect_irq_rise(rises, fs + 3, "TS_LEVEL");
  wait_frame_done();
  drain_fifo(count);
  clear_irq(IRQ_ALL);
  ts_config(0, 0);
  commit_wait();
endtask

task automatic csync_sources();
  longint      done;
  longint      rises;
  longint      end_cycle;
  int unsigned data;

  wr(REG_IRQ_EN, 0);
  clear_irq(IRQ_ALL);

  note("a single device ignores CTRL.ROUND");
  wr(REG_CTRL, 1 << CTRL_ROUND);
  idle_cycles(ROUND_CYCLES + 64);
  check_reg(REG_IRQ_RAW);

  note("CSYNC_DONE at every round end of a master with LAST");
  wr(REG_CSYNC_CFG, 32'h2101);
  commit_wait();
  wr(REG_IRQ_EN, 1 << IRQ_CSYNC_DONE);
  rises = irq_rises;
  wr(REG_CTRL, 1 << CTRL_ROUND);
  done      = cyc + 1;
  end_cycle = done + 1 + 32 + ROUND_END;
  fw_model_event(end_cycle, IRQ_CSYNC_DONE);
  fw_model_event(end_cycle + ROUND_CYCLES, IRQ_CSYNC_DONE);
  expect_irq_rise(rises, end_cycle + 1, "CSYNC_DONE of round 0");
  clear_irq(1 << IRQ_CSYNC_DONE);
  rises = irq_rises;
  expect_irq_rise(rises, end_cycle + ROUND_CYCLES + 1, "CSYNC_DONE of round 1");
  idle_cycles(8);
  rd(REG_CSYNC_STATUS, data);
  if (data != 32'h1) fail($sformatf("CSYNC_STATUS 0x%02x after the rounds of a LAST master", data));
  wr(REG_IRQ_EN, 0);
  clear_irq(IRQ_ALL);
  wr(REG_CTRL, 1 << CTRL_ROUND);
  done = cyc + 1;
  fw_model_event(done + 1 + 32 + ROUND_END, IRQ_CSYNC_DONE);
  fw_model_event(done + 1 + 32 + ROUND_END + ROUND_CYCLES, IRQ_CSYNC_DONE);
  wait_until_cycle(done + 1 + 32 + ROUND_END + ROUND_CYCLES + 8);
  masked_then_enabled(IRQ_CSYNC_DONE);

  note("CSYNC_ERROR from a round without echoes on a master without LAST");
  wr(REG_CSYNC_CFG, 32'h1001);
  commit_wait();
  wr(REG_IRQ_EN, 1 << IRQ_CSYNC_ERROR);
  wr(REG_CSYNC_ERR_CNT, 0);
  rises = irq_rises;
  wr(REG_CTRL, 1 << CTRL_ROUND);
  done      = cyc + 1;
  end_cycle = done + 1 + 32 + ROUND_END;
  fw_model_event(end_cycle, IRQ_CSYNC_DONE);
  fw_model_event(end_cycle, IRQ_CSYNC_ERROR);
  expect_irq_rise(rises, end_cycle + 1, "CSYNC_ERROR");
  idle_cycles(4);
  check_reg(REG_IRQ_RAW);
  rd(REG_CSYNC_STATUS, data);
  if (data != 32'h11) fail($sformatf("CSYNC_STATUS 0x%02x after a round without echoes", data));
  rd(REG_CSYNC_ERR_CNT, data);
  if (data != 1) fail($sformatf("CSYNC_ERR_CNT %0d after one failed round", data));
  wr(REG_CSYNC_ERR_CNT, 0);
  rd(REG_CSYNC_ERR_CNT, data);
  if (data != 0) fail("CSYNC_ERR_CNT not cleared by a write");
  wr(REG_IRQ_EN, 0);
  masked_then_enabled(IRQ_CSYNC_ERROR);
  clear_irq(IRQ_ALL);
  wr(REG_IRQ_EN, 0);

  wr(REG_CSYNC_CFG, 32'h1100);
  commit_wait();
endtask

task automatic power_source();
  int unsigned timeout;
  int unsigned data;
  longint      rises;
  longint      rise;
  longint      start;

  timeout = rnd_range(60, 120);
  note($sformatf("PWR_ERROR from a withheld TX acknowledge, ACK_TIMEOUT %0d", timeout));
  wr(REG_IRQ_EN, 1 << IRQ_PWR_ERROR);
  clear_irq(IRQ_ALL);
  pwr_ack_enable[DOM_TX] = 1'b0;
  req_rise_at[DOM_TX]    = -1;
  wr(REG_PWR_HOLD, timeout << 16);
  wr(REG_PWR_FORCE, 1 << DOM_TX);
  rises = irq_rises;
  wr(REG_COMMIT, 1);
  start = cyc;
  while (req_rise_at[DOM_TX] < 0 && cyc - start < 200) idle_cycles(1);
  if (req_rise_at[DOM_TX] < 0) begin
    fail("PWR_FORCE did not raise the TX request");
    return;
  end
  rise = req_rise_at[DOM_TX];
  fw_model_event(rise + timeout + 1, IRQ_PWR_ERROR);
  read_at(REG_PWR_STATUS, rise + timeout, data);
  if (data[PWR_ERROR_SHIFT+DOM_TX]) fail("PWR_STATUS error bit set before ACK_TIMEOUT ran out");
  expect_irq_rise(rises, rise + timeout + 2, "PWR_ERROR");
  rd(REG_PWR_STATUS, data);
  if (!data[PWR_ERROR_SHIFT+DOM_TX] || !data[DOM_TX]) begin
    fail($sformatf("PWR_STATUS 0x%05x after ACK_TIMEOUT", data));
  end
  clear_irq(1 << IRQ_PWR_ERROR);
  idle_cycles(3 * timeout);
  check_reg(REG_IRQ_RAW);

  note("the late acknowledge clears the error bit");
  pwr_ack_enable[DOM_TX] = 1'b1;
  idle_cycles(8);
  rd(REG_PWR_STATUS, data);
  if (data[PWR_ERROR_SHIFT+DOM_TX] || !data[8+DOM_TX]) begin
    fail($sformatf("PWR_STATUS 0x%05x after the acknowledge", data));
  end

  note("PWR_ERROR while masked");
  wr(REG_IRQ_EN, 0);
  wr(REG_PWR_FORCE, 0);
  commit_wait();
  idle_cycles(16);
  pwr_ack_enable[DOM_TX] = 1'b0;
  req_rise_at[DOM_TX]    = -1;
  wr(REG_PWR_FORCE, 1 << DOM_TX);
  wr(REG_COMMIT, 1);
  start = cyc;
  while (req_rise_at[DOM_TX] < 0 && cyc - start < 200) idle_cycles(1);
  fw_model_event(req_rise_at[DOM_TX] + timeout + 1, IRQ_PWR_ERROR);
  wait_until_cycle(req_rise_at[DOM_TX] + timeout + 8);
  masked_then_enabled(IRQ_PWR_ERROR);
  wr(REG_PWR_FORCE, 0);
  commit_wait();
  idle_cycles(16);
  pwr_ack_enable[DOM_TX] = 1'b1;
  wr(REG_PWR_HOLD, 32'hFFFF_0000);
  commit_wait();
  clear_irq(IRQ_ALL);
  wr(REG_IRQ_EN, 0);
endtask

task automatic test_irq_all();
  frame_sources();
  commit_sources();
  late_source();
  ts_sources();
  csync_sources();
  power_source();

  note("every enable at once follows IRQ_RAW");
  wr(REG_IRQ_EN, IRQ_ALL);
  play_frame();
  check_counters();
  clear_irq(IRQ_ALL);
  check_counters();
  expect_irq_level(1'b0, "all bits cleared");
endtask

// ============================================================================
// commit_idle
// ============================================================================

task automatic test_commit_idle();
  profile_s    x;
  timing_s     t;
  int unsigned latency;
  int unsigned wake;
  int unsigned data;
  longint      frames_before;
  longint      words_before;
  longint      first_high;

  note("settings committed while idle apply at once");
  latency = rnd_range(140, 400);
  t       = '{tx_lead: 8, tx_lag: 6, rx_lead: 5, rx_lag: 3, adc_div: 2};
  write_timing(t);
  x      = random_profile(t, 40, 8, 1'b1);
  x.idle = 20 + rnd_range(0, 20);
  write_profile(0, x);
  wr(REG_TABLE_BASE, table_entry(0, 4'hF, rnd()));
  wr(REG_FS_LATENCY, latency);
  write_frame_cfg(1'b0, 1'b1, 0, 1, 0);
  commit_wait();

  note("software start refused by the new sources, trigger accepted");
  start_sw();
  idle_cycles(latency + 64);
  if (frames_seen != 0) fail("CTRL.START started a frame with SRC_SW clear");
  check_counters();
  frames_before = frames_seen;
  words_before  = fcw_words;
  first_high    = cyc + 2;
  trigger_pulse(2);
  wait_frame_done();
  if (frames_seen != frames_before + 1) fail("trigger did not start a frame");
  if (fs_cycle != first_high + 3 + 32 + latency) begin
    fail($sformatf(
         "frame start in cycle %0d, expected %0d with FS_LATENCY %0d",
         fs_cycle,
         first_high + 3 + 32 + latency,
         latency
         ));
  end
  if (fcw_words - words_before != 1 + x.idle + x.steps) begin
    fail($sformatf(
         "%0d FCW words, the new profile gives %0d", fcw_words - words_before, 1 + x.idle + x.steps
         ));
  end

  note("a second commit back to software starts");
  latency = rnd_range(100, 200);
  wr(REG_FS_LATENCY, latency);
  x = random_profile(t, 24, 4, 1'b1);
  write_profile(0, x);
  write_frame_cfg(1'b1, 1'b0, 0, 1, 0);
  commit_wait();
  frames_before = frames_seen;
  start_sw();
  first_high = cyc + 1;
  wait_frame_done();
  if (frames_seen != frames_before + 1 || fs_cycle != first_high + 1 + 32 + latency) begin
    fail($sformatf("frame start in cycle %0d, expected %0d", fs_cycle, first_high + 1 + 32 + latency
         ));
  end
  check_counters();

  wake = rnd_range(600, 1500);
  note($sformatf("rule 8 with a PLL WAKE_LAT of %0d", wake));
  wr(REG_PWR_LAT_PLL, wake);
  foreach (pwr_wake_lat[d]) pwr_wake_lat[d] = (d == DOM_PLL) ? wake : 0;
  for (int trial = 0; trial < 4; trial++) begin
    case (trial)
      0: latency = 64 + wake + 3;
      1: latency = 80 + wake + 2;
      2: latency = rnd_range(wake, 80 + wake + 2);
      default: latency = 80 + wake + 3;
    endcase
    wr(REG_FS_LATENCY, latency);
    commit_wait();
    rd(REG_CFG_ERR, data);
    if (trial < 3 && data != (32'h8000_0000 | 32'(RULE_FS_LATENCY))) begin
      fail($sformatf("CFG_ERR 0x%08x with FS_LATENCY %0d", data, latency));
    end
    if (trial == 3 && data != 0) fail($sformatf("CFG_ERR 0x%08x at the rule 8 limit", data));
  end
  check_reg(REG_IRQ_RAW);

  note("a frame at the rule 8 limit wakes the PLL in time");
  start_sw();
  wait_frame_done();
  check_counters();
  rd(REG_LATE_COUNT, data);
  if (data != 0) fail($sformatf("%0d late events at the rule 8 limit", data));
  foreach (pwr_wake_lat[d]) pwr_wake_lat[d] = 0;
endtask

// ============================================================================
// reset_each
// ============================================================================

task automatic check_status_regs_reset();
  int unsigned data;
  rd(REG_PWR_STATUS, data);
  if (data != 0) fail($sformatf("PWR_STATUS 0x%05x after reset", data));
  rd(REG_CSYNC_STATUS, data);
  if (data != 0) fail($sformatf("CSYNC_STATUS 0x%02x after reset", data));
  rd(REG_CSYNC_PHI, data);
  if (data != 0) fail($sformatf("CSYNC_PHI 0x%03x after reset", data));
  rd(REG_CSYNC_DELAY, data);
  if (data != 0) fail($sformatf("CSYNC_DELAY 0x%04x after reset", data));
  rd(REG_CSYNC_ERR_CNT, data);
  if (data != 0) fail($sformatf("CSYNC_ERR_CNT %0d after reset", data));
endtask

task automatic test_reset_each();
  int unsigned data;
  bit          err;
  int          count;

  for (int round = 0; round < 2; round++) begin
    note("a frame with timestamps queued and the time aligned");
    uniform_profiles(12, 20, 32'hFFFF_FFFF);
    random_table(0, 10);
    write_subframe(0, 0, 10, 2, 1, 0);
    write_frame_cfg(1'b1, 1'b0, 0, 0, 0);
    write_time_load({32'(rnd()), 32'(rnd())});
    ts_config(TS_FRAME_EN | TS_CHIRP_EN | TS_ALIGN, rnd_range(1, TS_DEPTH));
    wr(REG_IRQ_EN, IRQ_ALL);
    wr(REG_PWR_FORCE, 1 << DOM_ADC);
    commit_wait();
    start_sw();
    while (fw_ts_info(TS_INFO_LEVEL) < 3) idle_cycles(1);
    idle_cycles(rnd_range(0, 60));
    check_reg(REG_TS_STATUS);
    check_time_regs();
    if (!irq) fail("o_irq low before the reset with every enable set");

    note("reset alone in mid-frame");
    do_reset(rnd_range(2, 5));
    if (round == 0) begin
      apb_xfer(1'b0, REG_TIME_LO, 0, 4'h0, data, err, 1'b1);
      if (err || data != 1 || last_access != REG_WAIT + 1) begin
        fail($sformatf("TIME_LO 0x%08x in the first access after reset", data));
      end
    end else begin
      apb_xfer(1'b1, REG_IRQ_EN, 1 << IRQ_FRAME_START, 4'hF, data, err, 1'b1);
      if (err || last_access != REG_WAIT + 1) fail("first write after reset not served");
    end
    check_time_regs();
    check_ts_regs();
    check_reg(REG_IRQ_RAW);
    check_status_regs_reset();
    check_reset_registers();
    check_profiles(NUM_PROFILES < 16 ? NUM_PROFILES + 1 : 2);
    check_table(0, 2);
    check_table(TABLE_DEPTH - 1, 1);
    expect_model_entries(0, 0);

    note("the FIFO and the frame number start again after reset");
    uniform_profiles(12, 16, 32'hFFFF_FFFF);
    write_subframe(0, 0, 1, 2, 1, 0);
    ts_config(TS_FRAME_EN | TS_CHIRP_EN, 0);
    commit_wait();
    play_frame();
    check_time_regs();
    drain_fifo(count);
    if (count != 3) fail($sformatf("%0d timestamps from a frame of two chirps", count));
    check_counters();
  end
endtask

// ============================================================================
// reset_short
// ============================================================================

// Resets of one cycle at points of traffic, each point in every variant,
// then resets of two and three cycles as controls. Each reset is followed by
// an access whose setup cycle is the first cycle after reset, and the
// registers are then read against their reset values. The bench checks the
// outputs in and after every reset. A design assertion that fires fails the
// run through the simulator's exit status, which the bench does not see, so
// the log of such a run can still end with RESULT PASS.
localparam int SHORT_POINTS = 8;
localparam int SHORT_ROUNDS = 6;
localparam int SHORT_LENGTH[SHORT_ROUNDS] = '{1, 1, 1, 1, 2, 3};
localparam int SHORT_ACCESSES = 6;
localparam int unsigned SHORT_IDLE = 12;
localparam int unsigned SHORT_STEPS = 40;
localparam int SHORT_CHIRPS = 6;
localparam int unsigned MASTER_ROUND = 32'h1001;

task automatic short_reset(input longint at, input int length, input string what);
  if (cyc > at - 2) begin
    fail($sformatf("reset planned for cycle %0d (%s) came too late", at, what));
    return;
  end
  wait_until_cycle(at - 2);
  do_reset(length);
  $display("cycle %0d: reset of %0d cycle%s %s, i_rst_n low from %0t", at, length,
           length == 1 ? "" : "s", what, reset_start);
  foreach (pwr_wake_lat[d]) begin
    pwr_wake_lat[d] = 0;
    pwr_off_lat[d]  = 0;
    pwr_mode[d]     = PWR_EXACT;
  end
endtask

// Setup cycle in the first cycle after reset, so the access starts in the
// second one
task automatic short_first_access(input int kind);
  int unsigned data;
  bit          err;
  case (kind)
    0: begin
      apb_xfer(1'b0, REG_TIME_LO, 0, 4'h0, data, err, 1'b1);
      if (!err && data != 1) fail($sformatf("TIME_LO %0d in the first access after reset", data));
    end
    1: apb_xfer(1'b0, REG_STATUS, 0, 4'h0, data, err, 1'b1);
    2: apb_xfer(1'b1, REG_IRQ_EN, rnd() & IRQ_ALL, 4'hF, data, err, 1'b1);
    3: apb_xfer(1'b0, REG_ID, 0, 4'h0, data, err, 1'b1);
    4: apb_xfer(1'b1, REG_FRAME_COUNT, rnd_range(2, 9), 4'hF, data, err, 1'b1);
    default: apb_xfer(1'b0, 32'(REG_TABLE_BASE) + 4 * rnd_range(0, TABLE_DEPTH - 1), 0, 4'h0, data,
                      err, 1'b1);
  endcase
  if (err) fail($sformatf("first access after reset (kind %0d) ended with PSLVERR", kind));
  if (kind < SHORT_ACCESSES - 1 && last_access != REG_WAIT + 1) begin
    fail($sformatf("first access after reset: PREADY in access cycle %0d", last_access));
  end
endtask

task automatic short_after_reset(input int length);
  if (reset_length != length) begin
    fail($sformatf("reset input low at %0d clock edges, the test plans %0d", reset_length, length));
  end
  check_time_regs();
  check_ts_regs();
  check_status_regs_reset();
  check_reset_registers();
  check_profiles(2);
  check_table(0, 1);
  check_table(TABLE_DEPTH - 1, 1);
  expect_model_entries(0, 0);
endtask

task automatic short_frame_config(input int unsigned first_profile);
  uniform_profiles(SHORT_IDLE, SHORT_STEPS, 32'hFFFF_FFFF);
  for (int i = 0; i < SHORT_CHIRPS; i++) begin
    wr(32'(REG_TABLE_BASE) + 4 * i, table_entry(rnd_range(first_profile, NUM_PROFILES - 1), rnd(),
                                                rnd()));
  end
  write_subframe(0, 0, SHORT_CHIRPS, 1, 1, 0);
  ts_config(TS_FRAME_EN | TS_CHIRP_EN, 0);
  wr(REG_IRQ_EN, IRQ_ALL);
endtask

// ============================================================================
// Points of traffic
// ============================================================================

// Inside the ramp of a chirp of a profile other than 0, on a tick or not
task automatic short_in_ramp(input int length, input int variant);
  longint      ft0;
  longint      at;
  int unsigned n;
  int unsigned ramp;
  int unsigned offset;

  short_frame_config(1);
  commit_wait();
  start_sw();
  wait_pending();
  ft0    = frame_ft0();
  n      = rnd_range(0, SHORT_CHIRPS - 1);
  ramp   = 4 * (SHORT_IDLE + SHORT_STEPS) * n + 4 * SHORT_IDLE;
  offset = (variant % 2 == 0) ? 4 * rnd_range(1, SHORT_STEPS) : 4 * rnd_range(0, SHORT_STEPS - 1) +
      rnd_range(1, 3);
  at = ft0 + ramp + offset;
  wait_until_cycle(at - 2);
  if (!fcw_ramp || fcw_profile == 0) begin
    fail($sformatf("FT %0d: ramp %0b profile %0d, the test plan needs a ramp of a profile above 0",
                   at - ft0 - 1, fcw_ramp, fcw_profile));
  end
  short_reset(at, length, $sformatf("at FT %0d in the ramp of chirp %0d, profile %0d", at - ft0, n,
                                    fcw_profile));
endtask

// In the pready cycle of the COMMIT write, during the check or at the swap
task automatic short_in_commit(input int length, input int variant);
  int unsigned data;
  bit          err;
  longint      first;
  longint      ready;
  longint      at;

  short_frame_config(0);
  wait_model_settled();
  first = cyc + 4;
  ready = first + REG_WAIT;
  case (variant % 3)
    0:       at = ready;
    1:       at = ready + rnd_range(1, NUM_PROFILES + 5);
    default: at = ready + NUM_PROFILES + 6;
  endcase
  fork
    begin
      wait_until_cycle(first - 2);
      apb_xfer(1'b1, REG_COMMIT, 1, 4'hF, data, err, 1'b1);
    end
    short_reset(at, length, $sformatf("%0d cycles after the PREADY cycle of COMMIT", at - ready));
  join
endtask

// While the mirror copies the new active bank, with a table read waiting
task automatic short_in_mirror(input int length, input int variant);
  int unsigned data;
  bit          err;
  longint      ready;
  longint      at;

  short_frame_config(0);
  random_table(TABLE_DEPTH - 4, 4);
  wait_model_settled();
  wr(REG_COMMIT, 1);
  ready = cyc + 1;
  at    = ready + NUM_PROFILES + 6 + ((variant % 2 == 0) ? rnd_range(1, 8) :
      rnd_range(9, TABLE_DEPTH));
  fork
    begin
      wait_until_cycle(ready + NUM_PROFILES + 6);
      apb_xfer(1'b0, 32'(REG_TABLE_BASE) + 4 * (TABLE_DEPTH - 1), 0, 4'h0, data, err, 1'b1);
    end
    short_reset(at, length, $sformatf("%0d cycles after the swap, in the mirror",
                                      at - (ready + NUM_PROFILES + 6)));
  join
endtask

// While the clear after a reset runs, with a table read waiting for it
task automatic short_in_clear(input int length, input int variant);
  int unsigned data;
  bit          err;
  longint      at;

  short_reset(cyc + 4, rnd_range(1, 3), "to start the clear");
  at = (variant % 2 == 0) ? rnd_range(1, 4) : rnd_range(5, TABLE_DEPTH - 1);
  fork
    apb_xfer(1'b0, 32'(REG_TABLE_BASE) + 4 * rnd_range(0, TABLE_DEPTH - 1), 0, 4'h0, data, err,
             1'b1);
    short_reset(at, length, $sformatf("in cycle %0d of the clear", at));
  join
endtask

// While a domain wakes for a frame, or under PWR_FORCE
task automatic short_in_wake(input int length, input int variant);
  longint start;
  int     d;

  short_frame_config(0);
  pwr_latency(DOM_PLL, 600, 50);
  pwr_latency(DOM_TX, 500, 50);
  pwr_latency(DOM_RX, 300, 40);
  pwr_latency(DOM_ADC, 200, 40);
  pwr_hold(0, 16'hFFFF);
  wr(REG_FS_LATENCY, pwr_fs_latency(rnd_range(0, 100)));
  d = (variant % 2 == 0) ? DOM_PLL : rnd_range(DOM_TX, DOM_ADC);
  if (variant % 2 == 0) begin
    commit_wait();
    start_sw();
  end else begin
    wr(REG_PWR_FORCE, 1 << d);
    wr(REG_COMMIT, 1);
  end
  start = cyc;
  while (!pwr_req[d] && cyc - start < 2000) idle_cycles(1);
  idle_cycles(rnd_range(1, pwr_wake_lat[d] - 4));
  if (!pwr_req[d] || pwr_ack_sync[d]) begin
    fail($sformatf("domain %0d: request %0b, acknowledge %0b, the test plan needs it waking", d,
                   pwr_req[d], pwr_ack_sync[d]));
  end
  short_reset(cyc + 2, length, $sformatf("while domain %0d wakes", d));
endtask

// During a measurement round of a master, on a probe or between probes
task automatic short_in_round(input int length, input int variant);
  longint start;

  wr(REG_CSYNC_CFG, MASTER_ROUND);
  commit_wait();
  wr(REG_CTRL, 1 << CTRL_ROUND);
  start = cyc + 1;
  if (variant % 2 == 0) begin
    idle_cycles(rnd_range(40, 2000));
    while (!dn_level && cyc - start < 2200) idle_cycles(1);
    if (!dn_level) fail("no pulse on the down wire during the round");
    short_reset(cyc + 2, length, "while a pulse is on the down wire");
  end else begin
    short_reset(start + rnd_range(1, 32 + ROUND_END), length, "during a round");
  end
endtask

// In deep idle
task automatic short_in_deep_idle(input int length, input int variant);
  wr(REG_PWR_IDLE, PWR_IDLE_EN | rnd_range(16, 300));
  commit_wait();
  wait_deep_idle(4000);
  idle_cycles((variant % 2 == 0) ? 0 : rnd_range(1, 300));
  short_reset(cyc + 2, length, "in deep idle");
endtask

// While a frame is pending, at its strobe or in the cycle after it
task automatic short_in_pending(input int length, input int variant);
  longint ft0;
  longint at;

  short_frame_config(0);
  commit_wait();
  start_sw();
  wait_pending();
  ft0 = frame_ft0();
  case (variant % 3)
    0:       at = ft0;
    1:       at = ft0 + 1;
    default: at = rnd_range(32'(cyc + 2), 32'(ft0 - 1));
  endcase
  short_reset(at, length, $sformatf("at FT %0d, at the start of a frame", at - ft0));
endtask

task automatic test_reset_short();
  int order[SHORT_POINTS];
  int length;
  int kind;
  int pick;
  int swap;

  fw_model_pwr_enable(1, 1);
  kind = 0;
  for (int round = 0; round < SHORT_ROUNDS; round++) begin
    length = SHORT_LENGTH[round];
    foreach (order[i]) order[i] = i;
    for (int i = SHORT_POINTS - 1; i > 0; i--) begin
      pick        = rnd_range(0, i);
      swap        = order[i];
      order[i]    = order[pick];
      order[pick] = swap;
    end
    foreach (order[i]) begin
      case (order[i])
        0: short_in_ramp(length, round);
        1: short_in_commit(length, round);
        2: short_in_mirror(length, round);
        3: short_in_clear(length, round);
        4: short_in_wake(length, round);
        5: short_in_round(length, round);
        6: short_in_deep_idle(length, round);
        default: short_in_pending(length, round);
      endcase
      short_first_access(kind);
      kind = (kind + 1) % SHORT_ACCESSES;
      short_after_reset(length);
    end
  end

  note("a clean frame after the resets");
  short_frame_config(1);
  commit_wait();
  play_frame();
  check_counters();
  expect_activity(20);
endtask

// ============================================================================
// counters
// ============================================================================

task automatic overrun_against_clear(input int offset);
  int unsigned rdata;
  bit          err;
  longint      setup;

  // The trigger pin rises in cycle k and requests in k + 3. A write whose
  // setup cycle is k + offset ends with PREADY in k + 3 + offset.
  setup = cyc + 4;
  fork
    begin
      wait_until_cycle(setup - 2);
      trigger_pulse(2);
    end
    begin
      wait_until_cycle(setup - 1 + offset);
      apb_xfer(1'b1, REG_OVERRUN_COUNT, rnd(), 4'(rnd()), rdata, err, 1'b1);
    end
  join
  idle_cycles(6);
  check_reg(REG_OVERRUN_COUNT);
endtask

task automatic test_counters();
  longint      fs;
  int unsigned data;
  longint      chirp_cycles;
  longint      offset;

  note("LATE_COUNT and LATE_CAUSE from return slopes of zero");
  uniform_profiles(12, 16, 0);
  for (int p = 0; p < NUM_PROFILES; p++) begin
    wr(32'(REG_PROFILE_BASE) + 32 * p + 32'(PRF_SLOPE), 32'h0002_0000 + rnd_range(0, 32'hFFFF));
  end
  random_table(0, 8);
  write_subframe(0, 0, 8, 1, 1, 0);
  write_frame_cfg(1'b1, 1'b1, 0, 0, 0);
  commit_wait();
  play_frame();
  check_counters();
  wr_strb(REG_LATE_COUNT, rnd(), 4'b0000);
  check_counters();
  wr_strb(REG_LATE_CAUSE, 1 << LATE_RETURN, 4'b1110);
  check_reg(REG_LATE_CAUSE);
  wr_strb(REG_LATE_CAUSE, 1 << LATE_RETURN, 4'b0001);
  check_reg(REG_LATE_CAUSE);

  note("LATE_COUNT cleared in the cycle of a late event keeps that event");
  chirp_cycles = 4 * (12 + 16);
  start_sw();
  wait_pending();
  fs = frame_ft0();
  for (int n = 1; n < 8; n++) begin
    offset = (n % 3) - 1;
    if (n > 3) offset = longint'(rnd_range(0, 4)) - 2;
    write_done_at(REG_LATE_COUNT, rnd(), fs + n * chirp_cycles + 4 * 12 + offset);
    idle_cycles(6);
    check_reg(REG_LATE_COUNT);
  end
  wait_frame_done();
  check_counters();

  note("OVERRUN_COUNT cleared in the cycle of a dropped request");
  uniform_profiles(60, 200, 32'hFFFF_FFFF);
  write_subframe(0, 0, 8, 1, 1, 0);
  commit_wait();
  start_sw();
  wait_frame_running();
  for (int i = 0; i < 8; i++) begin
    overrun_against_clear(i < 3 ? i - 1 : int'(rnd_range(0, 4)) - 2);
    if (!fw_model_info(INFO_FRAME_BUSY)) break;
  end
  wait_frame_done();
  wr_strb(REG_OVERRUN_COUNT, 0, 4'b0000);
  check_counters();
  rd(REG_OVERRUN_COUNT, data);
  if (data != 0) fail("OVERRUN_COUNT not cleared by a write without strobes");
  wr(REG_CTRL, 1 << CTRL_STOP);
  check_counters();
endtask


// ============================================================================
// Dispatch
// ============================================================================

task automatic run_test_time(input string name, output bit found);
  found = 1'b1;
  case (name)
    "time_read", "time_align", "ts_frames", "ts_overflow", "irq_all", "commit_idle",
        "reset_each", "reset_short", "counters":
    fw_ts_enable(TS_DEPTH);
    default: found = 1'b0;
  endcase
  case (name)
    "time_read":   test_time_read();
    "time_align":  test_time_align();
    "ts_frames":   test_ts_frames();
    "ts_overflow": test_ts_overflow();
    "irq_all":     test_irq_all();
    "commit_idle": test_commit_idle();
    "reset_each":  test_reset_each();
    "reset_short": test_reset_short();
    "counters":    test_counters();
    default:       ;
  endcase
  if (found && fw_ts_info(TS_INFO_ERRORS) != 0) fail("timestamp model reported errors");
endtask

`endif
