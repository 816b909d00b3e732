// ============================================================================
// tb_rim_regs.sv : unit testbench of the interference block registers
// ============================================================================

module tb_rim_regs #(
    parameter int NUM_RX = 4
);
  import fw_rim_pkg::*;

  localparam logic [RIM_MAX_RX-1:0] BUILD_CH   = RIM_MAX_RX'((1 << NUM_RX) - 1);
  localparam int                    MAX_CYCLES = 10000;
  localparam int                    MAX_ERRORS = 20;

  // The register header, to check its reset values and MASK fields
  import "DPI-C" function int unsigned tb_rim_header_reset(input int unsigned addr,
                                                          input int unsigned num_rx);
  import "DPI-C" function int unsigned tb_rim_header_mask(input int unsigned pre,
                                                         input int unsigned post,
                                                         input int unsigned taper,
                                                         input int unsigned gap);
  import "DPI-C" function int unsigned tb_rim_header_gap(input int unsigned word);

  logic                               clk = 1'b0;
  logic                               rst_n;
  logic                               psel;
  logic                               penable;
  logic                               pwrite;
  logic [RIM_APB_ADDR_W-1:0]          paddr;
  logic [RIM_APB_DATA_W-1:0]          pwdata;
  logic [3:0]                         pstrb;
  logic [RIM_APB_DATA_W-1:0]          prdata;
  logic                               pready;
  logic                               pslverr;
  logic                               irq;
  rim_settings_t                      shadow;
  logic                               pending;
  logic                               take;
  rim_tag_events_t                    tag_events;
  logic                               rpt_valid;
  logic [RIM_RPT_W-1:0]               rpt_masked;
  logic [RIM_RPT_W-1:0]               rpt_bursts;
  logic                               rpt_heavy;
  logic                               rpt_tag_error;
  logic [NUM_RX-1:0][RIM_LEVEL_W-1:0] level;
  int                                 cycle  = 0;

  always #1 clk = !clk;

  // ==========================================================================
  // Run control
  // ==========================================================================

  `include "fw_rim_unit_result.svh"

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == MAX_CYCLES) begin
      fail($sformatf("watchdog after %0d cycles", cycle));
      finish_test();
    end
  end

  fw_rim_regs #(
    .NUM_RX(NUM_RX)
  ) dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_psel          (psel),
    .i_penable       (penable),
    .i_pwrite        (pwrite),
    .i_paddr         (paddr),
    .i_pwdata        (pwdata),
    .i_pstrb         (pstrb),
    .i_pprot         (3'd0),
    .o_prdata        (prdata),
    .o_pready        (pready),
    .o_pslverr       (pslverr),
    .o_irq           (irq),
    .o_shadow        (shadow),
    .o_pending       (pending),
    .i_take          (take),
    .i_tag_events    (tag_events),
    .i_rpt_valid     (rpt_valid),
    .i_rpt_masked    (rpt_masked),
    .i_rpt_bursts    (rpt_bursts),
    .i_rpt_heavy     (rpt_heavy),
    .i_rpt_tag_error (rpt_tag_error),
    .i_open          (1'b1),
    .i_busy          (1'b0),
    .i_mode          (RIM_MODE_DETECT),
    .i_level         (level)
  );

  // ==========================================================================
  // Transfers
  // ==========================================================================

  task automatic access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                        input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    int waits = 0;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wdata;
    pstrb   <= strb;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (!pready) begin
      waits++;
      @(posedge clk);
    end
    rdata = prdata;
    err   = pslverr;
    if (waits != 2) begin
      fail($sformatf("access %h: %0d wait states", addr, waits));
    end
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic rd(input logic [11:0] addr, input logic [31:0] expect_data,
                    input logic expect_err = 1'b0);
    logic [31:0] data;
    logic        err;
    access(1'b0, addr, '0, 4'h0, data, err);
    if ((data !== expect_data) || (err !== expect_err)) begin
      fail($sformatf("read %h: %h err %b, expected %h err %b", addr, data, err, expect_data,
                     expect_err));
    end
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] wdata,
                    input logic expect_err = 1'b0, input logic [3:0] strb = 4'hF);
    logic [31:0] data;
    logic        err;
    access(1'b1, addr, wdata, strb, data, err);
    if ((data !== '0) || (err !== expect_err)) begin
      fail($sformatf("write %h: data %h err %b, expected err %b", addr, data, err, expect_err));
    end
  endtask

  task automatic report(input int masked, input int bursts, input logic heavy, input logic tag);
    rpt_valid     <= 1'b1;
    rpt_masked    <= 16'(masked);
    rpt_bursts    <= 16'(bursts);
    rpt_heavy     <= heavy;
    rpt_tag_error <= tag;
    @(posedge clk);
    rpt_valid     <= 1'b0;
    rpt_masked    <= '0;
    rpt_bursts    <= '0;
    rpt_heavy     <= 1'b0;
    rpt_tag_error <= 1'b0;
  endtask

  // Counter preset for the carry and saturation checks
  logic [31:0] preset_value;

  task automatic preset_masked(input logic [31:0] value);
    preset_value = value;
    force dut.count_r[4] = preset_value;
    @(posedge clk);
    release dut.count_r[4];
  endtask

  task automatic preset_chirps(input logic [31:0] value);
    preset_value = value;
    force dut.count_r[0] = preset_value;
    @(posedge clk);
    release dut.count_r[0];
  endtask

  // ==========================================================================
  // Register words
  // ==========================================================================

  function automatic logic [31:0] mask_word(input int pre, input int post, input int taper,
                                            input int gap);
    return 32'(pre) | (32'(post) << RIM_MASK_POST_LSB) | (32'(taper) << RIM_MASK_TAPER_LSB)
         | (32'(gap) << RIM_MASK_GAP_LSB);
  endfunction

  // A settings register as it reads for the settings s
  function automatic logic [31:0] settings_word(input logic [11:0] addr, input rim_settings_t s);
    case (addr)
      RIM_REG_MODE:        return 32'(s.mode);
      RIM_REG_CH_EN:       return 32'(s.ch_en);
      RIM_REG_DETECT:      return 32'(s.joint) | (32'(s.votes) << RIM_DETECT_VOTES_LSB)
                                | (32'(s.diff2 ? 2 : 1) << RIM_DETECT_ORDER_LSB);
      RIM_REG_LEVEL_CTRL:  return 32'(s.level_shift) | (32'(s.level_carry) << RIM_LEVEL_CARRY);
      RIM_REG_LEVEL_INIT:  return 32'(s.level_init);
      RIM_REG_THR_MULT:    return 32'(s.thr_mult);
      RIM_REG_THR_FLOOR:   return 32'(s.thr_floor);
      RIM_REG_CLIP_LEVEL:  return 32'(s.clip_level);
      RIM_REG_MASK:        return mask_word(s.pre, s.post, s.taper, s.gap);
      RIM_REG_HEAVY_LIMIT: return 32'(s.heavy_limit);
      default:             return 'x;
    endcase
  endfunction

  // Reset value of a settings register, from the package and the header
  task automatic rd_reset(input logic [11:0] addr, input rim_settings_t s);
    logic [31:0] word;
    word = settings_word(addr, s);
    if (tb_rim_header_reset(32'(addr), NUM_RX) != word) begin
      fail($sformatf("register %h: header reset %h, package %h", addr,
                     tb_rim_header_reset(32'(addr), NUM_RX), word));
    end
    rd(addr, word);
  endtask

  // MASK write and read back, with the bits outside its fields set
  task automatic mask_round_trip(input int pre, input int post, input int taper, input int gap);
    logic [31:0] word;
    word = mask_word(pre, post, taper, gap);
    if (tb_rim_header_mask(pre, post, taper, gap) != word
        || tb_rim_header_gap(word) != 32'(gap)) begin
      fail($sformatf("MASK %h: header packs %h", word,
                     tb_rim_header_mask(pre, post, taper, gap)));
    end
    wr(RIM_REG_MASK, word | 32'hC0C0_00C0);
    rd(RIM_REG_MASK, word);
    if ((shadow.pre != RIM_PRE_W'(pre)) || (shadow.post != RIM_POST_W'(post))
        || (shadow.taper != RIM_TAPER_W'(taper)) || (shadow.gap != RIM_GAP_W'(gap))) begin
      fail($sformatf("shadow MASK fields %0d %0d %0d %0d, expected %0d %0d %0d %0d", shadow.pre,
                     shadow.post, shadow.taper, shadow.gap, pre, post, taper, gap));
    end
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================

  rim_settings_t reset_settings;

  initial begin
    rst_n         = 1'b0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    take          = 1'b0;
    tag_events    = '0;
    rpt_valid     = 1'b0;
    rpt_masked    = '0;
    rpt_bursts    = '0;
    rpt_heavy     = 1'b0;
    rpt_tag_error = 1'b0;
    for (int c = 0; c < NUM_RX; c++) level[c] = 18'(c * 1000 + 5);
    start_test("regs");
    $display("TEST %s seed=%0d NUM_RX=%0d", test_name, seed, NUM_RX);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Reset values, each the build's value in the package and in the header
    reset_settings       = rim_settings_reset(NUM_RX);
    reset_settings.ch_en = BUILD_CH;
    rd(RIM_REG_ID, 32'h52490101);
    if (tb_rim_header_reset(32'(RIM_REG_ID), NUM_RX) != 32'h52490101) begin
      fail($sformatf("header ID reset %h", tb_rim_header_reset(32'(RIM_REG_ID), NUM_RX)));
    end
    if (tb_rim_header_reset(32'(RIM_REG_LEVEL), NUM_RX) != 32'(RIM_LEVEL_RESET)) begin
      fail($sformatf("header LEVEL reset %h", tb_rim_header_reset(32'(RIM_REG_LEVEL), NUM_RX)));
    end
    rd(RIM_REG_BUILD, 32'(NUM_RX));
    rd_reset(RIM_REG_MODE, reset_settings);
    rd_reset(RIM_REG_CH_EN, reset_settings);
    rd_reset(RIM_REG_DETECT, reset_settings);
    rd_reset(RIM_REG_LEVEL_CTRL, reset_settings);
    rd_reset(RIM_REG_LEVEL_INIT, reset_settings);
    rd_reset(RIM_REG_THR_MULT, reset_settings);
    rd_reset(RIM_REG_THR_FLOOR, reset_settings);
    rd_reset(RIM_REG_CLIP_LEVEL, reset_settings);
    rd_reset(RIM_REG_MASK, reset_settings);
    rd_reset(RIM_REG_HEAVY_LIMIT, reset_settings);
    rd(RIM_REG_APPLY, 0);
    rd(RIM_REG_STATUS, 32'h12);
    rd(RIM_REG_RPT_FLAGS, 0);
    for (int c = 0; c < RIM_MAX_RX; c++) begin
      rd(RIM_REG_LEVEL + 12'(4 * c), (c < NUM_RX) ? 32'(level[c]) : '0);
    end
    if (shadow != reset_settings) begin
      fail("shadow not at reset");
    end

    // Refusals
    rd(12'h058, 0, 1'b1);
    rd(12'h0A0, 0, 1'b1);
    rd(12'h009, 0, 1'b1);
    wr(RIM_REG_ID, 0, 1'b1);
    wr(RIM_REG_LEVEL, 0, 1'b1);
    wr(RIM_REG_MODE, 3, 1'b1);
    wr(RIM_REG_MODE, 2, 1'b1, 4'h7);
    wr(RIM_REG_DETECT, 32'h021, 1'b1);
    wr(RIM_REG_DETECT, 32'h321, 1'b1);
    wr(RIM_REG_LEVEL_CTRL, 32'h102, 1'b1);
    wr(RIM_REG_LEVEL_CTRL, 32'h10B, 1'b1);
    wr(RIM_REG_MASK, 32'h0C0303, 1'b1);
    wr(RIM_REG_MASK, 32'h2A0C0303, 1'b1);
    rd(RIM_REG_MODE, 0);
    rd_reset(RIM_REG_MASK, reset_settings);

    // Every GAP is legal, and the fields around it keep their own bits
    for (int gap = 0; gap <= RIM_GAP_MAX; gap++) begin
      mask_round_trip(gap % 64, 255 - gap, 8 << (gap % 3), gap);
    end
    mask_round_trip(0, 0, 0, 0);
    mask_round_trip(63, 255, 32, 63);

    // Settings writes
    wr(RIM_REG_MODE, 32'hFFFF_FFF2);
    wr(RIM_REG_DETECT, 32'h00000170);
    wr(RIM_REG_LEVEL_CTRL, 32'h0000000A);
    wr(RIM_REG_MASK, 32'h2A203F3F);
    wr(RIM_REG_CH_EN, 32'hFFFF_FFF5);
    rd(RIM_REG_MODE, 2);
    rd(RIM_REG_DETECT, 32'h170);
    rd(RIM_REG_LEVEL_CTRL, 32'h00A);
    rd(RIM_REG_MASK, 32'h2A203F3F);
    rd(RIM_REG_CH_EN, 32'h5 & 32'(BUILD_CH));
    if ((shadow.mode != RIM_MODE_SUPPRESS) || shadow.diff2 || (shadow.votes != 7)
        || shadow.joint || (shadow.taper != 32) || (shadow.pre != 63) || (shadow.post != 63)
        || (shadow.gap != 42)) begin
      fail("shadow fields wrong");
    end

    // APPLY, refusal while pending, take
    wr(RIM_REG_APPLY, 0);
    rd(RIM_REG_STATUS, 32'h12);
    wr(RIM_REG_APPLY, 1);
    rd(RIM_REG_STATUS, 32'h13);
    wr(RIM_REG_THR_MULT, 7, 1'b1);
    wr(RIM_REG_MASK, 32'h3F203F3F, 1'b1);
    wr(RIM_REG_IRQ_EN, 7);
    rd(RIM_REG_THR_MULT, 32'(reset_settings.thr_mult));
    rd(RIM_REG_MASK, 32'h2A203F3F);
    if (shadow.gap != 42) begin
      fail($sformatf("committed GAP %0d changed while pending", shadow.gap));
    end
    take <= 1'b1;
    @(posedge clk);
    take <= 1'b0;
    rd(RIM_REG_STATUS, 32'h12);
    wr(RIM_REG_THR_MULT, 7);
    rd(RIM_REG_THR_MULT, 7);

    // A GAP change alone is committed like any other setting
    mask_round_trip(63, 63, 32, 5);
    wr(RIM_REG_APPLY, 1);
    rd(RIM_REG_STATUS, 32'h13);
    wr(RIM_REG_MASK, mask_word(63, 63, 32, 6), 1'b1);
    rd(RIM_REG_MASK, mask_word(63, 63, 32, 5));
    take <= 1'b1;
    @(posedge clk);
    take <= 1'b0;
    if (shadow.gap != 5) begin
      fail($sformatf("committed GAP %0d, expected 5", shadow.gap));
    end
    rd(RIM_REG_STATUS, 32'h12);
    mask_round_trip(63, 63, 32, 6);

    // Reports, counters and interrupts
    report(100, 2, 1'b1, 1'b0);
    rd(RIM_REG_RPT_MASKED, 100);
    rd(RIM_REG_RPT_BURSTS, 2);
    rd(RIM_REG_RPT_FLAGS, 32'h8000_0005);
    rd(RIM_REG_CHIRP_CNT, 1);
    rd(RIM_REG_INTF_CNT, 1);
    rd(RIM_REG_HEAVY_CNT, 1);
    rd(RIM_REG_BURST_CNT, 2);
    rd(RIM_REG_MASKED_CNT, 100);
    rd(RIM_REG_IRQ_STATUS, 3);
    if (!irq) begin
      fail("interrupt low");
    end
    wr(RIM_REG_IRQ_STATUS, 3);
    rd(RIM_REG_IRQ_STATUS, 0);
    if (irq) begin
      fail("interrupt high");
    end
    report(0, 0, 1'b0, 1'b1);
    rd(RIM_REG_RPT_FLAGS, 32'h8000_0002);
    rd(RIM_REG_CHIRP_CNT, 2);
    rd(RIM_REG_INTF_CNT, 1);

    // Tag error visible two cycles after its event
    @(posedge clk);
    tag_events.stray <= 1'b1;
    @(posedge clk);
    tag_events.stray <= 1'b0;
    rd(RIM_REG_TAG_CNT, 1);
    rd(RIM_REG_IRQ_STATUS, 4);

    // Counter clear in the cycle of an event keeps the event
    fork
      wr(RIM_REG_CHIRP_CNT, 0);
      begin
        repeat (3) @(posedge clk);
        report(5, 1, 1'b0, 1'b0);
      end
    join
    rd(RIM_REG_CHIRP_CNT, 1);
    rd(RIM_REG_MASKED_CNT, 105);

    // Carry into the high half, then saturation
    wr(RIM_REG_MASKED_CNT, 0);
    @(posedge clk);
    preset_masked(32'h0000_FFF0);
    report(32, 1, 1'b0, 1'b0);
    rd(RIM_REG_MASKED_CNT, 32'h0001_0010);
    preset_masked(32'hFFFF_FFF0);
    report(5, 1, 1'b0, 1'b0);
    rd(RIM_REG_MASKED_CNT, 32'hFFFF_FFF5);
    report(65535, 1, 1'b0, 1'b0);
    rd(RIM_REG_MASKED_CNT, 32'hFFFF_FFFF);
    report(1, 1, 1'b0, 1'b0);
    rd(RIM_REG_MASKED_CNT, 32'hFFFF_FFFF);

    preset_chirps(32'hFFFF_FFFE);
    report(0, 0, 1'b0, 1'b0);
    rd(RIM_REG_CHIRP_CNT, 32'hFFFF_FFFF);
    report(0, 0, 1'b0, 1'b0);
    rd(RIM_REG_CHIRP_CNT, 32'hFFFF_FFFF);

    $display("ran %0d cycles", cycle);
    finish_test();
  end

endmodule
