// ============================================================================
// fw_tb_tests_pwr.svh : power sequencing and deep idle tests
// ============================================================================

// ============================================================================
// Model imports
// ============================================================================

import "DPI-C" function void fw_model_pwr_present(
  input longint cycle,
  input int     settled
);

// Request lead over WAKE_LAT, and the margin of rule 8 over WAKE_LAT + OFF_LAT
localparam int PWR_EARLY_LIMIT = 16;
localparam int PWR_RISE_LEAD = 4;
localparam int PWR_FS_LEAD = 3;
localparam int unsigned PWR_IDLE_EN = 32'h8000_0000;

// ============================================================================
// Pin monitor
// ============================================================================

// Sampled at the rising edge, where cyc still names the cycle that ends there.
// The two flops stand for the acknowledge and trigger synchronizers of 8.5
// and 6.2, so pwr_ack_sync is the acknowledge the block sees in that cycle.
// A domain is settled one cycle after its synchronized acknowledge, so the
// settled state is formed from pwr_sync_prev.
logic   [NUM_DOMAINS-1:0] pwr_ack_meta;
logic   [NUM_DOMAINS-1:0] pwr_ack_sync;
logic   [NUM_DOMAINS-1:0] pwr_req_prev;
logic   [NUM_DOMAINS-1:0] pwr_sync_prev;
logic   [NUM_DOMAINS-1:0] pwr_settled_prev;
logic                     trigger_meta;
logic                     trigger_sync;
longint                   pwr_releases         [NUM_DOMAINS] = '{default: 0};
longint                   pwr_rise_at          [NUM_DOMAINS] = '{default: -1};
longint                   pwr_deep_drops = 0;
longint                   pwr_deep_rises = 0;
logic                     pwr_deep_prev = 1'b0;

