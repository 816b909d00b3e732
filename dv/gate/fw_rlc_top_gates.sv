// ============================================================================
// fw_rlc_top_gates.sv : parameter shell around the engine's gate netlist
// ============================================================================

// The netlist has no parameters, so this shell takes the place of fw_rlc_top
// and lets the testbenches pass theirs. It must be compiled with the netlist
// of the same build, whose top module is renamed fw_rlc_top_netlist.
module fw_rlc_top
  import fw_rlc_pkg::*;
#(
    parameter int NUM_PROFILES = 16
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_psel,
    input  logic                      i_penable,
    input  logic                      i_pwrite,
    input  logic [RLC_APB_ADDR_W-1:0] i_paddr,
    input  logic [RLC_APB_DATA_W-1:0] i_pwdata,
    input  logic [               3:0] i_pstrb,
    input  logic [               2:0] i_pprot,
    output logic [RLC_APB_DATA_W-1:0] o_prdata,
    output logic                      o_pready,
    output logic                      o_pslverr,
    output logic                      o_irq,
    input  logic [     RLC_FCW_W-1:0] i_fcw,
    input  logic                      i_fcw_valid,
    input  logic                      i_fcw_start,
    input  logic                      i_fcw_ramp,
    input  logic [ RLC_PROFILE_W-1:0] i_fcw_profile,
    output logic [     RLC_FCW_W-1:0] o_fcw,
    output logic                      o_fcw_valid,
    input  logic [     RLC_ERR_W-1:0] i_err,
    input  logic                      i_err_valid
);

  fw_rlc_top_netlist u_netlist (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_irq        (o_irq),
      .i_fcw        (i_fcw),
      .i_fcw_valid  (i_fcw_valid),
      .i_fcw_start  (i_fcw_start),
      .i_fcw_ramp   (i_fcw_ramp),
      .i_fcw_profile(i_fcw_profile),
      .o_fcw        (o_fcw),
      .o_fcw_valid  (o_fcw_valid),
      .i_err        (i_err),
      .i_err_valid  (i_err_valid)
  );

endmodule
