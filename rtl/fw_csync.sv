// ============================================================================
// fw_csync.sv : cascade synchronizer
// ============================================================================

module fw_csync
  import fw_pkg::*;
  import fw_csync_pkg::*;
#(
  parameter int MAX_DEV = 8
) (
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  logic                              i_cen_round,
  input  csync_cfg_t                        i_cfg,
  input  csync_cfg_t                        i_cfg_next,
  input  logic                              i_start_req,
  input  logic                              i_frame_busy,
  input  logic                              i_flush,
  input  logic                              i_frame_end,
  input  logic                              i_cmd_round,
  output logic                              o_fs_notice,
  output logic          [         FT_W-1:0] o_fs_lead,
  output logic                              o_fs_pending,
  output logic                              o_fs_accepted,
  output logic                              o_fs_strobe,
  output logic          [       CODE_W-1:0] o_fs_code,
  output logic                              o_dn_level,
  output logic          [       CODE_W-1:0] o_dn_code,
  input  logic          [      THERM_W-1:0] i_dn_therm,
  input  logic          [      THERM_W-1:0] i_up_therm,
  output logic                              o_up_echo_en,
  output logic                              o_overrun,
  output logic                              o_done,
  output logic                              o_error,
  output logic          [ERROR_COUNT_W-1:0] o_error_count,
  output logic                              o_round_active,
  output logic                              o_link_activity,
  output csync_status_t                     o_status
);

  logic is_slave;
  logic is_master;

  assign is_slave  = (i_cfg.role == ROLE_SLAVE);
  assign is_master = (i_cfg.role == ROLE_MASTER);

  // ==========================================================================
  // Local time and round clock
  // ==========================================================================

  logic [CYCLE_W-1:0] now_r;
  logic               round_clk;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
    end
  end

  // The gate is held open in reset so that the round logic resets with the
  // rest of the unit.
  fw_clkgate u_round_gate (
    .i_clk (i_clk),
    .i_en  (i_cen_round || !i_rst_n),
    .o_gclk(round_clk)
  );

  // ==========================================================================
  // Estimates and launch offsets
  // ==========================================================================

  // Offsets 2 x PHI - D for the launches of a slave and -D for those of a
  // master, each with the rounded cycle and code of an FS or ROUND launch.
  // They follow the committed estimates one cycle late, and every launch
  // takes them at least one cycle after the commit that it must use.
  logic        [   PHI_W-1:0] phi;
  logic        [ DELAY_W-1:0] delay;
  logic                       phi_valid;
  logic                       delay_valid;
  logic        [   PHI_W-1:0] phi_used;
  logic signed [OFFSET_W-1:0] delay_term;
  logic signed [OFFSET_W-1:0] phi_term;
  logic signed [OFFSET_W-1:0] master_rounded;
  logic signed [OFFSET_W-1:0] slave_rounded;
  logic signed [OFFSET_W-1:0] master_offset_r;
  logic signed [OFFSET_W-1:0] slave_offset_r;
  logic signed [  QCYC_W-1:0] master_qcyc_r;
  logic        [  CODE_W-1:0] master_qcode_r;
  logic signed [  QCYC_W-1:0] slave_qcyc_r;
  logic        [  CODE_W-1:0] slave_qcode_r;

  assign phi_used       = is_slave ? phi : '0;
  assign delay_term     = $signed({1'b0, delay[OFFSET_W-2:0]});
  assign phi_term       = $signed(OFFSET_W'({phi, 1'b0}));
  assign master_rounded = OFFSET_W'(8) - delay_term;
  assign slave_rounded  = phi_term + OFFSET_W'(8) - delay_term;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      master_offset_r <= '0;
      slave_offset_r  <= '0;
      master_qcyc_r   <= '0;
      master_qcode_r  <= '0;
      slave_qcyc_r    <= '0;
      slave_qcode_r   <= '0;
    end else begin
      master_offset_r <= -delay_term;
      slave_offset_r  <= phi_term - delay_term;
      master_qcyc_r   <= QCYC_W'(master_rounded >>> OFFSET_FRAC_W);
      master_qcode_r  <= master_rounded[OFFSET_FRAC_W-1:OFFSET_TAP_SHIFT];
      slave_qcyc_r    <= QCYC_W'(slave_rounded >>> OFFSET_FRAC_W);
      slave_qcode_r   <= slave_rounded[OFFSET_FRAC_W-1:OFFSET_TAP_SHIFT];
    end
  end

  // ==========================================================================
  // Upstream receiver (never gated)
  // ==========================================================================

  logic    up_rise;
  logic    up_raw_stuck;
  logic    up_stuck;
  symbol_t up_raw;
  symbol_t up_symbol;

  fw_csync_rx u_up_rx (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_therm (i_up_therm),
    .i_now   (now_r),
    .o_rise  (up_rise),
    .o_stuck (up_raw_stuck),
    .o_symbol(up_raw)
  );

  // The frame start and the rounds gate the raw symbols with their own role
  always_comb begin
    up_symbol       = up_raw;
    up_symbol.valid = up_raw.valid && is_slave;
  end

  assign up_stuck        = up_raw_stuck && is_slave;

  assign o_link_activity = up_rise && is_slave;

  // ==========================================================================
  // Frame start
  // ==========================================================================

  logic    accept;
  logic    guard;
  logic    fs_error;
  launch_t fs_forward;
  logic    fs_forward_pending;

  fw_csync_fs u_fs (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_now            (now_r),
    .i_cfg            (i_cfg),
    .i_cfg_next       (i_cfg_next),
    .i_start_req      (i_start_req),
    .i_frame_busy     (i_frame_busy),
    .i_flush          (i_flush),
    .i_symbol         (up_raw),
    .i_phi            (phi),
    .i_master_qcyc    (master_qcyc_r),
    .i_master_qcode   (master_qcode_r),
    .i_slave_qcyc     (slave_qcyc_r),
    .i_slave_qcode    (slave_qcode_r),
    .o_accept         (accept),
    .o_guard          (guard),
    .o_fs_notice      (o_fs_notice),
    .o_fs_lead        (o_fs_lead),
    .o_fs_pending     (o_fs_pending),
    .o_fs_accepted    (o_fs_accepted),
    .o_fs_strobe      (o_fs_strobe),
    .o_fs_code        (o_fs_code),
    .o_overrun        (o_overrun),
    .o_error          (fs_error),
    .o_forward        (fs_forward),
    .o_forward_pending(fs_forward_pending)
  );

  // ==========================================================================
  // Round start control (never gated)
  // ==========================================================================

  logic                     start_pending;
  logic       [CYCLE_W-1:0] start_grid;
  logic       [CYCLE_W-1:0] start_base;
  csync_cfg_t               round_cfg;
  logic                     ctrl_error;
  launch_t                  round_forward;
  logic                     round_busy;
  logic                     round_end;
  logic                     round_end_error;
  logic                     forward_busy;
  logic                     launch_busy;

  assign launch_busy = fs_forward_pending || forward_busy;

  fw_csync_ctrl u_ctrl (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_now          (now_r),
    .i_cfg          (i_cfg),
    .i_cmd_round    (i_cmd_round),
    .i_frame_end    (i_frame_end),
    .i_guard        (guard),
    .i_accept       (accept),
    .i_launch_busy  (launch_busy),
    .i_symbol       (up_symbol),
    .i_stuck        (up_stuck),
    .i_phi          (phi),
    .i_qcyc         (slave_qcyc_r),
    .i_qcode        (slave_qcode_r),
    .i_active       (round_busy),
    .i_end          (round_end),
    .o_start_pending(start_pending),
    .o_start_grid   (start_grid),
    .o_start_base   (start_base),
    .o_round_cfg    (round_cfg),
    .o_echo_en      (o_up_echo_en),
    .o_error        (ctrl_error),
    .o_forward      (round_forward)
  );

  // ==========================================================================
  // Round logic (gated by i_cen_round)
  // ==========================================================================

  symbol_t                    echo_symbol;
  logic                       unused_echo_rise;
  logic                       echo_raw_stuck;
  logic                       echo_stuck;
  logic                       err_up;
  logic                       err_dn;
  launch_t                    round_launch;
  logic                       sums_clear;
  logic                       up_valid;
  logic signed [SAMPLE_W-1:0] up_sample;
  logic                       dn_valid;
  logic signed [SAMPLE_W-1:0] dn_sample;
  logic                       commit_up;
  logic                       commit_dn;
  logic                       round_slave;
  logic signed [OFFSET_W-1:0] round_offset;
  logic signed [  QCYC_W-1:0] round_qcyc;
  logic        [  CODE_W-1:0] round_qcode;

  // A round launches with the offsets of the role that it started with
  assign round_slave  = (round_cfg.role == ROLE_SLAVE);
  assign round_offset = round_slave ? slave_offset_r : master_offset_r;
  assign round_qcyc   = round_slave ? slave_qcyc_r : master_qcyc_r;
  assign round_qcode  = round_slave ? slave_qcode_r : master_qcode_r;

  fw_csync_rx u_echo_rx (
    .i_clk   (round_clk),
    .i_rst_n (i_rst_n),
    .i_therm (i_dn_therm),
    .i_now   (now_r),
    .o_rise  (unused_echo_rise),
    .o_stuck (echo_raw_stuck),
    .o_symbol(echo_symbol)
  );

  fw_csync_round u_round (
    .i_clk          (round_clk),
    .i_rst_n        (i_rst_n),
    .i_now          (now_r),
    .i_round_cfg    (round_cfg),
    .i_start_pending(start_pending),
    .i_start_grid   (start_grid),
    .i_start_base   (start_base),
    .i_abort        (accept),
    .i_offset       (round_offset),
    .i_qcyc         (round_qcyc),
    .i_qcode        (round_qcode),
    .i_up           (up_raw),
    .i_up_stuck     (up_raw_stuck),
    .i_echo         (echo_symbol),
    .i_echo_stuck   (echo_raw_stuck),
    .o_active       (round_busy),
    .o_end          (round_end),
    .o_end_error    (round_end_error),
    .o_err_up       (err_up),
    .o_err_dn       (err_dn),
    .o_echo_stuck   (echo_stuck),
    .o_launch       (round_launch),
    .o_clear        (sums_clear),
    .o_up_valid     (up_valid),
    .o_up_sample    (up_sample),
    .o_dn_valid     (dn_valid),
    .o_dn_sample    (dn_sample),
    .o_commit_up    (commit_up),
    .o_commit_dn    (commit_dn)
  );

  fw_csync_est u_est (
    .i_clk        (round_clk),
    .i_rst_n      (i_rst_n),
    .i_clear      (sums_clear),
    .i_up_valid   (up_valid),
    .i_up_sample  (up_sample),
    .i_dn_valid   (dn_valid),
    .i_dn_sample  (dn_sample),
    .i_commit_up  (commit_up),
    .i_commit_dn  (commit_dn),
    .o_phi        (phi),
    .o_delay      (delay),
    .o_phi_valid  (phi_valid),
    .o_delay_valid(delay_valid)
  );

  // ==========================================================================
  // Launch stage (never gated)
  // ==========================================================================

  launch_t forward;
  logic    round_fire;

  always_comb begin
    forward = fs_forward.valid ? fs_forward : round_forward;
  end

  fw_csync_launch u_launch (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_now         (now_r),
    .i_forward     (forward),
    .i_round       (round_launch),
    .i_round_cancel(accept),
    .o_dn_level    (o_dn_level),
    .o_dn_code     (o_dn_code),
    .o_round_fire  (round_fire),
    .o_forward_busy(forward_busy)
  );

  // ==========================================================================
  // Events and status
  // ==========================================================================

  logic echo_error_early_r;
  logic echo_error_r;

  // The stuck echo error runs on the free-running clock, because its pulse
  // can come in the cycle after the round end, when the round clock may
  // already be stopped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      echo_error_early_r <= 1'b0;
      echo_error_r       <= 1'b0;
    end else begin
      echo_error_early_r <= echo_stuck;
      echo_error_r       <= echo_error_early_r;
    end
  end

  assign o_done         = round_end;
  assign o_error        = fs_error || ctrl_error || echo_error_r || round_end_error;
  assign o_round_active = start_pending || round_busy || round_end;

  always_comb begin
    o_status             = '0;
    o_status.phi_valid   = is_master || (is_slave && phi_valid);
    o_status.delay_valid = (is_master || is_slave) && !i_cfg.last && delay_valid;
    o_status.round_busy  = start_pending || round_busy;
    o_status.err_up      = err_up;
    o_status.err_dn      = err_dn;
    o_status.phi         = phi_used;
    o_status.delay       = delay;
  end

  assign o_error_count = ERROR_COUNT_W'(fs_error) + ERROR_COUNT_W'(ctrl_error)
      + ERROR_COUNT_W'(echo_error_r) + ERROR_COUNT_W'(round_end_error);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    is_slave |-> (int'(i_cfg.position) < MAX_DEV))
  else $error("fw_csync: slave position beyond MAX_DEV");

  a_no_round_launch_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    round_fire |-> !(i_frame_busy || o_fs_pending))
  else $error("fw_csync: probe or ROUND launched while a frame is pending or running");

  a_forward_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(fs_forward.valid && round_forward.valid))
  else $error("fw_csync: FS and ROUND forwarded in one cycle");

  a_error_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_error == (o_error_count != '0))
  else $error("fw_csync: error pulse and error count disagree");

  a_upstream_error_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fs_error && ctrl_error))
  else $error("fw_csync: FS reject and upstream error in one cycle");

  a_echo_in_round :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_up_echo_en |-> o_round_active)
  else $error("fw_csync: echo enabled outside a round");
`endif

endmodule
