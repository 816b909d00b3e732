// ============================================================================
// fw_rlc_play.sv : calibration playback, node reads and FCW correction
// ============================================================================

module fw_rlc_play
  import fw_rlc_pkg::*;
#(
  parameter int NUM_PROFILES = 16
) (
  input  logic                                      i_clk,
  input  logic                                      i_rst_n,
  input  logic               [       RLC_FCW_W-1:0] i_fcw,
  input  logic                                      i_fcw_valid,
  input  logic                                      i_fcw_start,
  input  logic                                      i_fcw_ramp,
  input  logic               [   RLC_PROFILE_W-1:0] i_fcw_profile,
  output logic               [       RLC_FCW_W-1:0] o_fcw,
  output logic                                      o_fcw_valid,
  input  rlc_shadow_t                               i_shadow,
  input  logic                                      i_clear_busy,
  output rlc_mode_e                                 o_active_mode,
  output logic                                      o_rd_valid,
  output logic               [RLC_TABLE_ADDR_W-1:0] o_rd_addr,
  input  logic               [      RLC_NODE_W-1:0] i_rd_data,
  output rlc_play_to_learn_t                        o_to_learn,
  input  rlc_learn_to_play_t                        i_from_learn,
  output rlc_play_events_t                          o_events
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  localparam int SEG_W = RLC_SHIFT_MAX;
  localparam int FRAC_W = RLC_SHIFT_MAX;
  localparam int SEG_IDX_W = RLC_NODE_IDX_W + 1;
  localparam int INTERP_W = RLC_NODE_W + 2;
  localparam int HIGH_W = RLC_FCW_W - RLC_NODE_W;
  localparam int HALF_W = RLC_NODE_W / 2;
  localparam int GAP_W = $clog2(RLC_TICK_CYCLES + 1);
  localparam int EVENT_LAT = RLC_OUT_LAT + 1;
  localparam int MASK_W = RLC_MAX_PROFILES + 1;
  localparam int KIND_W = 2;

  localparam logic [GAP_W-1:0] TICK = GAP_W'(RLC_TICK_CYCLES);
  localparam logic [FRAC_W-1:0] FRAC_HALF = {1'b1, {(FRAC_W - 1) {1'b0}}};
  localparam logic [SEG_IDX_W-1:0] LAST_NODE = SEG_IDX_W'(RLC_NODES - 1);
  localparam logic [SEG_IDX_W-1:0] PAST_NODES = SEG_IDX_W'(RLC_NODES);

  // Node k + 2 is read ahead in segment k, so segment 61 reads the last node
  localparam logic [SEG_IDX_W-1:0] LAST_AHEAD = SEG_IDX_W'(RLC_NODES - 3);

  localparam logic [RLC_MAX_PROFILES-1:0] BUILD_PROFILES =
      RLC_MAX_PROFILES'((MASK_W'(1) << NUM_PROFILES) - MASK_W'(1));

  // Low SEG_SHIFT bits of a value, left-aligned in FRAC_W bits by a shift
  // of FRAC_W - SEG_SHIFT
  function automatic logic [FRAC_W-1:0] frac_of(input logic [INTERP_W-1:0] value,
                                                input logic [RLC_SHIFT_W-1:0] align);
    return FRAC_W'(value << align);
  endfunction

  typedef struct packed {
    logic                 sat;
    logic [RLC_FCW_W-1:0] word;
  } corrected_t;

  // Upper byte of an FCW and its neighbours
  typedef struct packed {
    logic [HIGH_W-1:0] value;
    logic [HIGH_W-1:0] up;
    logic [HIGH_W-1:0] down;
    logic              top;
    logic              bottom;
  } high_byte_t;

  // FCW plus a signed correction, saturated. The upper byte and its
  // neighbours come ready, so only the lower 24 bits are added, as two
  // halves with the upper half formed for both carries.
  function automatic corrected_t correct(input logic [RLC_NODE_W-1:0] low,
                                         input high_byte_t high_byte,
                                         input logic [RLC_NODE_W-1:0] corr);
    logic       [    HALF_W:0] sum_low;
    logic       [    HALF_W:0] sum_mid;
    logic       [    HALF_W:0] sum_mid_carry;
    logic       [RLC_NODE_W:0] sum;
    logic                      up;
    logic                      down;
    logic       [  HIGH_W-1:0] high;
    corrected_t                result;
    sum_low = {1'b0, low[HALF_W-1:0]} + {1'b0, corr[HALF_W-1:0]};
    sum_mid = {1'b0, low[RLC_NODE_W-1:HALF_W]} + {1'b0, corr[RLC_NODE_W-1:HALF_W]};
    sum_mid_carry = {1'b0, low[RLC_NODE_W-1:HALF_W]} + {1'b0, corr[RLC_NODE_W-1:HALF_W]} +
                    (HALF_W + 1)'(1);
    sum = {(sum_low[HALF_W] ? sum_mid_carry : sum_mid), sum_low[HALF_W-1:0]};
    up = sum[RLC_NODE_W] && !corr[RLC_NODE_W-1];
    down = !sum[RLC_NODE_W] && corr[RLC_NODE_W-1];
    result.sat = (up && high_byte.top) || (down && high_byte.bottom);
    high = up ? high_byte.up : (down ? high_byte.down : high_byte.value);
    result.word = {high, sum[RLC_NODE_W-1:0]};
    if (up && high_byte.top) begin
      result.word = '1;
    end else if (down && high_byte.bottom) begin
      result.word = '0;
    end
    return result;
  endfunction

  typedef enum logic [KIND_W-1:0] {
    RD_NONE   = KIND_W'(0),
    RD_FIRST  = KIND_W'(1),
    RD_SECOND = KIND_W'(2),
    RD_AHEAD  = KIND_W'(3)
  } read_kind_e;

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic                              start_upd;
  logic                              cont_upd;
  logic                              untagged_upd;
  logic                              stray_upd;
  logic                              held;
  logic                              ramp_open;

  logic                              profile_ok;
  logic                              mode_on;
  logic                              apply_start;
  logic                              learn_want;
  logic                              learn_start;
  logic                              skip_start;
  logic                              tag_error;
  logic                              apply_upd;
  logic                              learn_upd;
  logic                              ahead_read;

  logic                              live_r;
  logic       [           GAP_W-1:0] gap_r;
  logic                              applied_r;
  logic                              learned_r;
  logic       [   RLC_PROFILE_W-1:0] profile_r;
  logic       [     RLC_SHIFT_W-1:0] shift_r;
  logic       [     RLC_SHIFT_W-1:0] align_r;
  logic       [           SEG_W-1:0] pos_r;
  logic       [       SEG_IDX_W-1:0] seg_r;
  rlc_mode_e                         active_mode_r;

  logic       [           SEG_W-1:0] seg_mask;
  logic                              seg_wrap;
  logic       [           SEG_W-1:0] pos_nxt;
  logic       [       SEG_IDX_W-1:0] seg_nxt;
  logic                              first_step;

  read_kind_e                        rd_kind_r;
  logic                              rd_learn_r;
  logic       [RLC_TABLE_ADDR_W-1:0] rd_addr_r;
  read_kind_e                        ret_kind_r;
  logic                              ret_learn_r;
  read_kind_e                        data_kind_r;
  logic                              data_learn_r;

  logic       [      RLC_NODE_W-1:0] cur_r;
  logic       [      RLC_NODE_W-1:0] next_r;
  logic       [      RLC_NODE_W-1:0] ahead_r;
  logic       [      RLC_NODE_W-1:0] corr_r;
  logic       [          FRAC_W-1:0] frac_r;
  logic                              carry_r;
  logic       [      RLC_NODE_W-1:0] slope_hi_r;
  logic       [          FRAC_W-1:0] slope_lo_r;
  logic       [      RLC_NODE_W-1:0] first_hi_r;
  logic       [          FRAC_W-1:0] first_lo_r;
  logic       [          FRAC_W-1:0] second_lo_r;
  logic       [      RLC_NODE_W-1:0] second_hi_r;
  logic                              borrow_r;
  logic                              ahead_new_r;
  logic                              delta_new_r;
  logic       [        INTERP_W-1:0] delta_r;
  logic       [      RLC_NODE_W-1:0] ahead_hi_r;
  logic       [          FRAC_W-1:0] ahead_lo_r;
  logic       [      RLC_NODE_W-1:0] base_r;
  logic       [      RLC_NODE_W-1:0] step_hi_r;
  logic       [          FRAC_W-1:0] second_lo;
  logic       [          FRAC_W-1:0] first_diff;
  logic       [            FRAC_W:0] frac_sum;
  logic       [        INTERP_W-1:0] correction_wide;
  logic       [        INTERP_W-1:0] step_wide;
  logic       [        INTERP_W-1:0] corr_sum;

  logic                              s1_valid_r;
  logic                              s1_boundary_r;
  logic                              s1_first_step_r;
  logic                              s1_step_r;
  logic                              s1_last_seg_r;
  logic                              s1_apply_r;
  logic                              s1_first_r;
  logic                              s1_learn_r;
  logic       [       RLC_FCW_W-1:0] s1_fcw_r;
  logic                              s2_valid_r;
  logic                              s2_apply_r;
  logic                              s2_first_r;
  logic                              s2_learn_r;
  logic                              s2_step_r;
  logic                              s2_first_step_r;
  logic       [       RLC_FCW_W-1:0] s2_fcw_r;
  logic                              s3_valid_r;
  logic                              s3_apply_r;
  logic                              s3_first_r;
  logic                              s3_learn_r;
  logic       [      RLC_NODE_W-1:0] s3_low_r;
  logic       [          HIGH_W-1:0] s3_high_r;
  logic       [          HIGH_W-1:0] s3_high_up_r;
  logic       [          HIGH_W-1:0] s3_high_down_r;
  logic                              s3_high_top_r;
  logic                              s3_high_bottom_r;
  high_byte_t                        s3_high_byte;

  corrected_t                        table_sum;
  corrected_t                        corr_sum_word;
  logic       [       RLC_FCW_W-1:0] out_word;
  logic                              out_sat;

  logic       [       RLC_FCW_W-1:0] fcw_r;
  logic                              fcw_valid_r;
  logic                              fcw_sat_r;
  logic                              word_r;
  logic                              word_start_r;
  logic                              word_sat_r;
  logic                              push_r;
  logic       [      RLC_NODE_W-1:0] push_value_r;

  logic       [       EVENT_LAT-1:0] tag_pipe_r;
  logic       [       EVENT_LAT-1:0] skip_pipe_r;
  logic                              fcw_sat_event_r;

  // ==========================================================================
  // Update tags
  // ==========================================================================

  // gap_r counts the cycles since the last update of the live ramp
  assign start_upd = i_fcw_valid && i_fcw_start;
  assign cont_upd = i_fcw_valid && !i_fcw_start && i_fcw_ramp && live_r && (gap_r == TICK);
  assign untagged_upd = i_fcw_valid && !i_fcw_start && !i_fcw_ramp;
  assign stray_upd = i_fcw_valid && !i_fcw_start && i_fcw_ramp && !cont_upd;
  assign held = live_r && (gap_r < TICK) && !untagged_upd;
  assign ramp_open = start_upd || cont_upd || held;

  // ==========================================================================
  // Ramp start
  // ==========================================================================

  assign profile_ok = BUILD_PROFILES[i_fcw_profile];
  assign mode_on = (i_shadow.mode == RLC_MODE_APPLY) || (i_shadow.mode == RLC_MODE_LEARN);
  assign apply_start = start_upd && mode_on && i_shadow.prof_en[i_fcw_profile] && profile_ok &&
                       !i_clear_busy;
  assign learn_want = apply_start && (i_shadow.mode == RLC_MODE_LEARN);
  assign learn_start = learn_want && i_from_learn.room;
  assign skip_start = learn_want && !i_from_learn.room;
  assign tag_error = stray_upd || (start_upd && !profile_ok);

  assign apply_upd = apply_start || (cont_upd && applied_r);
  assign learn_upd = learn_start || (cont_upd && learned_r);

  // ==========================================================================
  // Position in the segment
  // ==========================================================================

  assign seg_mask = ~({SEG_W{1'b1}} << shift_r);
  assign seg_wrap = (pos_r == seg_mask);

  // The segment index stops at 64, past the last node
  always_comb begin
    pos_nxt = pos_r + SEG_W'(1);
    seg_nxt = seg_r;
    if (start_upd) begin
      pos_nxt = '0;
      seg_nxt = '0;
    end else if (seg_wrap) begin
      pos_nxt = '0;
      if (seg_r != PAST_NODES) begin
        seg_nxt = seg_r + SEG_IDX_W'(1);
      end
    end
  end

  assign first_step = (pos_nxt == SEG_W'(1)) && (seg_nxt == '0);
  assign ahead_read = cont_upd && applied_r && (pos_nxt == SEG_W'(1)) && (seg_nxt <= LAST_AHEAD);

  // ==========================================================================
  // Ramp state and active settings
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r        <= 1'b0;
      gap_r         <= '0;
      applied_r     <= 1'b0;
      learned_r     <= 1'b0;
      profile_r     <= '0;
      shift_r       <= RLC_SHIFT_W'(RLC_SHIFT_RESET);
      align_r       <= RLC_SHIFT_W'(FRAC_W - RLC_SHIFT_RESET);
      pos_r         <= '0;
      seg_r         <= '0;
      active_mode_r <= RLC_MODE_BYPASS;
    end else begin
      live_r <= ramp_open;
      if (start_upd || cont_upd) begin
        gap_r <= GAP_W'(1);
        pos_r <= pos_nxt;
        seg_r <= seg_nxt;
      end else if (gap_r != TICK) begin
        gap_r <= gap_r + GAP_W'(1);
      end
      if (start_upd) begin
        applied_r <= apply_start;
        learned_r <= learn_start;
        profile_r <= i_fcw_profile;
        shift_r   <= i_shadow.seg_shift[i_fcw_profile];
        align_r   <= RLC_SHIFT_W'(FRAC_W) - i_shadow.seg_shift[i_fcw_profile];
      end
      // Of the active copy only the mode is kept, because each ramp holds
      // the segment shift it started with
      if (start_upd || !ramp_open) begin
        active_mode_r <= i_shadow.mode;
      end
    end
  end

  assign o_active_mode = active_mode_r;

  // ==========================================================================
  // Node reads
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_kind_r    <= RD_NONE;
      rd_learn_r   <= 1'b0;
      rd_addr_r    <= '0;
      ret_kind_r   <= RD_NONE;
      ret_learn_r  <= 1'b0;
      data_kind_r  <= RD_NONE;
      data_learn_r <= 1'b0;
    end else begin
      rd_kind_r <= RD_NONE;
      if (apply_start) begin
        rd_kind_r  <= RD_FIRST;
        rd_learn_r <= learn_start;
        rd_addr_r  <= rlc_node_addr(i_fcw_profile, '0);
      end else if (rd_kind_r == RD_FIRST) begin
        rd_kind_r <= RD_SECOND;
        rd_addr_r <= rlc_node_addr(profile_r, RLC_NODE_IDX_W'(1));
      end else if (ahead_read) begin
        rd_kind_r  <= RD_AHEAD;
        rd_learn_r <= learned_r;
        rd_addr_r  <= rlc_node_addr(profile_r, seg_nxt[RLC_NODE_IDX_W-1:0] + RLC_NODE_IDX_W'(2));
      end
      ret_kind_r   <= rd_kind_r;
      ret_learn_r  <= rd_learn_r;
      data_kind_r  <= ret_kind_r;
      data_learn_r <= ret_learn_r;
    end
  end

  assign o_rd_valid      = (rd_kind_r != RD_NONE);
  assign o_rd_addr       = rd_addr_r;

  // ==========================================================================
  // Correction accumulator
  // ==========================================================================

  // c is (C + L/2) >>> SEG_SHIFT and frac_r holds the low SEG_SHIFT bits of
  // C + L/2, left-aligned in 12 bits so that the carry sits in one place.
  // Each segment's slope n_(k+1) - n_k is split once into the same two
  // parts, so a step is a 12-bit add and a carry into a 24-bit add, with
  // no shifter in its path. The slope of segment 0 depends on node 1, which
  // arrives too late for that split, so its first step loads
  // n_0 - n_0 >>> SEG_SHIFT and n_1 >>> SEG_SHIFT - borrow into the adder's
  // operands, the borrow being that of the low parts. Every register below
  // has at most one adder in front of it, so no operand select reaches an
  // adder input.
  assign second_lo       = frac_of(INTERP_W'($signed(i_rd_data)), align_r);
  assign first_diff      = second_lo_r - first_lo_r;
  assign frac_sum        = {1'b0, frac_r} + {1'b0, slope_lo_r};
  assign correction_wide = INTERP_W'($signed(corr_r));
  assign step_wide       = INTERP_W'($signed(step_hi_r));
  assign corr_sum        = correction_wide + step_wide + INTERP_W'(carry_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_r       <= '0;
      next_r      <= '0;
      ahead_r     <= '0;
      corr_r      <= '0;
      frac_r      <= '0;
      carry_r     <= 1'b0;
      slope_hi_r  <= '0;
      slope_lo_r  <= '0;
      first_hi_r  <= '0;
      first_lo_r  <= '0;
      second_lo_r <= '0;
      second_hi_r <= '0;
      borrow_r    <= 1'b0;
      base_r      <= '0;
      step_hi_r   <= '0;
      ahead_new_r <= 1'b0;
      delta_new_r <= 1'b0;
      delta_r     <= '0;
      ahead_hi_r  <= '0;
      ahead_lo_r  <= '0;
    end else begin
      // Segment start
      if (s1_boundary_r) begin
        cur_r  <= next_r;
        corr_r <= next_r;
        frac_r <= FRAC_HALF;
        if (s1_last_seg_r) begin
          slope_hi_r <= '0;
          slope_lo_r <= '0;
        end else begin
          next_r     <= ahead_r;
          slope_hi_r <= ahead_hi_r;
          slope_lo_r <= ahead_lo_r;
        end
      end

      // First step of segment 0. n_0 - n_0 >>> SEG_SHIFT has the sign of n_0
      // and no larger a magnitude, so it fits the correction register.
      if (s1_first_step_r) begin
        slope_lo_r <= first_diff;
        frac_r     <= first_diff ^ FRAC_HALF;
        carry_r    <= first_diff[FRAC_W-1];
        corr_r     <= base_r;
        step_hi_r  <= second_hi_r - RLC_NODE_W'(borrow_r);
      end
      if (s2_first_step_r) begin
        slope_hi_r <= step_hi_r - first_hi_r;
      end

      // Steps
      if (s1_step_r) begin
        frac_r    <= frac_sum[FRAC_W-1:0];
        carry_r   <= frac_sum[FRAC_W];
        step_hi_r <= slope_hi_r;
      end
      if (s2_step_r || s2_first_step_r) begin
        corr_r <= corr_sum[RLC_NODE_W-1:0];
      end

      // Slope of the next segment, two cycles after its far node arrives
      ahead_new_r <= (data_kind_r == RD_AHEAD);
      delta_new_r <= ahead_new_r;
      if (ahead_new_r) begin
        delta_r <= INTERP_W'($signed(ahead_r)) - INTERP_W'($signed(next_r));
      end
      if (delta_new_r) begin
        ahead_hi_r <= RLC_NODE_W'($signed(delta_r) >>> shift_r);
        ahead_lo_r <= frac_of(delta_r, align_r);
      end

      // Read data
      case (data_kind_r)
        RD_FIRST: begin
          cur_r      <= i_rd_data;
          frac_r     <= FRAC_HALF;
          first_hi_r <= RLC_NODE_W'($signed(i_rd_data) >>> shift_r);
          first_lo_r <= frac_of(INTERP_W'($signed(i_rd_data)), align_r);
        end
        RD_SECOND: begin
          next_r      <= i_rd_data;
          second_lo_r <= second_lo;
          second_hi_r <= RLC_NODE_W'($signed(i_rd_data) >>> shift_r);
          borrow_r    <= (second_lo < first_lo_r);
          base_r      <= cur_r - first_hi_r;
        end
        RD_AHEAD: begin
          ahead_r <= i_rd_data;
        end
        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // Update pipeline
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r       <= 1'b0;
      s1_boundary_r    <= 1'b0;
      s1_first_step_r  <= 1'b0;
      s1_step_r        <= 1'b0;
      s1_last_seg_r    <= 1'b0;
      s1_apply_r       <= 1'b0;
      s1_first_r       <= 1'b0;
      s1_learn_r       <= 1'b0;
      s1_fcw_r         <= '0;
      s2_valid_r       <= 1'b0;
      s2_apply_r       <= 1'b0;
      s2_first_r       <= 1'b0;
      s2_learn_r       <= 1'b0;
      s2_step_r        <= 1'b0;
      s2_first_step_r  <= 1'b0;
      s2_fcw_r         <= '0;
      s3_valid_r       <= 1'b0;
      s3_apply_r       <= 1'b0;
      s3_first_r       <= 1'b0;
      s3_learn_r       <= 1'b0;
      s3_low_r         <= '0;
      s3_high_r        <= '0;
      s3_high_up_r     <= '0;
      s3_high_down_r   <= '0;
      s3_high_top_r    <= 1'b0;
      s3_high_bottom_r <= 1'b0;
    end else begin
      // Kind of step, decided with the position of this update
      s1_valid_r       <= i_fcw_valid;
      s1_boundary_r    <= cont_upd && applied_r && (pos_nxt == '0);
      s1_first_step_r  <= cont_upd && applied_r && first_step;
      s1_step_r        <= cont_upd && applied_r && (pos_nxt != '0) && !first_step;
      s1_last_seg_r    <= (seg_nxt >= LAST_NODE);
      s1_apply_r       <= apply_upd;
      s1_first_r       <= start_upd;
      s1_learn_r       <= learn_upd;
      s1_fcw_r         <= i_fcw;

      s2_valid_r       <= s1_valid_r;
      s2_apply_r       <= s1_apply_r;
      s2_first_r       <= s1_first_r;
      s2_learn_r       <= s1_learn_r;
      s2_step_r        <= s1_step_r;
      s2_first_step_r  <= s1_first_step_r;
      s2_fcw_r         <= s1_fcw_r;

      // Upper byte and its neighbours, ahead of the add
      s3_valid_r       <= s2_valid_r;
      s3_apply_r       <= s2_apply_r;
      s3_first_r       <= s2_first_r;
      s3_learn_r       <= s2_learn_r;
      s3_low_r         <= s2_fcw_r[RLC_NODE_W-1:0];
      s3_high_r        <= s2_fcw_r[RLC_FCW_W-1:RLC_NODE_W];
      s3_high_up_r     <= s2_fcw_r[RLC_FCW_W-1:RLC_NODE_W] + HIGH_W'(1);
      s3_high_down_r   <= s2_fcw_r[RLC_FCW_W-1:RLC_NODE_W] - HIGH_W'(1);
      s3_high_top_r    <= &s2_fcw_r[RLC_FCW_W-1:RLC_NODE_W];
      s3_high_bottom_r <= ~|s2_fcw_r[RLC_FCW_W-1:RLC_NODE_W];
    end
  end

  // ==========================================================================
  // Corrected word
  // ==========================================================================

  always_comb begin
    s3_high_byte.value  = s3_high_r;
    s3_high_byte.up     = s3_high_up_r;
    s3_high_byte.down   = s3_high_down_r;
    s3_high_byte.top    = s3_high_top_r;
    s3_high_byte.bottom = s3_high_bottom_r;
  end

  // Node 0 comes straight from the table in the cycle of this add. Both
  // sums are formed and the choice comes last, to keep the select off the
  // adders' inputs.
  assign table_sum     = correct(s3_low_r, s3_high_byte, i_rd_data);
  assign corr_sum_word = correct(s3_low_r, s3_high_byte, corr_r);

  always_comb begin
    out_word = {s3_high_r, s3_low_r};
    out_sat  = 1'b0;
    if (s3_apply_r) begin
      out_word = s3_first_r ? table_sum.word : corr_sum_word.word;
      out_sat  = s3_first_r ? table_sum.sat : corr_sum_word.sat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fcw_r        <= '0;
      fcw_valid_r  <= 1'b0;
      fcw_sat_r    <= 1'b0;
      word_r       <= 1'b0;
      word_start_r <= 1'b0;
      word_sat_r   <= 1'b0;
      push_r       <= 1'b0;
      push_value_r <= '0;
    end else begin
      if (s3_valid_r) begin
        fcw_r <= out_word;
      end
      fcw_valid_r  <= s3_valid_r;
      fcw_sat_r    <= s3_valid_r && out_sat;
      word_r       <= s3_valid_r && s3_learn_r;
      word_start_r <= s3_valid_r && s3_learn_r && s3_first_r;
      word_sat_r   <= s3_valid_r && s3_learn_r && out_sat;
      push_r       <= (data_kind_r != RD_NONE) && data_learn_r;
      if (data_kind_r != RD_NONE) begin
        push_value_r <= i_rd_data;
      end
    end
  end

  assign o_fcw       = fcw_r;
  assign o_fcw_valid = fcw_valid_r;

  // ==========================================================================
  // Learning stream
  // ==========================================================================

  // The ramp registers still hold the ramp of the first word when it leaves,
  // because the next start update can come no earlier than that cycle
  always_comb begin
    o_to_learn             = '0;
    o_to_learn.learn_start = learn_start;
    o_to_learn.word        = word_r;
    o_to_learn.word_start  = word_start_r;
    o_to_learn.word_sat    = word_sat_r;
    o_to_learn.profile     = profile_r;
    o_to_learn.seg_shift   = shift_r;
    o_to_learn.node_push   = push_r;
    o_to_learn.node_value  = push_value_r;
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_pipe_r      <= '0;
      skip_pipe_r     <= '0;
      fcw_sat_event_r <= 1'b0;
    end else begin
      tag_pipe_r      <= {tag_pipe_r[EVENT_LAT-2:0], tag_error};
      skip_pipe_r     <= {skip_pipe_r[EVENT_LAT-2:0], skip_start};
      fcw_sat_event_r <= fcw_sat_r;
    end
  end

  always_comb begin
    o_events           = '0;
    o_events.fcw_sat   = fcw_sat_event_r;
    o_events.tag_error = tag_pipe_r[EVENT_LAT-1];
    o_events.skipped   = skip_pipe_r[EVENT_LAT-1];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The sampled reset is part of the sequence, because disable iff sees the
  // reset already released in the cycle that releases it
  a_out_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_fcw_valid ##1 i_rst_n [*RLC_OUT_LAT-1] |=> o_fcw_valid)
  else $error("fw_rlc_play: update without an output four cycles later");

  // Update flags and word of RLC_OUT_LAT cycles before
  logic [RLC_OUT_LAT-1:0]                valid_delay_q;
  logic [RLC_OUT_LAT-1:0]                apply_delay_q;
  logic [RLC_OUT_LAT-1:0][RLC_FCW_W-1:0] fcw_delay_q;

  always_ff @(posedge i_clk) begin
    valid_delay_q <= {valid_delay_q[RLC_OUT_LAT-2:0], i_fcw_valid};
    apply_delay_q <= {apply_delay_q[RLC_OUT_LAT-2:0], apply_upd};
    fcw_delay_q   <= {fcw_delay_q[RLC_OUT_LAT-2:0], i_fcw};
  end

  a_out_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fcw_valid |-> valid_delay_q[RLC_OUT_LAT-1])
  else $error("fw_rlc_play: output without an update four cycles earlier");

  a_pass_unchanged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fcw_valid && !apply_delay_q[RLC_OUT_LAT-1] |-> o_fcw == fcw_delay_q[RLC_OUT_LAT-1])
  else $error("fw_rlc_play: word of an unapplied update changed");

  a_first_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (data_kind_r == RD_FIRST) |-> s3_valid_r && s3_first_r && s3_apply_r)
  else $error("fw_rlc_play: node 0 returned off the first word's add");

  logic correction_fits;
  assign correction_fits = (corr_sum == INTERP_W'($signed(corr_sum[RLC_NODE_W-1:0])));

  a_corr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s2_step_r || s2_first_step_r) |-> correction_fits)
  else $error("fw_rlc_play: correction left the node range");

  a_read_applied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_valid |-> (rd_kind_r == RD_FIRST) || applied_r)
  else $error("fw_rlc_play: node read for a ramp that is not applied");

  a_learn_applied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) learned_r |-> applied_r)
  else $error("fw_rlc_play: learned ramp that is not applied");
`endif

endmodule
