// ============================================================================
// fw_rcs_top_gates.sv : parameter shell around the gate netlist
// ============================================================================

// The netlist has no parameters, so this shell takes the place of fw_rcs_top
// and lets the testbenches pass theirs. It must be compiled with the netlist
// of the same build, whose top module is renamed fw_rcs_top_netlist.
module fw_rcs_top
  import fw_pkg::*;
#(
    parameter int NUM_TX       = 4,
    parameter int MAX_DEV      = 8,
    parameter int NUM_PROFILES = 16,
    parameter int TABLE_DEPTH  = 512,
    parameter int TS_DEPTH     = 16
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_psel,
    input  logic                                  i_penable,
    input  logic                                  i_pwrite,
    input  logic [   APB_ADDR_W-1:0]              i_paddr,
    input  logic [   APB_DATA_W-1:0]              i_pwdata,
    input  logic [              3:0]              i_pstrb,
    input  logic [              2:0]              i_pprot,
    output logic [   APB_DATA_W-1:0]              o_prdata,
    output logic                                  o_pready,
    output logic                                  o_pslverr,
    output logic                                  o_irq,
    input  logic                                  i_trigger,
    output logic [        FCW_W-1:0]              o_fcw,
    output logic                                  o_fcw_valid,
    output logic                                  o_fcw_start,
    output logic                                  o_fcw_ramp,
    output logic [PROFILE_IDX_W-1:0]              o_fcw_profile,
    output logic [       NUM_TX-1:0]              o_tx_en,
    output logic [       NUM_TX-1:0][PHASE_W-1:0] o_tx_phase,
    output logic                                  o_rx_en,
    output logic                                  o_adc_win,
    output logic                                  o_adc_sample,
    output logic [  NUM_DOMAINS-1:0]              o_pwr_req,
    input  logic [  NUM_DOMAINS-1:0]              i_pwr_ack,
    output logic                                  o_deep_idle,
    output logic                                  o_dn_level,
    output logic [       CODE_W-1:0]              o_dn_code,
    input  logic [      THERM_W-1:0]              i_dn_therm,
    input  logic [      THERM_W-1:0]              i_up_therm,
    output logic                                  o_up_echo_en,
    output logic                                  o_fs_strobe,
    output logic [       CODE_W-1:0]              o_fs_code
);

  fw_rcs_top_netlist u_netlist (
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
      .i_trigger    (i_trigger),
      .o_fcw        (o_fcw),
      .o_fcw_valid  (o_fcw_valid),
      .o_fcw_start  (o_fcw_start),
      .o_fcw_ramp   (o_fcw_ramp),
      .o_fcw_profile(o_fcw_profile),
      .o_tx_en      (o_tx_en),
      .o_tx_phase   (o_tx_phase),
      .o_rx_en      (o_rx_en),
      .o_adc_win    (o_adc_win),
      .o_adc_sample (o_adc_sample),
      .o_pwr_req    (o_pwr_req),
      .i_pwr_ack    (i_pwr_ack),
      .o_deep_idle  (o_deep_idle),
      .o_dn_level   (o_dn_level),
      .o_dn_code    (o_dn_code),
      .i_dn_therm   (i_dn_therm),
      .i_up_therm   (i_up_therm),
      .o_up_echo_en (o_up_echo_en),
      .o_fs_strobe  (o_fs_strobe),
      .o_fs_code    (o_fs_code)
  );

endmodule
