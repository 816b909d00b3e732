// ============================================================================
// tb_rim_out.sv : unit testbench of the taper and output stage
// ============================================================================

module tb_rim_out
  import fw_rim_pkg::*;
#(
    parameter int NUM_RX = RIM_MAX_RX
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int    HALF_PERIOD = 833;
  localparam int    NUM_VECTORS = 20000;
  localparam int    MAX_CYCLES  = 3 * NUM_VECTORS;
  localparam int    MAX_ERRORS  = 20;
  localparam int    DATA_W      = NUM_RX * RIM_SMP_W;
  localparam real   PI          = 3.14159265358979323846;

  typedef struct {
    longint               due;
    logic [DATA_W-1:0]    data;
    logic [NUM_RX-1:0]    mask;
    logic                 first;
    logic                 last;
    logic                 rpt_valid;
    logic [RIM_RPT_W-1:0] rpt_masked;
    logic [RIM_RPT_W-1:0] rpt_bursts;
    logic                 rpt_heavy;
    logic                 rpt_tag_error;
  } expect_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                              clk;
  logic                              rst_n;
  rim_settings_t [1:0]               active;
  rim_mask_info_t                    info;
  logic [NUM_RX-1:0]                 mask;
  logic [NUM_RX-1:0][RIM_DIST_W-1:0] distance;
  logic [DATA_W-1:0]                 rd_data;
  logic                              smp_valid;
  logic                              smp_first;
  logic                              smp_last;
  logic [DATA_W-1:0]                 smp_data;
  logic [NUM_RX-1:0]                 smp_mask;
  logic                              rpt_valid;
  logic [RIM_RPT_W-1:0]              rpt_masked;
  logic [RIM_RPT_W-1:0]              rpt_bursts;
  logic                              rpt_heavy;
  logic                              rpt_tag_error;

  fw_rim_out #(
      .NUM_RX(NUM_RX)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_active       (active),
      .i_info         (info),
      .i_mask         (mask),
      .i_dist         (distance),
      .i_rd_data      (rd_data),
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
  // Reference
  // ==========================================================================

  int    checked;
  int    tapered;

  `include "fw_rim_unit_result.svh"

  // Weight from the formula, independent of the generated table
  function automatic longint weight_of(input int taper, input int d);
    real exact;
    exact = (2.0 ** 15) * ($sin(PI * d / (2.0 * (taper + 1))) ** 2);
    return longint'($floor(exact + 0.5));
  endfunction

  function automatic logic [RIM_SMP_W-1:0] tapered_sample(input logic [RIM_SMP_W-1:0] x,
                                                          input int taper, input int d);
    longint product;
    product = longint'($signed(x)) * weight_of(taper, d) + 64'sd16384;
    return RIM_SMP_W'(product >>> 15);
  endfunction

  expect_t expected[$];
  longint  cycle;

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

  function automatic int random_taper();
    case ($urandom_range(4))
      0: return 0;
      1: return 4;
      2: return 8;
      3: return 16;
      default: return 32;
    endcase
  endfunction

  function automatic logic [RIM_SMP_W-1:0] random_sample();
    case ($urandom_range(7))
      0: return 16'h8000;
      1: return 16'h7FFF;
      2: return 16'hFFFF;
      3: return 16'h0001;
      default: return RIM_SMP_W'($urandom);
    endcase
  endfunction

  // Present one vector that follows the mask unit's rules, and queue its output
  task automatic present(input logic valid);
    expect_t       e;
    rim_settings_t settings;
    logic          sel;
    int            taper;

    sel                  = 1'($urandom);
    info                 = '0;
    info.valid           = valid;
    info.sel             = sel;
    info.first           = 1'($urandom_range(7) == 0);
    info.last            = 1'($urandom_range(7) == 0);
    info.tag_error       = 1'($urandom);
    info.rpt_masked      = RIM_RPT_W'($urandom);
    info.rpt_bursts      = RIM_RPT_W'($urandom);
    info.rpt_heavy       = 1'($urandom);
    settings             = active[sel];
    taper                = int'(settings.taper);

    for (int c = 0; c < NUM_RX; c++) begin
      rd_data[c*RIM_SMP_W+:RIM_SMP_W] = random_sample();
      mask[c] = (settings.mode != RIM_MODE_BYPASS) && ($urandom_range(3) == 0);
      distance[c] = '0;
      if (!mask[c] && (settings.mode != RIM_MODE_BYPASS) && (taper != 0) &&
          ($urandom_range(3) != 0)) begin
        distance[c] = RIM_DIST_W'($urandom_range(taper, 1));
      end
    end

    if (!valid) return;
    e.due           = cycle + RIM_OUT_STAGES;
    e.first         = info.first;
    e.last          = info.last;
    e.rpt_valid     = info.last;
    e.rpt_masked    = info.last ? info.rpt_masked : '0;
    e.rpt_bursts    = info.last ? info.rpt_bursts : '0;
    e.rpt_heavy     = info.last && info.rpt_heavy;
    e.rpt_tag_error = info.last && info.tag_error;
    e.mask          = (settings.mode == RIM_MODE_BYPASS) ? '0 : mask;
    for (int c = 0; c < NUM_RX; c++) begin
      logic [RIM_SMP_W-1:0] x;
      x = rd_data[c*RIM_SMP_W+:RIM_SMP_W];
      if (settings.mode != RIM_MODE_SUPPRESS) begin
        e.data[c*RIM_SMP_W+:RIM_SMP_W] = x;
      end else if (mask[c]) begin
        e.data[c*RIM_SMP_W+:RIM_SMP_W] = '0;
      end else if (distance[c] != '0) begin
        e.data[c*RIM_SMP_W+:RIM_SMP_W] = tapered_sample(x, taper, int'(distance[c]));
        tapered++;
      end else begin
        e.data[c*RIM_SMP_W+:RIM_SMP_W] = x;
      end
    end
    expected.push_back(e);
  endtask

  task automatic check_output();
    expect_t e;
    if ((expected.size() != 0) && (expected[0].due < cycle)) begin
      fail("vector did not leave in time");
      void'(expected.pop_front());
    end
    if (!smp_valid) begin
      if ({smp_first, smp_last, smp_data, smp_mask} !== '0) fail("sample output not zero idle");
      if ({rpt_valid, rpt_masked, rpt_bursts, rpt_heavy, rpt_tag_error} !== '0) begin
        fail("report output not zero idle");
      end
      return;
    end
    if (expected.size() == 0) begin
      fail("output without a vector");
      return;
    end
    e = expected.pop_front();
    checked++;
    if (e.due != cycle) fail($sformatf("output in cycle %0d, expected %0d", cycle, e.due));
    if (smp_data !== e.data) fail($sformatf("data %h, expected %h", smp_data, e.data));
    if (smp_mask !== e.mask) fail($sformatf("mask %b, expected %b", smp_mask, e.mask));
    if ({smp_first, smp_last} !== {e.first, e.last}) fail("first or last tag wrong");
    if ({rpt_valid, rpt_masked, rpt_bursts, rpt_heavy, rpt_tag_error} !==
        {e.rpt_valid, e.rpt_masked, e.rpt_bursts, e.rpt_heavy, e.rpt_tag_error}) begin
      fail("report wrong");
    end
  endtask

  initial begin
    errors   = 0;
    cycle    = 0;
    checked  = 0;
    tapered  = 0;
    rst_n    = 1'b0;
    active   = {rim_settings_reset(NUM_RX), rim_settings_reset(NUM_RX)};
    info     = '0;
    mask     = '0;
    distance = '0;
    rd_data  = '0;
    start_test("out");
    $display("TEST %s seed=%0d NUM_RX=%0d", test_name, seed, NUM_RX);

    repeat (4) @(negedge clk);
    if ({smp_valid, smp_data, smp_mask, rpt_valid, rpt_masked, rpt_bursts} !== '0) begin
      fail("output not zero in reset");
    end
    rst_n = 1'b1;

    for (int n = 0; n < NUM_VECTORS; n++) begin
      // New settings now and then, while nothing is in flight
      if (n % 500 == 0) begin
        @(negedge clk);
        check_output();
        info = '0;
        repeat (4) begin
          @(negedge clk);
          check_output();
        end
        for (int s = 0; s < 2; s++) begin
          active[s].mode  = rim_mode_e'($urandom_range(2));
          active[s].taper = RIM_TAPER_W'(random_taper());
        end
      end
      @(negedge clk);
      check_output();
      present(1'($urandom_range(4) != 0));
    end
    @(negedge clk);
    check_output();
    info = '0;
    repeat (4) begin
      @(negedge clk);
      check_output();
    end

    if (expected.size() != 0) fail($sformatf("%0d vectors never left", expected.size()));
    $display("checked %0d vectors, %0d tapered samples", checked, tapered);
    finish_test();
  end

endmodule
