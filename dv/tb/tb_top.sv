// ============================================================================
// tb_top.sv : top-level self-checking testbench
// ============================================================================

module tb_top
  import fw_pkg::*;
  import fw_tb_pkg::*;
#(
    parameter int NUM_TX       = 4,
    parameter int MAX_DEV      = 8,
    parameter int NUM_PROFILES = 16,
    parameter int TABLE_DEPTH  = 512,
    parameter int TS_DEPTH     = 16
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int HALF_PERIOD = 833;
  localparam int TABLE_WAIT = 2 * TABLE_DEPTH + 8;
  localparam int MAX_ERRORS = 20;
  localparam int PHASE_BITS = NUM_TX * PHASE_W;
  localparam int TX_ALL = (1 << NUM_TX) - 1;

  // ==========================================================================
  // DUT signals
  // ==========================================================================

  logic                                         clk;
  logic                                         rst_n;
  logic                                         psel;
  logic                                         penable;
  logic                                         pwrite;
  logic        [   APB_ADDR_W-1:0]              paddr;
  logic        [   APB_DATA_W-1:0]              pwdata;
  logic        [              3:0]              pstrb;
  logic        [              2:0]              pprot;
  logic        [   APB_DATA_W-1:0]              prdata;
  logic                                         pready;
  logic                                         pslverr;
  logic                                         irq;
  logic                                         trigger;
  logic        [        FCW_W-1:0]              fcw;
  logic                                         fcw_valid;
  logic                                         fcw_start;
  logic                                         fcw_ramp;
  logic        [PROFILE_IDX_W-1:0]              fcw_profile;
  logic        [       NUM_TX-1:0]              tx_en;
  logic        [       NUM_TX-1:0][PHASE_W-1:0] tx_phase;
  logic                                         rx_en;
  logic                                         adc_win;
  logic                                         adc_sample;
  logic        [  NUM_DOMAINS-1:0]              pwr_req;
  logic        [  NUM_DOMAINS-1:0]              pwr_ack;
  logic                                         deep_idle;
  logic                                         dn_level;
  logic        [       CODE_W-1:0]              dn_code;
  logic        [      THERM_W-1:0]              dn_therm;
  logic        [      THERM_W-1:0]              up_therm;
  logic                                         up_echo_en;
  logic                                         fs_strobe;
  logic        [       CODE_W-1:0]              fs_code;

  int unsigned                                  pwr_wake_lat   [NUM_DOMAINS];
  int unsigned                                  pwr_off_lat    [NUM_DOMAINS];
  logic        [  NUM_DOMAINS-1:0]              pwr_ack_enable;
  logic        [  NUM_DOMAINS-1:0]              pwr_ack_drop;
  pwr_mode_e                                    pwr_mode       [NUM_DOMAINS];
  int unsigned                                  pwr_slow_off   [NUM_DOMAINS];

  // ==========================================================================
  // Design under test and its surroundings
  // ==========================================================================

  fw_rcs_top #(
      .NUM_TX      (NUM_TX),
      .MAX_DEV     (MAX_DEV),
      .NUM_PROFILES(NUM_PROFILES),
      .TABLE_DEPTH (TABLE_DEPTH),
      .TS_DEPTH    (TS_DEPTH)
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
      .i_trigger    (trigger),
      .o_fcw        (fcw),
      .o_fcw_valid  (fcw_valid),
      .o_fcw_start  (fcw_start),
      .o_fcw_ramp   (fcw_ramp),
      .o_fcw_profile(fcw_profile),
      .o_tx_en      (tx_en),
      .o_tx_phase   (tx_phase),
      .o_rx_en      (rx_en),
      .o_adc_win    (adc_win),
      .o_adc_sample (adc_sample),
      .o_pwr_req    (pwr_req),
      .i_pwr_ack    (pwr_ack),
      .o_deep_idle  (deep_idle),
      .o_dn_level   (dn_level),
      .o_dn_code    (dn_code),
      .i_dn_therm   (dn_therm),
      .i_up_therm   (up_therm),
      .o_up_echo_en (up_echo_en),
      .o_fs_strobe  (fs_strobe),
      .o_fs_code    (fs_code)
  );

  fw_tb_pwr #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_pwr (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_req       (pwr_req),
      .i_wake_lat  (pwr_wake_lat),
      .i_off_lat   (pwr_off_lat),
      .i_mode      (pwr_mode),
      .i_slow_off  (pwr_slow_off),
      .i_ack_enable(pwr_ack_enable),
      .i_ack_drop  (pwr_ack_drop),
      .o_ack       (pwr_ack)
  );

  fw_tb_phy #(
      .THERM_W(THERM_W)
  ) u_phy (
      .i_dn_level  (dn_level),
      .i_up_echo_en(up_echo_en),
      .o_dn_therm  (dn_therm),
      .o_up_therm  (up_therm)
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
    bit          start_now;
  } apb_request_s;

  string                     test_name;
  int unsigned               seed;
  longint                    cyc;  // cycle since reset release, -1 in reset
  longint                    total_cycles;
  longint                    watchdog_limit;
  int                        errors;
  string                     first_error;
  int                        model_errors;
  bit                        apb_owned;
  int                        last_access;
  bit                        apb_random;
  bit                        rst_prev;
  int                        reset_edges;
  int                        reset_length;
  time                       reset_start;
  longint                    tx_rises;
  longint                    fcw_words;
  longint                    fcw_starts;
  longint                    adc_samples;
  longint                    frames_seen;
  longint                    fs_cycle;
  logic         [NUM_TX-1:0] tx_prev;
  apb_request_s              apb_request;
  int unsigned               apb_posted;
  int unsigned               apb_served;
  int unsigned               apb_rdata;
  bit                        apb_err;

  // ==========================================================================
  // Reporting
  // ==========================================================================

  function automatic void fail(input string reason);
    errors++;
    if (errors == 1) first_error = reason;
    if (errors <= MAX_ERRORS) $display("ERROR cycle %0d: %s", cyc, reason);
  endfunction

  function automatic void note(input string step);
    $display("cycle %0d: %s", cyc, step);
  endfunction

  task automatic finish_test();
    if (fw_model_info(INFO_ERRORS) != 0 && errors == 0) fail(fw_model_message());
    if (errors == 0) begin
      $display("RESULT PASS %s seed=%0d", test_name, seed);
      $finish;
    end else begin
      $display("RESULT FAIL %s seed=%0d %s", test_name, seed, first_error);
      $fatal(1, "%s failed: %s", test_name, first_error);
    end
  endtask

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  // The output flops take their reset values at the edge that ends the first
  // reset cycle, so they hold them from the second reset cycle through the
  // first cycle after reset. Only o_pready is gated with the reset input.
  function automatic void check_reset_outputs(input string when);
    if (pready !== 1'b0) fail({"o_pready high ", when});
    if (irq !== 1'b0) fail({"o_irq high ", when});
    if (fcw !== '0) fail($sformatf("o_fcw 0x%08x %s", fcw, when));
    if (fcw_valid !== 1'b0) fail({"o_fcw_valid high ", when});
    if (fcw_start !== 1'b0) fail({"o_fcw_start high ", when});
    if (fcw_ramp !== 1'b0) fail({"o_fcw_ramp high ", when});
    if (fcw_profile !== '0) fail({"o_fcw_profile not zero ", when});
    if (tx_en !== '0) fail({"o_tx_en high ", when});
    if (tx_phase !== '0) fail({"o_tx_phase not zero ", when});
    if (rx_en !== 1'b0) fail({"o_rx_en high ", when});
    if (adc_win !== 1'b0) fail({"o_adc_win high ", when});
    if (adc_sample !== 1'b0) fail({"o_adc_sample high ", when});
    if (pwr_req !== '0) fail({"o_pwr_req high ", when});
    if (deep_idle !== 1'b0) fail({"o_deep_idle high ", when});
    if (dn_level !== 1'b0) fail({"o_dn_level high ", when});
    if (dn_code !== '0) fail({"o_dn_code not zero ", when});
    if (up_echo_en !== 1'b0) fail({"o_up_echo_en high ", when});
    if (fs_strobe !== 1'b0) fail({"o_fs_strobe high ", when});
    if (fs_code !== '0) fail({"o_fs_code not zero ", when});
  endfunction

  function automatic string tag_text(input int unsigned tag);
    return $sformatf("start %0d ramp %0d profile %0d", tag & 1, (tag >> 1) & 1,
                     tag >> TAG_PROFILE_SHIFT);
  endfunction

  function automatic void compare_outputs();
    int unsigned exp_fcw;
    int unsigned exp_phase;
    int unsigned exp_flags;
    int unsigned care;
    int unsigned alt_fcw;
    int unsigned alt_phase;
    int unsigned exp_tag;
    int unsigned alt_tag;
    int unsigned got_flags;
    int unsigned got_phase;
    int unsigned got_tag;
    int          alt;
    longint      ft;

    alt = fw_model_step(cyc, exp_fcw, exp_phase, exp_flags, care, alt_fcw, alt_phase);
    exp_tag = fw_model_fcw_tag(alt_tag);
    got_tag = 32'(fcw_start) | (32'(fcw_ramp) << 1) | (32'(fcw_profile) << TAG_PROFILE_SHIFT);
    got_phase = 32'(tx_phase);
    got_flags = 32'(fcw_valid) | (32'(rx_en) << 1) | (32'(adc_win) << 2) | (32'(adc_sample) << 3) |
        (32'(fs_strobe) << 4) | (32'(irq) << 5) | (32'(tx_en) << OUT_TX_SHIFT);
    ft = fs_cycle >= 0 ? cyc - fs_cycle : -1;

    if (alt != 0) begin
      if (fcw !== exp_fcw && fcw !== alt_fcw) begin
        fail($sformatf(
             "FT %0d o_fcw 0x%08x, expected 0x%08x or held 0x%08x after ABORT",
             ft,
             fcw,
             exp_fcw,
             alt_fcw
             ));
      end
      if (got_phase !== exp_phase && got_phase !== alt_phase) begin
        fail($sformatf(
             "FT %0d o_tx_phase 0x%06x, expected 0x%06x or 0x%06x after ABORT",
             ft,
             got_phase,
             exp_phase,
             alt_phase
             ));
      end
      if (got_tag !== exp_tag && got_tag !== alt_tag) begin
        fail($sformatf(
             "FT %0d FCW tag %s, expected %s or held %s after ABORT",
             ft,
             tag_text(got_tag),
             tag_text(exp_tag),
             tag_text(alt_tag)
             ));
      end
    end else begin
      if ((care & OUT_FCW) != 0 && fcw !== exp_fcw) begin
        fail($sformatf("FT %0d o_fcw 0x%08x, expected 0x%08x", ft, fcw, exp_fcw));
      end
      if ((care & OUT_FCW) != 0 && got_tag !== exp_tag) begin
        fail($sformatf(
             "FT %0d FCW tag %s with o_fcw 0x%08x, expected %s",
             ft,
             tag_text(got_tag),
             fcw,
             tag_text(exp_tag)
             ));
      end
      if ((care & OUT_PHASE) != 0 && got_phase !== exp_phase) begin
        fail($sformatf("FT %0d o_tx_phase 0x%06x, expected 0x%06x", ft, got_phase, exp_phase));
      end
    end
    fw_model_observe(32'(fcw), got_phase, got_tag);
    fw_model_deep_idle(cyc, 32'(deep_idle));

    if (((got_flags ^ exp_flags) & care & 32'hFFFF) != 0) begin
      fail($sformatf(
           "FT %0d outputs 0x%04x (tx_en<<8|irq|fs|sample|win|rx|valid), expected 0x%04x mask 0x%04x",
           ft,
           got_flags & care & 32'hFFFF,
           exp_flags & care & 32'hFFFF,
           care & 32'hFFFF
           ));
    end
    if (fs_code !== '0) fail($sformatf("o_fs_code %0d on a single device", fs_code));
    if (deep_idle !== 1'b0 && fw_model_info(INFO_DEEP_IDLE_EN) == 0)
      fail("o_deep_idle high with DEEP_IDLE_EN clear");
    if (pready && !(psel && penable)) fail("o_pready outside an access cycle");

    if (fs_strobe) begin
      fs_cycle = cyc;
      frames_seen++;
    end
    if (fcw_valid) fcw_words++;
    if (fcw_valid && fcw_start) fcw_starts++;
    if (adc_sample) adc_samples++;
    for (int t = 0; t < NUM_TX; t++) if (tx_en[t] && !tx_prev[t]) tx_rises++;
    tx_prev = tx_en;
  endfunction

  // Rising edges with the reset input low, counted for each reset
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_edges++;
    end else if (reset_edges != 0) begin
      reset_length = reset_edges;
      reset_edges  = 0;
    end
  end

  always @(negedge clk) begin
    total_cycles++;
    if (total_cycles > watchdog_limit) begin
      fail($sformatf("watchdog after %0d cycles", total_cycles));
      finish_test();
    end
    if (!rst_n) begin
      if (!rst_prev) check_reset_outputs("in reset");
      else if (pready !== 1'b0) fail("o_pready high in the first reset cycle");
      cyc = -1;
    end else begin
      if (!rst_prev) fw_model_reset();
      cyc++;
      if (!rst_prev) check_reset_outputs("in the first cycle after reset");
      pwr_present();
      compare_outputs();
    end
    rst_prev = rst_n;
    if (fw_model_info(INFO_ERRORS) != model_errors) begin
      model_errors = int'(fw_model_info(INFO_ERRORS));
      fail(fw_model_message());
    end
    if (errors > MAX_ERRORS) finish_test();
  end

  // ==========================================================================
  // APB driver
  // ==========================================================================

  // Idle cycles are released at the clock edge and claimed again 2 ps later
  // by the next transfer, so back-to-back transfers need no extra cycle. The
  // transfer looks at the bus 2 ps after the edge, after the reset and the
  // other stimulus of the cycle, so a reset of one cycle always ends it.
  always @(posedge clk) begin
    if (!apb_owned) begin
      psel    <= 1'b0;
      penable <= 1'b0;
    end
  end

  function automatic bit is_register_addr(input int unsigned addr);
    return addr < 32'h800 && (addr & 3) == 0;
  endfunction

  function automatic bit is_table_addr(input int unsigned addr);
    return addr >= 32'h800 && addr < 32'h1000 && (addr & 3) == 0;
  endfunction

  task automatic apb_transfer(input bit write, input int unsigned addr, input int unsigned wdata,
                              input logic [3:0] strb, output int unsigned rdata, output bit err,
                              input bit start_now);
    int unsigned idle;
    int          access;
    longint      first_access;
    longint      done_cycle;
    int unsigned exp_data;
    int unsigned exp_mask;
    int          exp_err;

    rdata = 0;
    err   = 1'b1;
    if (!start_now) begin
      idle = apb_random ? ((rnd() % 3 == 0) ? 0 : rnd_range(1, 4)) : 0;
      repeat (idle) begin
        @(posedge clk);
        #2;
        paddr  = APB_ADDR_W'(rnd());
        pwdata = rnd();
        pwrite = 1'(rnd());
      end
      @(posedge clk);
      #2;
    end
    if (!rst_n) return;

    // setup
    apb_owned = 1'b1;
    psel      = 1'b1;
    penable   = 1'b0;
    pwrite    = write;
    paddr     = APB_ADDR_W'(addr);
    pwdata    = write ? wdata : rnd();
    pstrb     = write ? strb : 4'b0;
    pprot     = 3'(rnd());

    // access
    @(posedge clk);
    #2;
    penable      = 1'b1;
    first_access = cyc + 1;
    access       = 1;
    while (rst_n && !pready) begin
      @(posedge clk);
      #2;
      access ++;
      if (access > TABLE_WAIT + 16) begin
        fail($sformatf("no PREADY for 0x%03x after %0d access cycles", addr, access));
        apb_owned = 1'b0;
        return;
      end
    end
    if (!rst_n) begin
      apb_owned = 1'b0;
      return;
    end
    done_cycle  = cyc + 1;
    last_access = access;
    err         = pslverr;
    rdata       = prdata;
    apb_owned   = 1'b0;

    // wait states
    if (is_register_addr(addr) && !err && access != REG_WAIT + 1) begin
      fail($sformatf(
           "register 0x%03x: PREADY in access cycle %0d, expected %0d", addr, access, REG_WAIT + 1
           ));
    end
    if (access < REG_WAIT + 1 || access > TABLE_WAIT + 1) begin
      fail($sformatf(
           "0x%03x: PREADY in access cycle %0d, outside [%0d, %0d]",
           addr,
           access,
           REG_WAIT + 1,
           TABLE_WAIT + 1
           ));
    end

    // response
    if (write) begin
      if (prdata !== '0)
        fail($sformatf("write 0x%03x: o_prdata 0x%08x, expected zero", addr, prdata));
      void'(fw_model_write(done_cycle, addr, wdata, 32'(strb), int'(err)));
    end else begin
      exp_err = fw_model_read(first_access, addr, exp_data, exp_mask);
      if (int'(err) != exp_err) begin
        fail($sformatf("read 0x%03x: PSLVERR %0d, expected %0d", addr, err, exp_err));
      end else if (!err && (rdata & exp_mask) != exp_data) begin
        fail($sformatf(
             "read 0x%03x: 0x%08x, expected 0x%08x under mask 0x%08x",
             addr,
             rdata,
             exp_data,
             exp_mask
             ));
      end
    end
  endtask

  // Every transfer runs in this one process, and the tests hand it requests.
  // A test calling the transfer task directly would inline its whole body at
  // each of several hundred call sites, which Verilator can't build in time.
  initial begin
    apb_posted = 0;
    apb_served = 0;
    forever begin
      wait (apb_posted != apb_served);
      if (apb_posted != apb_served + 1) fail("APB transfers overlap");
      apb_transfer(apb_request.write, apb_request.addr, apb_request.wdata, apb_request.strb,
                   apb_rdata, apb_err, apb_request.start_now);
      apb_served++;
    end
  end

  task automatic apb_xfer(input bit write, input int unsigned addr, input int unsigned wdata,
                          input logic [3:0] strb, output int unsigned rdata, output bit err,
                          input bit start_now = 1'b0);
    apb_request.write     = write;
    apb_request.addr      = addr;
    apb_request.wdata     = wdata;
    apb_request.strb      = strb;
    apb_request.start_now = start_now;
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
      #1;
    end
  endtask

  task automatic wait_until_cycle(input longint c);
    while (cyc < c) idle_cycles(1);
  endtask

  // Waits for the model to leave every window in which the swap or the
  // mirror time is not known, then reads STATUS and CFG_ERR against it.
  task automatic commit_wait();
    wr(REG_COMMIT, 1);
    while (!fw_model_info(INFO_CFG_SETTLED) || !fw_model_info(INFO_TABLE_SETTLED)) idle_cycles(1);
    check_reg(REG_STATUS);
    check_reg(REG_CFG_ERR);
  endtask

  task automatic start_sw();
    wr(REG_CTRL, 1 << CTRL_START);
  endtask

  task automatic wait_run_done(input longint limit = 64'd50_000_000);
    longint start;
    idle_cycles(2);
    start = cyc;
    while (fw_model_info(
        INFO_FRAME_BUSY
    ) || fw_model_info(
        INFO_RUN_ACTIVE
    )) begin
      idle_cycles(1);
      if (cyc - start > limit) begin
        fail("run did not end in the model");
        finish_test();
      end
    end
    idle_cycles(8);
  endtask

  task automatic wait_frame_done();
    idle_cycles(2);
    while (fw_model_info(INFO_FRAME_BUSY)) idle_cycles(1);
    idle_cycles(8);
  endtask

  task automatic trigger_pulse(input int width);
    @(posedge clk);
    #1;
    trigger = 1'b1;
    fw_model_request(cyc + 1 + 3);
    repeat (width) begin
      @(posedge clk);
      #1;
    end
    trigger = 1'b0;
  endtask

  task automatic do_reset(input int cycles);
    apb_owned = 1'b0;
    @(posedge clk);
    #1;
    rst_n       = 1'b0;
    reset_start = $time;
    psel        = 1'b0;
    penable     = 1'b0;
    trigger     = 1'b0;
    idle_cycles(cycles);
    rst_n = 1'b1;
  endtask

  task automatic write_profile(input int p, input profile_s x);
    int unsigned base;
    base = 32'(REG_PROFILE_BASE) + 32 * p;
    wr(base + 32'(PRF_START), x.start);
    wr(base + 32'(PRF_SLOPE), x.slope);
    wr(base + 32'(PRF_TIMING), (x.idle & 32'hFFFF) | (x.steps << 16));
    wr(base + 32'(PRF_ADC), (x.adc_start & 32'hFFFF) | (x.adc_count << 16));
    wr(base + 32'(PRF_RET_SLOPE), x.ret_slope);
    wr(base + 32'(PRF_TX), x.tx_mask);
    wr(base + 32'(PRF_PH_INIT), x.ph_init);
    wr(base + 32'(PRF_PH_INC), x.ph_inc);
  endtask

  task automatic write_timing(input timing_s t);
    wr(REG_TX_TIMING, lead_lag(t.tx_lead, t.tx_lag));
    wr(REG_RX_TIMING, lead_lag(t.rx_lead, t.rx_lag));
    wr(REG_ADC_CFG, t.adc_div);
  endtask

  task automatic write_subframe(input int s, input int unsigned start, input int unsigned len,
                                input int unsigned loops, input int unsigned bursts,
                                input int unsigned burst_idle);
    int unsigned base;
    base = 32'(REG_SF_BASE) + 16 * s;
    wr(base + 32'(SF_RANGE), (start & 32'hFFFF) | (len << 16));
    wr(base + 32'(SF_REPEAT), (loops & 32'hFFFF) | (bursts << 16));
    wr(base + 32'(SF_BURST_IDLE), burst_idle);
  endtask

  task automatic write_frame_cfg(input bit src_sw, input bit src_trig, input int unsigned last_sf,
                                 input int unsigned count, input int unsigned period);
    wr(REG_FRAME_CFG, 32'(src_sw) | (32'(src_trig) << 1) | ((last_sf & 3) << 4));
    wr(REG_FRAME_COUNT, count);
    wr(REG_FRAME_PERIOD, period);
  endtask

  // ==========================================================================
  // Random configuration
  // ==========================================================================

  function automatic int unsigned random_slope();
    case (rnd() % 8)
      0: return 32'h7FFF_FFFF;
      1: return 32'h8000_0000;
      2: return 32'h0000_0001;
      3: return 32'hFFFF_FFFF;
      4: return rnd_range(0, 32'hFFFF);
      5: return -rnd_range(0, 32'hFFFF);
      default: return rnd();
    endcase
  endfunction

  function automatic timing_s random_timing(input int unsigned max_lead);
    timing_s t;
    t.tx_lead = rnd_range(0, max_lead);
    t.tx_lag  = rnd_range(0, max_lead);
    t.rx_lead = rnd_range(0, max_lead);
    t.rx_lag  = rnd_range(0, max_lead);
    t.adc_div = (rnd() % 3 == 0) ? 1 : rnd_range(1, 6);
    return t;
  endfunction

  // A legal profile for timing t; a RET_SLOPE of at least 2^24 returns any
  // distance within 256 ticks, which the idle length is then kept above.
  function automatic profile_s random_profile(input timing_s t, input int unsigned max_steps,
                                              input int unsigned extra_idle, input bit fast_return);
    profile_s    x;
    int unsigned lead_sum;
    int unsigned min_idle;
    int unsigned window;
    lead_sum = (t.tx_lead + t.tx_lag > t.rx_lead + t.rx_lag) ? t.tx_lead + t.tx_lag :
        t.rx_lead + t.rx_lag;
    min_idle = lead_sum / 4 + 1;
    if (min_idle < 2) min_idle = 2;
    x.start     = rnd();
    x.slope     = random_slope();
    x.steps     = rnd_range(MIN_STEPS, max_steps);
    x.idle      = rnd_range(min_idle, min_idle + extra_idle);
    x.ret_slope = fast_return ? rnd_range(32'h0100_0000, 32'hFFFF_FFFF) : rnd();
    if (fast_return && x.idle < 260) x.idle = 260;
    x.tx_mask = rnd() & TX_ALL;
    x.ph_init = rnd() & 32'h3F3F_3F3F;
    x.ph_inc  = rnd() & 32'h3F3F_3F3F;
    window    = 4 * x.steps;
    if (rnd() % 4 == 0) begin
      x.adc_count = 0;
      x.adc_start = rnd_range(0, window);
    end else begin
      x.adc_count = rnd_range(1, window / t.adc_div);
      x.adc_start = rnd_range(0, window - x.adc_count * t.adc_div);
    end
    return x;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  // A build may hold one group of tests, which keeps Verilator's model small.
  // Without a group named it holds them all.
`ifndef FW_TB_GROUP_CHIRP
`ifndef FW_TB_GROUP_PWR
`ifndef FW_TB_GROUP_TIME
`ifndef FW_TB_GROUP_COVER
`ifndef FW_TB_GROUP_RUN
  `define FW_TB_GROUP_CHIRP
  `define FW_TB_GROUP_PWR
  `define FW_TB_GROUP_TIME
  `define FW_TB_GROUP_COVER
  `define FW_TB_GROUP_RUN
`endif
`endif
`endif
`endif
`endif

  `include "fw_tb_tests.svh"
  `include "fw_tb_tests_pwr.svh"
  `include "fw_tb_tests_time.svh"
  `include "fw_tb_tests_cover.svh"
  `include "fw_tb_tests_run.svh"

  task automatic run_test(input string name);
    bit found;
    found = 1'b0;
`ifdef FW_TB_GROUP_CHIRP
    if (!found) run_test_chirp(name, found);
`endif
`ifdef FW_TB_GROUP_PWR
    if (!found) run_test_pwr(name, found);
`endif
`ifdef FW_TB_GROUP_TIME
    if (!found) run_test_time(name, found);
`endif
`ifdef FW_TB_GROUP_COVER
    if (!found) run_test_cover(name, found);
`endif
`ifdef FW_TB_GROUP_RUN
    if (!found) run_test_run(name, found);
`endif
    if (!found) fail($sformatf("unknown test %s in this build", name));
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    rst_n          = 1'b0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    pprot          = '0;
    trigger        = 1'b0;
    apb_owned      = 1'b0;
    apb_random     = 1'b1;
    rst_prev       = 1'b1;
    reset_edges    = 0;
    reset_length   = 0;
    cyc            = -1;
    total_cycles   = 0;
    errors         = 0;
    model_errors   = 0;
    tx_rises       = 0;
    fcw_words      = 0;
    fcw_starts     = 0;
    adc_samples    = 0;
    frames_seen    = 0;
    fs_cycle       = -1;
    tx_prev        = '0;
    pwr_ack_enable = '1;
    pwr_ack_drop   = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      pwr_wake_lat[d] = 0;
      pwr_off_lat[d]  = 0;
      pwr_mode[d]     = PWR_EXACT;
      pwr_slow_off[d] = 0;
    end
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 4_000_000;
    rnd_seed(seed);
    fw_model_init(NUM_TX, MAX_DEV, NUM_PROFILES, TABLE_DEPTH, TS_DEPTH);
    $display("TEST %s seed=%0d build NUM_TX=%0d NUM_PROFILES=%0d TABLE_DEPTH=%0d", test_name, seed,
             NUM_TX, NUM_PROFILES, TABLE_DEPTH);

    do_reset(rnd_range(2, 8));
    run_test(test_name);
    idle_cycles(16);
    finish_test();
  end

endmodule
