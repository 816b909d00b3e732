// ============================================================================
// fw_ram_sp.sv : single-port RAM wrapper, macros or flops
// ============================================================================

module fw_ram_sp #(
  parameter int DEPTH  = 512,
  parameter int WIDTH  = 32,
  parameter int ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_ce,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [ WIDTH-1:0] i_wdata,
  output logic [ WIDTH-1:0] o_rdata
);

  localparam int MACRO_DEPTH = 256;
  localparam int MACRO_WIDTH = 32;
  localparam int MACRO_ADDR_W = 8;
  localparam int FLOP_LIMIT = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH > FLOP_LIMIT);

  if (USE_MACRO) begin : g_macro

    // Arrays above the flop limit map onto 256 x 32 macros
    localparam int NUM_MACROS = DEPTH / MACRO_DEPTH;
    localparam int SEL_W = (NUM_MACROS > 1) ? $clog2(NUM_MACROS) : 1;

    logic [NUM_MACROS-1:0][WIDTH-1:0] macro_rdata;
    logic [     SEL_W-1:0]            sel;

    if (NUM_MACROS > 1) begin : g_sel
      assign sel = i_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_nosel
      assign sel = '0;
    end

    for (genvar m = 0; m < NUM_MACROS; m++) begin : g_bank
      fakeram7_256x32 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce && (sel == SEL_W'(m))),
        .we_in  (i_we),
        .addr_in(i_addr[MACRO_ADDR_W-1:0]),
        .wd_in  (i_wdata),
        .rd_out (macro_rdata[m])
      );
    end

    if (NUM_MACROS > 1) begin : g_select
      logic [SEL_W-1:0] sel_r;

      // Read select follows the registered macro output
      always_ff @(posedge i_clk) begin
        if (i_ce && !i_we) begin
          sel_r <= sel;
        end
      end

      assign o_rdata = macro_rdata[sel_r];
    end else begin : g_direct
      assign o_rdata = macro_rdata[0];
    end

  end else begin : g_flops

    logic [DEPTH-1:0][WIDTH-1:0] mem_r;
    logic [WIDTH-1:0]            rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_ce) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem_r[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    if (USE_MACRO && ((WIDTH != MACRO_WIDTH) || (DEPTH % MACRO_DEPTH != 0))) begin
      $error("fw_ram_sp: %0d x %0d does not tile onto 256 x 32 macros", DEPTH, WIDTH);
    end
  end

  a_addr_range :
  assert property (@(posedge i_clk) i_ce |-> (i_addr < ADDR_W'(DEPTH)) || (DEPTH == (1 << ADDR_W)))
  else $error("fw_ram_sp: address out of range");
`endif

endmodule
