// ============================================================================
// fw_rlc_learn_update.sv : window sums, node updates and ramp residual
// ============================================================================

module fw_rlc_learn_update
  import fw_rlc_pkg::*;
(
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  input  logic              [    RLC_GAIN_W-1:0] i_gain_shift,
  input  logic              [   RLC_LIMIT_W-1:0] i_node_limit,
  input  logic              [  RLC_SAMPLE_W-1:0] i_sample,
  input  logic                                   i_sample_used,
  input  logic                                   i_in_window,
  input  logic                                   i_close,
  input  logic              [    RLC_NODE_W-1:0] i_close_node,
  input  logic              [RLC_NODE_IDX_W-1:0] i_close_index,
  input  logic                                   i_end,
  input  logic              [ RLC_PROFILE_W-1:0] i_profile,
  output rlc_learn_write_t                       o_wr,
  output rlc_learn_events_t                      o_events,
  output logic                                   o_idle
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  localparam int LOW_W = RLC_SUM_W / 2;
  localparam int HIGH_W = RLC_SUM_W - LOW_W;
  localparam int EXT_W = HIGH_W - (RLC_SAMPLE_W - LOW_W);

  // A shifted sum beyond +-2^25 clamps whatever the node, so it is
  // saturated there and the difference needs only 27 bits
  localparam int SHIFT_W = RLC_NODE_W + 2;
  localparam int DIFF_W = RLC_NODE_W + 3;
  localparam int DIFF_LOW_W = DIFF_W / 2;

  // A close is seen three cycles after its window closes, and the node is
  // written seven cycles after
  localparam int WRITE_DELAY = RLC_UPDATE_LAT - 1 - 3;

  localparam logic [SHIFT_W-1:0] SHIFT_MAX = {1'b0, {(SHIFT_W - 1) {1'b1}}};
  localparam logic [SHIFT_W-1:0] SHIFT_MIN = {1'b1, {(SHIFT_W - 1) {1'b0}}};

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic                                      used;
  logic                                      restart;
  logic              [            LOW_W-1:0] add_low;
  logic              [           HIGH_W-1:0] sample_high;
  logic              [           HIGH_W-1:0] add_high;
  logic              [              LOW_W:0] low_sum;

  logic              [            LOW_W-1:0] acc_low_r;
  logic              [           HIGH_W-1:0] acc_high_r;
  logic                                      acc_carry_r;
  logic                                      acc_has_r;

  logic                                      u1_valid_r;
  logic                                      u1_close_r;
  logic              [        RLC_SUM_W-1:0] u1_sum_r;
  logic                                      u1_has_r;
  logic              [       RLC_NODE_W-1:0] u1_node_r;
  logic              [   RLC_NODE_IDX_W-1:0] u1_index_r;
  logic              [    RLC_PROFILE_W-1:0] u1_profile_r;
  logic                                      u1_last_r;

  logic              [        RLC_SUM_W-1:0] shifted;
  logic              [          RLC_SUM_W:0] sum_ext;
  logic                                      round_bit;
  logic                                      shift_fits;
  logic              [          SHIFT_W-1:0] shift_sat;

  logic                                      u2_valid_r;
  logic                                      u2_close_r;
  logic              [           DIFF_W-1:0] u2_invert_r;
  logic                                      u2_round_r;
  logic              [      RLC_COUNT_W-1:0] u2_mag_r;
  logic                                      u2_neg_r;
  logic                                      u2_big_r;
  logic                                      u2_has_r;
  logic              [       RLC_NODE_W-1:0] u2_node_r;
  logic              [   RLC_NODE_IDX_W-1:0] u2_index_r;
  logic              [    RLC_PROFILE_W-1:0] u2_profile_r;
  logic                                      u2_last_r;

  logic                                      sum_big;
  logic              [      RLC_COUNT_W-1:0] magnitude;
  logic              [           DIFF_W-1:0] diff_node;
  logic              [         DIFF_LOW_W:0] diff_low;
  logic              [DIFF_W-DIFF_LOW_W-1:0] diff_up;
  logic              [DIFF_W-DIFF_LOW_W-1:0] diff_up_carry;
  logic              [           DIFF_W-1:0] diff;

  logic                                      u3_valid_r;
  logic                                      u3_close_r;
  logic              [           DIFF_W-1:0] u3_diff_r;
  logic              [      RLC_COUNT_W-1:0] u3_mag_r;
  logic                                      u3_has_r;
  logic              [   RLC_NODE_IDX_W-1:0] u3_index_r;
  logic              [    RLC_PROFILE_W-1:0] u3_profile_r;
  logic                                      u3_last_r;

  logic              [           DIFF_W-1:0] limit;
  logic                                      above;
  logic                                      below;
  logic              [       RLC_NODE_W-1:0] clamped;

  rlc_learn_write_t                          wr_r;
  logic                                      u4_valid_r;
  logic                                      u4_node_sat_r;
  logic                                      u4_missing_r;
  logic                                      u4_last_r;
  logic              [    RLC_PROFILE_W-1:0] u4_profile_r;
  logic              [      RLC_COUNT_W-1:0] resid_max_r;
  logic                                      resid_any_r;

  rlc_learn_events_t                         events_r;

  // ==========================================================================
  // Window sum
  // ==========================================================================

  // The 40-bit sum takes a sample every cycle, so its upper half adds the
  // carry of the lower half one cycle late. A close folds the last carry in.
  assign used        = i_sample_used && i_in_window;
  assign restart     = i_close || !i_in_window;
  assign sample_high = {{EXT_W{i_sample[RLC_SAMPLE_W-1]}}, i_sample[RLC_SAMPLE_W-1:LOW_W]};
  assign add_low     = used ? i_sample[LOW_W-1:0] : '0;
  assign add_high    = used ? sample_high : '0;
  assign low_sum     = {1'b0, (restart ? '0 : acc_low_r)} + {1'b0, add_low};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_low_r   <= '0;
      acc_high_r  <= '0;
      acc_carry_r <= 1'b0;
      acc_has_r   <= 1'b0;
    end else begin
      acc_low_r   <= low_sum[LOW_W-1:0];
      acc_carry_r <= low_sum[LOW_W];
      if (restart) begin
        acc_high_r <= add_high;
        acc_has_r  <= used;
      end else begin
        acc_high_r <= acc_high_r + add_high + HIGH_W'(acc_carry_r);
        acc_has_r  <= acc_has_r || used;
      end
    end
  end

  // ==========================================================================
  // Closing sum
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u1_valid_r   <= 1'b0;
      u1_close_r   <= 1'b0;
      u1_sum_r     <= '0;
      u1_has_r     <= 1'b0;
      u1_node_r    <= '0;
      u1_index_r   <= '0;
      u1_profile_r <= '0;
      u1_last_r    <= 1'b0;
    end else begin
      u1_valid_r <= i_close || i_end;
      u1_close_r <= i_close;
      if (i_close || i_end) begin
        u1_sum_r     <= {acc_high_r + HIGH_W'(acc_carry_r), acc_low_r};
        u1_has_r     <= acc_has_r;
        u1_node_r    <= i_close_node;
        u1_index_r   <= i_close_index;
        u1_profile_r <= i_profile;
        u1_last_r    <= i_end;
      end
    end
  end

  // ==========================================================================
  // Gain shift
  // ==========================================================================

  // The rounding bit is bit GAIN_SHIFT - 1 of the sum, which gives
  // (S + 2^(GAIN_SHIFT-1)) >>> GAIN_SHIFT as the shift plus that bit
  assign shifted = $signed(u1_sum_r) >>> i_gain_shift;
  assign sum_ext = {u1_sum_r, 1'b0};
  assign round_bit = sum_ext[{1'b0, i_gain_shift}];
  assign shift_fits = (&shifted[RLC_SUM_W-1:SHIFT_W-1]) || !(|shifted[RLC_SUM_W-1:SHIFT_W-1]);
  assign shift_sat = shift_fits ? shifted[SHIFT_W-1:0] :
                     (shifted[RLC_SUM_W-1] ? SHIFT_MIN : SHIFT_MAX);

  // |S| saturates at 2^32 - 1, which a negative sum reaches from -2^32 down
  assign sum_big = u1_sum_r[RLC_SUM_W-1] ?
                   (!(&u1_sum_r[RLC_SUM_W-1:RLC_COUNT_W]) || !(|u1_sum_r[RLC_COUNT_W-1:0])) :
                   (|u1_sum_r[RLC_SUM_W-1:RLC_COUNT_W]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u2_valid_r   <= 1'b0;
      u2_close_r   <= 1'b0;
      u2_invert_r  <= '0;
      u2_round_r   <= 1'b0;
      u2_mag_r     <= '0;
      u2_neg_r     <= 1'b0;
      u2_big_r     <= 1'b0;
      u2_has_r     <= 1'b0;
      u2_node_r    <= '0;
      u2_index_r   <= '0;
      u2_profile_r <= '0;
      u2_last_r    <= 1'b0;
    end else begin
      u2_valid_r <= u1_valid_r;
      u2_close_r <= u1_valid_r && u1_close_r;
      if (u1_valid_r) begin
        u2_invert_r <= ~DIFF_W'($signed(shift_sat));
        u2_round_r <= round_bit;
        u2_mag_r <= u1_sum_r[RLC_SUM_W-1] ? ~u1_sum_r[RLC_COUNT_W-1:0] : u1_sum_r[RLC_COUNT_W-1:0];
        u2_neg_r <= u1_sum_r[RLC_SUM_W-1];
        u2_big_r <= sum_big;
        u2_has_r <= u1_has_r;
        u2_node_r <= u1_node_r;
        u2_index_r <= u1_index_r;
        u2_profile_r <= u1_profile_r;
        u2_last_r <= u1_last_r;
      end
    end
  end

  // ==========================================================================
  // Difference and magnitude
  // ==========================================================================

  assign magnitude = u2_mag_r + RLC_COUNT_W'(u2_neg_r);

  // p_k - shift - round is p_k + ~shift + !round. The halves are added apart
  // and the upper one is formed for both carries.
  assign diff_node = DIFF_W'($signed(u2_node_r));
  assign diff_low = {1'b0, diff_node[DIFF_LOW_W-1:0]} + {1'b0, u2_invert_r[DIFF_LOW_W-1:0]} +
                    (DIFF_LOW_W + 1)'(!u2_round_r);
  assign diff_up = diff_node[DIFF_W-1:DIFF_LOW_W] + u2_invert_r[DIFF_W-1:DIFF_LOW_W];
  assign diff_up_carry = diff_node[DIFF_W-1:DIFF_LOW_W] + u2_invert_r[DIFF_W-1:DIFF_LOW_W] +
                         (DIFF_W - DIFF_LOW_W)'(1);
  assign diff = {(diff_low[DIFF_LOW_W] ? diff_up_carry : diff_up), diff_low[DIFF_LOW_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u3_valid_r   <= 1'b0;
      u3_close_r   <= 1'b0;
      u3_diff_r    <= '0;
      u3_mag_r     <= '0;
      u3_has_r     <= 1'b0;
      u3_index_r   <= '0;
      u3_profile_r <= '0;
      u3_last_r    <= 1'b0;
    end else begin
      u3_valid_r <= u2_valid_r;
      u3_close_r <= u2_valid_r && u2_close_r;
      if (u2_valid_r) begin
        u3_diff_r    <= diff;
        u3_mag_r     <= u2_big_r ? '1 : magnitude;
        u3_has_r     <= u2_has_r;
        u3_index_r   <= u2_index_r;
        u3_profile_r <= u2_profile_r;
        u3_last_r    <= u2_last_r;
      end
    end
  end

  // ==========================================================================
  // Clamp and node write
  // ==========================================================================

  assign limit = DIFF_W'(i_node_limit);
  assign above = $signed(u3_diff_r) > $signed(limit);
  assign below = $signed(u3_diff_r) < -$signed(limit);

  always_comb begin
    clamped = u3_diff_r[RLC_NODE_W-1:0];
    if (above) begin
      clamped = limit[RLC_NODE_W-1:0];
    end else if (below) begin
      clamped = -limit[RLC_NODE_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r          <= '0;
      u4_valid_r    <= 1'b0;
      u4_node_sat_r <= 1'b0;
      u4_missing_r  <= 1'b0;
      u4_last_r     <= 1'b0;
      u4_profile_r  <= '0;
    end else begin
      wr_r.valid    <= u3_close_r && u3_has_r;
      wr_r.addr     <= rlc_node_addr(u3_profile_r, u3_index_r);
      wr_r.data     <= clamped;
      u4_valid_r    <= u3_valid_r;
      u4_node_sat_r <= u3_close_r && u3_has_r && (above || below);
      u4_missing_r  <= u3_close_r && !u3_has_r;
      u4_last_r     <= u3_valid_r && u3_last_r;
      u4_profile_r  <= u3_profile_r;
    end
  end

  assign o_wr = wr_r;

  // ==========================================================================
  // Residual
  // ==========================================================================

  // Window 0 starts the maximum of each ramp
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resid_max_r <= '0;
      resid_any_r <= 1'b0;
    end else if (u3_close_r) begin
      if (u3_index_r == '0) begin
        resid_max_r <= u3_has_r ? u3_mag_r : '0;
        resid_any_r <= u3_has_r;
      end else if (u3_has_r) begin
        if (u3_mag_r > resid_max_r) begin
          resid_max_r <= u3_mag_r;
        end
        resid_any_r <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
    end else begin
      events_r.node_sat      <= u4_node_sat_r;
      events_r.missing       <= u4_missing_r;
      events_r.retired       <= u4_last_r;
      events_r.resid_valid   <= u4_last_r && resid_any_r;
      events_r.residual      <= u4_last_r ? resid_max_r : '0;
      events_r.resid_profile <= u4_last_r ? u4_profile_r : '0;
    end
  end

  assign o_events = events_r;
  assign o_idle = !(u1_valid_r || u2_valid_r || u3_valid_r || u4_valid_r || wr_r.valid ||
                    (|events_r));

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_mark_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_close || i_end) |=> !(i_close || i_end) [*RLC_TICK_CYCLES-1])
  else $error("fw_rlc_learn_update: windows closing closer than four cycles");

  // acc_has_r of WRITE_DELAY cycles before
  logic [WRITE_DELAY-1:0] has_delay_q;

  always_ff @(posedge i_clk) begin
    has_delay_q <= {has_delay_q[WRITE_DELAY-2:0], acc_has_r};
  end

  a_write_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_close ##1 i_rst_n [*WRITE_DELAY-1] |=>
      (o_wr.valid == has_delay_q[WRITE_DELAY-1]))
  else $error("fw_rlc_learn_update: node write off its cycle");

  logic below_limit;
  logic above_negative_limit;
  assign below_limit          = ($signed(o_wr.data) <= $signed({1'b0, i_node_limit}));
  assign above_negative_limit = ($signed(o_wr.data) >= -$signed({1'b0, i_node_limit}));

  a_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr.valid |-> below_limit && above_negative_limit)
  else $error("fw_rlc_learn_update: node write outside the node limit");
`endif

endmodule
