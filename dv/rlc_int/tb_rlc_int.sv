// ============================================================================
// tb_rlc_int.sv : chirp sequencer driving the calibration engine and a PLL
// ============================================================================

module tb_rlc_int
  import fw_rlc_pkg::*;
  import fw_tb_rlc_pkg::*;
#(
    parameter int NUM_TX       = 4,
    parameter int MAX_DEV      = 8,
    parameter int NUM_PROFILES = 16,
    parameter int TABLE_DEPTH  = 512,
    parameter int TS_DEPTH     = 16
);

  // ==========================================================================
  // Reference model of the engine (DPI-C)
  // ==========================================================================

  import "DPI-C" function void fw_rlc_model_init(input int num_profiles);
  import "DPI-C" function void fw_rlc_model_reset();
  import "DPI-C" function int fw_rlc_model_cycle(
    input longint      cycle,
    input int unsigned fcw,
    input int          fcw_valid,
    input int          fcw_start,
    input int          fcw_ramp,
    input int          fcw_profile,
    input int          err,
    input int          err_valid,
    input int          psel,
    input int          penable,
    input int          pwrite,
    input int unsigned paddr,
    input int unsigned pwdata,
    input int          pstrb,
    input int unsigned out_fcw,
    input int          out_fcw_valid,
    input int          irq,
    input int unsigned prdata,
    input int          pready,
    input int          pslverr
  );
  import "DPI-C" function string fw_rlc_model_message();
  import "DPI-C" function longint fw_rlc_model_info(input int what);

  // ==========================================================================
  // Constants
  // ==========================================================================

  // verilog_format: off
  localparam int HALF_PERIOD        = 833;
  localparam int MAX_ERRORS         = 20;
  localparam int NUM_DOMAINS        = fw_pkg::NUM_DOMAINS;
  localparam int SEQ_APB_TIMEOUT    = 2 * TABLE_DEPTH + 64;
  localparam int POLL_LIMIT         = 4096;
  localparam int CLEAR_WAIT         = 2 * RLC_MAX_PROFILES * RLC_NODES + 64;
  localparam int LOCK_CYCLES        = 3;

  // Sequencer STATUS and CFG_ERR bits
  localparam int SEQ_RUN_ACTIVE     = 0;
  localparam int SEQ_COMMIT_BUSY    = 4;
  localparam int SEQ_CFG_FAILED     = 31;

  // Model information selectors
  localparam int INFO_OUTPUTS       = 9;
  localparam int INFO_SAMPLES       = 10;
  localparam int INFO_WINDOWS       = 11;
  localparam int INFO_RETIRED       = 13;
  // verilog_format: on

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic                               clk;
  logic                               rst_n;

  logic                               seq_psel;
  logic                               seq_penable;
  logic                               seq_pwrite;
  logic        [           12:0]      seq_paddr;
  logic        [           31:0]      seq_pwdata;
  logic        [            3:0]      seq_pstrb;
  logic        [            2:0]      seq_pprot;
  logic        [           31:0]      seq_prdata;
  logic                               seq_pready;
  logic                               seq_pslverr;
  logic                               seq_irq;
  logic        [     NUM_TX-1:0]      tx_en;
  logic        [     NUM_TX-1:0][5:0] tx_phase;
  logic                               rx_en;
  logic                               adc_win;
  logic                               adc_sample;
  logic        [NUM_DOMAINS-1:0]      pwr_req;
  logic                               deep_idle;
  logic                               dn_level;
  logic        [            5:0]      dn_code;
  logic                               up_echo_en;
  logic                               fs_strobe;
  logic        [            5:0]      fs_code;

  logic                               psel;
  logic                               penable;
  logic                               pwrite;
  logic        [           12:0]      paddr;
  logic        [           31:0]      pwdata;
  logic        [            3:0]      pstrb;
  logic        [            2:0]      pprot;
  logic        [           31:0]      prdata;
  logic                               pready;
  logic                               pslverr;
  logic                               irq;

  logic        [           31:0]      fcw_in;
  logic                               fcw_in_valid;
  logic                               fcw_in_start;
  logic                               fcw_in_ramp;
  logic        [            3:0]      fcw_in_profile;
  logic        [           31:0]      fcw_out;
  logic                               fcw_out_valid;
  logic signed [           15:0]      err;
  logic                               err_valid;
  logic                               pll_lock;
  real                                pll_freq;
  logic                               pll_freq_valid;
  logic                               pll_freq_clipped;

  // ==========================================================================
  // Sequencer, engine and surroundings
  // ==========================================================================

  fw_rcs_top #(
      .NUM_TX      (NUM_TX),
      .MAX_DEV     (MAX_DEV),
      .NUM_PROFILES(NUM_PROFILES),
      .TABLE_DEPTH (TABLE_DEPTH),
      .TS_DEPTH    (TS_DEPTH)
  ) u_seq (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (seq_psel),
      .i_penable    (seq_penable),
      .i_pwrite     (seq_pwrite),
      .i_paddr      (seq_paddr),
      .i_pwdata     (seq_pwdata),
      .i_pstrb      (seq_pstrb),
      .i_pprot      (seq_pprot),
      .o_prdata     (seq_prdata),
      .o_pready     (seq_pready),
      .o_pslverr    (seq_pslverr),
      .o_irq        (seq_irq),
      .i_trigger    (1'b0),
      .o_fcw        (fcw_in),
      .o_fcw_valid  (fcw_in_valid),
      .o_fcw_start  (fcw_in_start),
      .o_fcw_ramp   (fcw_in_ramp),
      .o_fcw_profile(fcw_in_profile),
      .o_tx_en      (tx_en),
      .o_tx_phase   (tx_phase),
      .o_rx_en      (rx_en),
      .o_adc_win    (adc_win),
      .o_adc_sample (adc_sample),
      .o_pwr_req    (pwr_req),
      .i_pwr_ack    (pwr_req),
      .o_deep_idle  (deep_idle),
      .o_dn_level   (dn_level),
      .o_dn_code    (dn_code),
      .i_dn_therm   ('0),
      .i_up_therm   ('0),
      .o_up_echo_en (up_echo_en),
      .o_fs_strobe  (fs_strobe),
      .o_fs_code    (fs_code)
  );

  fw_rlc_top #(
      .NUM_PROFILES(NUM_PROFILES)
  ) u_rlc (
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

  fw_tb_pll u_pll (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_fcw         (fcw_out),
      .i_lock        (pll_lock),
      .o_err         (err),
      .o_err_valid   (err_valid),
      .o_freq        (pll_freq),
      .o_freq_valid  (pll_freq_valid),
      .o_freq_clipped(pll_freq_clipped)
  );

  fw_tb_rlc_meter u_meter (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_fcw         (fcw_in),
      .i_fcw_valid   (fcw_in_valid),
      .i_fcw_start   (fcw_in_start),
      .i_fcw_ramp    (fcw_in_ramp),
      .i_fcw_profile (fcw_in_profile),
      .i_freq        (pll_freq),
      .i_freq_valid  (pll_freq_valid),
      .i_freq_clipped(pll_freq_clipped)
  );

  fw_tb_apb #(
      .TIMEOUT(SEQ_APB_TIMEOUT)
  ) u_apb_seq (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (seq_psel),
      .o_penable(seq_penable),
      .o_pwrite (seq_pwrite),
      .o_paddr  (seq_paddr),
      .o_pwdata (seq_pwdata),
      .o_pstrb  (seq_pstrb),
      .o_pprot  (seq_pprot),
      .i_prdata (seq_prdata),
      .i_pready (seq_pready),
      .i_pslverr(seq_pslverr)
  );

  fw_tb_apb u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  // ==========================================================================
  // Clock and run state
  // ==========================================================================

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  string       test_name;
  int unsigned seed;
  longint      cyc;
  longint      total_cycles;
  longint      watchdog_limit;
  int          errors;
  string       first_error;
  bit          rst_prev;
  bit          use_model;
  ramp_cfg_s   ramp_a;
  ramp_cfg_s   ramp_b;
  longint      learn_from;
  bit          lock_armed;
  int          lock_left;

  // Exact output check of the applied ramps against fixed node tables
  bit          table_check;
  int          node_value     [RLC_MAX_PROFILES] [RLC_NODES];
  int          node_shift     [RLC_MAX_PROFILES];
  bit          node_enabled   [RLC_MAX_PROFILES];
  longint      expect_cycle   [               $];
  int unsigned expect_word    [               $];
  bit          check_open;
  longint      check_last;
  int          check_pos;
  int          check_profile;
  longint      table_checked;

  `include "fw_tb_rlc_common.svh"

  task automatic finish_test();
    string  text;
    longint outputs;
    longint samples;
    longint windows;
    longint retired;
    if (use_model) begin
      text = fw_rlc_model_message();
      while (text != "") begin
        fail(text);
        text = fw_rlc_model_message();
      end
      outputs = fw_rlc_model_info(INFO_OUTPUTS);
      samples = fw_rlc_model_info(INFO_SAMPLES);
      windows = fw_rlc_model_info(INFO_WINDOWS);
      retired = fw_rlc_model_info(INFO_RETIRED);
      $display("METRIC %s model outputs=%0d samples=%0d windows=%0d retired=%0d", test_name,
               outputs, samples, windows, retired);
    end
    $display("METRIC %s pll_clipped=%0d of %0d table_checked=%0d", test_name, u_pll.clipped,
             u_pll.measurements, table_checked);
    if (errors == 0) begin
      $display("RESULT PASS %s seed=%0d", test_name, seed);
      $finish;
    end else begin
      $display("RESULT FAIL %s seed=%0d %s", test_name, seed, first_error);
      $fatal(1, "%s failed: %s", test_name, first_error);
    end
  endtask

  // ==========================================================================
  // Engine against the reference model
  // ==========================================================================

  function automatic void model_step();
    string text;
    if (fw_rlc_model_cycle(
            cyc,
            fcw_in,
            int'(fcw_in_valid),
            int'(fcw_in_start),
            int'(fcw_in_ramp),
            int'(fcw_in_profile),
            int'(err),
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
        ) != 0) begin
      text = fw_rlc_model_message();
      while (text != "") begin
        fail(text);
        text = fw_rlc_model_message();
      end
    end
  endfunction

  // ==========================================================================
  // Engine against fixed node tables
  // ==========================================================================

  // Correction at a ramp position, as the specification's playback defines it
  function automatic longint correction(input int profile, input int position);
    int     shift;
    int     length;
    int     k;
    int     r;
    longint sum;
    shift  = node_shift[profile];
    length = 1 << shift;
    k      = position >> shift;
    r      = position & (length - 1);
    if (k >= RLC_NODES - 1) return longint'(node_value[profile][RLC_NODES-1]);
    sum = longint'(node_value[profile][k]) * length +
        longint'(r) * (longint'(node_value[profile][k+1]) - longint'(node_value[profile][k]));
    return (sum + length / 2) >>> shift;
  endfunction

  function automatic void table_expect();
    longint word;
    bit     applied;
    applied = 1'b0;
    if (fcw_in_start) begin
      check_open    = 1'b1;
      check_pos     = 0;
      check_profile = int'(fcw_in_profile);
      applied       = 1'b1;
    end else if (fcw_in_ramp && check_open && cyc == check_last + TICK_CYCLES) begin
      check_pos++;
      applied = 1'b1;
    end else begin
      check_open = 1'b0;
    end
    check_last = cyc;
    word       = longint'(fcw_in);
    if (applied && node_enabled[check_profile]) word += correction(check_profile, check_pos);
    if (word < 0) word = 0;
    if (word > 64'hFFFF_FFFF) word = 64'hFFFF_FFFF;
    expect_cycle.push_back(cyc + OUT_LAT);
    expect_word.push_back(32'(word));
  endfunction

  function automatic void table_compare();
    int unsigned word;
    if (expect_cycle.size() != 0 && expect_cycle[0] == cyc) begin
      void'(expect_cycle.pop_front());
      word = expect_word.pop_front();
      table_checked++;
      if (fcw_out_valid !== 1'b1) fail("no output update four cycles after an input update");
      else if (fcw_out !== word)
        fail($sformatf("o_fcw 0x%08x, expected 0x%08x from the fixed tables", fcw_out, word));
    end else if (fcw_out_valid === 1'b1) begin
      fail("output update without an input update four cycles before");
    end
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================

  always @(negedge clk) begin
    total_cycles++;
    if (total_cycles > watchdog_limit) begin
      fail($sformatf("watchdog after %0d cycles", total_cycles));
      finish_test();
    end
    if (!rst_n) begin
      cyc = -1;
    end else begin
      if (!rst_prev && use_model) fw_rlc_model_reset();
      cyc++;
      if (use_model) model_step();
      if (table_check) begin
        if (fcw_in_valid) table_expect();
        table_compare();
      end

      // The PLL is locked to the first word of each frame
      if (lock_armed && fcw_out_valid) begin
        lock_armed = 1'b0;
        lock_left  = LOCK_CYCLES;
      end
      pll_lock = lock_left > 0;
      if (lock_left > 0) lock_left--;
    end
    rst_prev = rst_n;
    if (errors > MAX_ERRORS) finish_test();
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  task automatic seq_wr(input int unsigned addr, input int unsigned data);
    int unsigned rdata;
    bit          error;
    u_apb_seq.access(1'b1, addr, data, rdata, error);
    if (error) fail($sformatf("sequencer write 0x%03x = 0x%08x refused", addr, data));
  endtask

  task automatic seq_rd(input int unsigned addr, output int unsigned data);
    bit error;
    u_apb_seq.access(1'b0, addr, 0, data, error);
    if (error) fail($sformatf("sequencer read 0x%03x refused", addr));
  endtask

  task automatic write_profile(input ramp_cfg_s r);
    int unsigned base;
    base = 32'(fw_pkg::REG_PROFILE_BASE) + fw_pkg::PROFILE_STRIDE * r.profile;
    seq_wr(base + 32'(fw_pkg::PRF_START), r.start);
    seq_wr(base + 32'(fw_pkg::PRF_SLOPE), r.slope);
    seq_wr(base + 32'(fw_pkg::PRF_TIMING), (r.idle & 32'hFFFF) | (r.steps << 16));
    seq_wr(base + 32'(fw_pkg::PRF_ADC), 0);
    seq_wr(base + 32'(fw_pkg::PRF_RET_SLOPE), 32'hFFFF_FFFF);
    seq_wr(base + 32'(fw_pkg::PRF_TX), 0);
  endtask

  // One frame of one sub-frame that loops over the two profiles
  task automatic program_sequencer(input int pairs);
    int unsigned status;
    int          polls;
    write_profile(ramp_a);
    write_profile(ramp_b);
    seq_wr(32'(fw_pkg::REG_TABLE_BASE), ramp_a.profile);
    seq_wr(32'(fw_pkg::REG_TABLE_BASE) + 4, ramp_b.profile);
    seq_wr(32'(fw_pkg::REG_SF_BASE) + 32'(fw_pkg::SF_RANGE), 2 << 16);
    seq_wr(32'(fw_pkg::REG_SF_BASE) + 32'(fw_pkg::SF_REPEAT), pairs | (1 << 16));
    seq_wr(32'(fw_pkg::REG_FRAME_COUNT), 1);
    seq_wr(32'(fw_pkg::REG_COMMIT), 1);
    polls = 0;
    do begin
      seq_rd(32'(fw_pkg::REG_STATUS), status);
      polls++;
    end while (status[SEQ_COMMIT_BUSY] && polls < POLL_LIMIT);
    seq_rd(32'(fw_pkg::REG_CFG_ERR), status);
    if (status[SEQ_CFG_FAILED]) fail($sformatf("sequencer commit failed, CFG_ERR 0x%08x", status));
  endtask

  task automatic start_frame();
    lock_armed = 1'b1;
    seq_wr(32'(fw_pkg::REG_CTRL), 1 << fw_pkg::CTRL_START);
  endtask

  task automatic wait_run_end();
    int unsigned status;
    do begin
      idle_cycles(256);
      seq_rd(32'(fw_pkg::REG_STATUS), status);
    end while (status[SEQ_RUN_ACTIVE]);
  endtask

  // ==========================================================================
  // Learning run
  // ==========================================================================

  task automatic run_learning(input learn_cfg_s c);
    int warm_ramps;

    configure_pll(c);
    program_engine(c, RLC_MODE_BYPASS);
    program_sequencer(c.warm_pairs + c.learn_pairs);

    warm_ramps = 2 * c.warm_pairs + u_meter.ramps.size();
    learn_from = 64'h7FFF_FFFF_FFFF_FFFF;
    start_frame();

    // LEARN is written in the middle of the last warm ramp
    while (u_meter.ramps.size() < warm_ramps) idle_cycles(16);
    idle_cycles(2 * ramp_b.steps);
    wr(32'(RLC_REG_CTRL), RLC_MODE_LEARN);
    learn_from = cyc;
    if (u_meter.ramps.size() != warm_ramps) fail("LEARN written after the last warm ramp ended");
    note("LEARN written");

    wait_run_end();
    idle_cycles(c.meas_lat + c.lead + 256);
    wr(32'(RLC_REG_CTRL), RLC_MODE_BYPASS);

    u_meter.report_progress(ramp_a.profile, learn_from);
    u_meter.report_progress(ramp_b.profile, learn_from);
    judge("final", ramp_a.profile, c.learn_pairs);
    judge("final", ramp_b.profile, c.learn_pairs);
    check_learn_counters(2 * c.learn_pairs);
  endtask

  // ==========================================================================
  // Back-to-back ramps against fixed tables
  // ==========================================================================

  // Node tables with a bend, so that every segment has its own slope
  task automatic write_tables();
    for (int k = 0; k < RLC_NODES; k++) begin
      node_value[ramp_a.profile][k] = 3000 + 150 * k - 4 * k * k;
      node_value[ramp_b.profile][k] = -5000 + 97 * k + 3 * k * k;
    end
    node_shift[ramp_a.profile]   = ramp_a.seg_shift;
    node_shift[ramp_b.profile]   = ramp_b.seg_shift;
    node_enabled[ramp_a.profile] = 1'b1;
    node_enabled[ramp_b.profile] = 1'b1;
    for (int k = 0; k < RLC_NODES; k++) begin
      wr(32'(RLC_REG_TABLE) + 4 * (RLC_NODES * ramp_a.profile + k),
         32'(node_value[ramp_a.profile][k]) & 32'hFF_FFFF);
      wr(32'(RLC_REG_TABLE) + 4 * (RLC_NODES * ramp_b.profile + k),
         32'(node_value[ramp_b.profile][k]) & 32'hFF_FFFF);
    end
  endtask

  task automatic run_fixed_tables(input learn_cfg_s c, input int pairs);
    int unsigned status;
    int          polls;
    configure_pll(c);
    program_engine(c, RLC_MODE_BYPASS);
    write_tables();
    wr(32'(RLC_REG_CTRL), RLC_MODE_APPLY);
    program_sequencer(pairs);
    table_check = 1'b1;
    start_frame();
    wait_run_end();
    idle_cycles(64);
    table_check = 1'b0;
    note($sformatf("%0d output updates checked against the fixed tables", table_checked));
    if (table_checked < 2 * pairs * ramp_b.steps) fail("too few output updates checked");
    expect_reg(32'(RLC_REG_TAG_CNT), 0, "TAG_COUNT");
    expect_reg(32'(RLC_REG_FSAT_CNT), 0, "FSAT_COUNT");
    expect_reg(32'(RLC_REG_LEARN_CNT), 0, "LEARN_COUNT");

    // Back to an empty table for learning
    wr(32'(RLC_REG_CTRL), RLC_MODE_BYPASS);
    polls = 0;
    do begin
      rd(32'(RLC_REG_STATUS), status);
      polls++;
    end while (status[RLC_STATUS_MODE_LSB+:RLC_MODE_W] != RLC_MODE_BYPASS && polls < POLL_LIMIT);
    wr(32'(RLC_REG_CMD), 1 << RLC_CMD_CLEAR);
    wait_clear();
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // The 1 MHz loop behind one- and two-tick idles, or one tick for both
  task automatic run_test(input string name);
    learn_cfg_s c;
    c        = learn_preset(PLL_BW_1M);
    c.idle_a = 1;
    c.idle_b = 2;
    case (name)
      "rlc_int_conv": begin
        learn_override(c);
        plan_profiles(c);
        run_learning(c);
      end
      "rlc_int_b2b": begin
        c.idle_b = 1;
        learn_override(c);
        plan_profiles(c);
        run_fixed_tables(c, 8);
        run_learning(c);
      end
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    rst_n         = 1'b0;
    pll_lock      = 1'b0;
    cyc           = -1;
    total_cycles  = 0;
    errors        = 0;
    rst_prev      = 1'b0;
    lock_armed    = 1'b0;
    lock_left     = 0;
    table_check   = 1'b0;
    table_checked = 0;
    check_open    = 1'b0;
    check_last    = -1;
    check_pos     = 0;
    check_profile = 0;
    learn_from    = 64'h7FFF_FFFF_FFFF_FFFF;
    for (int q = 0; q < RLC_MAX_PROFILES; q++) begin
      node_shift[q]   = RLC_SHIFT_RESET;
      node_enabled[q] = 1'b0;
      for (int k = 0; k < RLC_NODES; k++) node_value[q][k] = 0;
    end
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rlc_int_conv";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 2_000_000;
    use_model = !$test$plusargs("NO_MODEL");
    rnd_seed(seed);
    if (use_model) fw_rlc_model_init(NUM_PROFILES);
    $display("TEST %s seed=%0d build NUM_PROFILES=%0d", test_name, seed, NUM_PROFILES);

    do_reset(int'(rnd_range(2, 8)));
    run_test(test_name);
    idle_cycles(16);
    finish_test();
  end

endmodule
