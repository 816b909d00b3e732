// ============================================================================
// tb_rlc_gate.sv : engine reset from unknown state on the gate netlist
// ============================================================================

module tb_rlc_gate
  import fw_rlc_pkg::*;
#(
    parameter int NUM_PROFILES = 16
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int HALF_PERIOD  = 833;
  localparam int RESET_CYCLES = 16;
  localparam int IDLE_CYCLES  = NUM_PROFILES * RLC_NODES + 64;
  localparam int READ_TIMEOUT = RLC_APB_MAX_WAIT + 4;
  localparam int MAX_ERRORS   = 20;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                      clk;
  logic                      rst_n;
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic [RLC_APB_ADDR_W-1:0] paddr;
  logic [RLC_APB_DATA_W-1:0] pwdata;
  logic [RLC_APB_DATA_W-1:0] prdata;
  logic                      pready;
  logic                      pslverr;
  logic                      irq;
  logic [     RLC_FCW_W-1:0] fcw;
  logic                      fcw_valid;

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
      .i_pstrb      (4'hF),
      .i_pprot      (3'b000),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_irq        (irq),
      .i_fcw        ('0),
      .i_fcw_valid  (1'b0),
      .i_fcw_start  (1'b0),
      .i_fcw_ramp   (1'b0),
      .i_fcw_profile('0),
      .o_fcw        (fcw),
      .o_fcw_valid  (fcw_valid),
      .i_err        ('0),
      .i_err_valid  (1'b0)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  // Every output but the read data, which is only defined with o_pready
  wire [RLC_FCW_W+4-1:0] controls = {pready, pslverr, irq, fcw, fcw_valid};

  int errors;

  function automatic void fail(input string reason);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR %0t: %s", $time, reason);
  endfunction

  function automatic void check_known(input string phase);
    if ($isunknown(controls)) fail($sformatf("unknown output %s: %b", phase, controls));
  endfunction

  // Reset values from the calibration engine specification, section 9
  function automatic void check_reset_values();
    check_known("in reset");
    if ({pready, pslverr, irq, fcw_valid, fcw} !== '0) fail("an output is not zero in reset");
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  task automatic apb_read(input logic [RLC_APB_ADDR_W-1:0] addr);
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
    if (pready !== 1'b1) fail($sformatf("no o_pready for a read of 0x%04x", addr));
    else if ($isunknown(prdata)) fail($sformatf("o_prdata unknown for 0x%04x: %b", addr, prdata));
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

    apb_read(RLC_REG_ID);
    apb_read(RLC_REG_STATUS);
    apb_read(RLC_REG_TABLE);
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
