// ============================================================================
// tb_rim_gate.sv : interference block reset from unknown state, gate netlist
// ============================================================================

module tb_rim_gate
  import fw_rim_pkg::*;
#(
    parameter int NUM_RX = RIM_MAX_RX
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int HALF_PERIOD  = 833;
  localparam int RESET_CYCLES = 16;
  localparam int IDLE_CYCLES  = 64;
  localparam int APB_TIMEOUT  = 8;
  localparam int CHIRP_LEN    = 24;
  localparam int DRAIN_CYCLES = RIM_OUT_LAT + CHIRP_LEN + 32;
  localparam int MAX_ERRORS   = 20;
  localparam int DATA_W       = NUM_RX * RIM_SMP_W;

  // Values read once the block is idle, from the interference mitigation
  // specification, section 7.2
  localparam logic [RIM_APB_DATA_W-1:0] ID_VALUE       = {RIM_ID_MAGIC, RIM_ID_MAJOR, RIM_ID_MINOR};
  localparam logic [RIM_APB_DATA_W-1:0] BUILD_VALUE    = RIM_APB_DATA_W'(NUM_RX);
  localparam logic [RIM_APB_DATA_W-1:0] STATUS_SUPPRESS =
      RIM_APB_DATA_W'(RIM_MODE_SUPPRESS) << RIM_STATUS_MODE_LSB;
  localparam logic [RIM_APB_DATA_W-1:0] LEVEL_VALUE    = RIM_APB_DATA_W'(RIM_LEVEL_RESET);

  typedef struct packed {
    logic              first;
    logic              last;
    logic [DATA_W-1:0] data;
  } vector_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                      clk;
  logic                      rst_n;
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic [RIM_APB_ADDR_W-1:0] paddr;
  logic [RIM_APB_DATA_W-1:0] pwdata;
  logic [RIM_APB_DATA_W-1:0] prdata;
  logic                      pready;
  logic                      pslverr;
  logic                      irq;
  logic                      smp_valid_in;
  logic                      smp_first_in;
  logic                      smp_last_in;
  logic [DATA_W-1:0]         smp_data_in;
  logic                      smp_valid;
  logic                      smp_first;
  logic                      smp_last;
  logic [DATA_W-1:0]         smp_data;
  logic [NUM_RX-1:0]         smp_mask;
  logic                      rpt_valid;
  logic [RIM_RPT_W-1:0]      rpt_masked;
  logic [RIM_RPT_W-1:0]      rpt_bursts;
  logic                      rpt_heavy;
  logic                      rpt_tag_error;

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
      .i_pstrb        (4'hF),
      .i_pprot        (3'b000),
      .o_prdata       (prdata),
      .o_pready       (pready),
      .o_pslverr      (pslverr),
      .o_irq          (irq),
      .i_smp_valid    (smp_valid_in),
      .i_smp_first    (smp_first_in),
      .i_smp_last     (smp_last_in),
      .i_smp_data     (smp_data_in),
      .o_smp_valid    (smp_valid),
      .o_smp_first    (smp_first),
      .o_smp_last     (smp_last),
      .o_smp_data     (smp_data),
      .o_smp_mask     (smp_mask),
      .o_rpt_valid    (rpt_valid),
      .o_rpt_masked   (rpt_masked),
      .o_rpt_bursts   (rpt_bursts),
      .o_rpt_heavy    (rpt_heavy),
      .o_rpt_tag_error(rpt_tag_error)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  // Every output but the read data, which is only defined with o_pready
  wire [DATA_W+NUM_RX+2*RIM_RPT_W+9-1:0] controls = {
    pready,
    pslverr,
    irq,
    smp_valid,
    smp_first,
    smp_last,
    smp_data,
    smp_mask,
    rpt_valid,
    rpt_masked,
    rpt_bursts,
    rpt_heavy,
    rpt_tag_error
  };

  int      errors;
  int      leaving;
  vector_t sent[$];

  function automatic void fail(input string reason);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR %0t: %s", $time, reason);
  endfunction

  function automatic void check_known(input string phase);
    if ($isunknown(controls)) fail($sformatf("unknown output %s: %b", phase, controls));
  endfunction

  // Reset values from the interference mitigation specification, section 10
  function automatic void check_reset_values();
    check_known("in reset");
    if ({controls, prdata} !== '0) fail("an output is not zero in reset");
  endfunction

  // Every accepted vector leaves unchanged, in order, with no mask and an
  // empty report, because the reset level admits no detection
  function automatic void check_output();
    vector_t expected;
    check_known("after reset");
    if (smp_valid !== 1'b1) return;
    leaving++;
    if (sent.size() == 0) begin
      fail("a vector left that was never accepted");
      return;
    end
    expected = sent.pop_front();
    if ({smp_first, smp_last, smp_data} !== expected) begin
      fail($sformatf("vector %0d left as %b %b %h, expected %b %b %h", leaving - 1, smp_first,
                     smp_last, smp_data, expected.first, expected.last, expected.data));
    end
    if (smp_mask !== '0) fail($sformatf("mask %b on a vector without detection", smp_mask));
    if (rpt_valid !== smp_last) fail("report strobe apart from the last vector");
    if ({rpt_masked, rpt_bursts, rpt_heavy, rpt_tag_error} !== '0) fail("report not empty");
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] data;
    for (int c = 0; c < NUM_RX; c++) data[c*RIM_SMP_W+:RIM_SMP_W] = RIM_SMP_W'($urandom);
    return data;
  endfunction

  task automatic idle_cycles(input int count);
    repeat (count) begin
      @(negedge clk);
      check_output();
    end
  endtask

  task automatic apb_access(input logic                      write,
                            input logic [RIM_APB_ADDR_W-1:0] addr,
                            input logic [RIM_APB_DATA_W-1:0] wdata,
                            input logic [RIM_APB_DATA_W-1:0] expected);
    int waited;

    @(posedge clk);
    psel   <= 1'b1;
    pwrite <= write;
    paddr  <= addr;
    pwdata <= wdata;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(negedge clk);
      check_output();
      waited++;
    end while (pready !== 1'b1 && waited < APB_TIMEOUT);
    if (pready !== 1'b1) begin
      fail($sformatf("no o_pready for an access of 0x%03x", addr));
    end else if (pslverr !== 1'b0) begin
      fail($sformatf("o_pslverr on an access of 0x%03x", addr));
    end else if (!write && (prdata !== expected)) begin
      fail($sformatf("read 0x%08x from 0x%03x, expected 0x%08x", prdata, addr, expected));
    end
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
  endtask

  // One vector a cycle, all kept for the output check
  task automatic send_chirp(input int length);
    for (int n = 0; n < length; n++) begin
      @(negedge clk);
      check_output();
      smp_valid_in = 1'b1;
      smp_first_in = (n == 0);
      smp_last_in  = (n == length - 1);
      smp_data_in  = random_data();
      sent.push_back({smp_first_in, smp_last_in, smp_data_in});
    end
    @(negedge clk);
    check_output();
    smp_valid_in = 1'b0;
    smp_first_in = 1'b0;
    smp_last_in  = 1'b0;
    smp_data_in  = '0;
  endtask

  initial begin
    errors       = 0;
    leaving      = 0;
    rst_n        = 1'b0;
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    paddr        = '0;
    pwdata       = '0;
    smp_valid_in = 1'b0;
    smp_first_in = 1'b0;
    smp_last_in  = 1'b0;
    smp_data_in  = '0;

    // The first edge loads every reset flop, checks start at the second.
    // Vectors presented in reset must be ignored.
    @(negedge clk);
    for (int cycle = 1; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check_reset_values();
      smp_valid_in = 1'($urandom);
      smp_first_in = 1'($urandom);
      smp_last_in  = 1'($urandom);
      smp_data_in  = random_data();
    end
    rst_n = 1'b1;

    // Stray vectors, dropped because no chirp is open after reset
    for (int n = 0; n < 2; n++) begin
      @(negedge clk);
      check_output();
      smp_valid_in = 1'b1;
      smp_first_in = 1'b0;
      smp_last_in  = 1'b0;
      smp_data_in  = random_data();
    end
    @(negedge clk);
    check_output();
    smp_valid_in = 1'b0;
    idle_cycles(IDLE_CYCLES);

    apb_access(1'b0, RIM_REG_ID, '0, ID_VALUE);
    apb_access(1'b0, RIM_REG_BUILD, '0, BUILD_VALUE);
    apb_access(1'b0, RIM_REG_STATUS, '0, '0);

    // A chirp in BYPASS, then one in SUPPRESS
    send_chirp(CHIRP_LEN);
    idle_cycles(DRAIN_CYCLES);
    apb_access(1'b1, RIM_REG_MODE, RIM_APB_DATA_W'(RIM_MODE_SUPPRESS), '0);
    apb_access(1'b1, RIM_REG_APPLY, RIM_APB_DATA_W'(1), '0);
    send_chirp(CHIRP_LEN);
    idle_cycles(DRAIN_CYCLES);

    apb_access(1'b0, RIM_REG_STATUS, '0, STATUS_SUPPRESS);
    apb_access(1'b0, RIM_REG_LEVEL, '0, LEVEL_VALUE);
    idle_cycles(4);

    if (sent.size() != 0) fail($sformatf("%0d accepted vectors never left", sent.size()));
    if (leaving != 2 * CHIRP_LEN) fail($sformatf("%0d vectors left, expected %0d", leaving, 2 * CHIRP_LEN));
    if (errors == 0) begin
      $display("RESULT PASS gate_reset");
      $finish;
    end
    $fatal(1, "gate_reset failed with %0d errors", errors);
  end

endmodule
