// ============================================================================
// tb_rim_scene.sv : interference block figures of merit on a scene
// ============================================================================

module tb_rim_scene #(
    parameter int NUM_RX = 4
);

  // ==========================================================================
  // Scene and reference model (DPI-C)
  // ==========================================================================

  import "DPI-C" function void fw_rim_scene_init(
    input int num_rx,
    input int seed,
    input int taper
  );
  import "DPI-C" function void fw_rim_scene_trace(input int on);
  import "DPI-C" function void fw_rim_scene_relative(input int on);
  import "DPI-C" function void fw_rim_scene_segment(
    input int tones_min,
    input int tones_max
  );
  import "DPI-C" function int fw_rim_scene_chirp(
    input int length,
    input int bursts_min,
    input int bursts_max,
    input int db_min,
    input int db_max,
    input int cover_permille
  );
  import "DPI-C" function int fw_rim_scene_pair(
    input int length,
    input int first_length,
    input int second_length,
    input int spacing,
    input int db
  );
  import "DPI-C" function int fw_rim_scene_sample(
    input int id,
    input int n,
    input int c
  );
  import "DPI-C" function void fw_rim_scene_output(
    input int id,
    input int n,
    input int mask,
    input int y0,
    input int y1,
    input int y2,
    input int y3
  );
  import "DPI-C" function int fw_rim_scene_score(
    input int id,
    input int flags
  );
  import "DPI-C" function real fw_rim_scene_figure(input int what);

  import "DPI-C" function void fw_rim_model_init(input int num_rx);
  import "DPI-C" function void fw_rim_model_reset();
  import "DPI-C" function void fw_rim_model_tick(input longint cycle);
  import "DPI-C" function int fw_rim_model_apb(
    input  longint      cycle,
    input  int          write,
    input  int unsigned addr,
    input  int unsigned wdata,
    input  int          strb,
    output int unsigned rdata
  );
  import "DPI-C" function int fw_rim_model_vector(
    input longint cycle,
    input int     first,
    input int     last,
    input int     d0,
    input int     d1,
    input int     d2,
    input int     d3
  );
  import "DPI-C" function int fw_rim_model_pop(
    input  longint cycle,
    output int     first,
    output int     last,
    output int     mask,
    output int     d0,
    output int     d1,
    output int     d2,
    output int     d3,
    output int     masked,
    output int     bursts,
    output int     heavy,
    output int     tag_error
  );
  import "DPI-C" function int unsigned fw_rim_model_care(
    input longint      cycle,
    input int unsigned addr
  );
  import "DPI-C" function string fw_rim_model_message();

  // ==========================================================================
  // Constants
  // ==========================================================================

  // verilog_format: off
  localparam int HALF_PERIOD       = 833;
  localparam int MAX_ERRORS        = 20;
  localparam int MAX_RX            = 4;
  localparam int SMP_W             = 16;
  localparam int DATA_W            = NUM_RX * SMP_W;
  localparam int LATENCY           = 126;
  localparam int WARM_CHIRPS       = 2;

  // Registers
  localparam int unsigned REG_MODE        = 'h008;
  localparam int unsigned REG_CH_EN       = 'h00C;
  localparam int unsigned REG_DETECT      = 'h010;
  localparam int unsigned REG_LEVEL_CTRL  = 'h014;
  localparam int unsigned REG_LEVEL_INIT  = 'h018;
  localparam int unsigned REG_THR_MULT    = 'h01C;
  localparam int unsigned REG_THR_FLOOR   = 'h020;
  localparam int unsigned REG_CLIP_LEVEL  = 'h024;
  localparam int unsigned REG_MASK        = 'h028;
  localparam int unsigned REG_HEAVY_LIMIT = 'h02C;
  localparam int unsigned REG_APPLY       = 'h030;
  localparam int unsigned REG_STATUS      = 'h034;
  localparam int unsigned REG_CHIRP_COUNT = 'h040;
  localparam int unsigned REG_TAG_COUNT   = 'h054;

  // Reset values of the settings, per build
  localparam bit          SMALL            = NUM_RX == 2;
  localparam int unsigned MODE_RESET       = 0;
  localparam int unsigned MODE_SUPPRESS    = 2;
  localparam int unsigned CH_EN_RESET      = (1 << NUM_RX) - 1;
  localparam int unsigned DETECT_RESET     = SMALL ? 'h211 : 'h221;
  localparam int unsigned LEVEL_CTRL_RESET = 'h108;
  localparam int unsigned LEVEL_INIT_RESET = 'h3FFFF;
  localparam int unsigned THR_MULT_RESET   = SMALL ? 44 : 30;
  localparam int unsigned THR_FLOOR_RESET  = 8;
  localparam int unsigned CLIP_RESET       = 0;
  localparam int unsigned MASK_RESET       = SMALL ? 'h2808_0707 : 'h1408_0303;
  localparam int unsigned HEAVY_RESET      = 64;

  // MASK fields
  localparam int unsigned MASK_PRE         = 'h0000_003F;
  localparam int unsigned MASK_POST        = 'h0000_FF00;
  localparam int unsigned MASK_TAPER       = 'h003F_0000;
  localparam int unsigned MASK_GAP         = 'h3F00_0000;

  // Scoring flags and figures (fw_rim_scene.h)
  localparam int SCORE_DETECT      = 'h01;
  localparam int SCORE_FALSE       = 'h02;
  localparam int SCORE_SUPPRESS    = 'h04;
  localparam int SCORE_OUTPUT      = 'h08;
  localparam int SCORE_BURSTS      = 'h10;
  localparam int SCORE_PAIR        = 'h20;

  localparam int FIG_BURSTS_PLAIN  = 0;
  localparam int FIG_BURSTS_TONES  = 1;
  localparam int FIG_STRONG_PLAIN  = 2;
  localparam int FIG_CAUGHT_PLAIN  = 3;
  localparam int FIG_STRONG_TONES  = 4;
  localparam int FIG_CAUGHT_TONES  = 5;
  localparam int FIG_WORST_BURST   = 6;
  localparam int FIG_QUIET_PLAIN   = 7;
  localparam int FIG_FALSE_PLAIN   = 8;
  localparam int FIG_QUIET_TONES   = 9;
  localparam int FIG_FALSE_TONES   = 10;
  localparam int FIG_FLOOR_RUNS    = 11;
  localparam int FIG_FLOOR_WORST   = 12;
  localparam int FIG_FLOOR_MEAN    = 13;
  localparam int FIG_TONE_WORST    = 14;
  localparam int FIG_TONES         = 15;
  localparam int FIG_LOSS_WORST    = 16;
  localparam int FIG_LOSS_TONES    = 17;
  localparam int FIG_CONTROL       = 18;
  localparam int FIG_CONTROL_MIN   = 19;
  localparam int FIG_CLIPPED       = 20;
  localparam int FIG_MISMATCH      = 21;
  localparam int FIG_PEAK          = 22;
  localparam int FIG_INTF_MASKED   = 23;
  localparam int FIG_INTF_VECTORS  = 24;
  localparam int FIG_LOSS_MEAN     = 25;
  localparam int FIG_HP_RMS        = 27;
  localparam int FIG_CHIRPS        = 28;
  localparam int FIG_MEAN_WORST    = 29;
  localparam int FIG_MEAN_CONTROL  = 30;
  localparam int FIG_FLOOR_OVER    = 31;
  localparam int FIG_TONE_OVER     = 32;
  localparam int FIG_SPREAD_REF    = 33;
  localparam int FIG_SPREAD_PLAIN  = 34;
  localparam int FIG_SIGMA_MIN     = 35;
  localparam int FIG_SIGMA_MAX     = 36;
  localparam int FIG_NOISE_DB_MIN  = 37;
  localparam int FIG_NOISE_DB_MAX  = 38;
  localparam int FIG_LOSS_ALONE    = 39;
  localparam int FIG_ALONE_MEAN    = 40;
  localparam int FIG_RUN_BURSTS    = 41;
  localparam int FIG_RUN_LENGTH    = 42;
  localparam int FIG_RUN_MASKED    = 43;
  localparam int FIG_RUN_ALL       = 44;
  localparam int FIG_RUN_HOLED     = 45;
  localparam int FIG_PAIRS         = 46;
  localparam int FIG_PAIRS_JOINED  = 47;
  localparam int FIG_PAIR_MASKED   = 48;

  // Targets of the figures of merit
  localparam real DETECT_MIN       = 0.99;
  localparam real FALSE_MAX        = 0.001;
  localparam real FLOOR_MAX_DB     = 3.0;
  localparam real TONE_MAX_DB      = 0.5;
  localparam real LOSS_MAX_DB      = 1.5;
  localparam real CONTROL_MIN_DB   = 10.0;
  localparam int  BURSTS_MIN       = 1000;
  localparam int  THROUGHPUT_CHIRPS = 1000;
  localparam int  STEP_CHIRPS      = 8;
  localparam int  STEP_SETTLE      = 2;
  localparam real STEP_LOCK_MIN    = 0.5;
  localparam int  PAIR_CHIRPS      = 20;
  localparam int  PAIR_FIRST       = 25;
  localparam int  PAIR_SECOND      = 26;
  localparam int  PAIR_DB          = 40;
  localparam int  PAIR_UNDER       = 8;
  // verilog_format: on

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic              clk;
  logic              rst_n;
  logic              psel;
  logic              penable;
  logic              pwrite;
  logic [      12:0] paddr;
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
  // Design under test and APB master
  // ==========================================================================

  fw_rim_top #(
      .NUM_RX(NUM_RX)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr[11:0]),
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

  typedef struct {
    int id;
    int length;
    int flags;
    bit warm;
  } sent_s;

  string       test_name;
  int unsigned seed;
  longint      cyc;
  longint      watchdog_limit;
  int          errors;
  string       first_error;
  bit          use_model;
  bit          rst_prev;
  bit          reset_checked;

  // settings in use
  int unsigned thr_mult;
  int unsigned detect;
  int unsigned level_ctrl;
  int unsigned mask_cfg;

  // stream
  sent_s       sent_q        [$];
  longint      in_cycle_q    [$];
  sent_s       out_chirp;
  int          out_pos;
  bit          out_open;
  longint      in_count;
  longint      out_count;
  longint      chirps_out;
  longint      late_outputs;
  longint      model_checked;
  longint      masked_out;
  int          report_masked_q[$];
  int          segment_chirps;
  int          apb_access;
  bit          apb_exp_err;
  int unsigned apb_exp_rdata;
  int unsigned apb_care;

  // ==========================================================================
  // Reporting
  // ==========================================================================

  function automatic void fail(input string reason);
    errors++;
    if (errors == 1) first_error = reason;
    if (errors <= MAX_ERRORS) $display("ERROR cycle %0d: %s", cyc, reason);
  endfunction

  function automatic real figure(input int what);
    return fw_rim_scene_figure(what);
  endfunction

  function automatic real share(input real part, input real whole);
    return whole > 0.0 ? part / whole : 0.0;
  endfunction

  // A figure that has nothing to count fails like a missed target
  function automatic void judge(input string name, input bit met, input string detail);
    $display("METRIC %s %s %s", test_name, name, detail);
    if (!met) fail($sformatf("%s missed: %s", name, detail));
  endfunction

  task automatic finish_test();
    string text;
    if (use_model) begin
      text = fw_rim_model_message();
      while (text != "") begin
        fail(text);
        text = fw_rim_model_message();
      end
    end
    $display("METRIC %s stream in=%0d out=%0d masked=%0d chirps=%0d model_checked=%0d mismatch=%0.0f clipped=%0.0f peak=%0.0f",
             test_name, in_count, out_count, masked_out, chirps_out, model_checked,
             figure(FIG_MISMATCH), figure(FIG_CLIPPED), figure(FIG_PEAK));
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

  function automatic int channel(input logic [DATA_W-1:0] data, input int c);
    return c < NUM_RX ? int'($signed(data[SMP_W*c+:SMP_W])) : 0;
  endfunction

  // The model takes every transfer in its first access cycle
  function automatic void apb_monitor();
    if (!psel || !penable) begin
      apb_access = 0;
      return;
    end
    apb_access++;
    if (apb_access == 1) begin
      apb_exp_err = fw_rim_model_apb(cyc, int'(pwrite), 32'(paddr[11:0]), pwdata, int'(pstrb),
                                     apb_exp_rdata) != 0;
      apb_care = pwrite ? 32'hFFFF_FFFF : fw_rim_model_care(cyc, 32'(paddr[11:0]));
    end
    if (!pready) return;
    if (pslverr !== apb_exp_err)
      fail($sformatf("APB 0x%03x: PSLVERR %0b, expected %0b", paddr[11:0], pslverr, apb_exp_err));
    else if (!pwrite && !apb_exp_err && (prdata & apb_care) !== (apb_exp_rdata & apb_care))
      fail($sformatf("read 0x%03x: 0x%08x, expected 0x%08x", paddr[11:0], prdata, apb_exp_rdata));
    apb_access = 0;
  endfunction

  function automatic void input_monitor();
    int d[MAX_RX];
    int flags;
    if (!in_valid) return;
    in_count++;
    in_cycle_q.push_back(cyc);
    if (!use_model) return;
    for (int c = 0; c < MAX_RX; c++) d[c] = channel(in_data, c);
    flags = fw_rim_model_vector(cyc, int'(in_first), int'(in_last), d[0], d[1], d[2], d[3]);
  endfunction

  function automatic void model_compare();
    int first;
    int last;
    int mask;
    int y[MAX_RX];
    int masked;
    int bursts;
    int heavy;
    int tag_error;
    if (!fw_rim_model_pop(cyc, first, last, mask, y[0], y[1], y[2], y[3], masked, bursts, heavy,
                          tag_error)) begin
      fail($sformatf("output %0d: the model has no vector ready", out_count));
      return;
    end
    model_checked++;
    if ({out_first, out_last} !== {1'(first), 1'(last)})
      fail($sformatf("output %0d: first/last %0b%0b, expected %0b%0b", out_count, out_first,
                     out_last, first[0], last[0]));
    if (out_mask !== NUM_RX'(mask))
      fail($sformatf("output %0d: mask 0x%0x, expected 0x%0x", out_count, out_mask, mask));
    for (int c = 0; c < NUM_RX; c++)
      if (channel(out_data, c) != y[c])
        fail($sformatf("output %0d channel %0d: %0d, expected %0d", out_count, c,
                       channel(out_data, c), y[c]));
    if (rpt_valid !== 1'(last))
      fail($sformatf("output %0d: o_rpt_valid %0b, expected %0b", out_count, rpt_valid, last[0]));
    else if (last != 0 && {rpt_masked, rpt_bursts, rpt_heavy, rpt_tag_error} !==
             {16'(masked), 16'(bursts), 1'(heavy), 1'(tag_error)})
      fail($sformatf("report: masked %0d bursts %0d heavy %0b tag %0b, expected %0d %0d %0b %0b",
                     rpt_masked, rpt_bursts, rpt_heavy, rpt_tag_error, masked, bursts, heavy[0],
                     tag_error[0]));
  endfunction

  // Outputs are handed to the scene chirp by chirp, and a chirp is scored
  // when its last vector is out
  function automatic void output_monitor();
    longint presented;
    int     wrong;
    if (!out_valid) return;
    if (in_cycle_q.size() == 0) begin
      fail($sformatf("output %0d with no vector in flight", out_count));
      return;
    end
    presented = in_cycle_q.pop_front();
    if (cyc != presented + LATENCY) late_outputs++;
    if (use_model) model_compare();
    if (out_first) begin
      if (out_open) fail($sformatf("first vector while chirp %0d is open", out_chirp.id));
      if (sent_q.size() == 0) begin
        fail("first vector of a chirp that was never sent");
        return;
      end
      out_chirp = sent_q.pop_front();
      out_pos   = 0;
      out_open  = 1'b1;
    end
    if (!out_open) begin
      fail($sformatf("output %0d outside a chirp", out_count));
      return;
    end
    fw_rim_scene_output(out_chirp.id, out_pos, int'(out_mask), channel(out_data, 0),
                        channel(out_data, 1), channel(out_data, 2), channel(out_data, 3));
    out_pos++;
    out_count++;
    if (out_mask != 0) masked_out++;
    if (!out_last) return;
    out_open = 1'b0;
    chirps_out++;
    report_masked_q.push_back(int'(rpt_masked));
    if (out_pos != out_chirp.length) begin
      fail($sformatf("chirp %0d left with %0d of %0d vectors", out_chirp.id, out_pos,
                     out_chirp.length));
      return;
    end
    wrong = fw_rim_scene_score(out_chirp.id, out_chirp.warm ? SCORE_OUTPUT : out_chirp.flags);
    if (wrong < 0) fail($sformatf("chirp %0d could not be scored", out_chirp.id));
    else if (wrong > 0)
      fail($sformatf("chirp %0d: %0d samples break the SUPPRESS rule for their own masks",
                     out_chirp.id, wrong));
  endfunction

  always @(negedge clk) begin
    if (cyc > watchdog_limit) begin
      fail($sformatf("watchdog after %0d cycles", cyc));
      finish_test();
    end
    if (!rst_n) begin
      if (rst_prev && use_model) fw_rim_model_reset();
    end else begin
      if (!rst_prev && use_model) fw_rim_model_reset();
      if (use_model) begin
        fw_rim_model_tick(cyc);
        apb_monitor();
      end
      input_monitor();
      output_monitor();
    end
    rst_prev = rst_n;
    cyc++;
    if (errors > MAX_ERRORS) finish_test();
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  task automatic idle_cycles(input int n);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  // Vectors in flight are lost at a reset, so the stream state starts over
  task automatic do_reset(input int cycles);
    @(posedge clk);
    #1;
    rst_n    = 1'b0;
    in_valid = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    segment_chirps = 0;
    sent_q.delete();
    in_cycle_q.delete();
    out_open = 1'b0;
  endtask

  task automatic wr(input int unsigned addr, input int unsigned data);
    int unsigned rdata;
    bit          error;
    u_apb.access(1'b1, addr, data, rdata, error);
    if (error) fail($sformatf("write 0x%03x = 0x%08x refused", addr, data));
  endtask

  task automatic rd(input int unsigned addr, output int unsigned data);
    bit error;
    u_apb.access(1'b0, addr, 0, data, error);
    if (error) fail($sformatf("read 0x%03x refused", addr));
  endtask

  task automatic expect_reg(input int unsigned addr, input int unsigned value, input string name);
    int unsigned data;
    rd(addr, data);
    if (data != value) fail($sformatf("%s 0x%0x, expected 0x%0x", name, data, value));
  endtask

  // The figures hold for the block's own reset values, so the bench's
  // defaults are checked against them once a test
  task automatic check_reset_values();
    if (reset_checked) return;
    reset_checked = 1'b1;
    expect_reg(REG_MODE, MODE_RESET, "MODE at reset");
    expect_reg(REG_CH_EN, CH_EN_RESET, "CH_EN at reset");
    expect_reg(REG_DETECT, DETECT_RESET, "DETECT at reset");
    expect_reg(REG_LEVEL_CTRL, LEVEL_CTRL_RESET, "LEVEL_CTRL at reset");
    expect_reg(REG_LEVEL_INIT, LEVEL_INIT_RESET, "LEVEL_INIT at reset");
    expect_reg(REG_THR_MULT, THR_MULT_RESET, "THR_MULT at reset");
    expect_reg(REG_THR_FLOOR, THR_FLOOR_RESET, "THR_FLOOR at reset");
    expect_reg(REG_CLIP_LEVEL, CLIP_RESET, "CLIP_LEVEL at reset");
    expect_reg(REG_MASK, MASK_RESET, "MASK at reset");
    expect_reg(REG_HEAVY_LIMIT, HEAVY_RESET, "HEAVY_LIMIT at reset");
  endtask

  // Every settings register is written, the defaults with MODE = SUPPRESS,
  // and read back before APPLY commits them
  task automatic program_settings();
    int unsigned ch_en;
    int unsigned status;
    ch_en = (1 << NUM_RX) - 1;
    wr(REG_MODE, MODE_SUPPRESS);
    wr(REG_CH_EN, ch_en);
    wr(REG_DETECT, detect);
    wr(REG_LEVEL_CTRL, level_ctrl);
    wr(REG_LEVEL_INIT, LEVEL_INIT_RESET);
    wr(REG_THR_MULT, thr_mult);
    wr(REG_THR_FLOOR, THR_FLOOR_RESET);
    wr(REG_CLIP_LEVEL, CLIP_RESET);
    wr(REG_MASK, mask_cfg);
    wr(REG_HEAVY_LIMIT, HEAVY_RESET);
    expect_reg(REG_MODE, MODE_SUPPRESS, "MODE");
    expect_reg(REG_CH_EN, ch_en, "CH_EN");
    expect_reg(REG_DETECT, detect, "DETECT");
    expect_reg(REG_LEVEL_CTRL, level_ctrl, "LEVEL_CTRL");
    expect_reg(REG_THR_MULT, thr_mult, "THR_MULT");
    expect_reg(REG_MASK, mask_cfg, "MASK");
    wr(REG_APPLY, 1);
    rd(REG_STATUS, status);
    if (!status[0]) fail("PENDING not set after APPLY");
  endtask

  // The change lands on the first chirp, so MODE in effect is read once it
  // has started
  task automatic check_mode_taken();
    int unsigned status;
    rd(REG_STATUS, status);
    if (status[0]) fail("PENDING still set after the first chirp started");
    if (status[5:4] != MODE_SUPPRESS[1:0]) fail($sformatf("MODE in effect %0d", status[5:4]));
  endtask

  task automatic start_segment(input int tones_min, input int tones_max);
    do_reset(4);
    fw_rim_scene_segment(tones_min, tones_max);
    check_reset_values();
    program_settings();
  endtask

  // One vector a cycle; the next chirp follows in the next cycle
  task automatic send_chirp(input int id, input int length, input int flags, input bit warm);
    sent_s entry;
    entry.id     = id;
    entry.length = length;
    entry.flags  = flags;
    entry.warm   = warm;
    sent_q.push_back(entry);
    segment_chirps++;
    for (int n = 0; n < length; n++) begin
      @(posedge clk);
      #1;
      in_valid = 1'b1;
      in_first = n == 0;
      in_last  = n == length - 1;
      for (int c = 0; c < NUM_RX; c++) in_data[SMP_W*c+:SMP_W] = 16'(fw_rim_scene_sample(id, n, c));
    end
  endtask

  task automatic stop_stream();
    @(posedge clk);
    #1;
    in_valid = 1'b0;
    in_first = 1'b0;
    in_last  = 1'b0;
    in_data  = '0;
  endtask

  // Every chirp of the segment out and reported, with no tag error
  task automatic wait_drained();
    longint start;
    stop_stream();
    start = cyc;
    while (sent_q.size() != 0 || out_open) begin
      idle_cycles(1);
      if (cyc - start > 4 * LATENCY) begin
        fail($sformatf("%0d chirps not out %0d cycles after the stream ended", sent_q.size(),
                       cyc - start));
        finish_test();
      end
    end
    idle_cycles(2);
    expect_reg(REG_CHIRP_COUNT, segment_chirps, "CHIRP_COUNT");
    expect_reg(REG_TAG_COUNT, 0, "TAG_COUNT");
  endtask

  // Burst-free chirps after reset let the levels settle before scoring
  task automatic warm_up(input int length);
    int id;
    for (int k = 0; k < WARM_CHIRPS; k++) begin
      id = fw_rim_scene_chirp(length, 0, 0, 0, 0, 0);
      send_chirp(id, length, 0, 1'b1);
      if (k == 0) begin
        fork
          check_mode_taken();
        join_none
      end
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Masked runs of the bursts of chirps covered at most 5%, and the bursts
  // of every chirp whose mask keeps a hole
  function automatic string burst_runs();
    return $sformatf("masked_per_burst=%0.1f length_per_burst=%0.1f bursts=%0.0f holed=%0.0f of %0.0f",
                     share(figure(FIG_RUN_MASKED), figure(FIG_RUN_BURSTS)),
                     share(figure(FIG_RUN_LENGTH), figure(FIG_RUN_BURSTS)), figure(FIG_RUN_BURSTS),
                     figure(FIG_RUN_HOLED), figure(FIG_RUN_ALL));
  endfunction

  // Segments with and without tones take turns until each kind has its
  // bursts
  task automatic test_detect(input int length, input int chirps_per_segment,
                             input int bursts_needed);
    int  id;
    int  segments;
    real plain;
    real tones;
    segments = 0;
    while ((figure(FIG_BURSTS_PLAIN) < bursts_needed || figure(FIG_BURSTS_TONES) < bursts_needed)
           && segments < 40) begin
      if (segments % 2 == 0 && figure(FIG_BURSTS_PLAIN) < bursts_needed) start_segment(0, 0);
      else if (figure(FIG_BURSTS_TONES) < bursts_needed) start_segment(1, 8);
      else start_segment(0, 0);
      warm_up(length);
      for (int k = 0; k < chirps_per_segment; k++) begin
        id = fw_rim_scene_chirp(length, 1, 3, 10, 40, 1000);
        send_chirp(id, length, SCORE_DETECT | SCORE_FALSE | SCORE_OUTPUT, 1'b0);
      end
      wait_drained();
      segments++;
    end
    plain = share(figure(FIG_CAUGHT_PLAIN), figure(FIG_STRONG_PLAIN));
    tones = share(figure(FIG_CAUGHT_TONES), figure(FIG_STRONG_TONES));
    $display("METRIC %s scene chirps=%0.0f hp_rms=%0.1f intf_masked=%0.5f", test_name,
             figure(FIG_CHIRPS), figure(FIG_HP_RMS),
             share(figure(FIG_INTF_MASKED), figure(FIG_INTF_VECTORS)));
    judge("detect_plain", plain >= DETECT_MIN && figure(FIG_BURSTS_PLAIN) >= bursts_needed,
          $sformatf("share=%0.5f bursts=%0.0f samples=%0.0f caught=%0.0f target=%0.2f", plain,
                    figure(FIG_BURSTS_PLAIN), figure(FIG_STRONG_PLAIN), figure(FIG_CAUGHT_PLAIN),
                    DETECT_MIN));
    judge("detect_tones", tones >= DETECT_MIN && figure(FIG_BURSTS_TONES) >= bursts_needed,
          $sformatf("share=%0.5f bursts=%0.0f samples=%0.0f caught=%0.0f target=%0.2f", tones,
                    figure(FIG_BURSTS_TONES), figure(FIG_STRONG_TONES), figure(FIG_CAUGHT_TONES),
                    DETECT_MIN));
    $display("METRIC %s worst_burst share=%0.4f", test_name, figure(FIG_WORST_BURST));
  endtask

  task automatic test_false_mask(input int length, input int chirps_per_class);
    int  id;
    real plain;
    real tones;
    for (int kind = 0; kind < 4; kind++) begin
      start_segment(kind % 2 == 0 ? 0 : 1, kind % 2 == 0 ? 0 : 8);
      warm_up(length);
      for (int k = 0; k < chirps_per_class / 2; k++) begin
        id = fw_rim_scene_chirp(length, 0, 0, 0, 0, 0);
        send_chirp(id, length, SCORE_FALSE | SCORE_OUTPUT, 1'b0);
      end
      wait_drained();
    end
    plain = share(figure(FIG_FALSE_PLAIN), figure(FIG_QUIET_PLAIN));
    tones = share(figure(FIG_FALSE_TONES), figure(FIG_QUIET_TONES));
    judge("false_plain", plain <= FALSE_MAX && figure(FIG_QUIET_PLAIN) > 0.0,
          $sformatf("share=%0.6f masked=%0.0f vectors=%0.0f target=%0.4f", plain,
                    figure(FIG_FALSE_PLAIN), figure(FIG_QUIET_PLAIN), FALSE_MAX));
    judge("false_tones", tones <= FALSE_MAX && figure(FIG_QUIET_TONES) > 0.0,
          $sformatf("share=%0.6f masked=%0.0f vectors=%0.0f target=%0.4f", tones,
                    figure(FIG_FALSE_TONES), figure(FIG_QUIET_TONES), FALSE_MAX));
    $display("METRIC %s scene hp_rms=%0.1f", test_name, figure(FIG_HP_RMS));
  endtask

  // Half the chirps keep their bursts within 5% of the chirp, for tone loss.
  // Burst levels are high-passed peaks against each channel's clean
  // high-passed rms, and the scene is scaled to keep them within 16 bits.
  task automatic test_suppress(input int length, input int chirps_per_segment,
                               input int segments);
    int id;
    fw_rim_scene_relative(1);
    for (int g = 0; g < segments; g++) begin
      start_segment(1, 8);
      warm_up(length);
      for (int k = 0; k < chirps_per_segment; k++) begin
        id = fw_rim_scene_chirp(length, 1, 3, 30, 40, k % 2 == 0 ? 50 : 100);
        send_chirp(id, length, SCORE_SUPPRESS | SCORE_DETECT | SCORE_BURSTS | SCORE_OUTPUT, 1'b0);
      end
      wait_drained();
    end
    judge("floor", figure(FIG_FLOOR_WORST) <= FLOOR_MAX_DB && figure(FIG_FLOOR_RUNS) > 0.0,
          $sformatf("worst_db=%0.3f mean_db=%0.3f runs=%0.0f over=%0.0f target_db=%0.1f",
                    figure(FIG_FLOOR_WORST), figure(FIG_FLOOR_MEAN), figure(FIG_FLOOR_RUNS),
                    figure(FIG_FLOOR_OVER), FLOOR_MAX_DB));
    judge("tones", figure(FIG_TONE_WORST) <= TONE_MAX_DB && figure(FIG_TONES) > 0.0,
          $sformatf("worst_db=%0.3f tones=%0.0f over=%0.0f target_db=%0.1f",
                    figure(FIG_TONE_WORST), figure(FIG_TONES), figure(FIG_TONE_OVER),
                    TONE_MAX_DB));
    // Tone loss is a listed miss, so its target is reported and does not
    // decide the run. A loss with no tones to measure still fails.
    judge("tone_loss_measured", figure(FIG_LOSS_TONES) > 0.0,
          $sformatf("tones=%0.0f", figure(FIG_LOSS_TONES)));
    $display("METRIC %s tone_loss worst_db=%0.3f mean_db=%0.3f tones=%0.0f target_db=%0.1f %s",
             test_name, figure(FIG_LOSS_WORST), figure(FIG_LOSS_MEAN), figure(FIG_LOSS_TONES),
             LOSS_MAX_DB, figure(FIG_LOSS_WORST) <= LOSS_MAX_DB ? "met" : "missed");
    judge("control", figure(FIG_CONTROL) >= CONTROL_MIN_DB,
          $sformatf("db=%0.2f least_db=%0.2f target_db=%0.1f", figure(FIG_CONTROL),
                    figure(FIG_CONTROL_MIN), CONTROL_MIN_DB));
    judge("scene_range", figure(FIG_CLIPPED) == 0.0,
          $sformatf("clipped=%0.0f peak=%0.0f sigma=%0.1f..%0.1f burst_over_noise_db=%0.1f..%0.1f",
                    figure(FIG_CLIPPED), figure(FIG_PEAK), figure(FIG_SIGMA_MIN),
                    figure(FIG_SIGMA_MAX), figure(FIG_NOISE_DB_MIN), figure(FIG_NOISE_DB_MAX)));
    $display("METRIC %s mean_floor worst_db=%0.3f control_db=%0.2f", test_name,
             figure(FIG_MEAN_WORST), figure(FIG_MEAN_CONTROL));
    $display("METRIC %s floor_spread reference_db=%0.2f unmasked_db=%0.2f", test_name,
             figure(FIG_SPREAD_REF), figure(FIG_SPREAD_PLAIN));
    $display("METRIC %s tone_loss_alone worst_db=%0.3f mean_db=%0.3f tones=%0.0f", test_name,
             figure(FIG_LOSS_ALONE), figure(FIG_ALONE_MEAN), figure(FIG_LOSS_TONES));
    $display("METRIC %s bursts %s", test_name, burst_runs());
    $display("METRIC %s detection share=%0.5f bursts=%0.0f", test_name,
             share(figure(FIG_CAUGHT_TONES), figure(FIG_STRONG_TONES)), figure(FIG_BURSTS_TONES));
  endtask

  // The suppression scene twice from the same seed, with the default GAP and
  // with GAP 0. Without the bridge the zero crossing of a burst must leave a
  // hole in its mask, and with it no burst may keep one.
  task automatic test_bridge(input int length, input int chirps_per_segment, input int segments);
    int          id;
    int unsigned gap;
    real         holed[2];
    real         bursts[2];
    gap = (mask_cfg & MASK_GAP) >> 24;
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) begin
        mask_cfg &= ~MASK_GAP;
        fw_rim_scene_init(NUM_RX, int'(seed), int'((mask_cfg & MASK_TAPER) >> 16));
      end
      fw_rim_scene_relative(1);
      for (int g = 0; g < segments; g++) begin
        start_segment(1, 8);
        warm_up(length);
        for (int k = 0; k < chirps_per_segment; k++) begin
          id = fw_rim_scene_chirp(length, 1, 3, 30, 40, k % 2 == 0 ? 50 : 100);
          send_chirp(id, length, SCORE_SUPPRESS | SCORE_BURSTS | SCORE_OUTPUT, 1'b0);
        end
        wait_drained();
      end
      holed[pass]  = figure(FIG_RUN_HOLED);
      bursts[pass] = figure(FIG_RUN_ALL);
      $display("METRIC %s gap=%0d %s", test_name, pass == 0 ? gap : 0, burst_runs());
      $display("METRIC %s gap=%0d tone_loss worst_db=%0.3f mean_db=%0.3f alone_worst_db=%0.3f alone_mean_db=%0.3f tones=%0.0f",
               test_name, pass == 0 ? gap : 0, figure(FIG_LOSS_WORST), figure(FIG_LOSS_MEAN),
               figure(FIG_LOSS_ALONE), figure(FIG_ALONE_MEAN), figure(FIG_LOSS_TONES));
      $display("METRIC %s gap=%0d floor worst_db=%0.3f tones_worst_db=%0.3f runs=%0.0f", test_name,
               pass == 0 ? gap : 0, figure(FIG_FLOOR_WORST), figure(FIG_TONE_WORST),
               figure(FIG_FLOOR_RUNS));
    end
    judge("bridge_closed", holed[0] == 0.0 && bursts[0] > 0.0,
          $sformatf("gap=%0d holed=%0.0f bursts=%0.0f", gap, holed[0], bursts[0]));
    judge("bridge_needed", holed[1] > 0.0,
          $sformatf("gap=0 holed=%0.0f bursts=%0.0f", holed[1], bursts[1]));
  endtask

  // Pairs of bursts near the chirp centre, first PAIR_UNDER clean vectors
  // closer than GAP and then exactly GAP apart. The detections at the burst
  // edges lie one to seven vectors further apart than the bursts, so every
  // pair of the first kind must be joined and none of the second.
  task automatic test_gap_pair(input int length, input int chirps);
    int          id;
    int unsigned gap;
    int          spacing;
    real         joined[2];
    real         pairs[2];
    real         masked[2];
    gap = (mask_cfg & MASK_GAP) >> 24;
    if (gap <= PAIR_UNDER) begin
      fail($sformatf("GAP %0d leaves no room for a pair closer than GAP", gap));
      return;
    end
    fw_rim_scene_relative(1);
    start_segment(1, 8);
    warm_up(length);
    for (int kind = 0; kind < 2; kind++) begin
      spacing = kind == 0 ? gap - PAIR_UNDER : gap;
      for (int k = 0; k < chirps; k++) begin
        id = fw_rim_scene_pair(length, PAIR_FIRST, PAIR_SECOND, spacing, PAIR_DB);
        send_chirp(id, length, SCORE_PAIR | SCORE_OUTPUT, 1'b0);
      end
      wait_drained();
      joined[kind] = figure(FIG_PAIRS_JOINED) - (kind == 0 ? 0.0 : joined[0]);
      pairs[kind]  = figure(FIG_PAIRS) - (kind == 0 ? 0.0 : pairs[0]);
      masked[kind] = figure(FIG_PAIR_MASKED) - (kind == 0 ? 0.0 : masked[0]);
      $display("METRIC %s pair spacing=%0d gap=%0d joined=%0.0f of %0.0f masked_per_chirp=%0.1f",
               test_name, spacing, gap, joined[kind], pairs[kind], share(masked[kind], pairs[kind]));
    end
    judge("pair_joined", joined[0] == chirps && pairs[0] == chirps,
          $sformatf("spacing=%0d joined=%0.0f of %0.0f", gap - PAIR_UNDER, joined[0], pairs[0]));
    judge("pair_apart", joined[1] == 0.0 && pairs[1] == chirps,
          $sformatf("spacing=%0d joined=%0.0f of %0.0f", gap, joined[1], pairs[1]));
  endtask

  // Back-to-back chirps of mixed length and content in one scene, every
  // vector checked against the model and its cycle. The scene is kept,
  // because with LEVEL_CARRY a step up of the high-passed signal holds the
  // level below it and masks whole chirps.
  task automatic test_throughput(input int chirps);
    int id;
    int length;
    use_model = 1'b1;
    fw_rim_model_reset();
    start_segment(0, 8);
    for (int k = 0; k < chirps; k++) begin
      length = 256 + k * 37 % 512;
      id     = fw_rim_scene_chirp(length, k % 3 == 0 ? 0 : 1, 3, 10, 40, 400);
      send_chirp(id, length, SCORE_OUTPUT, 1'b0);
      if (k == 0) begin
        fork
          check_mode_taken();
        join_none
      end
    end
    wait_drained();
    judge("throughput", chirps_out == chirps && in_count == out_count && late_outputs == 0
          && model_checked == out_count,
          $sformatf("chirps=%0d vectors_in=%0d vectors_out=%0d lost=%0d late=%0d",
                    chirps_out, in_count, out_count, in_count - out_count, late_outputs));
  endtask

  // The tones of a new segment arrive without a reset, so the carried level
  // lies far below the new high-passed signal and every vector is detected.
  // The starved-level rule must end that within the first chirps.
  task automatic test_level_step(input int length);
    int  id;
    int    masked[$];
    real   locked;
    real   worst;
    string counts;
    start_segment(0, 0);
    warm_up(length);
    wait_drained();
    report_masked_q.delete();
    fw_rim_scene_segment(8, 8);
    for (int k = 0; k < STEP_CHIRPS; k++) begin
      id = fw_rim_scene_chirp(length, 0, 0, 0, 0, 0);
      send_chirp(id, length, SCORE_OUTPUT, 1'b0);
    end
    wait_drained();
    masked = report_masked_q;
    if (masked.size() != STEP_CHIRPS) begin
      fail($sformatf("%0d reports after the step, expected %0d", masked.size(), STEP_CHIRPS));
      return;
    end
    locked = share(real'(masked[0]), real'(length));
    worst  = 0.0;
    for (int k = STEP_SETTLE; k < STEP_CHIRPS; k++)
      if (share(real'(masked[k]), real'(length)) > worst) worst = share(real'(masked[k]), real'(length));
    counts = "";
    foreach (masked[k]) counts = {counts, k == 0 ? "" : ",", $sformatf("%0d", masked[k])};
    $display("METRIC %s step masked_per_chirp=%s", test_name, counts);
    judge("step_locked", locked >= STEP_LOCK_MIN,
          $sformatf("first_chirp_share=%0.4f needed=%0.2f", locked, STEP_LOCK_MIN));
    judge("step_recovered", worst <= FALSE_MAX,
          $sformatf("worst_share_from_chirp_%0d=%0.6f target=%0.4f", STEP_SETTLE, worst, FALSE_MAX));
  endtask

  task automatic run_test(input string name);
    case (name)
      "rim_detect":     test_detect(512, 100, BURSTS_MIN);
      "rim_false_mask": test_false_mask(1024, 1024);
      "rim_suppress":   test_suppress(1024, 50, 8);
      "rim_throughput": test_throughput(THROUGHPUT_CHIRPS);
      "rim_level_step": test_level_step(1024);
      "rim_bridge":     test_bridge(1024, 50, 4);
      "rim_gap_pair":   test_gap_pair(1024, PAIR_CHIRPS);
      default:          fail($sformatf("unknown test %s", name));
    endcase
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  // Settings other than the defaults come only from plusargs, for sweeps
  // outside the regression
  function automatic void read_settings();
    int unsigned value;
    thr_mult   = THR_MULT_RESET;
    detect     = DETECT_RESET;
    level_ctrl = LEVEL_CTRL_RESET;
    mask_cfg   = MASK_RESET;
    if ($value$plusargs("THR_MULT=%d", value)) thr_mult = value;
    if ($value$plusargs("DETECT=%h", value)) detect = value;
    if ($value$plusargs("LEVEL_CTRL=%h", value)) level_ctrl = value;
    if ($value$plusargs("MASK=%h", value)) mask_cfg = value;
    if ($value$plusargs("VOTES=%d", value)) detect = (detect & ~32'h70) | ((value & 7) << 4);
    if ($value$plusargs("LEVEL_SHIFT=%d", value)) level_ctrl = (level_ctrl & ~32'hF) | (value & 15);
    if ($value$plusargs("PRE=%d", value)) mask_cfg = (mask_cfg & ~MASK_PRE) | (value & 63);
    if ($value$plusargs("POST=%d", value)) mask_cfg = (mask_cfg & ~MASK_POST) | ((value & 255) << 8);
    if ($value$plusargs("TAPER=%d", value)) mask_cfg = (mask_cfg & ~MASK_TAPER) | ((value & 63) << 16);
    if ($value$plusargs("GAP=%d", value)) mask_cfg = (mask_cfg & ~MASK_GAP) | ((value & 63) << 24);
    if (thr_mult != THR_MULT_RESET || detect != DETECT_RESET || level_ctrl != LEVEL_CTRL_RESET
        || mask_cfg != MASK_RESET)
      $display("METRIC %s settings thr_mult=%0d detect=0x%0x level_ctrl=0x%0x mask=0x%0x",
               test_name, thr_mult, detect, level_ctrl, mask_cfg);
  endfunction

  initial begin
    rst_n         = 1'b0;
    rst_prev      = 1'b0;
    in_valid      = 1'b0;
    in_first      = 1'b0;
    in_last       = 1'b0;
    in_data       = '0;
    cyc           = 0;
    errors        = 0;
    use_model     = 1'b0;
    out_open      = 1'b0;
    out_pos       = 0;
    in_count      = 0;
    out_count     = 0;
    chirps_out    = 0;
    late_outputs  = 0;
    model_checked = 0;
    masked_out    = 0;
    segment_chirps = 0;
    apb_access    = 0;
    reset_checked = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rim_detect";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 20_000_000;
    read_settings();
    fw_rim_scene_init(NUM_RX, int'(seed), int'((mask_cfg & MASK_TAPER) >> 16));
    fw_rim_scene_trace($test$plusargs("TRACE") ? 1 : 0);
    fw_rim_model_init(NUM_RX);
    $display("TEST %s seed=%0d build NUM_RX=%0d", test_name, seed, NUM_RX);

    run_test(test_name);
    idle_cycles(16);
    finish_test();
  end

endmodule
