// ============================================================================
// fw_tb_cover.sv : test plan cover points, bound into the RTL
// ============================================================================

// ============================================================================
// Top level
// ============================================================================

module fw_tb_cover_top
  import fw_pkg::*;
#(
    parameter int MAX_DEV = 8
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_psel,
    input logic                          i_penable,
    input logic                          i_pwrite,
    input logic        [ APB_ADDR_W-1:0] i_paddr,
    input logic                          i_pready,
    input cfg_t                          i_cfg,
    input chirp_desc_t                   i_desc,
    input logic                          i_desc_valid,
    input logic                          i_desc_ready,
    input logic                          i_frame_busy,
    input logic                          i_fs_pending,
    input logic                          i_trigger_sync,
    input logic                          i_cmd_stop,
    input logic                          i_cmd_abort,
    input logic                          i_overrun,
    input logic        [   NUM_LATE-1:0] i_late,
    input logic        [NUM_DOMAINS-1:0] i_pwr_req,
    input logic        [NUM_DOMAINS-1:0] i_settled,
    input logic                          i_pwr_error,
    input logic                          i_deep_idle,
    input logic                          i_ts_overflow,
    input logic                          i_fs_strobe
);

  localparam logic [APB_ADDR_W-1:0] PROFILE_END = REG_PROFILE_BASE + APB_ADDR_W'(MAX_PROFILES * PROFILE_STRIDE);

  // Profile of the chirp in play
  logic                     desc_accept;
  logic                     desc_seen_r;
  logic [PROFILE_IDX_W-1:0] profile_r;
  logic                     profile_write;
  logic [PROFILE_IDX_W-1:0] write_profile;

  assign desc_accept = i_desc_valid && i_desc_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_seen_r <= 1'b0;
      profile_r   <= '0;
    end else if (desc_accept) begin
      desc_seen_r <= 1'b1;
      profile_r   <= i_desc.profile;
    end
  end

  assign profile_write = i_psel && i_penable && i_pready && i_pwrite
                         && (i_paddr >= REG_PROFILE_BASE) && (i_paddr < PROFILE_END);
  assign write_profile = PROFILE_IDX_W'((i_paddr - REG_PROFILE_BASE) / PROFILE_STRIDE);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  // verilog_format: off
  cp_active_profile_write: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      profile_write && i_frame_busy && desc_seen_r && (write_profile == profile_r));
  cp_profile_change_b2b:   cover property (@(posedge i_clk) disable iff (!i_rst_n)
      desc_accept && desc_seen_r && !i_desc.first_of_frame && (i_desc.profile != profile_r));
  cp_trigger_waking:       cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trigger_sync && |(i_pwr_req & ~i_settled));
  cp_trigger_overrun:      cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_overrun);
  cp_abort_pending:        cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_abort && i_fs_pending);
  cp_abort_running:        cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_abort && i_frame_busy);
  cp_stop_running:         cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_stop && i_frame_busy);
  cp_late_event:           cover property (@(posedge i_clk) disable iff (!i_rst_n)
      |i_late);
  cp_pwr_timeout:          cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pwr_error);
  cp_deep_idle_exit:       cover property (@(posedge i_clk) disable iff (!i_rst_n)
      $fell(i_deep_idle));
  cp_ts_overflow:          cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ts_overflow);
  cp_chain_top4:           cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (MAX_DEV == 8) && i_fs_strobe && (i_cfg.csync.position == 3));
  // verilog_format: on

endmodule

// ============================================================================
// Cascade round
// ============================================================================

module fw_tb_cover_round
  import fw_pkg::*;
  import fw_csync_pkg::*;
#(
    parameter int SLOT_W = 7
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_clear,
    input logic                 i_end,
    input logic                 i_end_error,
    input logic                 i_err_up,
    input logic                 i_up_event,
    input symbol_t              i_up,
    input logic    [SLOT_W-1:0] i_up_slot,
    input logic    [SLOT_W-1:0] i_up_next,
    input logic                 i_echo_event,
    input logic                 i_echo_close,
    input symbol_t              i_echo,
    input logic                 i_cur_valid,
    input logic                 i_cur_seen
);

  // Readings within one eighth of a cycle of each side of the clock edge
  localparam int EDGE_BAND = 2 ** (FRAC_W - 3);

  logic              up_probe;
  logic [FRAC_W-1:0] up_frac;
  logic              seen_early_r;
  logic              seen_late_r;

  assign up_probe = i_up_event && (i_up.kind == SYM_PROBE);
  assign up_frac  = i_up.rise[FRAC_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      seen_early_r <= 1'b0;
      seen_late_r  <= 1'b0;
    end else if (up_probe) begin
      if (up_frac < FRAC_W'(EDGE_BAND)) seen_early_r <= 1'b1;
      if (up_frac >= FRAC_W'(2 ** FRAC_W - EDGE_BAND)) seen_late_r <= 1'b1;
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  // verilog_format: off
  cp_up_probe_lost:   cover property (@(posedge i_clk) disable iff (!i_rst_n)
      up_probe && (i_up_slot == i_up_next + 1'b1));
  cp_up_probe_dup:    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      up_probe && (i_up_slot + 1'b1 == i_up_next));
  cp_echo_lost:       cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_echo_close && i_cur_valid && !i_cur_seen);
  cp_echo_dup:        cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_echo_event && (i_echo.kind == SYM_PROBE) && i_cur_seen);
  cp_round_error:     cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_end && i_end_error);
  cp_up_reading_wrap: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_end && !i_err_up && seen_early_r && seen_late_r);
  // verilog_format: on

endmodule

// ============================================================================
// Binds
// ============================================================================

bind fw_rcs_top fw_tb_cover_top #(
    .MAX_DEV(MAX_DEV)
) u_tb_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_psel        (i_psel),
    .i_penable     (i_penable),
    .i_pwrite      (i_pwrite),
    .i_paddr       (i_paddr),
    .i_pready      (o_pready),
    .i_cfg         (cfg),
    .i_desc        (desc),
    .i_desc_valid  (desc_valid),
    .i_desc_ready  (desc_ready),
    .i_frame_busy  (frame_busy),
    .i_fs_pending  (fs_pending),
    .i_trigger_sync(trigger_sync),
    .i_cmd_stop    (cmd_stop),
    .i_cmd_abort   (cmd_abort),
    .i_overrun     (overrun),
    .i_late        (late),
    .i_pwr_req     (o_pwr_req),
    .i_settled     (settled),
    .i_pwr_error   (pwr_error),
    .i_deep_idle   (o_deep_idle),
    .i_ts_overflow (ts_overflow),
    .i_fs_strobe   (o_fs_strobe)
);

bind fw_csync_round fw_tb_cover_round #(
    .SLOT_W(SLOT_W)
) u_tb_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_clear     (o_clear),
    .i_end       (o_end),
    .i_end_error (o_end_error),
    .i_err_up    (err_up_r),
    .i_up_event  (up_event),
    .i_up        (i_up),
    .i_up_slot   (up_slot),
    .i_up_next   (up_next_r[SLOT_W-1:0]),
    .i_echo_event(echo_event),
    .i_echo_close(echo_close),
    .i_echo      (i_echo),
    .i_cur_valid (cur_valid_r),
    .i_cur_seen  (cur_seen_r)
);
