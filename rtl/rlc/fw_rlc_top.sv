// ============================================================================
// fw_rlc_top.sv : ramp-linearity calibration engine
// ============================================================================

module fw_rlc_top
  import fw_rlc_pkg::*;
#(
  parameter int NUM_PROFILES = 16
) (
  input logic i_clk,
  input logic i_rst_n,

  // APB4 slave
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

  // Ramp generator
  input logic [    RLC_FCW_W-1:0] i_fcw,
  input logic                     i_fcw_valid,
  input logic                     i_fcw_start,
  input logic                     i_fcw_ramp,
  input logic [RLC_PROFILE_W-1:0] i_fcw_profile,

  // PLL modulator
  output logic [RLC_FCW_W-1:0] o_fcw,
  output logic                 o_fcw_valid,

  // PLL frequency error
  input logic [RLC_ERR_W-1:0] i_err,
  input logic                 i_err_valid
);

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  rlc_shadow_t                               shadow;
  rlc_learn_cfg_t                            learn_cfg;
  rlc_mode_e                                 active_mode;
  logic               [ RLC_IN_FLIGHT_W-1:0] in_flight;
  logic                                      clear;
  logic                                      clear_busy;

  rlc_apb_table_req_t                        table_req;
  logic                                      table_ack;
  logic               [      RLC_NODE_W-1:0] table_rdata;

  logic                                      rd_valid;
  logic               [RLC_TABLE_ADDR_W-1:0] rd_addr;
  logic               [      RLC_NODE_W-1:0] rd_data;
  rlc_learn_write_t                          learn_write;

  rlc_play_to_learn_t                        play_to_learn;
  rlc_learn_to_play_t                        learn_to_play;
  rlc_play_events_t                          play_events;
  rlc_learn_events_t                         learn_events;

  // ==========================================================================
  // Registers
  // ==========================================================================

  fw_rlc_regs #(
    .NUM_PROFILES(NUM_PROFILES)
  ) u_regs (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_psel        (i_psel),
    .i_penable     (i_penable),
    .i_pwrite      (i_pwrite),
    .i_paddr       (i_paddr),
    .i_pwdata      (i_pwdata),
    .i_pstrb       (i_pstrb),
    .i_pprot       (i_pprot),
    .o_prdata      (o_prdata),
    .o_pready      (o_pready),
    .o_pslverr     (o_pslverr),
    .o_irq         (o_irq),
    .o_shadow      (shadow),
    .o_learn_cfg   (learn_cfg),
    .i_active_mode (active_mode),
    .i_in_flight   (in_flight),
    .i_clear_busy  (clear_busy),
    .o_table       (table_req),
    .i_table_ack   (table_ack),
    .i_table_rdata (table_rdata),
    .o_clear       (clear),
    .i_play_events (play_events),
    .i_learn_events(learn_events)
  );

  // ==========================================================================
  // Node table
  // ==========================================================================

  fw_rlc_table #(
    .NUM_PROFILES(NUM_PROFILES)
  ) u_table (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_rd_valid  (rd_valid),
    .i_rd_addr   (rd_addr),
    .o_rd_data   (rd_data),
    .i_wr        (learn_write),
    .i_apb       (table_req),
    .o_apb_ack   (table_ack),
    .o_apb_rdata (table_rdata),
    .i_clear     (clear),
    .o_clear_busy(clear_busy)
  );

  // ==========================================================================
  // Playback
  // ==========================================================================

  fw_rlc_play #(
    .NUM_PROFILES(NUM_PROFILES)
  ) u_play (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_fcw        (i_fcw),
    .i_fcw_valid  (i_fcw_valid),
    .i_fcw_start  (i_fcw_start),
    .i_fcw_ramp   (i_fcw_ramp),
    .i_fcw_profile(i_fcw_profile),
    .o_fcw        (o_fcw),
    .o_fcw_valid  (o_fcw_valid),
    .i_shadow     (shadow),
    .i_clear_busy (clear_busy),
    .o_active_mode(active_mode),
    .o_rd_valid   (rd_valid),
    .o_rd_addr    (rd_addr),
    .i_rd_data    (rd_data),
    .o_to_learn   (play_to_learn),
    .i_from_learn (learn_to_play),
    .o_events     (play_events)
  );

  // ==========================================================================
  // Learning
  // ==========================================================================

  fw_rlc_learn #(
    .NUM_PROFILES(NUM_PROFILES)
  ) u_learn (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_err      (i_err),
    .i_err_valid(i_err_valid),
    .i_cfg      (learn_cfg),
    .i_from_play(play_to_learn),
    .o_to_play  (learn_to_play),
    .o_wr       (learn_write),
    .o_in_flight(in_flight),
    .o_events   (learn_events)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    if ((NUM_PROFILES < 1) || (NUM_PROFILES > RLC_MAX_PROFILES)) begin
      $error("fw_rlc_top: NUM_PROFILES %0d outside 1 to %0d", NUM_PROFILES, RLC_MAX_PROFILES);
    end
  end

  a_apb_low_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !o_pready && !o_pslverr && (o_prdata == '0) && !o_irq)
  else $error("fw_rlc_top: APB output or interrupt high in reset");
`endif

endmodule
