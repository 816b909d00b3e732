// ============================================================================
// fw_csync_fs.sv : frame-start acceptance, timing and forwarding
// ============================================================================

module fw_csync_fs
  import fw_pkg::*;
  import fw_csync_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  logic        [CYCLE_W-1:0] i_now,
  input  csync_cfg_t                i_cfg,
  input  csync_cfg_t                i_cfg_next,
  input  logic                      i_start_req,
  input  logic                      i_frame_busy,
  input  logic                      i_flush,
  input  symbol_t                   i_symbol,
  input  logic        [  PHI_W-1:0] i_phi,
  input  logic signed [ QCYC_W-1:0] i_master_qcyc,
  input  logic        [ CODE_W-1:0] i_master_qcode,
  input  logic signed [ QCYC_W-1:0] i_slave_qcyc,
  input  logic        [ CODE_W-1:0] i_slave_qcode,
  output logic                      o_accept,
  output logic                      o_guard,
  output logic                      o_fs_notice,
  output logic        [   FT_W-1:0] o_fs_lead,
  output logic                      o_fs_pending,
  output logic                      o_fs_accepted,
  output logic                      o_fs_strobe,
  output logic        [ CODE_W-1:0] o_fs_code,
  output logic                      o_overrun,
  output logic                      o_error,
  output launch_t                   o_forward,
  output logic                      o_forward_pending
);

  localparam int MASTER_FORWARD = FS_GUARD + HOP_CYCLES - LAUNCH_LEAD;
  localparam int SLAVE_FORWARD = HOP_CYCLES - LAUNCH_LEAD;
  localparam int HOP_SHIFT = $clog2(HOP_CYCLES);
  localparam int PHI_SUM_W = PHI_W + 1;
  localparam int ROUNDED_W = CODE_W + 1;

  // ==========================================================================
  // Roles
  // ==========================================================================

  // Acceptance takes the role of the next active copy, because a request
  // accepted in a swap cycle plays the new configuration
  logic next_slave;
  logic is_slave;

  assign next_slave = (i_cfg_next.role == ROLE_SLAVE);
  assign is_slave   = (i_cfg.role == ROLE_SLAVE);

  // ==========================================================================
  // Acceptance
  // ==========================================================================

  logic notice_r;
  logic armed_r;
  logic local_r;
  logic snap_valid_r;
  logic frame_held;
  logic accept_open;
  logic accept_local;
  logic fs_symbol;
  logic accept_fs;
  logic reject_fs;

  // The flush cycle cancels every frame that holds the guard, so a request
  // in that cycle starts a new frame.
  assign frame_held   = notice_r || armed_r || snap_valid_r || i_frame_busy;
  assign accept_open  = !frame_held || i_flush;
  assign accept_local = i_start_req && !next_slave && accept_open;
  assign fs_symbol    = i_symbol.valid && (i_symbol.kind == SYM_FS) && next_slave;
  assign accept_fs    = fs_symbol && accept_open;
  assign reject_fs    = fs_symbol && !accept_open;
  assign o_accept     = accept_local || accept_fs;
  assign o_guard      = frame_held;

  // ==========================================================================
  // Snap to the master grid
  // ==========================================================================

  // The start instant 512(g + FS_LATENCY - 32k) + PHI is rounded to 1/64
  // cycle, with a PHI half-way between two codes going to the even one. A
  // fraction that rounds to 64/64 (PHI from 508) moves the strobe one cycle
  // later with code 0. That carry and the strobe flop's cycle of lead are
  // folded into the snap, so the cycle after acceptance adds only the
  // settings.
  localparam int PHI_CARRY = 508;
  localparam int SNAP_HALF = 256;

  logic [ROUNDED_W-1:0] phi_half_up;
  logic                 phi_tie;
  logic [ROUNDED_W-1:0] rounded_phi;
  logic                 phi_carry;
  logic [  LTIME_W-1:0] snap_bias;
  logic [  LTIME_W-1:0] lead_bias;
  logic [  LTIME_W-1:0] snapped;
  logic [  LTIME_W-1:0] start_snapped;
  logic [  LTIME_W-1:0] lead_snapped;
  logic [  CYCLE_W-1:0] grid_r;
  logic [  CYCLE_W-1:0] start_base_r;
  logic [  CYCLE_W-1:0] lead_base_r;
  logic [   CODE_W-1:0] start_code_r;

  assign phi_half_up   = ROUNDED_W'((PHI_SUM_W'(i_phi) + PHI_SUM_W'(4)) >> TAP_SHIFT);
  assign phi_tie       = (i_phi[TAP_SHIFT-1:0] == TAP_SHIFT'(4));
  assign rounded_phi   = {phi_half_up[ROUNDED_W-1:1], phi_half_up[0] && !phi_tie};
  assign phi_carry     = (i_phi >= PHI_W'(PHI_CARRY));

  // Start base g + carry - 1, lead base the same less the cycle after
  // acceptance
  assign snap_bias     = phi_carry ? LTIME_W'(SNAP_HALF) : LTIME_W'(SNAP_HALF - 512);
  assign lead_bias     = phi_carry ? LTIME_W'(SNAP_HALF - 512) : LTIME_W'(SNAP_HALF - 1024);
  assign snapped       = i_symbol.rise - LTIME_W'(i_phi) + LTIME_W'(SNAP_HALF);
  assign start_snapped = i_symbol.rise - LTIME_W'(i_phi) + snap_bias;
  assign lead_snapped  = i_symbol.rise - LTIME_W'(i_phi) - {i_now, FRAC_W'(0)} + lead_bias;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_valid_r <= 1'b0;
    end else begin
      snap_valid_r <= accept_fs;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept_fs) begin
      grid_r       <= snapped[LTIME_W-1:FRAC_W];
      start_base_r <= start_snapped[LTIME_W-1:FRAC_W];
      lead_base_r  <= lead_snapped[LTIME_W-1:FRAC_W];
      start_code_r <= rounded_phi[CODE_W-1:0];
    end
  end

  // ==========================================================================
  // Notice, lead and strobe
  // ==========================================================================

  // The slave's settings are read in the cycle after acceptance, from the
  // active copy, which a swap in the acceptance cycle has already replaced.
  // The master's target is formed in the cycle after acceptance too, and the
  // strobe compare skips that cycle.
  logic [CYCLE_W-1:0] start_offset;
  logic [CYCLE_W-1:0] slave_target;
  logic [CYCLE_W-1:0] slave_lead;
  logic [   FT_W-1:0] local_lead;
  logic [   FT_W-1:0] lead_r;
  logic [CYCLE_W-1:0] target_r;
  logic [ CODE_W-1:0] code_next_r;
  logic               fire;
  logic               strobe_r;
  logic [ CODE_W-1:0] code_r;

  assign start_offset = CYCLE_W'(i_cfg.fs_latency) - (CYCLE_W'(i_cfg.position) << HOP_SHIFT);
  assign slave_target = start_base_r + start_offset;
  assign slave_lead   = lead_base_r + start_offset;

  // The one add behind the swap multiplexer, a constant on 16 bits, because
  // the notice of the next cycle must carry the new FS_LATENCY
  assign local_lead   = FT_W'(FS_GUARD - 1) + FT_W'(i_cfg_next.fs_latency);
  assign fire         = armed_r && !local_r && (i_now == target_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      notice_r    <= 1'b0;
      armed_r     <= 1'b0;
      local_r     <= 1'b0;
      lead_r      <= '0;
      target_r    <= '0;
      code_next_r <= '0;
      strobe_r    <= 1'b0;
      code_r      <= '0;
    end else begin
      notice_r <= accept_local || (snap_valid_r && !i_flush);
      local_r  <= accept_local;
      strobe_r <= fire && !i_flush;

      // A local request in the flush cycle comes after the abort, so it is
      // kept, while a slave FS accepted in the command cycle is cancelled
      if (accept_local) begin
        armed_r     <= 1'b1;
        lead_r      <= local_lead;
        code_next_r <= '0;
      end else if (i_flush) begin
        armed_r <= 1'b0;
      end else if (snap_valid_r) begin
        armed_r     <= 1'b1;
        lead_r      <= FT_W'(slave_lead);
        target_r    <= slave_target;
        code_next_r <= start_code_r;
      end else if (fire) begin
        armed_r <= 1'b0;
      end

      if (local_r) begin
        target_r <= i_now + CYCLE_W'(lead_r) - 1'b1;
      end

      if (fire && !i_flush) begin
        code_r <= code_next_r;
      end
    end
  end

  assign o_fs_notice   = notice_r;
  assign o_fs_lead     = lead_r;
  assign o_fs_pending  = notice_r;
  assign o_fs_accepted = snap_valid_r;
  assign o_fs_strobe   = strobe_r;
  assign o_fs_code     = code_r;

  // ==========================================================================
  // Overrun and error
  // ==========================================================================

  logic reject_r;
  logic overrun_r;
  logic error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reject_r  <= 1'b0;
      overrun_r <= 1'b0;
      error_r   <= 1'b0;
    end else begin
      reject_r  <= reject_fs;
      overrun_r <= (i_start_req && !next_slave && !accept_local) || reject_r;
      error_r   <= reject_r;
    end
  end

  assign o_overrun = overrun_r;
  assign o_error   = error_r;

  // ==========================================================================
  // FS forwarding
  // ==========================================================================

  // Both launches are formed in the cycle after acceptance, from the active
  // copy of the frame and from offsets that already follow the estimates
  // committed in the acceptance cycle.
  logic               forward_valid_r;
  logic [CYCLE_W-1:0] forward_target_r;
  logic [ CODE_W-1:0] forward_code_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forward_valid_r <= 1'b0;
    end else begin
      forward_valid_r <= !i_cfg.last && ((local_r && (i_cfg.role == ROLE_MASTER)) || snap_valid_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (local_r) begin
      forward_target_r <= i_now + CYCLE_W'(MASTER_FORWARD - 1) + cycle_offset(i_master_qcyc);
      forward_code_r   <= i_master_qcode;
    end else begin
      forward_target_r <= grid_r + CYCLE_W'(SLAVE_FORWARD) + cycle_offset(i_slave_qcyc);
      forward_code_r   <= i_slave_qcode;
    end
  end

  assign o_forward.valid   = forward_valid_r;
  assign o_forward.target  = forward_target_r;
  assign o_forward.code    = forward_code_r;
  assign o_forward.width   = LAUNCH_WIDTH_W'(WIDTH_FS);
  assign o_forward_pending = local_r || snap_valid_r || forward_valid_r;

  logic unused_bits;

  assign unused_bits = ^{
    i_symbol.width,
    snapped[FRAC_W-1:0],
    start_snapped[FRAC_W-1:0],
    lead_snapped[FRAC_W-1:0],
    rounded_phi[ROUNDED_W-1],
    i_cfg.auto_round,
    i_cfg.rounds,
    i_cfg_next.position,
    i_cfg_next.last,
    i_cfg_next.auto_round,
    i_cfg_next.rounds
  };

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Last-cycle values, with the cycle after reset left out
  logic              run_q;
  logic              armed_q;
  logic              flush_q;
  logic [CODE_W-1:0] code_q;
  logic              code_moved;

  always_ff @(posedge i_clk) begin
    run_q   <= i_rst_n;
    armed_q <= armed_r;
    flush_q <= i_flush;
    code_q  <= code_r;
  end

  assign code_moved = run_q && (code_r != code_q);

  a_one_strobe_per_notice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (notice_r && run_q) |-> !armed_q || flush_q)
  else $error("fw_csync_fs: notice while a strobe is pending");

  a_strobe_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (strobe_r && run_q) |-> armed_q)
  else $error("fw_csync_fs: strobe without a notice");

  a_code_with_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) code_moved |-> strobe_r)
  else $error("fw_csync_fs: code changed without a strobe");

  a_phi_carry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phi_carry == rounded_phi[ROUNDED_W-1])
  else $error("fw_csync_fs: start carry differs from the rounded PHI");

  a_code_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rounded_phi <= ROUNDED_W'(64))
  else $error("fw_csync_fs: start code out of range");

  a_lead_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    notice_r |-> (lead_r != '0) && (lead_r < FT_W'(1 << (CYCLE_W - 1))))
  else $error("fw_csync_fs: frame start not ahead of the notice");

  a_master_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (strobe_r && !is_slave) |-> (code_r == '0))
  else $error("fw_csync_fs: nonzero code on a single device or master");

  a_slave_no_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) next_slave |-> !accept_local)
  else $error("fw_csync_fs: local request accepted on a slave");
`endif

endmodule