function automatic void pwr_monitor();
  string                  message;
  logic [NUM_DOMAINS-1:0] settled;

  // An output rises only after a settled cycle and is low in every cycle in
  // which its domain is not settled, so a high output needs its domain
  // settled in this cycle and in the one before.
  settled = pwr_req & pwr_sync_prev;
  if (tx_en != '0 && !(settled[DOM_TX] && pwr_settled_prev[DOM_TX])) begin
    fail($sformatf(
         "o_tx_en 0x%0x with TX settled %0b, settled in the cycle before %0b",
         tx_en,
         settled[DOM_TX],
         pwr_settled_prev[DOM_TX]
         ));
  end
  if (rx_en && !(settled[DOM_RX] && pwr_settled_prev[DOM_RX])) begin
    fail($sformatf(
         "o_rx_en with RX settled %0b, settled in the cycle before %0b",
         settled[DOM_RX],
         pwr_settled_prev[DOM_RX]
         ));
  end
  if ((adc_win || adc_sample) && !(settled[DOM_ADC] && pwr_settled_prev[DOM_ADC])) begin
    fail($sformatf(
         "ADC window or sample with ADC settled %0b, settled in the cycle before %0b",
         settled[DOM_ADC],
         pwr_settled_prev[DOM_ADC]
         ));
  end

  // a request rises only after the acknowledge is seen low
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    if (pwr_req[d] && !pwr_req_prev[d] && pwr_sync_prev[d]) begin
      fail($sformatf("request %0d rose while its synchronized acknowledge was high", d));
    end
    if (pwr_req[d] && !pwr_req_prev[d]) pwr_rise_at[d] = cyc;
    if (!pwr_req[d] && pwr_req_prev[d]) pwr_releases[d]++;
  end
  if (!deep_idle && pwr_deep_prev) pwr_deep_drops++;
  if (deep_idle && !pwr_deep_prev) pwr_deep_rises++;
  pwr_deep_prev = deep_idle;

  message = fw_model_pwr_sample(cyc, 32'(pwr_req), 32'(pwr_ack_sync), 32'(psel), 32'(trigger_sync),
                                32'(deep_idle));
  if (message != "") fail(message);
endfunction

// Called in the middle of every cycle, where the synchronizer flops already
// hold the acknowledge of that cycle, before the model forms its outputs
function automatic void pwr_present();
  fw_model_pwr_present(cyc, 32'(pwr_req & pwr_sync_prev));
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    pwr_ack_meta     <= '0;
    pwr_ack_sync     <= '0;
    pwr_req_prev     <= '0;
    pwr_sync_prev    <= '0;
    pwr_settled_prev <= '0;
    trigger_meta     <= 1'b0;
    trigger_sync     <= 1'b0;
    pwr_deep_prev = 1'b0;
  end else begin
    if (cyc >= 0) pwr_monitor();
    pwr_ack_meta     <= pwr_ack;
    pwr_ack_sync     <= pwr_ack_meta;
    pwr_req_prev     <= pwr_req;
    pwr_sync_prev    <= pwr_ack_sync;
    pwr_settled_prev <= pwr_req & pwr_sync_prev;
    trigger_meta     <= trigger;
    trigger_sync     <= trigger_meta;
  end
end

// ============================================================================
// Shared steps
// ============================================================================

// Programs a domain's latencies and gives the controller model the same ones
task automatic pwr_latency(input int d, input int unsigned wake, input int unsigned off);
  wr(32'(REG_PWR_LAT_PLL) + 4 * d, (wake & 32'hFFFF) | (off << 16));
  pwr_wake_lat[d] = wake;
  pwr_off_lat[d]  = off;
endtask

task automatic pwr_hold(input int unsigned hold_min, input int unsigned ack_timeout);
  wr(REG_PWR_HOLD, (hold_min & 32'hFFFF) | (ack_timeout << 16));
endtask

function automatic void pwr_controller(input int d, input pwr_mode_e mode,
                                       input int unsigned slow_off = 0);
  pwr_mode[d]     = mode;
  pwr_slow_off[d] = slow_off;
endfunction

function automatic int unsigned pwr_fs_latency(input int unsigned margin);
  int unsigned longest;
  longest = 0;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    if (pwr_wake_lat[d] + pwr_off_lat[d] > longest) longest = pwr_wake_lat[d] + pwr_off_lat[d];
  end
  return 32'(FS_MARGIN) + longest + PWR_FS_LEAD + margin;
endfunction

// PWR_STATUS is live, so it is compared with the state of the first access cycle
function automatic void compare_pwr_status(input int unsigned data, input longint first);
  int unsigned expected;
  int unsigned mask;
  if (fw_model_pwr_status(first, expected, mask) != 0) begin
    fail($sformatf("no power state recorded for cycle %0d", first));
  end else if ((data & mask) != expected) begin
    fail($sformatf(
         "PWR_STATUS 0x%05x in cycle %0d, expected 0x%05x under mask 0x%05x",
         data,
         first,
         expected,
         mask
         ));
  end
endfunction

task automatic check_pwr_status();
  int unsigned data;
  rd(REG_PWR_STATUS, data);
  compare_pwr_status(data, cyc + 2 - last_access);
endtask

task automatic check_pwr_status_at(input longint first);
  int unsigned data;
  bit          err;
  wait_until_cycle(first - 2);
  if (cyc != first - 2) begin
    fail($sformatf("PWR_STATUS read planned for cycle %0d came too late", first));
    return;
  end
  apb_xfer(1'b0, REG_PWR_STATUS, 0, 4'h0, data, err, 1'b1);
  compare_pwr_status(data, first);
endtask

task automatic wait_deep_idle(input int limit);
  int waited;
  waited = 0;
  while (!deep_idle) begin
    idle_cycles(1);
    if (++waited > limit) begin
      fail($sformatf("no deep idle within %0d cycles", limit));
      return;
    end
  end
endtask

task automatic wait_ft(input longint ft);
  longint ft0;
  forever begin
    ft0 = fw_model_info(INFO_FRAME_FT0);
    if (ft0 >= 0 && cyc >= ft0 + ft) break;
    idle_cycles(1);
  end
endtask

task automatic pwr_expect_late(input bit any);
  int unsigned late;
  rd(REG_LATE_COUNT, late);
  if (any && late == 0) fail("no late event, the test plan expects some");
  if (!any && late != 0) fail($sformatf("%0d late events", late));
endtask

task automatic pwr_report_early();
  longint early;
  longint rises;
  longint intervals;
  early     = fw_model_pwr_info(PWR_INFO_MAX_EARLY);
  rises     = fw_model_pwr_info(PWR_INFO_RISES);
  intervals = fw_model_pwr_info(PWR_INFO_INTERVALS);
  if (early < 0) early = 0;
  $display("METRIC pwr_max_early_cycles=%0d rises=%0d intervals=%0d", early, rises, intervals);
  if (rises == 0) fail("no request rise was checked");
  if (early > PWR_EARLY_LIMIT) begin
    fail($sformatf("a request rose %0d cycles before its latency needs it", early));
  end
endtask

function automatic profile_s pwr_profile(input timing_s t, input int unsigned idle,
                                         input int unsigned steps, input int unsigned adc_start,
                                         input int unsigned adc_count);
  profile_s x;
  x           = random_profile(t, MIN_STEPS, 0, 1'b1);
  x.idle      = idle;
  x.steps     = steps;
  x.adc_start = adc_start;
  x.adc_count = adc_count;
  x.ret_slope = 32'hFFFF_FFFF;
  x.tx_mask   = TX_ALL;
  return x;
endfunction

`ifdef FW_TB_GROUP_PWR

// ============================================================================
// pwr_b2b_release
// ============================================================================

// Every domain but the PLL is released between chirps, because each K is
// below the 1,140-cycle gap of the 2 us idle.
localparam int unsigned B2B_WAKE[NUM_DOMAINS] = '{500, 400, 350, 300};
localparam int unsigned B2B_OFF[NUM_DOMAINS] = '{200, 200, 150, 150};

task automatic test_pwr_b2b_release();
  timing_s     t;
  profile_s    x;
  int unsigned len;
  int unsigned late;
  longint      chirps;
  longint      releases;

  fw_model_pwr_enable(0, 1);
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
  for (int d = 0; d < NUM_DOMAINS; d++) pwr_latency(d, B2B_WAKE[d], B2B_OFF[d]);
  pwr_hold(100, 16'hFFFF);
  wr(REG_FS_LATENCY, pwr_fs_latency(0));
  commit_wait();

  releases = pwr_releases[DOM_TX];
  start_sw();
  wait_ft(0);
  chirps = fw_model_info(INFO_CHIRPS);
  wait_run_done();
  rd(REG_LATE_COUNT, late);
  check_counters();
  check_pwr_status();
  $display("METRIC pwr_b2b_late_events=%0d chirps=%0d", late, chirps);
  if (chirps != 1000) fail($sformatf("frame has %0d chirps, expected 1000", chirps));
  if (late != 0) fail($sformatf("%0d late events in back-to-back chirps", late));
  releases = pwr_releases[DOM_TX] - releases;
  if (releases != 1000) fail($sformatf("TX released %0d times, expected once per chirp", releases));
  pwr_report_early();
endtask

// ============================================================================
// pwr_slow_ack
// ============================================================================

// TX uses are 400 cycles apart, above K = 377, so TX is released between
// chirps, and the acknowledge takes 500 cycles to fall. A TX chirp that
// follows another one therefore finds TX waking and is reported late, while
// one that follows a chirp without transmitters plays.
localparam int unsigned SLOW_TX_EN[6] = '{4'hF, 4'hF, 4'hF, 4'h0, 4'hF, 4'hF};

task automatic test_pwr_slow_ack();
  timing_s     t;
  int unsigned data;

  fw_model_pwr_enable(1, 1);
  t = '{tx_lead: 10, tx_lag: 10, rx_lead: 10, rx_lag: 10, adc_div: 1};
  write_timing(t);
  for (int p = 0; p < NUM_PROFILES; p++) write_profile(p, pwr_profile(t, 105, 100, 50, 100));
  for (int i = 0; i < 6; i++) begin
    wr(32'(REG_TABLE_BASE) + 4 * i, table_entry(i % NUM_PROFILES, SLOW_TX_EN[i], rnd()));
  end
  write_subframe(0, 0, 6, 2, 1, 0);
  pwr_latency(DOM_PLL, 100, 20);
  pwr_latency(DOM_TX, 300, 20);
  pwr_latency(DOM_RX, 60, 20);
  pwr_latency(DOM_ADC, 50, 20);
  pwr_hold(50, 16'hFFFF);
  wr(REG_FS_LATENCY, pwr_fs_latency(17));
  pwr_controller(DOM_TX, PWR_SLOW_DROP, 500);
  commit_wait();

  play_frame();
  wait_run_done();
  check_counters();
  check_pwr_status();
  $display("METRIC pwr_slow_ack_late_events=%0d delayed_rises=%0d", fw_model_info(INFO_LATE_COUNT),
           fw_model_pwr_info(PWR_INFO_LATE_RISES));
  if (fw_model_pwr_info(PWR_INFO_LATE_RISES) == 0) fail("no request waited for the acknowledge");
  pwr_expect_late(1'b1);
  expect_activity(12 * 205);

  // A domain released at a frame end may need its whole OFF_LAT before the
  // next frame can wake it. Rule 8 therefore refuses an FS_LATENCY that does
  // not cover WAKE_LAT + OFF_LAT, and at its limit the next frame is on time.
  note("OFF_LAT longer than the gap between two periodic frames");
  pwr_controller(DOM_TX, PWR_EXACT);
  pwr_latency(DOM_TX, 300, 1000);
  for (int i = 0; i < 3; i++) wr(32'(REG_TABLE_BASE) + 4 * i, table_entry(i, 4'hF, rnd()));
  write_subframe(0, 0, 3, 1, 1, 0);
  write_frame_cfg(1'b1, 1'b0, 0, 2, 726);
  commit_wait();
  rd(REG_CFG_ERR, data);
  if (data != (32'h8000_0000 | 32'(RULE_FS_LATENCY))) begin
    fail($sformatf("CFG_ERR 0x%08x, expected rule 8 for an OFF_LAT of 1000", data));
  end
  wr(REG_FS_LATENCY, pwr_fs_latency(0));
  write_frame_cfg(1'b1, 1'b0, 0, 2, 726 + 250);
  wr(REG_LATE_COUNT, 0);
  wr(REG_LATE_CAUSE, 32'hFF);
  commit_wait();
  start_sw();
  wait_run_done();
  check_counters();
  if (frames_seen != 3) fail($sformatf("%0d frames, expected 3", frames_seen));
  pwr_expect_late(1'b0);

  // With 16-tick ramps a TX use ends before the slow acknowledge falls, so
  // its request never rises and the following use is requested on time.
  note("TX uses that end before the acknowledge falls");
  pwr_latency(DOM_TX, 300, 20);
  pwr_controller(DOM_TX, PWR_SLOW_DROP, 500);
  for (int p = 0; p < NUM_PROFILES; p++) write_profile(p, pwr_profile(t, 105, 16, 0, 0));
  for (int i = 0; i < 6; i++) wr(32'(REG_TABLE_BASE) + 4 * i, table_entry(i, 4'hF, rnd()));
  write_subframe(0, 0, 6, 1, 1, 0);
  write_frame_cfg(1'b1, 1'b0, 0, 1, 0);
  wr(REG_LATE_COUNT, 0);
  commit_wait();
  play_frame();
  wait_run_done();
  check_counters();
  pwr_expect_late(1'b1);
  pwr_report_early();
endtask

// ============================================================================
// pwr_skip_tx
// ============================================================================

// TX wakes for 15 us, longer than two chirps, so its request rises while the
// two chirps without transmitters play.
task automatic test_pwr_skip_tx();
  skip_tx(20);
endtask

// A HOLD_MIN far above OFF_LAT, so the look-ahead must also cover the hold
task automatic test_pwr_skip_tx_hold();
  skip_tx(2000);
endtask

task automatic skip_tx(input int hold);
  timing_s  t;
  profile_s x;
  longint   releases;

  fw_model_pwr_enable(0, 1);
  t = '{tx_lead: 40, tx_lag: 20, rx_lead: 30, rx_lag: 10, adc_div: 4};
  write_timing(t);
  x = pwr_profile(t, 300, 1500, 100, 1000);
  for (int p = 0; p < NUM_PROFILES; p++) begin
    x.tx_mask = (p == 1) ? TX_ALL : 0;
    write_profile(p, x);
  end
  wr(32'(REG_TABLE_BASE) + 0, table_entry(0, 4'hF, 0));
  wr(32'(REG_TABLE_BASE) + 4, table_entry(0, 4'hF, 0));
  wr(32'(REG_TABLE_BASE) + 8, table_entry(1, 4'hF, 4'h5));
  write_subframe(0, 0, 3, 3, 1, 0);
  pwr_latency(DOM_PLL, 200, 50);
  pwr_latency(DOM_TX, 9000, 100);
  pwr_latency(DOM_RX, 300, 100);
  pwr_latency(DOM_ADC, 250, 100);
  pwr_hold(hold, 16'hFFFF);
  wr(REG_FS_LATENCY, pwr_fs_latency(0));
  commit_wait();

  releases = pwr_releases[DOM_TX];
  play_frame();
  wait_run_done();
  check_counters();
  pwr_expect_late(1'b0);
  if (tx_rises != 3 * NUM_TX) begin
    fail($sformatf("%0d transmitter rises, expected %0d", tx_rises, 3 * NUM_TX));
  end
  if (pwr_releases[DOM_TX] - releases != 3) begin
    fail($sformatf("TX released %0d times, expected 3", pwr_releases[DOM_TX] - releases));
  end
  pwr_report_early();
endtask

// ============================================================================
// pwr_trigger_waking
// ============================================================================

task automatic test_pwr_trigger_waking();
  timing_s t;
  longint  overruns;

  fw_model_pwr_enable(0, 1);
  t = '{tx_lead: 12, tx_lag: 8, rx_lead: 6, rx_lag: 6, adc_div: 2};
  write_timing(t);
  for (int p = 0; p < NUM_PROFILES; p++) write_profile(p, pwr_profile(t, 60, 40, 20, 40));
  random_table(0, 4);
  write_subframe(0, 0, 4, 1, 1, 0);
  write_frame_cfg(1'b1, 1'b1, 0, 1, 0);
  pwr_latency(DOM_PLL, 1500, 100);
  pwr_latency(DOM_TX, 1200, 100);
  pwr_latency(DOM_RX, 800, 50);
  pwr_latency(DOM_ADC, 600, 50);
  pwr_hold(0, 16'hFFFF);
  wr(REG_FS_LATENCY, pwr_fs_latency(20));
  wr(REG_IRQ_EN, (1 << IRQ_TRIG_OVERRUN) | (1 << IRQ_LATE));
  commit_wait();

  note("a trigger and a software start while the PLL wakes");
  overruns = fw_model_info(INFO_OVERRUNS);
  trigger_pulse(3);
  while (pwr_req[DOM_PLL] == 1'b0) idle_cycles(1);
  idle_cycles(100);
  if (pwr_ack_sync[DOM_PLL]) fail("PLL settled already, the test plan needs it waking");
  trigger_pulse(2);
  idle_cycles(20);
  start_sw();
  check_pwr_status();
  wait_run_done();
  check_counters();
  if (fw_model_info(INFO_OVERRUNS) != overruns + 2) fail("the model did not drop both requests");
  if (frames_seen != 1) fail($sformatf("%0d frames, expected 1", frames_seen));
  pwr_expect_late(1'b0);

  note("a trigger in deep idle");
  wr(REG_IRQ_STATUS, 32'hFFF);
  wr(REG_PWR_IDLE, PWR_IDLE_EN | 64);
  commit_wait();
  wait_deep_idle(4000);
  idle_cycles(rnd_range(50, 300));
  if (!deep_idle) fail("deep idle left without a wake event");
  trigger_pulse(1);
  idle_cycles(4);
  if (deep_idle) fail("the trigger did not end deep idle");
  wait_run_done();
  check_counters();
  if (frames_seen != 2) fail($sformatf("%0d frames, expected 2", frames_seen));
  pwr_expect_late(1'b0);
  wait_deep_idle(4000);
  pwr_report_early();
endtask

// ============================================================================
// pwr_ack_missing
// ============================================================================

// PLL and TX are kept on across the frame, so their requests stay high long
// enough for ACK_TIMEOUT. ADC is released after every chirp and misses its
// acknowledge without reaching the timeout.
task automatic test_pwr_ack_missing();
  timing_s t;
  longint  timeouts;
  longint  late;
  longint  start;

  fw_model_pwr_enable(1, 1);
  t = '{tx_lead: 10, tx_lag: 10, rx_lead: 10, rx_lag: 10, adc_div: 1};
  write_timing(t);
  for (int p = 0; p < NUM_PROFILES; p++) write_profile(p, pwr_profile(t, 50, 100, 100, 200));
  for (int i = 0; i < 4; i++) wr(32'(REG_TABLE_BASE) + 4 * i, table_entry(i, 4'hF, rnd()));
  write_subframe(0, 0, 4, 3, 1, 0);
  pwr_latency(DOM_PLL, 300, 50);
  pwr_latency(DOM_TX, 200, 50);
  pwr_latency(DOM_RX, 100, 50);
  pwr_latency(DOM_ADC, 150, 50);
  pwr_hold(0, 1000);
  wr(REG_FS_LATENCY, pwr_fs_latency(0));
  wr(REG_IRQ_EN, (1 << IRQ_PWR_ERROR) | (1 << IRQ_LATE));
  pwr_controller(DOM_PLL, PWR_NEVER);
  pwr_controller(DOM_TX, PWR_NEVER);
  pwr_controller(DOM_ADC, PWR_NEVER);
  commit_wait();

  note("PLL, TX and ADC acknowledges withheld");
  timeouts = fw_model_pwr_info(PWR_INFO_TIMEOUTS);
  start    = cyc;
  start_sw();
  while (pwr_rise_at[DOM_TX] < start) idle_cycles(1);
  check_pwr_status_at(pwr_rise_at[DOM_PLL] + 1000);
  check_pwr_status_at(pwr_rise_at[DOM_TX] + 1001);
  wait_ft(1200);
  timeouts = fw_model_pwr_info(PWR_INFO_TIMEOUTS) - timeouts;
  if (timeouts != 2) fail($sformatf("%0d acknowledge timeouts in the model, expected 2", timeouts));
  check_pwr_status();
  check_counters();
  if (tx_rises != 0 || adc_samples != 0) fail("TX or ADC output without an acknowledge");

  note("the acknowledges come in mid-frame");
  wait_ft(3000);
  pwr_controller(DOM_PLL, PWR_EXACT);
  pwr_controller(DOM_TX, PWR_EXACT);
  pwr_controller(DOM_ADC, PWR_EXACT);
  idle_cycles(6);
  check_pwr_status();
  wait_run_done();
  check_counters();
  check_pwr_status();
  if (tx_rises == 0 || adc_samples == 0) fail("no TX or ADC output after the acknowledge came");
  pwr_expect_late(1'b1);

  note("a clean frame afterwards");
  late = fw_model_info(INFO_LATE_COUNT);
  play_frame();
  wait_run_done();
  check_counters();
  if (fw_model_info(INFO_LATE_COUNT) != late) fail("late events in the frame after recovery");
  pwr_report_early();
endtask

// ============================================================================
// pwr_k_rule
// ============================================================================

// The TX gap is 380 cycles. With HOLD_MIN 73, K is 380 and TX is released
// after every chirp, and its next request rises at the earliest cycle the K
// rule allows. With HOLD_MIN 74, K is 381 and TX is kept on.
task automatic test_pwr_k_rule();
  timing_s t;
  longint  releases;

  fw_model_pwr_enable(0, 1);
  t = '{tx_lead: 10, tx_lag: 10, rx_lead: 10, rx_lag: 10, adc_div: 1};
  write_timing(t);
  for (int p = 0; p < NUM_PROFILES; p++) write_profile(p, pwr_profile(t, 100, 50, 0, 0));
  for (int i = 0; i < 4; i++) wr(32'(REG_TABLE_BASE) + 4 * i, table_entry(i, 4'hF, rnd()));
  write_subframe(0, 0, 4, 2, 1, 0);
  pwr_latency(DOM_PLL, 100, 20);
  pwr_latency(DOM_TX, 200, 100);
  pwr_latency(DOM_RX, 0, 0);
  pwr_latency(DOM_ADC, 0, 0);
  wr(REG_FS_LATENCY, pwr_fs_latency(0));

  for (int hold = 73; hold <= 74; hold++) begin
    pwr_hold(hold, 16'hFFFF);
    commit_wait();
    releases = pwr_releases[DOM_TX];
    play_frame();
    wait_run_done();
    if (pwr_releases[DOM_TX] - releases != (hold == 73 ? 8 : 1)) begin
      fail($sformatf(
           "HOLD_MIN %0d: TX released %0d times in 8 chirps", hold, pwr_releases[DOM_TX] - releases
           ));
    end
  end
  check_counters();
  pwr_expect_late(1'b0);
  pwr_report_early();
endtask

// ============================================================================
// pwr_ack_drop
// ============================================================================

// HOLD_MIN is above every gap between uses, so each domain is kept on through
// the frame and its request stays high over every drop. A pin held low for n
// cycles leaves the domain unsettled for n cycles, from three cycles later.
// The synchronized acknowledge is low one cycle before that, while the domain
// is still settled and its output still high.
localparam int unsigned DROP_IDLE = 60;
localparam int unsigned DROP_STEPS = 120;
localparam int unsigned DROP_ADC_START = 40;
localparam int unsigned DROP_ADC_COUNT = 120;
localparam int unsigned DROP_HOLD = 400;
localparam int unsigned DROP_TIMEOUT = 12;
localparam int DROP_CHIRPS = 13;
localparam int unsigned DROP_LENGTH[6] = '{1, 2, 3, 5, 20, 37};
localparam int DROP_DOMAIN[3] = '{DOM_TX, DOM_RX, DOM_ADC};
localparam string DROP_NAME[3] = '{"TX", "RX", "ADC"};

// Use window of a domain in FT from the start of its chirp
function automatic void drop_window(input timing_s t, input int group, output int unsigned first,
                                    output int unsigned span);
  int unsigned ramp;
  int unsigned adc_on;
  ramp   = 4 * DROP_IDLE;
  adc_on = ramp + DROP_ADC_START;
  case (group)
    0: begin
      first = ramp - t.tx_lead;
      span  = t.tx_lead + 4 * DROP_STEPS + t.tx_lag;
    end
    1: begin
      first = adc_on - t.rx_lead;
      span  = t.rx_lead + DROP_ADC_COUNT * t.adc_div + t.rx_lag;
    end
    default: begin
      first = adc_on;
      span  = DROP_ADC_COUNT * t.adc_div;
    end
  endcase
endfunction

function automatic bit drop_output(input int group);
  case (group)
    0:       return tx_en != '0;
    1:       return rx_en;
    default: return adc_win;
  endcase
endfunction

// Holds the pin of one domain low so that the domain is not settled from
// cycle fall for length cycles
task automatic drop_ack(input int group, input longint fall, input int unsigned length);
  int d;
  d = DROP_DOMAIN[group];
  wait_until_cycle(fall - 4);
  if (cyc != fall - 4) begin
    fail($sformatf("%s drop planned for cycle %0d came too late", DROP_NAME[group], fall));
    return;
  end
  pwr_ack_drop[d] = 1'b1;
  fork
    begin
      idle_cycles(length);
      pwr_ack_drop[d] = 1'b0;
    end
    begin
      idle_cycles(2);
      if (!pwr_req[d] || pwr_ack_sync[d] || !pwr_sync_prev[d] || !drop_output(group)) begin
        fail($sformatf(
             "%s in cycle %0d: request %0b, acknowledge %0b, before %0b, output %0b, plan 1 0 1 1",
             DROP_NAME[group],
             fall - 1,
             pwr_req[d],
             pwr_ack_sync[d],
             pwr_sync_prev[d],
             drop_output(group)
             ));
      end
    end
  join
  wait_until_cycle(fall + length - 2);
  if (!pwr_req[d]) begin
    fail($sformatf("%s request fell during the drop of cycle %0d", DROP_NAME[group], fall));
  end
endtask

task automatic test_pwr_ack_drop();
  timing_s     t;
  longint      ft0;
  longint      fall;
  longint      rises;
  longint      timeouts;
  int          planned;
  int unsigned first;
  int unsigned span;
  int unsigned offset;
  int unsigned length;
  int unsigned chirp_cycles;
  int          group;

  fw_model_pwr_enable(1, 1);
  t = '{tx_lead: 20, tx_lag: 12, rx_lead: 16, rx_lag: 8, adc_div: 3};
  write_timing(t);
  for (int p = 0; p < NUM_PROFILES; p++) begin
    write_profile(p, pwr_profile(t, DROP_IDLE, DROP_STEPS, DROP_ADC_START, DROP_ADC_COUNT));
  end
  for (int i = 0; i < DROP_CHIRPS; i++) begin
    wr(32'(REG_TABLE_BASE) + 4 * i, table_entry(i % NUM_PROFILES, 4'hF, rnd()));
  end
  write_subframe(0, 0, DROP_CHIRPS, 1, 1, 0);
  pwr_latency(DOM_PLL, 100, 20);
  pwr_latency(DOM_TX, 150, 40);
  pwr_latency(DOM_RX, 80, 20);
  pwr_latency(DOM_ADC, 60, 20);
  wr(REG_FS_LATENCY, pwr_fs_latency(0));
  wr(REG_IRQ_EN, (1 << IRQ_PWR_ERROR) | (1 << IRQ_LATE));
  chirp_cycles = 4 * (DROP_IDLE + DROP_STEPS);

  // Each domain drops once in each group of three chirps, on the second or
  // the last cycle of its window or in between. The last chirp plays clean.
  for (int pass = 0; pass < 2; pass++) begin
    note(pass == 0 ? "acknowledge drops in mid-chirp" :
             $sformatf("acknowledge drops in mid-chirp with ACK_TIMEOUT %0d", DROP_TIMEOUT));
    pwr_hold(DROP_HOLD, pass == 0 ? 16'hFFFF : DROP_TIMEOUT);
    commit_wait();
    // Every WAKE_LAT is above ACK_TIMEOUT, so each domain also times out once
    // while it wakes for the frame
    rises    = tx_rises;
    timeouts = fw_model_pwr_info(PWR_INFO_TIMEOUTS);
    planned  = (pass == 1) ? NUM_DOMAINS : 0;
    start_sw();
    while (!fw_model_info(INFO_FRAME_BUSY)) idle_cycles(1);
    ft0 = fw_model_info(INFO_FRAME_FT0);
    for (int n = 0; n + 1 < DROP_CHIRPS; n++) begin
      group = n % 3;
      drop_window(t, group, first, span);
      case ((n / 3 + pass) % 4)
        0:       offset = 1;
        1:       offset = span - 1;
        default: offset = rnd_range(2, span - 2);
      endcase
      length = DROP_LENGTH[(n + n / 3 + 3 * pass) % 6];
      fall   = ft0 + n * chirp_cycles + first + offset;
      if (pass == 1 && length > DROP_TIMEOUT) planned++;
      note($sformatf("%s not settled from cycle %0d (FT %0d) for %0d cycle%s, window [%0d, %0d)",
                     DROP_NAME[group], fall, fall - ft0, length, length == 1 ? "" : "s",
                     n * chirp_cycles + first, n * chirp_cycles + first + span));
      // PWR_STATUS in the first unsettled cycle, or in the cycle before it
      // with ACK already low and SETTLED still high
      fork
        drop_ack(group, fall, length);
        begin
          check_pwr_status_at(n % 2 == 0 ? fall : fall - 1);
          if (pass == 1 && length > DROP_TIMEOUT) check_pwr_status_at(fall + DROP_TIMEOUT);
        end
      join
    end
    wait_run_done();
    check_counters();
    check_pwr_status();
    pwr_expect_late(1'b0);
    if (tx_rises - rises != DROP_CHIRPS * NUM_TX) begin
      fail($sformatf("%0d transmitter rises, expected %0d", tx_rises - rises,
                     DROP_CHIRPS * NUM_TX));
    end
    timeouts = fw_model_pwr_info(PWR_INFO_TIMEOUTS) - timeouts;
    if (timeouts != planned) begin
      fail($sformatf("%0d acknowledge timeouts in the model, the plan has %0d", timeouts, planned));
    end
  end
  pwr_report_early();
endtask

// ============================================================================
// pwr_random
// ============================================================================

// Latencies stay below 400 + 200 + 100, so LOOK stays under the shortest
// chirp and no domain ever has four stored intervals.
task automatic test_pwr_random();
  timing_s     t;
  profile_s    x;
  int unsigned len;
  int unsigned start;
  int unsigned last_sf;
  int unsigned count;

  fw_model_pwr_enable(0, 1);
  for (int d = 0; d < NUM_DOMAINS; d++) pwr_controller(d, PWR_RANDOM);
  for (int round = 0; round < 3; round++) begin
    t = random_timing(rnd() % 2 ? 8 : 40);
    write_timing(t);
    for (int p = 0; p < NUM_PROFILES; p++) begin
      x      = random_profile(t, 48, 0, 1'b1);
      x.idle = rnd_range(260, 400);
      write_profile(p, x);
    end
    last_sf = rnd_range(0, 2);
    for (int s = 0; s <= int'(last_sf); s++) begin
      len   = rnd_range(1, 5);
      start = rnd_range(0, TABLE_DEPTH - len);
      random_table(start, len);
      write_subframe(s, start, len, rnd_range(1, 3), rnd_range(1, 2), rnd_range(0, 400));
    end
    count = rnd_range(1, 2);
    write_frame_cfg(1'b1, 1'b0, last_sf, count, 0);
    for (int d = 0; d < NUM_DOMAINS; d++) pwr_latency(d, rnd_range(0, 400), rnd_range(0, 200));
    pwr_hold(rnd_range(0, 100), 16'hFFFF);
    wr(REG_FS_LATENCY, pwr_fs_latency(rnd_range(0, 300)));
    commit_wait();
    for (int f = 0; f < int'(count); f++) begin
      start_sw();
      case (rnd() % 4)
        0: begin
          wait_ft(rnd_range(0, 2000));
          check_pwr_status();
        end
        1: begin
          wait_ft(longint'(rnd_range(0, 2400)) - 400);
          note("ABORT");
          wr(REG_CTRL, 1 << CTRL_ABORT);
          fw_model_pwr_abort(cyc + 2);
          idle_cycles(4);
          check_pwr_status();
          wait_frame_done();
          break;
        end
        default: ;
      endcase
      wait_frame_done();
    end
    wait_run_done();
    check_counters();
  end
  pwr_expect_late(1'b0);
  expect_activity(50);
  pwr_report_early();
endtask

// ============================================================================
// deep_idle
// ============================================================================

// Frames of about 2,300 cycles every 14,000 cycles, so each gap holds more
// than 10,000 cycles of deep idle. With +VCD=<file> the DUT is dumped for a
// window of quiet deep idle only.
localparam int DEEP_WINDOW = 6000;

task automatic test_deep_idle();
  timing_s     t;
  string       vcd_file;
  bit          dump;
  int unsigned data;
  longint      drops;
  longint      rises;
  int          entries;

  dump = $value$plusargs("VCD=%s", vcd_file);
  if (dump) begin
    $dumpfile(vcd_file);
    $dumpvars(0, dut);
    $dumpoff;
  end

  fw_model_pwr_enable(0, 1);
  t = '{tx_lead: 8, tx_lag: 8, rx_lead: 8, rx_lag: 8, adc_div: 2};
  write_timing(t);
  for (int p = 0; p < NUM_PROFILES; p++) write_profile(p, pwr_profile(t, 40, 100, 40, 150));
  random_table(0, 4);
  write_subframe(0, 0, 4, 1, 1, 0);
  write_frame_cfg(1'b1, 1'b1, 0, 4, 3500);
  pwr_latency(DOM_PLL, 40, 20);
  pwr_latency(DOM_TX, 30, 20);
  pwr_latency(DOM_RX, 20, 10);
  pwr_latency(DOM_ADC, 20, 10);
  pwr_hold(0, 16'hFFFF);
  wr(REG_PWR_IDLE, PWR_IDLE_EN | 300);
  wr(REG_FS_LATENCY, pwr_fs_latency(20));
  commit_wait();

  note("periodic run, deep idle after the first frame");
  start_sw();
  wait_frame_done();
  wait_deep_idle(1000);
  drops = pwr_deep_drops;
  if (dump) $dumpon;
  idle_cycles(DEEP_WINDOW);
  if (dump) begin
    $dumpoff;
    $dumpflush;
  end
  if (pwr_deep_drops != drops) fail("deep idle left in a quiet gap");

  note("the period timer wakes the block for the second frame");
  while (frames_seen < 2) idle_cycles(1);
  wait_frame_done();
  pwr_expect_late(1'b0);

  note("APB read and write in deep idle");
  wait_deep_idle(1000);
  idle_cycles(100);
  check_reg(REG_STATUS);
  wait_deep_idle(100);
  check_pwr_status();
  wait_deep_idle(100);
  wr(REG_IRQ_EN, 1 << IRQ_FRAME_END);
  wait_deep_idle(100);
  rd(REG_IRQ_EN, data);
  if (data != 1 << IRQ_FRAME_END) fail($sformatf("IRQ_EN 0x%03x after a write in deep idle", data));
  wr(REG_IRQ_EN, 0);

  note("deep-idle flag, set by an entry and cleared by a one");
  wait_deep_idle(100);
  rd(REG_DEEP_IDLE_FLAG, data);
  if (data != 1) fail($sformatf("DEEP_IDLE_FLAG %0d after an entry", data));
  if (deep_idle) fail("a DEEP_IDLE_FLAG read did not end deep idle");
  wr(REG_DEEP_IDLE_FLAG, 0);
  rd(REG_DEEP_IDLE_FLAG, data);
  if (data != 1) fail($sformatf("DEEP_IDLE_FLAG %0d after a write of zero", data));
  wr(REG_DEEP_IDLE_FLAG, 1);
  rd(REG_DEEP_IDLE_FLAG, data);
  if (data != 0) fail($sformatf("DEEP_IDLE_FLAG %0d after a write of one", data));
  wait_deep_idle(100);
  rd(REG_DEEP_IDLE_FLAG, data);
  if (data != 1) fail($sformatf("DEEP_IDLE_FLAG %0d after the next entry", data));

  // Each access ends deep idle, and the read of the count shows the entry
  // that it ends
  note("deep-idle count of a known number of entries");
  entries = rnd_range(2, 5);
  wr(REG_DEEP_IDLE_CNT, 0);
  rises = pwr_deep_rises;
  for (int entry = 0; entry < entries; entry++) begin
    wait_deep_idle(100);
    idle_cycles(rnd_range(1, 40));
    if (entry < entries - 1) check_reg(REG_STATUS);
  end
  rd(REG_DEEP_IDLE_CNT, data);
  if (data != entries) fail($sformatf("DEEP_IDLE_CNT %0d after %0d entries", data, entries));
  if (deep_idle) fail("a DEEP_IDLE_CNT read did not end deep idle");

  note("a trigger in deep idle starts the third frame");
  wait_deep_idle(100);
  idle_cycles(rnd_range(100, 2000));
  trigger_pulse(2);
  while (frames_seen < 3) idle_cycles(1);
  wait_run_done();
  check_counters();
  if (frames_seen != 4) fail($sformatf("%0d frames, expected 4", frames_seen));
  pwr_expect_late(1'b0);

  note("deep idle after the run");
  wait_deep_idle(1000);
  idle_cycles(500);
  rd(REG_DEEP_IDLE_CNT, data);
  if (longint'(data) != pwr_deep_rises - rises) begin
    fail($sformatf("DEEP_IDLE_CNT %0d, %0d entries seen on o_deep_idle since the clear", data,
                   pwr_deep_rises - rises));
  end
  rd(REG_DEEP_IDLE_FLAG, data);
  if (data != 1) fail($sformatf("DEEP_IDLE_FLAG %0d after the run", data));
  $display("METRIC deep_idle_cycles=%0d entries=%0d", fw_model_pwr_info(PWR_INFO_DEEP_CYCLES),
           fw_model_pwr_info(PWR_INFO_DEEP_ENTRIES));
  if (fw_model_pwr_info(PWR_INFO_DEEP_ENTRIES) < 6) fail("fewer deep idle entries than planned");
  pwr_report_early();
endtask

// ============================================================================
// Dispatch
// ============================================================================

task automatic run_test_pwr(input string name, output bit found);
  found = 1'b1;
  case (name)
    "pwr_b2b_release":    test_pwr_b2b_release();
    "pwr_slow_ack":       test_pwr_slow_ack();
    "pwr_skip_tx":        test_pwr_skip_tx();
    "pwr_skip_tx_hold":   test_pwr_skip_tx_hold();
    "pwr_trigger_waking": test_pwr_trigger_waking();
    "pwr_ack_missing":    test_pwr_ack_missing();
    "pwr_k_rule":         test_pwr_k_rule();
    "pwr_ack_drop":       test_pwr_ack_drop();
    "pwr_random":         test_pwr_random();
    "deep_idle":          test_deep_idle();
    default:              found = 1'b0;
  endcase
endtask

`endif
