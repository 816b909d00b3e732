// ============================================================================
// tb_ram_2p.sv : unit testbench of the two-port RAM wrapper
// ============================================================================

module tb_ram_2p #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int HALF_PERIOD = 833;
  localparam int ADDR_W      = $clog2(DEPTH);
  localparam int NUM_CYCLES  = 20000;
  localparam int MAX_CYCLES  = 2 * NUM_CYCLES;
  localparam int MAX_ERRORS  = 20;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic              clk;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [WIDTH-1:0]  wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [WIDTH-1:0]  rdata;

  fw_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_clk  (clk),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  // ==========================================================================
  // Reference and checks
  // ==========================================================================

  logic [WIDTH-1:0] model     [DEPTH];
  logic             written   [DEPTH];
  logic [WIDTH-1:0] read_value;
  logic             read_known;
  logic             read_due;
  logic [WIDTH-1:0] held_value;
  logic             held_known;

  int    cycle;
  int    reads;

  `include "fw_rim_unit_result.svh"

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int b = 0; b < WIDTH; b += 32) word[b+:32] = $urandom;
    return word;
  endfunction

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == MAX_CYCLES) begin
      fail($sformatf("watchdog after %0d cycles", cycle));
      finish_test();
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  initial begin
    cycle      = 0;
    errors     = 0;
    reads      = 0;
    we         = 1'b0;
    re         = 1'b0;
    waddr      = '0;
    raddr      = '0;
    wdata      = '0;
    read_due   = 1'b0;
    held_known = 1'b0;
    for (int a = 0; a < DEPTH; a++) written[a] = 1'b0;
    start_test("ram");
    $display("TEST %s seed=%0d DEPTH=%0d WIDTH=%0d", test_name, seed, DEPTH, WIDTH);

    for (int n = 0; n < NUM_CYCLES; n++) begin
      @(negedge clk);

      // Data of the read issued in the cycle before, or the held word
      if (read_due) begin
        held_value = read_value;
        held_known = read_known;
      end
      if (held_known) begin
        reads += int'(read_due);
        if (rdata !== held_value) fail($sformatf("read %h, expected %h", rdata, held_value));
      end

      we    = 1'($urandom_range(2) != 0);
      waddr = ADDR_W'($urandom_range(DEPTH - 1));
      wdata = random_word();
      re    = 1'($urandom_range(2) != 0);
      raddr = ADDR_W'($urandom_range(DEPTH - 1));
      if (we && re && (raddr == waddr)) re = 1'b0;

      read_due   = re;
      read_value = model[raddr];
      read_known = written[raddr];

      @(posedge clk);
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
    end

    $display("checked %0d reads", reads);
    if (reads < NUM_CYCLES / 4) fail("too few reads of written words");
    finish_test();
  end

endmodule
