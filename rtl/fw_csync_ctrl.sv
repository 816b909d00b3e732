// ============================================================================
// fw_csync_ctrl.sv : round start, ROUND forwarding and echo enable
// ============================================================================

module fw_csync_ctrl
  import fw_pkg::*;
  import fw_csync_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  logic        [CYCLE_W-1:0] i_now,
  input  csync_cfg_t                i_cfg,
  input  logic                      i_cmd_round,
  input  logic                      i_frame_end,
  input  logic                      i_guard,
  input  logic                      i_accept,
  input  logic                      i_launch_busy,
  input  symbol_t                   i_symbol,
  input  logic                      i_stuck,
  input  logic        [  PHI_W-1:0] i_phi,
  input  logic signed [ QCYC_W-1:0] i_qcyc,
  input  logic        [ CODE_W-1:0] i_qcode,
  input  logic                      i_active,
  input  logic                      i_end,
  output logic                      o_start_pending,
  output logic        [CYCLE_W-1:0] o_start_grid,
  output logic        [CYCLE_W-1:0] o_start_base,
  output csync_cfg_t                o_round_cfg,
  output logic                      o_echo_en,
  output logic                      o_error,
  output launch_t                   o_forward
);

  localparam int ROUND_FORWARD = HOP_CYCLES - LAUNCH_LEAD;

  logic is_slave;
  logic is_master;
  logic busy;

  assign is_slave  = (i_cfg.role == ROLE_SLAVE);
  assign is_master = (i_cfg.role == ROLE_MASTER);
  assign busy      = o_start_pending || i_active;

  // ==========================================================================
  // Master round requests
  // ==========================================================================

  logic hold_r;
  logic can_round;
  logic request;
  logic wanted;
  logic start_free;
  logic start_master;

  assign can_round    = is_master && (i_cfg.rounds != '0);
  assign request      = can_round && (i_cmd_round || (i_frame_end && i_cfg.auto_round));
  assign wanted       = hold_r || request;

  // A request also waits for an FS launch that an abort has left scheduled,
  // until that pulse has left the down wire, so the ROUND never meets it
  assign start_free   = !i_guard && !i_accept && !busy && !i_launch_busy;

  // A swap can land while the request is held, so ROLE and ROUNDS are checked
  // again in the start cycle. A held request that fails there is dropped.
  assign start_master = wanted && can_round && start_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
    end else begin
      hold_r <= wanted && !start_free && !i_accept;
    end
  end

  // ==========================================================================
  // Slave ROUND symbols
  // ==========================================================================

  logic               round_symbol;
  logic               bad_symbol;
  logic               start_slave;
  logic               reject_slave;
  logic [LTIME_W-1:0] snapped;

  assign round_symbol = i_symbol.valid && is_slave && (i_symbol.kind == SYM_ROUND) && !busy;
  assign bad_symbol   = i_symbol.valid && is_slave && (i_symbol.kind == SYM_BAD) && !busy;
  assign start_slave  = round_symbol && !i_guard && !i_accept;
  assign reject_slave = round_symbol && i_guard;
  assign snapped      = i_symbol.rise - LTIME_W'(i_phi) + LTIME_W'(256);

  // ==========================================================================
  // Start hand-over to the round logic
  // ==========================================================================

  // The request stays pending until the gated round logic reports active,
  // so a ROUND that wakes a slave from deep idle is not lost while its round
  // clock starts.
  logic                     pending_r;
  logic       [CYCLE_W-1:0] grid_r;
  logic       [CYCLE_W-1:0] base_r;
  logic                     slave_started_r;
  logic                     echo_r;
  csync_cfg_t               round_cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r       <= 1'b0;
      slave_started_r <= 1'b0;
      echo_r          <= 1'b0;
      round_cfg_r     <= '0;
    end else begin
      slave_started_r <= start_slave;

      // The rounds of a start keep the settings of the active copy in the
      // start cycle, whatever a later swap brings
      if (start_master || start_slave) begin
        round_cfg_r <= i_cfg;
      end

      if (i_accept) begin
        pending_r <= 1'b0;
      end else if (start_master || start_slave) begin
        pending_r <= 1'b1;
      end else if (i_active) begin
        pending_r <= 1'b0;
      end

      if (i_accept || i_end) begin
        echo_r <= 1'b0;
      end else if (start_slave) begin
        echo_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_master) begin
      grid_r <= i_now + CYCLE_W'(FS_GUARD);
    end else if (start_slave) begin
      grid_r <= snapped[LTIME_W-1:FRAC_W];
      base_r <= i_symbol.rise[LTIME_W-1:FRAC_W];
    end
  end

  assign o_start_pending = pending_r;
  assign o_start_grid    = grid_r;
  assign o_start_base    = base_r;
  assign o_round_cfg     = round_cfg_r;
  assign o_echo_en       = echo_r;

  // ==========================================================================
  // ROUND forwarding
  // ==========================================================================

  logic               forward_valid_r;
  logic [CYCLE_W-1:0] forward_target_r;
  logic [ CODE_W-1:0] forward_code_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forward_valid_r <= 1'b0;
    end else begin
      forward_valid_r <= slave_started_r && !round_cfg_r.last && !i_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    forward_target_r <= grid_r + CYCLE_W'(ROUND_FORWARD) + cycle_offset(i_qcyc);
    forward_code_r   <= i_qcode;
  end

  assign o_forward.valid  = forward_valid_r;
  assign o_forward.target = forward_target_r;
  assign o_forward.code   = forward_code_r;
  assign o_forward.width  = LAUNCH_WIDTH_W'(WIDTH_ROUND);

  logic unused_bits;

  assign unused_bits = ^{i_symbol.width, snapped[FRAC_W-1:0]};

  // ==========================================================================
  // Upstream errors
  // ==========================================================================

  logic error_early_r;
  logic error_r;

  // A stuck wire is reported in a round too, where it also fails the round
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_early_r <= 1'b0;
      error_r       <= 1'b0;
    end else begin
      error_early_r <= reject_slave || bad_symbol || (i_stuck && is_slave);
      error_r       <= error_early_r;
    end
  end

  assign o_error = error_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (start_master || start_slave) |-> !i_active)
  else $error("fw_csync_ctrl: round start while a round runs");

  a_start_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(start_master && start_slave))
  else $error("fw_csync_ctrl: master and slave start in one cycle");

  a_no_start_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (start_master || start_slave) |-> !i_guard)
  else $error("fw_csync_ctrl: round start while a frame is pending or running");

  a_hold_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wanted && start_free) |=> !hold_r)
  else $error("fw_csync_ctrl: round request held past its start cycle");

  a_echo_slave :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    echo_r |-> (round_cfg_r.role == ROLE_SLAVE))
  else $error("fw_csync_ctrl: echo enabled on a device that is not a slave");
`endif

endmodule
