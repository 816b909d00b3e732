// ============================================================================
// tb_rim_regs.sv : unit testbench of the interference block registers
// ============================================================================

module tb_rim_regs;
  import fw_rim_pkg::*;

  localparam int NUM_RX = 4;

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
  int                                 errors = 0;
  int                                 cycle  = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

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
      $error("access %h: %0d wait states", addr, waits);
      errors++;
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
      $error("read %h: %h err %b, expected %h err %b", addr, data, err, expect_data, expect_err);
      errors++;
    end
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] wdata,
                    input logic expect_err = 1'b0, input logic [3:0] strb = 4'hF);
    logic [31:0] data;
    logic        err;
    access(1'b1, addr, wdata, strb, data, err);
    if ((data !== '0) || (err !== expect_err)) begin
      $error("write %h: data %h err %b, expected err %b", addr, data, err, expect_err);
      errors++;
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
  // Checks
  // ==========================================================================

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
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Reset values
    rd(RIM_REG_ID, 32'h52490100);
    rd(RIM_REG_BUILD, 32'(NUM_RX));
    rd(RIM_REG_MODE, 0);
    rd(RIM_REG_CH_EN, 32'hF);
    rd(RIM_REG_DETECT, 32'h221);
    rd(RIM_REG_LEVEL_CTRL, 32'h108);
    rd(RIM_REG_LEVEL_INIT, 32'h3FFFF);
    rd(RIM_REG_THR_MULT, 31);
    rd(RIM_REG_THR_FLOOR, 8);
    rd(RIM_REG_CLIP_LEVEL, 0);
    rd(RIM_REG_MASK, 32'h80C0C);
    rd(RIM_REG_HEAVY_LIMIT, 64);
    rd(RIM_REG_APPLY, 0);
    rd(RIM_REG_STATUS, 32'h12);
    rd(RIM_REG_RPT_FLAGS, 0);
    for (int c = 0; c < RIM_MAX_RX; c++) rd(RIM_REG_LEVEL + 12'(4 * c), 32'(level[c]));
    if (shadow != RIM_SETTINGS_RESET) begin
      $error("shadow not at reset");
      errors++;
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
    rd(RIM_REG_MODE, 0);
    rd(RIM_REG_MASK, 32'h80C0C);

    // Settings writes
    wr(RIM_REG_MODE, 32'hFFFF_FFF2);
    wr(RIM_REG_DETECT, 32'h00000170);
    wr(RIM_REG_LEVEL_CTRL, 32'h0000000A);
    wr(RIM_REG_MASK, 32'h00203F3F);
    wr(RIM_REG_CH_EN, 32'hFFFF_FFF5);
    rd(RIM_REG_MODE, 2);
    rd(RIM_REG_DETECT, 32'h170);
    rd(RIM_REG_LEVEL_CTRL, 32'h00A);
    rd(RIM_REG_MASK, 32'h203F3F);
    rd(RIM_REG_CH_EN, 32'h5);
    if ((shadow.mode != RIM_MODE_SUPPRESS) || shadow.diff2 || (shadow.votes != 7)
        || shadow.joint || (shadow.taper != 32) || (shadow.pre != 63) || (shadow.post != 63)) begin
      $error("shadow fields wrong");
      errors++;
    end

    // APPLY, refusal while pending, take
    wr(RIM_REG_APPLY, 0);
    rd(RIM_REG_STATUS, 32'h12);
    wr(RIM_REG_APPLY, 1);
    rd(RIM_REG_STATUS, 32'h13);
    wr(RIM_REG_THR_MULT, 7, 1'b1);
    wr(RIM_REG_IRQ_EN, 7);
    rd(RIM_REG_THR_MULT, 31);
    take <= 1'b1;
    @(posedge clk);
    take <= 1'b0;
    rd(RIM_REG_STATUS, 32'h12);
    wr(RIM_REG_THR_MULT, 7);
    rd(RIM_REG_THR_MULT, 7);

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
      $error("interrupt low");
      errors++;
    end
    wr(RIM_REG_IRQ_STATUS, 3);
    rd(RIM_REG_IRQ_STATUS, 0);
    if (irq) begin
      $error("interrupt high");
      errors++;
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

    if (errors == 0) $display("PASS tb_rim_regs");
    else $error("FAIL tb_rim_regs: %0d errors", errors);
    $finish;
  end

endmodule
