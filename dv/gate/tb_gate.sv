// ============================================================================
// tb_gate.sv : reset from unknown state on the gate netlist
// ============================================================================

module tb_gate
  import fw_pkg::*;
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
  localparam int RESET_CYCLES = 16;
  localparam int IDLE_CYCLES = TABLE_DEPTH + 64;
  localparam int READ_TIMEOUT = 8;
  localparam int MAX_ERRORS = 20;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                                clk;
  logic                                rst_n;
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic [ APB_ADDR_W-1:0]              paddr;
  logic [ APB_DATA_W-1:0]              pwdata;
  logic [ APB_DATA_W-1:0]              prdata;
  logic                                pready;
  logic                                pslverr;
  logic                                irq;
  logic [      FCW_W-1:0]              fcw;
  logic                                fcw_valid;
  logic                                fcw_start;
  logic                                fcw_ramp;
  logic [PROFILE_IDX_W-1:0]            fcw_profile;
  logic [     NUM_TX-1:0]              tx_en;
  logic [     NUM_TX-1:0][PHASE_W-1:0] tx_phase;
  logic                                rx_en;
  logic                                adc_win;
  logic                                adc_sample;
  logic [NUM_DOMAINS-1:0]              pwr_req;
  logic                                deep_idle;
  logic                                dn_level;
  logic [     CODE_W-1:0]              dn_code;
  logic                                up_echo_en;
  logic                                fs_strobe;
  logic [     CODE_W-1:0]              fs_code;

  fw_rcs_top #(
      .NUM_TX      (NUM_TX),
      .MAX_DEV     (MAX_DEV),
      .NUM_PROFILES(NUM_PROFILES),
      .TABLE_DEPTH (TABLE_DEPTH),
      .TS_DEPTH    (TS_DEPTH)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_psel      (psel),
      .i_penable   (penable),
      .i_pwrite    (pwrite),
      .i_paddr     (paddr),
      .i_pwdata    (pwdata),
      .i_pstrb     (4'hF),
      .i_pprot     (3'b000),
      .o_prdata    (prdata),
      .o_pready    (pready),
      .o_pslverr   (pslverr),
      .o_irq       (irq),
      .i_trigger   (1'b0),
      .o_fcw       (fcw),
      .o_fcw_valid (fcw_valid),
      .o_fcw_start (fcw_start),
      .o_fcw_ramp  (fcw_ramp),
      .o_fcw_profile(fcw_profile),
      .o_tx_en     (tx_en),
      .o_tx_phase  (tx_phase),
      .o_rx_en     (rx_en),
      .o_adc_win   (adc_win),
      .o_adc_sample(adc_sample),
      .o_pwr_req   (pwr_req),
      .i_pwr_ack   ('0),
      .o_deep_idle (deep_idle),
      .o_dn_level  (dn_level),
      .o_dn_code   (dn_code),
      .i_dn_therm  ('0),
      .i_up_therm  ('0),
      .o_up_echo_en(up_echo_en),
      .o_fs_strobe (fs_strobe),
      .o_fs_code   (fs_code)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  // Every output but the read data, which is only defined with o_pready
  wire [FCW_W+PROFILE_IDX_W+NUM_TX*(PHASE_W+1)+NUM_DOMAINS+2*CODE_W+13-1:0] controls = {
    pready,
    pslverr,
    irq,
    fcw,
    fcw_valid,
    fcw_start,
    fcw_ramp,
    fcw_profile,
    tx_en,
    tx_phase,
    rx_en,
    adc_win,
    adc_sample,
    pwr_req,
    deep_idle,
    dn_level,
    dn_code,
    up_echo_en,
    fs_strobe,
    fs_code
  };

  int errors;

  function automatic void fail(input string reason);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR %0t: %s", $time, reason);
  endfunction

  function automatic void check_known(input string phase);
    if ($isunknown(controls)) fail($sformatf("unknown output %s: %b", phase, controls));
  endfunction

  // Reset values from the Flatworm-RCS Interface Specification, section 13
  function automatic void check_reset_values();
    check_known("in reset");
    if ({pready, irq, fcw_valid, fcw_start, fcw_ramp, tx_en, rx_en, adc_win, adc_sample, pwr_req, deep_idle,
         dn_level, up_echo_en, fs_strobe} !== '0) begin
      fail("an enable, request or strobe is high in reset");
    end
    if ({fcw, fcw_profile, tx_phase, dn_code, fs_code} !== '0) fail("a code or word is not zero in reset");
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr);
    int waited;

    @(posedge clk);
    psel   <= 1'b1;
    pwrite <= 1'b0;
    paddr  <= addr;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(negedge clk);
      check_known("in a read");
      waited++;
    end while (pready !== 1'b1 && waited < READ_TIMEOUT);
    if (pready !== 1'b1) fail($sformatf("no o_pready for a read of 0x%03x", addr));
    else if ($isunknown(prdata)) fail($sformatf("o_prdata unknown for 0x%03x: %b", addr, prdata));
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  initial begin
    errors  = 0;
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;

    // The first edge loads every reset flop, checks start at the second
    @(negedge clk);
    for (int cycle = 1; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check_reset_values();
    end
    rst_n = 1'b1;

    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("after reset");
    end

    apb_read(REG_ID);
    apb_read(REG_STATUS);
    repeat (4) begin
      @(negedge clk);
      check_known("after the reads");
    end

    if (errors == 0) begin
      $display("RESULT PASS gate_reset");
      $finish;
    end
    $fatal(1, "gate_reset failed with %0d errors", errors);
  end

endmodule
