// ============================================================================
// fw_rim_top_gates.sv : parameter shell around the block's gate netlist
// ============================================================================

// The netlist has no parameters, so this shell takes the place of fw_rim_top
// and lets the testbenches pass theirs. It must be compiled with the netlist
// of the same build, whose top module is renamed fw_rim_top_netlist.
module fw_rim_top
  import fw_rim_pkg::*;
#(
    parameter int NUM_RX = RIM_MAX_RX
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_psel,
    input  logic                        i_penable,
    input  logic                        i_pwrite,
    input  logic [  RIM_APB_ADDR_W-1:0] i_paddr,
    input  logic [  RIM_APB_DATA_W-1:0] i_pwdata,
    input  logic [                 3:0] i_pstrb,
    input  logic [                 2:0] i_pprot,
    output logic [  RIM_APB_DATA_W-1:0] o_prdata,
    output logic                        o_pready,
    output logic                        o_pslverr,
    output logic                        o_irq,
    input  logic                        i_smp_valid,
    input  logic                        i_smp_first,
    input  logic                        i_smp_last,
    input  logic [NUM_RX*RIM_SMP_W-1:0] i_smp_data,
    output logic                        o_smp_valid,
    output logic                        o_smp_first,
    output logic                        o_smp_last,
    output logic [NUM_RX*RIM_SMP_W-1:0] o_smp_data,
    output logic [          NUM_RX-1:0] o_smp_mask,
    output logic                        o_rpt_valid,
    output logic [       RIM_RPT_W-1:0] o_rpt_masked,
    output logic [       RIM_RPT_W-1:0] o_rpt_bursts,
    output logic                        o_rpt_heavy,
    output logic                        o_rpt_tag_error
);

  fw_rim_top_netlist u_netlist (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .i_pprot        (i_pprot),
      .o_prdata       (o_prdata),
      .o_pready       (o_pready),
      .o_pslverr      (o_pslverr),
      .o_irq          (o_irq),
      .i_smp_valid    (i_smp_valid),
      .i_smp_first    (i_smp_first),
      .i_smp_last     (i_smp_last),
      .i_smp_data     (i_smp_data),
      .o_smp_valid    (o_smp_valid),
      .o_smp_first    (o_smp_first),
      .o_smp_last     (o_smp_last),
      .o_smp_data     (o_smp_data),
      .o_smp_mask     (o_smp_mask),
      .o_rpt_valid    (o_rpt_valid),
      .o_rpt_masked   (o_rpt_masked),
      .o_rpt_bursts   (o_rpt_bursts),
      .o_rpt_heavy    (o_rpt_heavy),
      .o_rpt_tag_error(o_rpt_tag_error)
  );

endmodule
