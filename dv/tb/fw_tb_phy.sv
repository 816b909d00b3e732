// ============================================================================
// fw_tb_phy.sv : cascade PHY stub for a single device
// ============================================================================

module fw_tb_phy #(
    parameter int THERM_W = 8
) (
    input  logic               i_dn_level,
    input  logic               i_up_echo_en,
    output logic [THERM_W-1:0] o_dn_therm,
    output logic [THERM_W-1:0] o_up_therm
);

  // ==========================================================================
  // Quiet link
  // ==========================================================================

  assign o_dn_therm = '0;
  assign o_up_therm = '0;

endmodule
