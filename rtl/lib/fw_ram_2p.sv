// ============================================================================
// fw_ram_2p.sv : one-read one-write RAM wrapper, macros or flops
// ============================================================================

module fw_ram_2p #(
  parameter int DEPTH  = 128,
  parameter int WIDTH  = 64,
  parameter int ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [ WIDTH-1:0] i_wdata,
  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [ WIDTH-1:0] o_rdata
);

  localparam int MACRO_DEPTH = 128;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_ADDR_W = 7;
  localparam int FLOP_LIMIT = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH > FLOP_LIMIT);

  if (USE_MACRO) begin : g_macro

    // ========================================================================
    // Register-file macros
    // ========================================================================

    // Banks of 128 words, each as wide as the array in 64-bit columns. The
    // top column is padded, and its spare bits are never written.
    localparam int NUM_BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int NUM_COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PAD_W = NUM_COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0]            waddr_low;
    logic [MACRO_ADDR_W-1:0]            raddr_low;
    logic [       PAD_W-1:0]            wdata_pad;
    logic [       PAD_W-1:0]            wmask_pad;
    logic [   NUM_BANKS-1:0][PAD_W-1:0] bank_rdata;

    assign waddr_low = MACRO_ADDR_W'(i_waddr);
    assign raddr_low = MACRO_ADDR_W'(i_raddr);
    assign wdata_pad = PAD_W'(i_wdata);
    assign wmask_pad = PAD_W'({WIDTH{1'b1}});

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      logic bank_we;
      logic bank_re;

      if (NUM_BANKS > 1) begin : g_decode
        assign bank_we = i_we && (i_waddr[ADDR_W-1:MACRO_ADDR_W] == (ADDR_W - MACRO_ADDR_W)'(b));
        assign bank_re = i_re && (i_raddr[ADDR_W-1:MACRO_ADDR_W] == (ADDR_W - MACRO_ADDR_W)'(b));
      end else begin : g_single
        assign bank_we = i_we;
        assign bank_re = i_re;
      end

      for (genvar c = 0; c < NUM_COLUMNS; c++) begin : g_column
        fakeregfile_128x64 u_macro (
          .rclk     (i_clk),
          .ren_in   (bank_re),
          .raddr_in (raddr_low),
          .rdata_out(bank_rdata[b][c*MACRO_WIDTH+:MACRO_WIDTH]),
          .wclk     (i_clk),
          .wen_in   (bank_we),
          .waddr_in (waddr_low),
          .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in (wmask_pad[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    if (NUM_BANKS > 1) begin : g_select
      localparam int SEL_W = $clog2(NUM_BANKS);

      logic [SEL_W-1:0] sel_r;

      // Read select follows the registered macro output
      always_ff @(posedge i_clk) begin
        if (i_re) begin
          sel_r <= i_raddr[MACRO_ADDR_W+:SEL_W];
        end
      end

      assign o_rdata = WIDTH'(bank_rdata[sel_r]);
    end else begin : g_direct
      assign o_rdata = WIDTH'(bank_rdata[0]);
    end

  end else begin : g_flops

    // ========================================================================
    // Flop array
    // ========================================================================

    logic [DEPTH-1:0][WIDTH-1:0] mem_r;
    logic [WIDTH-1:0]            rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_collision :
  assert property (@(posedge i_clk) i_we && i_re |-> (i_waddr != i_raddr))
  else $error("fw_ram_2p: read and write of address %0d in one cycle", i_raddr);

  if (DEPTH < (1 << ADDR_W)) begin : g_range_check
    a_waddr_range :
    assert property (@(posedge i_clk) i_we |-> (int'(i_waddr) < DEPTH))
    else $error("fw_ram_2p: write address %0d out of range", i_waddr);

    a_raddr_range :
    assert property (@(posedge i_clk) i_re |-> (int'(i_raddr) < DEPTH))
    else $error("fw_ram_2p: read address %0d out of range", i_raddr);
  end
`endif

endmodule
