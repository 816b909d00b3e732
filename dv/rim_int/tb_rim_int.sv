// ============================================================================
// tb_rim_int.sv : chirp sequencer and ADC feeding the interference block
// ============================================================================

module tb_rim_int #(
    parameter int NUM_RX       = 4,
    parameter int NUM_TX       = 4,
    parameter int MAX_DEV      = 8,
    parameter int NUM_PROFILES = 16,
    parameter int TABLE_DEPTH  = 512,
    parameter int TS_DEPTH     = 16
);

  // ==========================================================================
  // Scene and reference model (DPI-C)
  // ==========================================================================

  import "DPI-C" function void fw_rim_scene_init(
    input int num_rx,
    input int seed,
    input int taper
  );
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
  import "DPI-C" function int fw_rim_scene_sample(
    input int id,
    input int n,
    input int c
  );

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
  localparam int HALF_PERIOD     = 833;
  localparam int MAX_ERRORS      = 20;
  localparam int MAX_RX          = 4;
  localparam int SMP_W           = 16;
  localparam int DATA_W          = NUM_RX * SMP_W;
  localparam int NUM_DOMAINS     = fw_pkg::NUM_DOMAINS;
  localparam int SEQ_APB_TIMEOUT = 2 * TABLE_DEPTH + 64;
  localparam int POLL_LIMIT      = 4096;
  localparam int DELAY           = 112;
  localparam int OUT_LAT         = 14;
  localparam int NUM_PLANS       = 3;
  localparam int MAX_COUNT       = 1024;

  // Sequencer STATUS and CFG_ERR bits
  localparam int SEQ_RUN_ACTIVE  = 0;
  localparam int SEQ_COMMIT_BUSY = 4;
  localparam int SEQ_CFG_FAILED  = 31;

  // Interference block registers and default settings
  localparam int unsigned RIM_MODE        = 'h008;
  localparam int unsigned RIM_CH_EN       = 'h00C;
  localparam int unsigned RIM_DETECT      = 'h010;
  localparam int unsigned RIM_LEVEL_CTRL  = 'h014;
  localparam int unsigned RIM_LEVEL_INIT  = 'h018;
  localparam int unsigned RIM_THR_MULT    = 'h01C;
  localparam int unsigned RIM_THR_FLOOR   = 'h020;
  localparam int unsigned RIM_CLIP_LEVEL  = 'h024;
  localparam int unsigned RIM_MASK        = 'h028;
  localparam int unsigned RIM_HEAVY_LIMIT = 'h02C;
  localparam int unsigned RIM_APPLY       = 'h030;
  localparam int unsigned RIM_CHIRP_COUNT = 'h040;
  localparam int unsigned RIM_TAG_COUNT   = 'h054;
  localparam int unsigned MODE_SUPPRESS   = 2;
  localparam bit          SMALL           = NUM_RX == 2;
  localparam int unsigned DETECT_RESET    = SMALL ? 'h211 : 'h221;
  localparam int unsigned THR_MULT_RESET  = SMALL ? 44 : 30;
  localparam int unsigned MASK_RESET      = SMALL ? 'h2808_0707 : 'h1408_0303;
  // verilog_format: on

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic                              clk;
  logic                              rst_n;

  logic                              seq_psel;
  logic                              seq_penable;
  logic                              seq_pwrite;
  logic       [               12:0]  seq_paddr;
  logic       [               31:0]  seq_pwdata;
  logic       [                3:0]  seq_pstrb;
  logic       [                2:0]  seq_pprot;
  logic       [               31:0]  seq_prdata;
  logic                              seq_pready;
  logic                              seq_pslverr;
  logic                              seq_irq;
  logic       [               31:0]  fcw;
  logic                              fcw_valid;
  logic                              fcw_start;
  logic                              fcw_ramp;
  logic       [                3:0]  fcw_profile;
  logic       [         NUM_TX-1:0]  tx_en;
  logic       [NUM_TX-1:0][     5:0] tx_phase;
  logic                              rx_en;
  logic                              adc_win;
  logic                              adc_sample;
  logic       [    NUM_DOMAINS-1:0]  pwr_req;
  logic                              deep_idle;
  logic                              dn_level;
  logic       [                5:0]  dn_code;
  logic                              up_echo_en;
  logic                              fs_strobe;
  logic       [                5:0]  fs_code;

  logic                              psel;
  logic                              penable;
  logic                              pwrite;
  logic       [               12:0]  paddr;
  logic       [               31:0]  pwdata;
  logic       [                3:0]  pstrb;
  logic       [                2:0]  pprot;
  logic       [               31:0]  prdata;
  logic                              pready;
  logic                              pslverr;
  logic                              irq;
  logic                              in_valid;
  logic                              in_first;
  logic                              in_last;
  logic       [         DATA_W-1:0]  in_data;
  logic                              out_valid;
  logic                              out_first;
  logic                              out_last;
  logic       [         DATA_W-1:0]  out_data;
  logic       [         NUM_RX-1:0]  out_mask;
  logic                              rpt_valid;
  logic       [               15:0]  rpt_masked;
  logic       [               15:0]  rpt_bursts;
  logic                              rpt_heavy;
  logic                              rpt_tag_error;

  // ==========================================================================
  // Sequencer, interference block and APB masters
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

  fw_rim_top #(
      .NUM_RX(NUM_RX)
  ) u_rim (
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

  // One chirp profile of the plan
  typedef struct {
    int profile;
    int idle;
    int steps;
    int adc_start;
    int adc_count;
  } plan_s;

  // One accepted vector on its way through the block
  typedef struct {
    longint a;
    int     chirp;
    int     pos;
    longint ready;
  } flight_s;

  string       test_name;
  int unsigned seed;
  longint      cyc;
  longint      watchdog_limit;
  int          errors;
  string       first_error;
  bit          rst_prev;
  int          adc_div;
  plan_s       plan          [NUM_PLANS];
  int          expect_count  [$];

  // ADC
  bit          adc_pending;
  bit          adc_first;
  logic [63:0] adc_data;
  bit          adc_open;
  int          adc_chirp;
  int          adc_pos;
  longint      windows;
  longint      strobes;

  // block input and output
  flight_s     flight_q      [$];
  int          in_chirp;
  int          in_pos;
  longint      in_count;
  longint      out_count;
  longint      last_out;
  longint      chirps_out;
  longint      masked_out;
  bit          missing_reported;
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

  function automatic void note(input string step);
    $display("cycle %0d: %s", cyc, step);
  endfunction

  task automatic finish_test();
    string text;
    text = fw_rim_model_message();
    while (text != "") begin
      fail(text);
      text = fw_rim_model_message();
    end
    $display("METRIC %s stream adc_div=%0d windows=%0d strobes=%0d in=%0d out=%0d chirps=%0d masked=%0d",
             test_name, adc_div, windows, strobes, in_count, out_count, chirps_out, masked_out);
    if (errors == 0) begin
      $display("RESULT PASS %s seed=%0d", test_name, seed);
      $finish;
    end else begin
      $display("RESULT FAIL %s seed=%0d %s", test_name, seed, first_error);
      $fatal(1, "%s failed: %s", test_name, first_error);
    end
  endtask

  // ==========================================================================
  // ADC model
  // ==========================================================================

  // Each strobe in the window takes the next scene sample. A sample goes to
  // the block one strobe later, or when the window closes, so that the last
  // one of a window can carry its tag.
  task automatic adc_emit(input bit last);
    in_valid = 1'b1;
    in_first = adc_first;
    in_last  = last;
    in_data  = adc_data[DATA_W-1:0];
  endtask

  initial begin : adc_model
    forever begin
      @(posedge clk);
      #1;
      in_valid = 1'b0;
      in_first = 1'b0;
      in_last  = 1'b0;
      in_data  = '0;
      if (!rst_n) begin
        adc_pending = 1'b0;
        adc_open    = 1'b0;
        continue;
      end
      if (adc_sample && !adc_win) fail("o_adc_sample outside the window");
      if (adc_win && !adc_open) begin
        adc_chirp = fw_rim_scene_chirp(MAX_COUNT, windows % 8 == 7 ? 0 : 1, 3, 10, 40, 400);
        adc_pos   = 0;
        windows++;
      end
      if (adc_win && adc_sample) begin
        if (adc_pending) adc_emit(1'b0);
        adc_pending = 1'b1;
        adc_first   = adc_pos == 0;
        for (int c = 0; c < MAX_RX; c++)
          adc_data[SMP_W*c+:SMP_W] = 16'(fw_rim_scene_sample(adc_chirp, adc_pos, c));
        adc_pos++;
        strobes++;
      end else if (!adc_win && adc_pending) begin
        adc_emit(1'b1);
        adc_pending = 1'b0;
      end
      adc_open = adc_win;
    end
  end

  // ==========================================================================
  // Monitor
  // ==========================================================================

  function automatic int channel(input logic [DATA_W-1:0] data, input int c);
    return c < NUM_RX ? int'($signed(data[SMP_W*c+:SMP_W])) : 0;
  endfunction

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

  // Ready times of the ready rule: DELAY places later in the chirp, or the
  // chirp's own last vector, plus OUT_LAT
  function automatic void input_monitor();
    int      d[MAX_RX];
    int      flags;
    flight_s f;
    if (!in_valid) return;
    for (int c = 0; c < MAX_RX; c++) d[c] = channel(in_data, c);
    flags = fw_rim_model_vector(cyc, int'(in_first), int'(in_last), d[0], d[1], d[2], d[3]);
    in_count++;
    if (in_first) begin
      in_chirp++;
      in_pos = 0;
    end else begin
      in_pos++;
    end
    f.a     = cyc;
    f.chirp = in_chirp;
    f.pos   = in_pos;
    f.ready = -1;
    flight_q.push_back(f);
    if (in_pos >= DELAY) flight_q[flight_q.size()-1-DELAY].ready = cyc + OUT_LAT;
    if (in_last) begin
      for (int i = flight_q.size() - 1; i >= 0 && flight_q[i].chirp == in_chirp; i--)
        if (flight_q[i].ready < 0) flight_q[i].ready = cyc + OUT_LAT;
      if (expect_count.size() == 0) fail($sformatf("chirp %0d was not planned", in_chirp));
      else if (expect_count.pop_front() != in_pos + 1)
        fail($sformatf("chirp %0d has %0d vectors, not the profile's ADC_COUNT", in_chirp,
                       in_pos + 1));
    end
  endfunction

  function automatic void output_monitor();
    longint  expect_at;
    flight_s f;
    int      first;
    int      last;
    int      mask;
    int      y[MAX_RX];
    int      masked;
    int      bursts;
    int      heavy;
    int      tag_error;

    expect_at = -1;
    if (flight_q.size() != 0 && flight_q[0].ready >= 0)
      expect_at = flight_q[0].ready > last_out + 1 ? flight_q[0].ready : last_out + 1;
    if (!out_valid) begin
      if (expect_at == cyc && !missing_reported) begin
        fail($sformatf("vector %0d of chirp %0d missing", flight_q[0].pos, flight_q[0].chirp));
        missing_reported = 1'b1;
      end
      return;
    end
    missing_reported = 1'b0;
    if (flight_q.size() == 0) begin
      fail($sformatf("output %0d with no vector in flight", out_count));
      return;
    end
    f = flight_q.pop_front();
    if (expect_at < 0)
      fail($sformatf("vector %0d of chirp %0d left before it was ready", f.pos, f.chirp));
    else if (expect_at != cyc)
      fail($sformatf("vector %0d of chirp %0d left in cycle %0d, expected %0d", f.pos, f.chirp,
                     cyc, expect_at));
    last_out = cyc;
    out_count++;
    if (out_mask != 0) masked_out++;
    if (out_last) chirps_out++;

    if (!fw_rim_model_pop(cyc, first, last, mask, y[0], y[1], y[2], y[3], masked, bursts, heavy,
                          tag_error)) begin
      fail($sformatf("output %0d: the model has no vector ready", out_count));
      return;
    end
    if ({out_first, out_last} !== {1'(first), 1'(last)})
      fail($sformatf("vector %0d of chirp %0d: first/last %0b%0b, expected %0b%0b", f.pos,
                     f.chirp, out_first, out_last, first[0], last[0]));
    if (out_mask !== NUM_RX'(mask))
      fail($sformatf("vector %0d of chirp %0d: mask 0x%0x, expected 0x%0x", f.pos, f.chirp,
                     out_mask, mask));
    for (int c = 0; c < NUM_RX; c++)
      if (channel(out_data, c) != y[c])
        fail($sformatf("vector %0d of chirp %0d channel %0d: %0d, expected %0d", f.pos, f.chirp,
                       c, channel(out_data, c), y[c]));
    if (rpt_valid !== 1'(last))
      fail($sformatf("chirp %0d: o_rpt_valid %0b, expected %0b", f.chirp, rpt_valid, last[0]));
    else if (last != 0 && {rpt_masked, rpt_bursts, rpt_heavy, rpt_tag_error} !==
             {16'(masked), 16'(bursts), 1'(heavy), 1'(tag_error)})
      fail($sformatf("report of chirp %0d: %0d %0d %0b %0b, expected %0d %0d %0b %0b", f.chirp,
                     rpt_masked, rpt_bursts, rpt_heavy, rpt_tag_error, masked, bursts, heavy[0],
                     tag_error[0]));
  endfunction

  always @(negedge clk) begin
    if (cyc > watchdog_limit) begin
      fail($sformatf("watchdog after %0d cycles", cyc));
      finish_test();
    end
    if (rst_n) begin
      if (!rst_prev) fw_rim_model_reset();
      fw_rim_model_tick(cyc);
      apb_monitor();
      input_monitor();
      output_monitor();
    end
    rst_prev = rst_n;
    cyc++;
    if (errors > MAX_ERRORS) finish_test();
  end

  // ==========================================================================
  // Register access
  // ==========================================================================

  task automatic idle_cycles(input int n);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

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

  task automatic rim_wr(input int unsigned addr, input int unsigned data);
    int unsigned rdata;
    bit          error;
    u_apb.access(1'b1, addr, data, rdata, error);
    if (error) fail($sformatf("block write 0x%03x = 0x%08x refused", addr, data));
  endtask

  task automatic rim_rd(input int unsigned addr, output int unsigned data);
    bit error;
    u_apb.access(1'b0, addr, 0, data, error);
    if (error) fail($sformatf("block read 0x%03x refused", addr));
  endtask

  // ==========================================================================
  // Programming
  // ==========================================================================

  // The defaults, with MODE = SUPPRESS
  task automatic program_block();
    rim_wr(RIM_MODE, MODE_SUPPRESS);
    rim_wr(RIM_CH_EN, (1 << NUM_RX) - 1);
    rim_wr(RIM_DETECT, DETECT_RESET);
    rim_wr(RIM_LEVEL_CTRL, 'h108);
    rim_wr(RIM_LEVEL_INIT, 'h3FFFF);
    rim_wr(RIM_THR_MULT, THR_MULT_RESET);
    rim_wr(RIM_THR_FLOOR, 8);
    rim_wr(RIM_CLIP_LEVEL, 0);
    rim_wr(RIM_MASK, MASK_RESET);
    rim_wr(RIM_HEAVY_LIMIT, 64);
    rim_wr(RIM_APPLY, 1);
  endtask

  // Three profiles with their own window start, length and idle, played in
  // turn, so that every chirp changes profile
  function automatic void make_plan();
    int counts[NUM_PLANS] = '{256, 512, 384};
    int first;
    first = int'($urandom(seed) % (NUM_PROFILES - NUM_PLANS));
    for (int p = 0; p < NUM_PLANS; p++) begin
      plan[p].profile   = first + p;
      plan[p].adc_count = counts[p];
      plan[p].adc_start = 16 + 24 * p + int'($urandom % 32);
      plan[p].idle      = 2 + p + int'($urandom % 8);
      plan[p].steps     = (plan[p].adc_start + plan[p].adc_count * adc_div) / 4 + 4 + 3 * p;
      $display("profile %0d: IDLE %0d STEPS %0d ADC_START %0d ADC_COUNT %0d", plan[p].profile,
               plan[p].idle, plan[p].steps, plan[p].adc_start, plan[p].adc_count);
    end
  endfunction

  task automatic program_sequencer(input int loops);
    int unsigned base;
    int unsigned status;
    int          polls;
    seq_wr(32'(fw_pkg::REG_ADC_CFG), adc_div);
    for (int p = 0; p < NUM_PLANS; p++) begin
      base = 32'(fw_pkg::REG_PROFILE_BASE) + fw_pkg::PROFILE_STRIDE * plan[p].profile;
      seq_wr(base + 32'(fw_pkg::PRF_START), 32'h4000_0000 + 32'h0010_0000 * p);
      seq_wr(base + 32'(fw_pkg::PRF_SLOPE), 32'h0001_0000);
      seq_wr(base + 32'(fw_pkg::PRF_TIMING), plan[p].idle | (plan[p].steps << 16));
      seq_wr(base + 32'(fw_pkg::PRF_ADC), plan[p].adc_start | (plan[p].adc_count << 16));
      seq_wr(base + 32'(fw_pkg::PRF_RET_SLOPE), 32'hFFFF_FFFF);
      seq_wr(base + 32'(fw_pkg::PRF_TX), 0);
      seq_wr(32'(fw_pkg::REG_TABLE_BASE) + 4 * p, plan[p].profile);
    end
    seq_wr(32'(fw_pkg::REG_SF_BASE) + 32'(fw_pkg::SF_RANGE), NUM_PLANS << 16);
    seq_wr(32'(fw_pkg::REG_SF_BASE) + 32'(fw_pkg::SF_REPEAT), loops | (1 << 16));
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

  task automatic run_frame(input int loops);
    int unsigned status;
    int          polls;
    for (int k = 0; k < loops * NUM_PLANS; k++) expect_count.push_back(plan[k%NUM_PLANS].adc_count);
    seq_wr(32'(fw_pkg::REG_CTRL), 1 << fw_pkg::CTRL_START);
    polls = 0;
    do begin
      idle_cycles(256);
      seq_rd(32'(fw_pkg::REG_STATUS), status);
      polls++;
    end while (status[SEQ_RUN_ACTIVE] && polls < POLL_LIMIT);
    if (status[SEQ_RUN_ACTIVE]) fail("the frame did not end");
  endtask

  task automatic wait_drained();
    longint start;
    start = cyc;
    while (flight_q.size() != 0) begin
      idle_cycles(1);
      if (cyc - start > 4 * (DELAY + OUT_LAT)) begin
        fail($sformatf("%0d vectors still held after the frames", flight_q.size()));
        finish_test();
      end
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic run_int(input int div, input int frames, input int loops);
    int unsigned value;
    adc_div = div;
    make_plan();
    fw_rim_scene_segment(0, 8);
    program_block();
    program_sequencer(loops);
    for (int f = 0; f < frames; f++) begin
      note($sformatf("frame %0d", f));
      run_frame(loops);
    end
    wait_drained();
    idle_cycles(32);
    if (expect_count.size() != 0) fail($sformatf("%0d chirps never reached the block",
                                                 expect_count.size()));
    if (chirps_out != frames * loops * NUM_PLANS)
      fail($sformatf("%0d chirps out, expected %0d", chirps_out, frames * loops * NUM_PLANS));
    seq_rd(32'(fw_pkg::REG_LATE_COUNT), value);
    if (value != 0) fail($sformatf("sequencer LATE_COUNT %0d", value));
    rim_rd(RIM_CHIRP_COUNT, value);
    rim_rd(RIM_TAG_COUNT, value);
  endtask

  task automatic run_test(input string name);
    case (name)
      "rim_int_div1": run_int(1, 4, 12);
      "rim_int_div2": run_int(2, 3, 10);
      "rim_int_div3": run_int(3, 3, 8);
      default:        fail($sformatf("unknown test %s", name));
    endcase
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    rst_n            = 1'b0;
    rst_prev         = 1'b0;
    in_valid         = 1'b0;
    in_first         = 1'b0;
    in_last          = 1'b0;
    in_data          = '0;
    cyc              = 0;
    errors           = 0;
    adc_div          = 1;
    adc_pending      = 1'b0;
    adc_open         = 1'b0;
    windows          = 0;
    strobes          = 0;
    in_chirp         = -1;
    in_pos           = 0;
    in_count         = 0;
    out_count        = 0;
    last_out         = -1000;
    chirps_out       = 0;
    masked_out       = 0;
    missing_reported = 1'b0;
    apb_access       = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rim_int_div1";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 5_000_000;
    fw_rim_scene_init(NUM_RX, int'(seed), int'(MASK_RESET >> 16) & 63);
    fw_rim_model_init(NUM_RX);
    $display("TEST %s seed=%0d build NUM_RX=%0d", test_name, seed, NUM_RX);

    idle_cycles(4);
    rst_n = 1'b1;
    run_test(test_name);
    idle_cycles(16);
    finish_test();
  end

endmodule
