// ============================================================================
// fw_rcs_top.sv : chirp sequencer and cascade timing core
// ============================================================================

module fw_rcs_top
  import fw_pkg::*;
  import fw_csync_pkg::ERROR_COUNT_W;
#(
  parameter int NUM_TX       = 4,
  parameter int MAX_DEV      = 8,
  parameter int NUM_PROFILES = 16,
  parameter int TABLE_DEPTH  = 512,
  parameter int TS_DEPTH     = 16
) (
  input logic i_clk,
  input logic i_rst_n,

  // APB4 slave
  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [APB_ADDR_W-1:0] i_paddr,
  input  logic [APB_DATA_W-1:0] i_pwdata,
  input  logic [           3:0] i_pstrb,
  input  logic [           2:0] i_pprot,
  output logic [APB_DATA_W-1:0] o_prdata,
  output logic                  o_pready,
  output logic                  o_pslverr,
  output logic                  o_irq,

  // External frame trigger (asynchronous)
  input logic i_trigger,

  // PLL modulator
  output logic [        FCW_W-1:0] o_fcw,
  output logic                     o_fcw_valid,
  output logic                     o_fcw_start,
  output logic                     o_fcw_ramp,
  output logic [PROFILE_IDX_W-1:0] o_fcw_profile,

  // Transmitters and receive chain
  output logic [NUM_TX-1:0]              o_tx_en,
  output logic [NUM_TX-1:0][PHASE_W-1:0] o_tx_phase,
  output logic                           o_rx_en,
  output logic                           o_adc_win,
  output logic                           o_adc_sample,

  // Power controller (acknowledges asynchronous)
  output logic [NUM_DOMAINS-1:0] o_pwr_req,
  input  logic [NUM_DOMAINS-1:0] i_pwr_ack,
  output logic                   o_deep_idle,

  // Cascade PHY
  output logic               o_dn_level,
  output logic [ CODE_W-1:0] o_dn_code,
  input  logic [THERM_W-1:0] i_dn_therm,
  input  logic [THERM_W-1:0] i_up_therm,
  output logic               o_up_echo_en,
  output logic               o_fs_strobe,
  output logic [ CODE_W-1:0] o_fs_code
);

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  cfg_t                              cfg;
  cfg_t                              cfg_next;
  profile_t      [ MAX_PROFILES-1:0] profiles;

  logic                              tbl_rd;
  logic          [  TABLE_IDX_W-1:0] tbl_addr;
  logic          [   APB_DATA_W-1:0] tbl_rdata;

  logic                              cmd_start;
  logic                              cmd_stop;
  logic                              cmd_abort;
  logic                              cmd_round;

  logic                              trigger_sync;
  logic                              start_req;
  logic                              fs_notice;
  logic          [         FT_W-1:0] fs_lead;
  logic                              fs_pending;
  logic                              fs_accepted;
  logic                              frame_hold;
  logic                              frame_busy;
  logic                              run_active;
  logic                              flush;
  logic          [         FT_W-1:0] ft;
  logic          [     PERIOD_W-1:0] period_remaining;

  chirp_desc_t                       desc;
  logic                              desc_valid;
  logic                              desc_ready;
  logic                              ramp_ready;
  logic                              txrx_ready;

  wake_desc_t                        wake;
  logic                              wake_valid;
  logic                              wake_ready;

  logic                              ev_frame_start;
  logic                              ev_frame_end;
  logic                              ev_run_end;
  logic                              ev_chirp_start;
  logic          [  CHIRP_IDX_W-1:0] ev_chirp_idx;
  logic          [  FRAME_IDX_W-1:0] ev_frame_idx;

  logic                              overrun;
  logic                              csync_done;
  logic                              csync_error;
  logic          [ERROR_COUNT_W-1:0] csync_errors;
  logic                              round_active;
  logic                              link_activity;
  logic                              pwr_error;
  logic                              ts_level_hit;
  logic                              ts_overflow;
  logic                              time_latch;
  logic                              ts_pop;

  logic          [     NUM_LATE-1:0] late;
  logic          [      NUM_IRQ-1:0] irq_events;
  logic          [  NUM_DOMAINS-1:0] settled;
  logic          [  NUM_DOMAINS-1:0] settled_next;
  logic                              cen_sched;
  logic                              cen_chirp;
  logic                              cen_round;

  sched_status_t                     sched_status;
  sched_status_t                     frame_status;
  csync_status_t                     csync_status;
  pwr_status_t                       pwr_status;
  tbase_status_t                     tbase_status;

  // A frame is pending from the cycle after its acceptance, which on a slave
  // comes a cycle before the notice. It holds the swap and shows in STATUS
  // from then.
  assign frame_hold = frame_busy | fs_pending | fs_accepted;

  always_comb begin
    frame_status               = sched_status;
    frame_status.frame_pending = sched_status.frame_pending | fs_accepted;
  end

  // ==========================================================================
  // Configuration, profile store, chirp table, interrupts
  // ==========================================================================

  fw_cfg #(
    .NUM_TX      (NUM_TX),
    .MAX_DEV     (MAX_DEV),
    .NUM_PROFILES(NUM_PROFILES),
    .TABLE_DEPTH (TABLE_DEPTH),
    .TS_DEPTH    (TS_DEPTH),
    .CSYNC_ERR_W (ERROR_COUNT_W)
  ) u_cfg (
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
    .o_cfg         (cfg),
    .o_cfg_next    (cfg_next),
    .o_profiles    (profiles),
    .i_tbl_rd      (tbl_rd),
    .i_tbl_addr    (tbl_addr),
    .o_tbl_rdata   (tbl_rdata),
    .i_frame_busy  (frame_hold),
    .o_cmd_start   (cmd_start),
    .o_cmd_stop    (cmd_stop),
    .o_cmd_abort   (cmd_abort),
    .o_cmd_round   (cmd_round),
    .o_time_latch  (time_latch),
    .o_ts_pop      (ts_pop),
    .i_irq_events  (irq_events),
    .i_late        (late),
    .i_overrun     (overrun),
    .i_csync_errors(csync_errors),
    .i_sched_status(frame_status),
    .i_csync_status(csync_status),
    .i_pwr_status  (pwr_status),
    .i_tbase_status(tbase_status)
  );

  // ==========================================================================
  // Trigger synchronizer
  // ==========================================================================

  fw_sync #(
    .WIDTH(1)
  ) u_trigger_sync (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_async(i_trigger),
    .o_sync (trigger_sync)
  );

  // ==========================================================================
  // Frame scheduler
  // ==========================================================================

  fw_sched #(
    .NUM_TX      (NUM_TX),
    .NUM_PROFILES(NUM_PROFILES),
    .TABLE_DEPTH (TABLE_DEPTH)
  ) u_sched (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_cen             (cen_sched),
    .i_cfg             (cfg),
    .i_cfg_next        (cfg_next),
    .i_profiles        (profiles),
    .o_tbl_rd          (tbl_rd),
    .o_tbl_addr        (tbl_addr),
    .i_tbl_rdata       (tbl_rdata),
    .i_cmd_start       (cmd_start),
    .i_cmd_stop        (cmd_stop),
    .i_cmd_abort       (cmd_abort),
    .i_trigger         (trigger_sync),
    .o_start_req       (start_req),
    .i_fs_notice       (fs_notice),
    .i_fs_lead         (fs_lead),
    .o_frame_busy      (frame_busy),
    .o_run_active      (run_active),
    .o_flush           (flush),
    .o_ft              (ft),
    .o_period_remaining(period_remaining),
    .o_desc            (desc),
    .o_desc_valid      (desc_valid),
    .i_desc_ready      (desc_ready),
    .o_wake            (wake),
    .o_wake_valid      (wake_valid),
    .i_wake_ready      (wake_ready),
    .o_frame_start     (ev_frame_start),
    .o_frame_end       (ev_frame_end),
    .o_run_end         (ev_run_end),
    .o_chirp_start     (ev_chirp_start),
    .o_chirp_idx       (ev_chirp_idx),
    .o_frame_idx       (ev_frame_idx),
    .o_late_desc       (late[LATE_DESC]),
    .o_status          (sched_status)
  );

  assign desc_ready = ramp_ready & txrx_ready;

  // ==========================================================================
  // Ramp synthesizer
  // ==========================================================================

  fw_ramp u_ramp (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cen        (cen_chirp),
    .i_ft         (ft),
    .i_flush      (flush),
    .i_desc       (desc),
    .i_desc_valid (desc_valid & desc_ready),
    .o_desc_ready (ramp_ready),
    .i_pll_settled(settled[DOM_PLL]),
    .o_fcw        (o_fcw),
    .o_fcw_valid  (o_fcw_valid),
    .o_fcw_start  (o_fcw_start),
    .o_fcw_ramp   (o_fcw_ramp),
    .o_fcw_profile(o_fcw_profile),
    .o_late_return(late[LATE_RETURN]),
    .o_late_pll   (late[LATE_PLL])
  );

  // ==========================================================================
  // Transmit and receive event sequencer
  // ==========================================================================

  fw_txrx #(
    .NUM_TX(NUM_TX)
  ) u_txrx (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cen         (cen_chirp),
    .i_ft          (ft),
    .i_flush       (flush),
    .i_cfg         (cfg.txrx),
    .i_desc        (desc),
    .i_desc_valid  (desc_valid & desc_ready),
    .o_desc_ready  (txrx_ready),
    .i_settled     (settled),
    .i_settled_next(settled_next),
    .o_tx_en       (o_tx_en),
    .o_tx_phase    (o_tx_phase),
    .o_rx_en       (o_rx_en),
    .o_adc_win     (o_adc_win),
    .o_adc_sample  (o_adc_sample),
    .o_late_tx     (late[LATE_TX]),
    .o_late_rx     (late[LATE_RX]),
    .o_late_adc    (late[LATE_ADC])
  );

  // ==========================================================================
  // Cascade synchronizer
  // ==========================================================================

  fw_csync #(
    .MAX_DEV(MAX_DEV)
  ) u_csync (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cen_round    (cen_round),
    .i_cfg          (cfg.csync),
    .i_cfg_next     (cfg_next.csync),
    .i_start_req    (start_req),
    .i_frame_busy   (frame_busy),
    .i_flush        (flush),
    .i_frame_end    (ev_frame_end),
    .i_cmd_round    (cmd_round),
    .o_fs_notice    (fs_notice),
    .o_fs_lead      (fs_lead),
    .o_fs_pending   (fs_pending),
    .o_fs_accepted  (fs_accepted),
    .o_fs_strobe    (o_fs_strobe),
    .o_fs_code      (o_fs_code),
    .o_dn_level     (o_dn_level),
    .o_dn_code      (o_dn_code),
    .i_dn_therm     (i_dn_therm),
    .i_up_therm     (i_up_therm),
    .o_up_echo_en   (o_up_echo_en),
    .o_overrun      (overrun),
    .o_done         (csync_done),
    .o_error        (csync_error),
    .o_error_count  (csync_errors),
    .o_round_active (round_active),
    .o_link_activity(link_activity),
    .o_status       (csync_status)
  );

  // ==========================================================================
  // Time base and timestamp FIFO
  // ==========================================================================

  fw_tbase #(
    .TS_DEPTH(TS_DEPTH)
  ) u_tbase (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cfg         (cfg.tbase),
    .i_fs_strobe   (o_fs_strobe),
    .i_fs_code     (o_fs_code),
    .i_frame_start (ev_frame_start),
    .i_frame_idx   (ev_frame_idx),
    .i_chirp_start (ev_chirp_start),
    .i_chirp_idx   (ev_chirp_idx),
    .i_time_latch  (time_latch),
    .i_ts_pop      (ts_pop),
    .o_ts_level_hit(ts_level_hit),
    .o_ts_overflow (ts_overflow),
    .o_status      (tbase_status)
  );

  // ==========================================================================
  // Power sequencer
  // ==========================================================================

  fw_pwr u_pwr (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_cfg             (cfg.pwr),
    .i_ft              (ft),
    .i_fs_notice       (fs_notice),
    .i_fs_lead         (fs_lead),
    .i_frame_busy      (frame_hold),
    .i_run_active      (run_active),
    .i_round_active    (round_active),
    .i_period_remaining(period_remaining),
    .i_flush           (flush),
    .i_wake            (wake),
    .i_wake_valid      (wake_valid),
    .o_wake_ready      (wake_ready),
    .i_psel            (i_psel),
    .i_trigger         (trigger_sync),
    .i_link_activity   (link_activity),
    .o_pwr_req         (o_pwr_req),
    .i_pwr_ack         (i_pwr_ack),
    .o_settled         (settled),
    .o_settled_next    (settled_next),
    .o_cen_sched       (cen_sched),
    .o_cen_chirp       (cen_chirp),
    .o_cen_round       (cen_round),
    .o_deep_idle       (o_deep_idle),
    .o_error           (pwr_error),
    .o_status          (pwr_status)
  );

  // ==========================================================================
  // Interrupt sources
  // ==========================================================================

  always_comb begin
    irq_events                   = '0;
    irq_events[IRQ_FRAME_START]  = ev_frame_start;
    irq_events[IRQ_FRAME_END]    = ev_frame_end;
    irq_events[IRQ_LATE]         = |late;
    irq_events[IRQ_TRIG_OVERRUN] = overrun;
    irq_events[IRQ_CSYNC_DONE]   = csync_done;
    irq_events[IRQ_CSYNC_ERROR]  = csync_error;
    irq_events[IRQ_PWR_ERROR]    = pwr_error;
    irq_events[IRQ_TS_LEVEL]     = ts_level_hit;
    irq_events[IRQ_TS_OVERFLOW]  = ts_overflow;
    irq_events[IRQ_RUN_END]      = ev_run_end;
  end

endmodule
