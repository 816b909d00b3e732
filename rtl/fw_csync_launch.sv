// ============================================================================
// fw_csync_launch.sv : down-wire launch stage
// ============================================================================

module fw_csync_launch
  import fw_pkg::*;
  import fw_csync_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic    [CYCLE_W-1:0] i_now,
  input  launch_t               i_forward,
  input  launch_t               i_round,
  input  logic                  i_round_cancel,
  output logic                  o_dn_level,
  output logic    [ CODE_W-1:0] o_dn_code,
  output logic                  o_round_fire,
  output logic                  o_forward_busy
);

  // ==========================================================================
  // Armed requests
  // ==========================================================================

  logic                      forward_armed_r;
  logic [       CYCLE_W-1:0] forward_target_r;
  logic [        CODE_W-1:0] forward_code_r;
  logic [LAUNCH_WIDTH_W-1:0] forward_width_r;
  logic                      round_armed_r;
  logic [       CYCLE_W-1:0] round_target_r;
  logic [        CODE_W-1:0] round_code_r;
  logic [LAUNCH_WIDTH_W-1:0] round_width_r;
  logic                      fire_forward;
  logic                      fire_round;

  assign fire_forward = forward_armed_r && (i_now == forward_target_r);
  assign fire_round   = round_armed_r && (i_now == round_target_r) && !i_round_cancel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forward_armed_r <= 1'b0;
    end else if (i_forward.valid) begin
      forward_armed_r <= 1'b1;
    end else if (fire_forward) begin
      forward_armed_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_armed_r <= 1'b0;
    end else if (i_round_cancel) begin
      round_armed_r <= 1'b0;
    end else if (i_round.valid) begin
      round_armed_r <= 1'b1;
    end else if (fire_round) begin
      round_armed_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_forward.valid) begin
      forward_target_r <= i_forward.target;
      forward_code_r   <= i_forward.code;
      forward_width_r  <= i_forward.width;
    end
    if (i_round.valid) begin
      round_target_r <= i_round.target;
      round_code_r   <= i_round.code;
      round_width_r  <= i_round.width;
    end
  end

  // ==========================================================================
  // Pulse generation
  // ==========================================================================

  logic                      level_r;
  logic                      forward_pulse_r;
  logic [        CODE_W-1:0] code_r;
  logic [LAUNCH_WIDTH_W-1:0] remain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r         <= 1'b0;
      forward_pulse_r <= 1'b0;
      code_r          <= '0;
      remain_r        <= '0;
    end else if (fire_forward) begin
      level_r         <= 1'b1;
      forward_pulse_r <= 1'b1;
      code_r          <= forward_code_r;
      remain_r        <= forward_width_r - 1'b1;
    end else if (fire_round) begin
      level_r         <= 1'b1;
      forward_pulse_r <= 1'b0;
      code_r          <= round_code_r;
      remain_r        <= round_width_r - 1'b1;
    end else if (level_r) begin
      if (remain_r == '0) begin
        level_r <= 1'b0;
      end else begin
        remain_r <= remain_r - 1'b1;
      end
    end
  end

  assign o_dn_level     = level_r;
  assign o_dn_code      = code_r;
  assign o_round_fire   = fire_round;

  // Busy from the request until the forwarded pulse has left the wire
  assign o_forward_busy = forward_armed_r || (level_r && forward_pulse_r);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fire_forward && fire_round))
  else $error("fw_csync_launch: two launches in one cycle");

  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fire_forward || fire_round) |-> !level_r)
  else $error("fw_csync_launch: launch while a pulse is on the wire");

  a_forward_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_forward.valid |-> ((i_forward.target - i_now) != '0)
                        && !(i_forward.target - i_now >= CYCLE_W'(1 << (CYCLE_W - 1))))
  else $error("fw_csync_launch: forward launch requested too late");

  a_round_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_round.valid |-> ((i_round.target - i_now) != '0)
                      && !(i_round.target - i_now >= CYCLE_W'(1 << (CYCLE_W - 1))))
  else $error("fw_csync_launch: round launch requested too late");

  // An FS of a frame accepted after an abort replaces the FS of the aborted
  // frame, and nothing else is ever replaced
  a_forward_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_forward.valid && forward_armed_r)
    |-> (i_forward.width == LAUNCH_WIDTH_W'(WIDTH_FS))
        && (forward_width_r == LAUNCH_WIDTH_W'(WIDTH_FS)))
  else $error("fw_csync_launch: forward request overwrites an armed launch");

  a_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_forward.valid |-> (i_forward.width != '0)) and (i_round.valid |-> (i_round.width != '0)))
  else $error("fw_csync_launch: zero launch width");
`endif

endmodule
