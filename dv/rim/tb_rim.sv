// ============================================================================
// tb_rim.sv : interference block self-checking testbench
// ============================================================================

module tb_rim
  import fw_rim_tb_pkg::*;
#(
    parameter int NUM_RX = 4
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int HALF_PERIOD = 833;
  localparam int STREAM_SKEW = 1;
  localparam int APB_SKEW = 2;
  localparam int TEST_SKEW = 3;
  localparam int APB_TIMEOUT = 40;
  localparam int DATA_W = NUM_RX * SMP_W;
  localparam int unsigned CH_ALL = (1 << NUM_RX) - 1;

  // ==========================================================================
  // DUT signals
  // ==========================================================================

  logic              clk;
  logic              rst_n;
  logic              psel;
  logic              penable;
  logic              pwrite;
  logic [      11:0] paddr;
  logic [      31:0] pwdata;
  logic [       3:0] pstrb;
  logic [       2:0] pprot;
  logic [      31:0] prdata;
  logic              pready;
  logic              pslverr;
  logic              irq;
  logic              in_valid;
  logic              in_first;
  logic              in_last;
  logic [DATA_W-1:0] in_data;
  logic              out_valid;
  logic              out_first;
  logic              out_last;
  logic [DATA_W-1:0] out_data;
  logic [NUM_RX-1:0] out_mask;
  logic              rpt_valid;
  logic [      15:0] rpt_masked;
  logic [      15:0] rpt_bursts;
  logic              rpt_heavy;
  logic              rpt_tag_error;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  fw_rim_top #(
      .NUM_RX(NUM_RX)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .i_pprot        (pprot),
      .o_prdata       (prdata),
      .o_pready       (pready),
      .o_pslverr      (pslverr),
      .o_irq          (irq),
      .i_smp_valid    (in_valid),
      .i_smp_first    (in_first),
      .i_smp_last     (in_last),
      .i_smp_data     (in_data),
      .o_smp_valid    (out_valid),
      .o_smp_first    (out_first),
      .o_smp_last     (out_last),
      .o_smp_data     (out_data),
      .o_smp_mask     (out_mask),
      .o_rpt_valid    (rpt_valid),
      .o_rpt_masked   (rpt_masked),
      .o_rpt_bursts   (rpt_bursts),
      .o_rpt_heavy    (rpt_heavy),
      .o_rpt_tag_error(rpt_tag_error)
  );

  // ==========================================================================
  // Clock and run state
  // ==========================================================================

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  typedef struct {
    bit          write;
    int unsigned addr;
    int unsigned wdata;
    logic [3:0]  strb;
  } apb_request_s;

  // One accepted vector on its way through the block
  typedef struct {
    longint a;
    int     chirp;
    int     pos;
    longint ready;
  } flight_s;

  string        test_name;
  int unsigned  seed;
  longint       cyc;  // free-running cycle count, also in reset
  longint       watchdog_limit;
  int           errors;
  int           max_errors;
  string        first_error;
  int           reset_cycles;

  // stream
  vector_s      stream_q          [$];
  longint       stream_last;
  longint       stream_sent;
  flight_s      flight_q          [$];
  int           chirp_id;
  int           chirp_pos;
  int           change_chirp;
  bit           chirp_open;
  longint       last_out;
  longint       out_count;
  longint       in_count;
  longint       max_latency;
  longint       max_drain;
  longint       last_close;
  int           missing_reported;

  // APB
  apb_request_s apb_request;
  int unsigned  apb_posted;
  int unsigned  apb_served;
  int unsigned  apb_rdata;
  bit           apb_err;
  bit           apb_random_idle;
  int           apb_idle_left;
  int           apb_access;
  bit           apb_exp_err;
  int unsigned  apb_exp_rdata;
  int unsigned  apb_care;
  longint       apb_first;
  bit           apb_write_now;
  int unsigned  apb_addr_now;
  longint       refusals_pending;

  // background traffic
  bit           traffic_stop;

  // ==========================================================================
  // Reporting
  // ==========================================================================

  function automatic void fail(input string reason);
    errors++;
    if (errors == 1) first_error = reason;
    if (errors <= max_errors) $display("ERROR cycle %0d: %s", cyc, reason);
  endfunction

  function automatic void note(input string step);
    $display("cycle %0d: %s", cyc, step);
  endfunction

  function automatic longint info(input int what);
    return fw_rim_model_info(what);
  endfunction

  task automatic finish_test();
    string text;
    text = fw_rim_model_message();
    while (text != "") begin
      fail(text);
      text = fw_rim_model_message();
    end
    $display("METRIC rim_stream in=%0d out=%0d chirps=%0d max_latency=%0d max_drain=%0d",
             in_count, out_count, info(INFO_CHIRPS), max_latency, max_drain);
    $display("METRIC rim_events masked=%0d bursts=%0d detections=%0d tapered=%0d clips=%0d heavy=%0d saturated=%0d starved=%0d bridged=%0d held_off=%0d",
             info(INFO_MASKED), info(INFO_BURSTS), info(INFO_DETECTIONS), info(INFO_TAPERED),
             info(INFO_CLIPS), info(INFO_HEAVY), info(INFO_SATURATED), info(INFO_STARVES),
             info(INFO_BRIDGED), info(INFO_HELD_OFF));
    $display("METRIC rim_control changes=%0d refused=%0d pending_refusals=%0d applies_ignored=%0d tag_errors=%0d strays=%0d level_loads=%0d",
             info(INFO_CHANGES), info(INFO_REFUSED), refusals_pending, info(INFO_APPLY_IGNORED),
             info(INFO_TAG_ERRORS), info(INFO_STRAYS), info(INFO_LEVEL_LOADS));
    if (errors == 0) begin
      $display("RESULT PASS %s seed=%0d", test_name, seed);
      $finish;
    end else begin
      $display("RESULT FAIL %s seed=%0d %s", test_name, seed, first_error);
      $fatal(1, "%s failed: %s", test_name, first_error);
    end
  endtask

  // ==========================================================================
  // Monitor
  // ==========================================================================

  // The first reset edge clears the flops, so outputs are checked from the
  // second reset cycle on
  function automatic void check_reset_outputs();
    if (pready !== 1'b0) fail("o_pready high in reset");
    if (pslverr !== 1'b0) fail("o_pslverr high in reset");
    if (prdata !== '0) fail($sformatf("o_prdata 0x%08x in reset", prdata));
    if (irq !== 1'b0) fail("o_irq high in reset");
    if ({out_valid, out_first, out_last, out_mask} !== '0 || out_data !== '0)
      fail("sample outputs not zero in reset");
    if ({rpt_valid, rpt_heavy, rpt_tag_error} !== '0 || {rpt_masked, rpt_bursts} !== '0)
      fail("report outputs not zero in reset");
  endfunction

  function automatic void check_known();
    if ($isunknown({out_valid, rpt_valid, irq, pready}))
      fail("unknown value on o_smp_valid, o_rpt_valid, o_irq or o_pready");
    else if ($isunknown({out_first, out_last, out_data, out_mask}))
      fail("unknown value on the sample outputs");
    else if ($isunknown({rpt_masked, rpt_bursts, rpt_heavy, rpt_tag_error}))
      fail("unknown value on the report outputs");
    else if (pready && ($isunknown(prdata) || $isunknown(pslverr)))
      fail("unknown value on o_prdata or o_pslverr");
  endfunction

  function automatic int channel(input logic [DATA_W-1:0] data, input int c);
    return int'($signed(data[SMP_W*c+:SMP_W]));
  endfunction

  // The first access cycle asks the model for the verdict and the value, and
  // the third must carry them
  function automatic void apb_monitor();
    if (!psel) begin
      if (apb_access != 0) fail("PSEL dropped in an access phase");
      apb_access = 0;
      return;
    end
    if (!penable) begin
      apb_access = 0;
      return;
    end
    apb_access++;
    if (apb_access == 1) begin
      apb_first     = cyc;
      apb_write_now = pwrite;
      apb_addr_now  = 32'(paddr);
      apb_exp_err   = fw_rim_model_apb(cyc, int'(pwrite), 32'(paddr), pwdata, int'(pstrb),
                                       apb_exp_rdata) != 0;
      apb_care      = pwrite ? 32'hFFFF_FFFF : fw_rim_model_care(cyc, 32'(paddr));
      if (apb_exp_err && pwrite && paddr >= REG_MODE && paddr <= REG_HEAVY_LIMIT
          && paddr[1:0] == 2'b00 && pstrb == 4'hF && info(INFO_PENDING) != 0)
        refusals_pending++;
    end
    if (apb_access < REG_WAIT + 1) begin
      if (pready) fail($sformatf("o_pready in access cycle %0d of 0x%03x", apb_access, paddr));
      return;
    end
    if (apb_access == REG_WAIT + 1 && !pready) begin
      fail($sformatf("no o_pready in access cycle %0d of 0x%03x", apb_access, paddr));
      return;
    end
    if (!pready) return;
    if (pslverr !== apb_exp_err)
      fail($sformatf("%s 0x%03x: PSLVERR %0b, expected %0b", apb_write_now ? "write" : "read",
                     apb_addr_now, pslverr, apb_exp_err));
    if (apb_write_now || apb_exp_err) begin
      if (prdata !== '0)
        fail($sformatf("o_prdata 0x%08x on a write or refused transfer to 0x%03x", prdata,
                       apb_addr_now));
    end else if ((prdata & apb_care) !== (apb_exp_rdata & apb_care)) begin
      fail($sformatf("read 0x%03x (first access cycle %0d): 0x%08x, expected 0x%08x (care 0x%08x)",
                     apb_addr_now, apb_first, prdata, apb_exp_rdata, apb_care));
    end
    apb_access = 0;
  endfunction

  // Ready times of the ready rule: DELAY places later in the chirp, or the
  // close of the chirp, plus OUT_LAT
  function automatic void mark_close(input int chirp, input longint at);
    for (int i = flight_q.size() - 1; i >= 0; i--) begin
      if (flight_q[i].chirp != chirp) break;
      if (flight_q[i].ready < 0) flight_q[i].ready = at + OUT_LAT;
    end
    last_close = at;
  endfunction

  function automatic void input_monitor();
    int      flags;
    int      d[MAX_RX];
    flight_s f;
    if (!in_valid) return;
    for (int c = 0; c < MAX_RX; c++) d[c] = c < NUM_RX ? channel(in_data, c) : 0;
    flags = fw_rim_model_vector(cyc, int'(in_first), int'(in_last), d[0], d[1], d[2], d[3]);
    if ((flags & VEC_CLOSES_OPEN) != 0) mark_close(chirp_id, cyc);
    if ((flags & VEC_ACCEPTED) == 0) return;
    in_count++;
    if ((flags & VEC_STARTS) != 0) begin
      chirp_id++;
      chirp_pos = 0;
      if ((flags & VEC_TOOK_CHANGE) != 0) begin
        change_chirp = chirp_id;
        note($sformatf("chirp %0d takes the change", chirp_id));
      end
    end else begin
      chirp_pos++;
    end
    f.a     = cyc;
    f.chirp = chirp_id;
    f.pos   = chirp_pos;
    f.ready = -1;
    flight_q.push_back(f);
    if (chirp_pos >= DELAY) begin
      int at;
      at = flight_q.size() - 1 - DELAY;
      if (at < 0 || flight_q[at].chirp != chirp_id || flight_q[at].pos != chirp_pos - DELAY)
        fail($sformatf("vector %0d of chirp %0d left before it was ready", chirp_pos - DELAY,
                       chirp_id));
      else if (flight_q[at].ready < 0) flight_q[at].ready = cyc + OUT_LAT;
    end
    chirp_open = 1'b1;
    if ((flags & VEC_CLOSES_SELF) != 0) begin
      mark_close(chirp_id, cyc);
      chirp_open = 1'b0;
    end
  endfunction

  function automatic void check_zero_outputs();
    if (!out_valid && ({out_first, out_last, out_mask} != '0 || out_data != '0))
      fail("sample outputs not zero with o_smp_valid low");
    if (!rpt_valid && ({rpt_heavy, rpt_tag_error} != '0 || {rpt_masked, rpt_bursts} != '0))
      fail("report outputs not zero with o_rpt_valid low");
    if (rpt_valid && !(out_valid && out_last)) fail("o_rpt_valid without o_smp_last");
  endfunction

  function automatic void output_monitor();
    longint  expect_at;
    bit      known;
    flight_s f;
    int      first;
    int      last;
    int      mask;
    int      y[MAX_RX];
    int      masked;
    int      bursts;
    int      heavy;
    int      tag_error;

    check_zero_outputs();
    known     = flight_q.size() != 0 && flight_q[0].ready >= 0;
    expect_at = 0;
    if (known) expect_at = flight_q[0].ready > last_out + 1 ? flight_q[0].ready : last_out + 1;

    if (!out_valid) begin
      if (known && expect_at == cyc) begin
        if (!missing_reported)
          fail($sformatf("output %0d (vector %0d of chirp %0d, presented in cycle %0d) missing",
                         out_count, flight_q[0].pos, flight_q[0].chirp, flight_q[0].a));
        missing_reported = 1;
      end
      return;
    end

    if (flight_q.size() == 0) begin
      fail($sformatf("output %0d with no vector in flight", out_count));
      last_out = cyc;
      return;
    end
    f = flight_q.pop_front();
    if (!known) begin
      fail($sformatf("output %0d (vector %0d of chirp %0d) left in cycle %0d before it was ready",
                     out_count, f.pos, f.chirp, cyc));
    end else if (expect_at != cyc) begin
      fail($sformatf("output %0d (vector %0d of chirp %0d, presented %0d, ready %0d) left in cycle %0d, expected %0d",
                     out_count, f.pos, f.chirp, f.a, f.ready, cyc, expect_at));
    end
    missing_reported = 0;
    if (cyc - f.a > max_latency) max_latency = cyc - f.a;
    if (f.ready >= 0 && cyc - last_close > max_drain && f.ready == last_close + OUT_LAT)
      max_drain = cyc - last_close;
    last_out = cyc;

    if (!fw_rim_model_pop(cyc, first, last, mask, y[0], y[1], y[2], y[3], masked, bursts, heavy,
                          tag_error)) begin
      fail($sformatf("output %0d: the model has no vector ready", out_count));
      out_count++;
      return;
    end
    if (out_first !== 1'(first) || out_last !== 1'(last))
      fail($sformatf("output %0d (vector %0d of chirp %0d): first/last %0b%0b, expected %0b%0b",
                     out_count, f.pos, f.chirp, out_first, out_last, first[0], last[0]));
    if (out_mask !== NUM_RX'(mask))
      fail($sformatf("output %0d (vector %0d of chirp %0d): mask 0x%0x, expected 0x%0x", out_count,
                     f.pos, f.chirp, out_mask, mask));
    for (int c = 0; c < NUM_RX; c++) begin
      if (channel(out_data, c) != y[c])
        fail($sformatf("output %0d (vector %0d of chirp %0d) channel %0d: %0d, expected %0d",
                       out_count, f.pos, f.chirp, c, channel(out_data, c), y[c]));
    end
    if (rpt_valid !== 1'(last)) begin
      fail($sformatf("output %0d: o_rpt_valid %0b, expected %0b", out_count, rpt_valid, last[0]));
    end else if (last && ({rpt_masked, rpt_bursts, rpt_heavy, rpt_tag_error}
                          !== {16'(masked), 16'(bursts), 1'(heavy), 1'(tag_error)})) begin
      fail($sformatf("report of chirp %0d: masked %0d bursts %0d heavy %0b tag %0b, expected %0d %0d %0b %0b",
                     f.chirp, rpt_masked, rpt_bursts, rpt_heavy, rpt_tag_error, masked, bursts,
                     heavy[0], tag_error[0]));
    end
    out_count++;
  endfunction

  function automatic void flush_stream_state();
    flight_q.delete();
    chirp_open       = 1'b0;
    last_out         = -1000;
    missing_reported = 0;
    apb_access       = 0;
  endfunction

  always @(negedge clk) begin
    cyc++;
    if (cyc > watchdog_limit) begin
      fail($sformatf("watchdog after %0d cycles", cyc));
      finish_test();
    end
    if (!rst_n) begin
      if (reset_cycles == 0) begin
        fw_rim_model_reset();
        flush_stream_state();
      end else begin
        check_reset_outputs();
      end
      reset_cycles++;
    end else begin
      reset_cycles = 0;
      check_known();
      fw_rim_model_tick(cyc);
      if (irq !== 1'(fw_rim_model_irq()))
        fail($sformatf("o_irq %0b, expected %0b", irq, fw_rim_model_irq()));
      apb_monitor();
      input_monitor();
      output_monitor();
    end
    if (errors > max_errors) finish_test();
  end

  // ==========================================================================
  // Stream driver
  // ==========================================================================

  // The stream, the APB driver and the tests act 1, 2 and 3 ps after the
  // rising edge, so that their order, and that of their draws from the one
  // random source, is the same in every simulator. Vectors are driven in
  // reset too, since the block may be reset alone.
  initial begin : stream_driver
    vector_s v;
    forever begin
      @(posedge clk);
      #(STREAM_SKEW);
      in_valid = 1'b0;
      in_first = 1'(rnd());
      in_last  = 1'(rnd());
      in_data  = {rnd(), rnd()};
      if (stream_q.size() != 0 && cyc + 1 >= stream_last + longint'(stream_q[0].gap)) begin
        v           = stream_q.pop_front();
        in_valid    = 1'b1;
        in_first    = v.first;
        in_last     = v.last;
        in_data     = v.data[DATA_W-1:0];
        stream_last = cyc + 1;
        stream_sent++;
      end
    end
  end

  `include "fw_rim_tb_stim.svh"

  // ==========================================================================
  // APB driver
  // ==========================================================================

  // PREADY is sampled at the falling edge, so back-to-back transfers need no
  // extra cycle
  task automatic apb_run();
    int access;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = apb_request.write;
    paddr   = 12'(apb_request.addr);
    pwdata  = apb_request.write ? apb_request.wdata : rnd();
    pstrb   = apb_request.write ? apb_request.strb : 4'h0;
    pprot   = 3'(rnd());
    apb_err = 1'b1;
    apb_rdata = 0;
    @(posedge clk);
    #(APB_SKEW);
    if (!rst_n) begin
      psel = 1'b0;
      return;
    end
    penable = 1'b1;
    access  = 1;
    forever begin
      @(negedge clk);
      if (!rst_n) return;
      if (pready) break;
      if (access > APB_TIMEOUT) begin
        fail($sformatf("no PREADY for 0x%03x after %0d access cycles", apb_request.addr, access));
        return;
      end
      @(posedge clk);
      #(APB_SKEW);
      access++;
    end
    apb_rdata = prdata;
    apb_err   = pslverr;
    #1;
  endtask

  // Every transfer runs in this one process, and the tests hand it requests
  initial begin : apb_server
    apb_posted    = 0;
    apb_served    = 0;
    apb_idle_left = 0;
    forever begin
      @(posedge clk);
      #(APB_SKEW);
      if (!rst_n || apb_posted == apb_served || apb_idle_left > 0) begin
        psel    = 1'b0;
        penable = 1'b0;
        pwrite  = 1'(rnd());
        paddr   = 12'(rnd());
        pwdata  = rnd();
        pstrb   = 4'(rnd());
        pprot   = 3'(rnd());
        if (apb_idle_left > 0) apb_idle_left--;
        if (!rst_n) apb_served = apb_posted;
      end else begin
        apb_run();
        apb_served++;
        apb_idle_left = apb_random_idle && rnd_chance(50) ? int'(rnd_range(1, 4)) : 0;
      end
    end
  end

  task automatic apb_xfer(input bit write, input int unsigned addr, input int unsigned wdata,
                          input logic [3:0] strb, output int unsigned rdata, output bit err);
    apb_request.write = write;
    apb_request.addr  = addr;
    apb_request.wdata = wdata;
    apb_request.strb  = strb;
    apb_posted++;
    wait (apb_served == apb_posted);
    rdata = apb_rdata;
    err   = apb_err;
  endtask

  // ==========================================================================
  // Register helpers
  // ==========================================================================

  task automatic wr(input int unsigned addr, input int unsigned data);
    int unsigned rdata;
    bit          err;
    apb_xfer(1'b1, addr, data, 4'hF, rdata, err);
  endtask

  task automatic wr_err(input int unsigned addr, input int unsigned data, output bit err);
    int unsigned rdata;
    apb_xfer(1'b1, addr, data, 4'hF, rdata, err);
  endtask

  task automatic wr_strb(input int unsigned addr, input int unsigned data, input logic [3:0] strb);
    int unsigned rdata;
    bit          err;
    apb_xfer(1'b1, addr, data, strb, rdata, err);
  endtask

  task automatic rd(input int unsigned addr, output int unsigned data);
    bit err;
    apb_xfer(1'b0, addr, 0, 4'h0, data, err);
  endtask

  task automatic check_reg(input int unsigned addr);
    int unsigned data;
    rd(addr, data);
  endtask

  task automatic idle_cycles(input int n);
    repeat (n) begin
      @(posedge clk);
      #(TEST_SKEW);
    end
  endtask

  task automatic check_regs();
    for (int unsigned a = REG_ID; a <= REG_TAG_COUNT; a += 4) check_reg(a);
    for (int unsigned a = REG_RPT_MASKED; a <= REG_RPT_FLAGS; a += 4) check_reg(a);
    for (int c = 0; c < MAX_RX; c++) check_reg(REG_LEVEL + 4 * c);
  endtask

  task automatic wait_stream();
    while (stream_q.size() != 0) idle_cycles(1);
    idle_cycles(2);
  endtask

  // Every closed chirp out, no more than the longest drain later
  task automatic wait_drained(input longint limit = 400);
    longint start;
    wait_stream();
    start = cyc;
    while (flight_q.size() != 0 && (chirp_open ? flight_q[0].ready >= 0 : 1'b1)) begin
      idle_cycles(1);
      if (cyc - start > limit + DELAY + OUT_LAT) begin
        fail($sformatf("%0d vectors still held %0d cycles after the stream ended",
                       flight_q.size(), cyc - start));
        finish_test();
      end
    end
  endtask

  // Reads whose STATUS and LEVEL bits are exact
  task automatic check_quiet();
    idle_cycles(QUIET + 2);
    check_reg(REG_STATUS);
    for (int c = 0; c < MAX_RX; c++) check_reg(REG_LEVEL + 4 * c);
  endtask

  task automatic clear_counters();
    for (int unsigned a = REG_CHIRP_COUNT; a <= REG_TAG_COUNT; a += 4) wr(a, rnd());
    wr(REG_IRQ_STATUS, IRQ_ALL);
  endtask

  task automatic do_reset(input int cycles);
    @(posedge clk);
    #(TEST_SKEW);
    note($sformatf("reset for %0d cycles", cycles));
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    #(TEST_SKEW);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // A build may hold one group of tests, which keeps Verilator's model small.
  // Without a group named it holds them all.
`ifndef FW_TB_GROUP_CTRL
`ifndef FW_TB_GROUP_STREAM
`ifndef FW_TB_GROUP_APPLY
`ifndef FW_TB_GROUP_GAP
  `define FW_TB_GROUP_CTRL
  `define FW_TB_GROUP_STREAM
  `define FW_TB_GROUP_APPLY
  `define FW_TB_GROUP_GAP
`endif
`endif
`endif
`endif

  `include "fw_rim_tb_tests.svh"
  `include "fw_rim_tb_tests_stream.svh"
  `include "fw_rim_tb_tests_apply.svh"
  `include "fw_rim_tb_tests_gap.svh"

  task automatic run_test(input string name);
    bit found;
    found = 1'b0;
`ifdef FW_TB_GROUP_CTRL
    if (!found) run_test_ctrl(name, found);
`endif
`ifdef FW_TB_GROUP_STREAM
    if (!found) run_test_stream(name, found);
`endif
`ifdef FW_TB_GROUP_APPLY
    if (!found) run_test_apply(name, found);
`endif
`ifdef FW_TB_GROUP_GAP
    if (!found) run_test_gap(name, found);
`endif
    if (!found) begin
      fail($sformatf("unknown test %s in this build", name));
      finish_test();
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    rst_n            = 1'b0;
    psel             = 1'b0;
    penable          = 1'b0;
    pwrite           = 1'b0;
    paddr            = '0;
    pwdata           = '0;
    pstrb            = '0;
    pprot            = '0;
    in_valid         = 1'b0;
    in_first         = 1'b0;
    in_last          = 1'b0;
    in_data          = '0;
    reset_cycles     = 0;
    cyc              = 0;
    errors           = 0;
    stream_last      = -1000;
    stream_sent      = 0;
    chirp_id         = 0;
    chirp_pos        = 0;
    change_chirp     = 0;
    chirp_open       = 1'b0;
    last_out         = -1000;
    out_count        = 0;
    in_count         = 0;
    max_latency      = 0;
    max_drain        = 0;
    last_close       = -1000;
    missing_reported = 0;
    apb_access       = 0;
    apb_random_idle  = 1'b1;
    refusals_pending = 0;
    traffic_stop     = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 3_000_000;
    if (!$value$plusargs("MAX_ERRORS=%d", max_errors)) max_errors = 20;
    rnd_seed(seed);
    fw_rim_model_init(NUM_RX);
    fw_rim_model_trace($test$plusargs("TRACE") ? 1 : 0);
    $display("TEST %s seed=%0d build NUM_RX=%0d", test_name, seed, NUM_RX);

    do_reset(int'(rnd_range(2, 8)));
    run_test(test_name);
    wait_drained();
    idle_cycles(16);
    finish_test();
  end

endmodule
