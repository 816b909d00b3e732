// ============================================================================
// fw_clkgate.sv : integrated clock gate wrapper
// ============================================================================

module fw_clkgate (
  input  logic i_clk,
  input  logic i_en,
  output logic o_gclk
);

`ifdef FW_ASIC_CELLS

  ICGx1_ASAP7_75t_R u_icg (
    .CLK (i_clk),
    .ENA (i_en),
    .SE  (1'b0),
    .GCLK(o_gclk)
  );

`else

  // Enable latch transparent while the clock is low
  logic en_latched;

  always_latch begin
    if (!i_clk) begin
      en_latched = i_en;
    end
  end

  assign o_gclk = i_clk & en_latched;

`endif

endmodule
