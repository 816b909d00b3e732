// ============================================================================
// tb_rlc.sv : calibration engine self-checking testbench
// ============================================================================

module tb_rlc
  import fw_rlc_tb_pkg::*;
#(
    parameter int NUM_PROFILES = 16
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int HALF_PERIOD = 833;
  localparam int STREAM_SKEW = 1;
  localparam int APB_SKEW = 2;
  localparam int TEST_SKEW = 3;
  localparam int APB_TIMEOUT = 40;
  localparam int PLANT_DEPTH = 1024;
  localparam int unsigned PROF_ALL = (1 << NUM_PROFILES) - 1;

  // ==========================================================================
  // DUT signals
  // ==========================================================================

  logic        clk;
  logic        rst_n;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [12:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
  logic [31:0] fcw_in;
  logic        fcw_in_valid;
  logic        fcw_in_start;
  logic        fcw_in_ramp;
  logic [ 3:0] fcw_in_profile;
  logic [31:0] fcw_out;
  logic        fcw_out_valid;
  logic [15:0] err;
  logic        err_valid;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  fw_rlc_top #(
      .NUM_PROFILES(NUM_PROFILES)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (pprot),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_irq        (irq),
      .i_fcw        (fcw_in),
      .i_fcw_valid  (fcw_in_valid),
      .i_fcw_start  (fcw_in_start),
      .i_fcw_ramp   (fcw_in_ramp),
      .i_fcw_profile(fcw_in_profile),
      .o_fcw        (fcw_out),
      .o_fcw_valid  (fcw_out_valid),
      .i_err        (err),
      .i_err_valid  (err_valid)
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

  string        test_name;
  int unsigned  seed;
  longint       cyc;  // cycle since reset release, -1 in reset
  longint       tick;  // free-running cycle count
  longint       watchdog_limit;
  int           errors;
  int           max_errors;
  string        first_error;
  bit           rst_prev;
  int           reset_cycles;

  // stream
  update_s      stream_q          [$];
  longint       stream_last;
  longint       stream_sent;
  bit           stream_open;
  longint       stream_open_last;
  int           stream_pos;
  longint       effect_tick       [$];
  int           effect_pos        [$];
  int unsigned  effect_word       [$];
  int           effect_now;
  int unsigned  effect_fcw;

  // error samples
  err_rate_e    err_rate;
  err_value_e   err_value;
  int           err_period;
  int           err_percent;
  int           err_magnitude;
  int           err_burst_left;
  int           err_gap_left;
  int           plant_meas_lat;
  int           plant_lead;
  int           plant_length;
  int           corr_hist         [PLANT_DEPTH];
  int           pos_hist          [PLANT_DEPTH];

  // APB
  apb_request_s apb_request;
  int unsigned  apb_posted;
  int unsigned  apb_served;
  int unsigned  apb_rdata;
  bit           apb_err;
  bit           apb_random_idle;
  longint       apb_first_access;
  int           apb_idle_left;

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
    return fw_rlc_model_info(what);
  endfunction

  task automatic finish_test();
    string text;
    text = fw_rlc_model_message();
    while (text != "") begin
      fail(text);
      text = fw_rlc_model_message();
    end
    $display("METRIC rlc_outputs=%0d samples=%0d windows=%0d node_writes=%0d retired=%0d",
             info(INFO_OUTPUTS), info(INFO_SAMPLES), info(INFO_WINDOWS), info(INFO_NODE_WRITES),
             info(INFO_RETIRED));
    $display("METRIC rlc_apb table_wait_max=%0d open_refused=%0d open_accepted=%0d",
             info(INFO_TABLE_WAIT_MAX), info(INFO_OPEN_REFUSED), info(INFO_OPEN_ACCEPTED));
    $display("METRIC rlc_events applied=%0d learned=%0d skipped=%0d fcw_sat=%0d tag=%0d missing=%0d node_sat=%0d ambiguous=%0d",
             info(INFO_APPLIED), info(INFO_LEARNED), info(INFO_SKIPPED), info(INFO_FCW_SAT),
             info(INFO_TAG_ERRORS), info(INFO_MISSING), info(INFO_NODE_SAT), info(INFO_AMBIGUOUS));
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
    if (fcw_out !== '0) fail($sformatf("o_fcw 0x%08x in reset", fcw_out));
    if (fcw_out_valid !== 1'b0) fail("o_fcw_valid high in reset");
  endfunction

  function automatic void check_known();
    if ($isunknown(fcw_out_valid) || $isunknown(irq) || $isunknown(pready))
      fail("unknown value on o_fcw_valid, o_irq or o_pready");
    else if (fcw_out_valid && $isunknown(fcw_out)) fail("unknown value on o_fcw");
    else if (pready && ($isunknown(prdata) || $isunknown(pslverr)))
      fail("unknown value on o_prdata or o_pslverr");
  endfunction

  function automatic void model_step();
    int    total;
    string text;
    total = fw_rlc_model_cycle(
        cyc,
        fcw_in,
        int'(fcw_in_valid),
        int'(fcw_in_start),
        int'(fcw_in_ramp),
        int'(fcw_in_profile),
        int'($signed(err)),
        int'(err_valid),
        int'(psel),
        int'(penable),
        int'(pwrite),
        32'(paddr),
        pwdata,
        int'(pstrb),
        fcw_out,
        int'(fcw_out_valid),
        int'(irq),
        prdata,
        int'(pready),
        int'(pslverr)
    );
    if (total != 0) begin
      text = fw_rlc_model_message();
      while (text != "") begin
        fail(text);
        text = fw_rlc_model_message();
      end
    end
  endfunction

  always @(negedge clk) begin
    if (tick > watchdog_limit) begin
      fail($sformatf("watchdog after %0d cycles", tick));
      finish_test();
    end
    if (!rst_n) begin
      if (reset_cycles > 0) check_reset_outputs();
      reset_cycles++;
      cyc = -1;
    end else begin
      if (!rst_prev) fw_rlc_model_reset();
      reset_cycles = 0;
      cyc++;
      check_known();
      model_step();
    end
    rst_prev = rst_n;
    if (errors > max_errors) finish_test();
  end

  always @(posedge clk) tick++;

  // ==========================================================================
  // Stream and error samples
  // ==========================================================================

  // A fixed bow over the ramp, which the engine must learn to cancel
  function automatic int plant_distortion(input int pos);
    longint bow;
    if (pos < 0) return 0;
    bow = longint'(pos) * longint'(plant_length - pos);
    return int'((bow * 24000) / (longint'(plant_length) * plant_length)) - 3000 + (pos % 7) * 40;
  endfunction

  function automatic void track_update(input update_s u);
    int pos;
    pos = -1;
    if (u.start) begin
      stream_open = 1'b1;
      stream_pos  = 0;
      pos         = 0;
    end else if (u.ramp && stream_open && tick == stream_open_last + TICK) begin
      stream_pos++;
      pos = stream_pos;
    end else begin
      stream_open = 1'b0;
    end
    if (stream_open) stream_open_last = tick;
    effect_tick.push_back(tick + TICK);
    effect_pos.push_back(pos);
    effect_word.push_back(u.fcw);
  endfunction

  // The PLL follows the word in effect LEAD cycles before the measurement,
  // with the distortion of its position, and reports the error against the
  // word it holds at the measurement instant
  function automatic int plant_error();
    longint tau;
    longint w;
    int     at_tau;
    int     at_w;
    tau    = tick - plant_meas_lat;
    w      = tau - plant_lead;
    at_tau = int'((tau + 4 * PLANT_DEPTH) % PLANT_DEPTH);
    at_w   = int'((w + 4 * PLANT_DEPTH) % PLANT_DEPTH);
    return corr_hist[at_w] + plant_distortion(pos_hist[at_w]) - corr_hist[at_tau];
  endfunction

  function automatic bit err_fire();
    case (err_rate)
      ERR_EVERY:  return 1'b1;
      ERR_PERIOD: return (tick % err_period) == 0;
      ERR_BURST: begin
        if (err_burst_left > 0) begin
          err_burst_left--;
          return 1'b1;
        end
        if (err_gap_left > 0) begin
          err_gap_left--;
          return 1'b0;
        end
        err_burst_left = int'(rnd_range(1, 48));
        err_gap_left   = int'(rnd_range(1, 160));
        return 1'b0;
      end
      ERR_RANDOM: return rnd_chance(err_percent);
      default:    return 1'b0;
    endcase
  endfunction

  function automatic logic [15:0] err_sample();
    int value;
    case (err_value)
      VAL_SMALL: value = rnd_signed(err_magnitude);
      VAL_FULL:  value = int'(rnd());
      VAL_PLANT: begin
        value = plant_error();
        if (value > 32767) value = 32767;
        if (value < -32768) value = -32768;
      end
      default:   value = 0;
    endcase
    return 16'(value);
  endfunction

  // The stream, the APB driver and the tests act 1, 2 and 3 ps after the
  // rising edge, so that their order, and that of their draws from the one
  // random source, is the same in every simulator. Updates and samples are
  // driven in reset too, since the engine may be reset alone.
  initial begin : stream_driver
    update_s u;
    forever begin
      @(posedge clk);
      #(STREAM_SKEW);
      fcw_in_valid   = 1'b0;
      fcw_in_start   = 1'b0;
      fcw_in_ramp    = 1'(rnd());
      fcw_in_profile = 4'(rnd());
      fcw_in         = rnd();
      if (stream_q.size() != 0 && tick >= stream_last + longint'(stream_q[0].gap)) begin
        u              = stream_q.pop_front();
        fcw_in_valid   = 1'b1;
        fcw_in_start   = u.start;
        fcw_in_ramp    = u.ramp;
        fcw_in_profile = u.profile;
        fcw_in         = u.fcw;
        stream_last    = tick;
        stream_sent++;
        track_update(u);
      end

      // word in effect and the plant's error for this cycle
      while (effect_tick.size() != 0 && effect_tick[0] <= tick) begin
        void'(effect_tick.pop_front());
        effect_now = effect_pos.pop_front();
        effect_fcw = effect_word.pop_front();
      end
      corr_hist[tick % PLANT_DEPTH] = int'(fcw_out - effect_fcw);
      pos_hist[tick % PLANT_DEPTH]  = effect_now;

      err_valid = err_fire();
      err       = err_valid ? err_sample() : 16'(rnd());
    end
  end

  function automatic void push_update(input int unsigned gap, input bit start, input bit ramp,
                                      input int unsigned profile, input int unsigned fcw);
    update_s u;
    u.gap     = gap < TICK ? TICK : gap;
    u.start   = start;
    u.ramp    = ramp;
    u.profile = 4'(profile);
    u.fcw     = fcw;
    stream_q.push_back(u);
  endfunction

  // The profile field of a continuation carries noise, which the engine
  // must ignore
  function automatic void add_ramp(input int profile, input int length, input int unsigned gap,
                                   input int unsigned fcw0, input int unsigned slope);
    for (int i = 0; i < length; i++) begin
      push_update(i == 0 ? gap : TICK, i == 0, 1'b1, i == 0 ? 32'(profile) : rnd(),
                  fcw0 + 32'(i) * slope);
    end
  endfunction

  function automatic void add_untagged(input int count, input int unsigned gap);
    for (int i = 0; i < count; i++) push_update(i == 0 ? gap : TICK, 1'b0, 1'b0, rnd(), rnd());
  endfunction

  // A ramp update that continues nothing
  function automatic void add_orphan(input int unsigned gap);
    push_update(gap < TICK + 1 ? TICK + 1 : gap, 1'b0, 1'b1, rnd(), rnd());
  endfunction

  function automatic void set_errors(input err_rate_e rate, input err_value_e value,
                                     input int magnitude);
    err_rate      = rate;
    err_value     = value;
    err_magnitude = magnitude;
  endfunction

  // ==========================================================================
  // APB driver
  // ==========================================================================

  // PREADY is sampled at the falling edge, so back-to-back transfers need no
  // extra cycle
  task automatic apb_run();
    int access;
    psel        = 1'b1;
    penable     = 1'b0;
    pwrite      = apb_request.write;
    paddr       = 13'(apb_request.addr);
    pwdata      = apb_request.write ? apb_request.wdata : rnd();
    pstrb       = apb_request.write ? apb_request.strb : 4'h0;
    pprot       = 3'(rnd());
    apb_err     = 1'b1;
    apb_rdata   = 0;
    @(posedge clk);
    #(APB_SKEW);
    if (!rst_n) begin
      psel = 1'b0;
      return;
    end
    penable          = 1'b1;
    access           = 1;
    apb_first_access = cyc + 1;
    forever begin
      @(negedge clk);
      if (!rst_n) return;
      if (pready) break;
      if (access > APB_TIMEOUT) begin
        fail($sformatf("no PREADY for 0x%04x after %0d access cycles", apb_request.addr, access));
        return;
      end
      @(posedge clk);
      #(APB_SKEW);
      access++;
    end
    apb_rdata = prdata;
    apb_err   = pslverr;

    // The monitor steps the model at this same edge, and a test that looks
    // at the model after the transfer must see this cycle in it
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
        paddr   = 13'(rnd());
        pwdata  = rnd();
        pstrb   = 4'(rnd());
        pprot   = 3'(rnd());
        if (apb_idle_left > 0) apb_idle_left--;
      end else begin
        apb_run();
        apb_served++;
        apb_idle_left = apb_random_idle && rnd_chance(60) ? int'(rnd_range(1, 4)) : 0;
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

  function automatic int unsigned table_addr(input int profile, input int node);
    return REG_TABLE + 4 * (NODES * profile + node);
  endfunction

  task automatic check_regs();
    for (int unsigned a = 0; a <= REG_IRQ_EN; a += 4) check_reg(a);
    for (int unsigned a = REG_LEARN_COUNT; a <= REG_TAG_COUNT; a += 4) check_reg(a);
    for (int q = 0; q < 16; q++) check_reg(REG_SEG_SHIFT + 4 * q);
  endtask

  task automatic check_table(input int profile);
    for (int k = 0; k < NODES; k++) check_reg(table_addr(profile, k));
  endtask

  task automatic check_tables();
    for (int q = 0; q < NUM_PROFILES; q++) check_table(q);
    if (NUM_PROFILES < 16) check_table(NUM_PROFILES);
  endtask

  task automatic wait_stream();
    while (stream_q.size() != 0) idle_cycles(1);
    idle_cycles(2 * TICK + 2);
  endtask

  task automatic wait_settled(input longint limit = 200_000);
    longint start;
    wait_stream();
    start = tick;
    while (!info(INFO_SETTLED)) begin
      idle_cycles(1);
      if (tick - start > limit) begin
        fail("the model did not settle");
        finish_test();
      end
    end
  endtask

  // Leaves LEARN and waits for the last learned ramp to retire
  task automatic leave_learn(input int unsigned mode = MODE_APPLY);
    wr(REG_CTRL, mode);
    wait_settled();
    while (info(INFO_LEARN_BUSY)) idle_cycles(1);
  endtask

  task automatic set_learning(input int meas_lat, input int lead, input int gain,
                              input int limit, input int unsigned thresh);
    wr(REG_MEAS_LAT, 32'(meas_lat));
    wr(REG_LEAD, 32'(lead));
    wr(REG_GAIN_SHIFT, 32'(gain));
    wr(REG_NODE_LIMIT, 32'(limit));
    wr(REG_CONV_THRESH, thresh);
    plant_meas_lat = meas_lat;
    plant_lead     = lead;
  endtask

  // Node values of a profile: 0 zero, 1 small, 2 large, 3 a smooth curve
  task automatic fill_table(input int profile, input int kind);
    int value;
    int base;
    base = rnd_signed(4000);
    for (int k = 0; k < NODES; k++) begin
      case (kind)
        0:       value = 0;
        1:       value = rnd_signed(2000);
        2:       value = rnd_signed(NODE_MAX);
        default: value = base + (k * (63 - k) * 3) - 1500 + rnd_signed(40);
      endcase
      wr(table_addr(profile, k), 32'(value));
    end
  endtask

  task automatic clear_table_cmd();
    wr(REG_CMD, 1);
    while (info(INFO_CLEAR_BUSY)) idle_cycles(1);
  endtask

  task automatic clear_counters();
    for (int unsigned a = REG_LEARN_COUNT; a <= REG_TAG_COUNT; a += 4) wr(a, 0);
    wr(REG_IRQ_STATUS, IRQ_ALL);
  endtask

  task automatic do_reset(input int cycles);
    @(posedge clk);
    #(TEST_SKEW);
    note($sformatf("reset for %0d cycles at tick %0d", cycles, tick));
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    #(TEST_SKEW);
  endtask

  // ==========================================================================
  // Random stimulus
  // ==========================================================================

  function automatic int unsigned random_fcw();
    case (rnd() % 6)
      0:       return rnd_range(0, 32'h0000_4000);
      1:       return 32'hFFFF_FFFF - rnd_range(0, 32'h0000_4000);
      default: return rnd();
    endcase
  endfunction

  function automatic int unsigned random_slope();
    case (rnd() % 4)
      0:       return 0;
      1:       return 32'(rnd_signed(64));
      2:       return rnd();
      default: return 32'(rnd_signed(1 << 20));
    endcase
  endfunction

  function automatic int random_profile(input int unsigned mask);
    int profile;
    if (mask == 0) return int'(rnd() % NUM_PROFILES);
    do profile = int'(rnd() % NUM_PROFILES); while (((mask >> profile) & 1) == 0);
    return profile;
  endfunction

  // Gap before a ramp: a one-tick idle (start right after the previous last
  // update), a short gap or a long one
  function automatic int unsigned random_gap(input int b2b_percent);
    if (rnd_chance(b2b_percent)) return TICK;
    if (rnd_chance(50)) return rnd_range(TICK + 1, 40);
    return rnd_range(41, 600);
  endfunction

  function automatic void random_ramps(input int count, input int unsigned mask, input int min_len,
                                       input int max_len, input int b2b_percent,
                                       input int untagged_percent, input int orphan_percent);
    for (int i = 0; i < count; i++) begin
      if (rnd_chance(untagged_percent)) add_untagged(int'(rnd_range(1, 6)), random_gap(30));
      if (rnd_chance(orphan_percent)) add_orphan(rnd_range(TICK + 1, 30));
      add_ramp(random_profile(mask), int'(rnd_range(min_len, max_len)), random_gap(b2b_percent),
               random_fcw(), random_slope());
    end
  endfunction

  task automatic random_seg_shifts(input int low, input int high);
    for (int q = 0; q < NUM_PROFILES; q++) wr(REG_SEG_SHIFT + 4 * q, rnd_range(low, high));
  endtask

  // One random APB operation next to the stream. Kind 0 reads only, kind 1
  // adds table writes and setting changes, kind 2 adds mode changes.
  task automatic traffic_op(input int kind);
    int unsigned data;
    int          q;
    q = int'(rnd() % NUM_PROFILES);
    case (rnd() % (kind == 0 ? 4 : (kind == 1 ? 8 : 11)))
      0:       check_reg(REG_STATUS);
      1:       check_reg(table_addr(q, int'(rnd() % NODES)));
      2:       check_reg(REG_LEARN_COUNT + 4 * (rnd() % 6));
      3:       check_reg(REG_IRQ_STATUS);
      4:       wr(table_addr(q, int'(rnd() % NODES)), 32'(rnd_signed(1 << 16)));
      5:       wr(REG_SEG_SHIFT + 4 * q, rnd_range(SEG_MIN, 7));
      6:       wr(REG_PROF_EN, rnd_chance(70) ? PROF_ALL : rnd() & PROF_ALL);
      7: begin
        if (rnd_chance(50)) wr(REG_IRQ_STATUS, rnd() & IRQ_ALL);
        else wr(REG_LEARN_COUNT + 4 * (rnd() % 6), 0);
      end
      8:       wr(REG_MEAS_LAT + 4 * (rnd() % 5), rnd() & 32'h1FF);
      default: wr(REG_CTRL, rnd() % 3);
    endcase
    if (rnd_chance(30)) idle_cycles(int'(rnd_range(1, 30)));
  endtask

  task automatic run_traffic(input int kind);
    traffic_stop = 1'b0;
    fork
      begin
        while (stream_q.size() != 0) idle_cycles(1);
        traffic_stop = 1'b1;
      end
      begin
        while (!traffic_stop) traffic_op(kind);
      end
    join
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  `include "fw_rlc_tb_tests.svh"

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
    fcw_in           = '0;
    fcw_in_valid     = 1'b0;
    fcw_in_start     = 1'b0;
    fcw_in_ramp      = 1'b0;
    fcw_in_profile   = '0;
    err              = '0;
    err_valid        = 1'b0;
    rst_prev         = 1'b1;
    reset_cycles     = 0;
    cyc              = -1;
    tick             = 0;
    errors           = 0;
    stream_last      = -1000;
    stream_sent      = 0;
    stream_open      = 1'b0;
    stream_open_last = -1000;
    stream_pos       = 0;
    effect_now       = -1;
    effect_fcw       = 0;
    err_rate         = ERR_OFF;
    err_value        = VAL_ZERO;
    err_period       = 15;
    err_percent      = 30;
    err_magnitude    = 256;
    err_burst_left   = 0;
    err_gap_left     = 0;
    plant_meas_lat   = 0;
    plant_lead       = 0;
    plant_length     = 64;
    apb_random_idle  = 1'b1;
    traffic_stop     = 1'b0;
    for (int i = 0; i < PLANT_DEPTH; i++) begin
      corr_hist[i] = 0;
      pos_hist[i]  = -1;
    end
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 3_000_000;
    if (!$value$plusargs("MAX_ERRORS=%d", max_errors)) max_errors = 20;
    rnd_seed(seed);
    fw_rlc_model_init(NUM_PROFILES);
    fw_rlc_model_trace($test$plusargs("TRACE") ? 1 : 0);
    $display("TEST %s seed=%0d build NUM_PROFILES=%0d", test_name, seed, NUM_PROFILES);

    do_reset(int'(rnd_range(2, 8)));
    run_test(test_name);
    idle_cycles(16);
    finish_test();
  end

endmodule
