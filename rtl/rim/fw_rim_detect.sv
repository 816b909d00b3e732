// ============================================================================
// fw_rim_detect.sv : burst detection, votes and channel levels
// ============================================================================

module fw_rim_detect
  import fw_rim_pkg::*;
#(
  parameter int NUM_RX = RIM_MAX_RX
) (
  input  logic                                                  i_clk,
  input  logic                                                  i_rst_n,
  input  rim_settings_t [                 1:0]                  i_active,
  input  rim_vec_t                                              i_vec,
  input  logic          [NUM_RX*RIM_SMP_W-1:0]                  i_data,
  output rim_vec_t                                              o_vec,
  output logic          [          NUM_RX-1:0]                  o_det,
  output logic          [          NUM_RX-1:0][RIM_LEVEL_W-1:0] o_level
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  // Seen vectors are numbered modulo 2^SEQ_W, which must exceed LAG so that
  // a pending result finds exactly the vector it is due at
  localparam int SEQ_W = $clog2(RIM_LAG) + 1;
  localparam int SINCE_W = SEQ_W;
  localparam int POS_W = 2;
  localparam int VOTE_W = $clog2(NUM_RX + 1);
  localparam int NEED_W = (VOTE_W > RIM_VOTES_W) ? VOTE_W : RIM_VOTES_W;

  localparam logic [SINCE_W-1:0] SINCE_FULL = '1;
  localparam logic [SINCE_W-1:0] LAG_SINCE = SINCE_W'(RIM_LAG);
  localparam logic [POS_W-1:0] POS_FULL = POS_W'(2);

  function automatic logic seen_mode(input rim_mode_e mode);
    return (mode == RIM_MODE_DETECT) || (mode == RIM_MODE_SUPPRESS);
  endfunction

  // ==========================================================================
  // Signals
  // ==========================================================================

  rim_settings_t                   cfg1;
  rim_settings_t                   cfg2;
  rim_settings_t                   cfg3;
  rim_settings_t                   cfg4;
  logic                            unused_ok;

  logic                            seen1;
  logic          [      POS_W-1:0] pos1;
  logic                            short1;
  logic                            load_init;
  logic                            since_ok;

  logic          [      POS_W-1:0] pos_r;
  logic          [      SEQ_W-1:0] seq_r;
  logic          [    SINCE_W-1:0] since_r;
  logic                            seen_any_r;

  rim_vec_t                        s1_vec_r;
  logic                            s1_seen_r;
  logic                            s1_short_r;
  logic                            s1_load_r;
  logic          [      SEQ_W-1:0] s1_seq_r;
  logic                            s1_diff2_r;
  logic          [ RIM_CLIP_W-1:0] s1_clip_level_r;

  rim_vec_t                        s2_vec_r;
  logic                            s2_seen_r;
  logic                            s2_short_r;
  logic                            s2_load_r;
  logic          [      SEQ_W-1:0] s2_seq_r;
  logic          [     NUM_RX-1:0] s2_enable_r;
  logic                            s2_joint_r;
  logic          [     NEED_W-1:0] s2_need_r;
  logic          [RIM_LEVEL_W-1:0] s2_thr_floor_r;
  logic          [ RIM_HOLD_W-1:0] hold;

  logic          [     NUM_RX-1:0] hit;
  logic          [     VOTE_W-1:0] votes;
  logic          [     NUM_RX-1:0] det;

  rim_vec_t                        s3_vec_r;
  logic          [     NUM_RX-1:0] s3_det_r;
  logic                            s3_seen_r;
  logic                            s3_short_r;
  logic                            s3_load_r;
  logic          [      SEQ_W-1:0] s3_seq_r;
  logic          [ RIM_HOLD_W-1:0] s3_hold_r;

  // ==========================================================================
  // Stage 1: chirp position, level loads and sequence
  // ==========================================================================

  assign cfg1      = i_active[i_vec.sel];
  assign seen1     = i_vec.valid && seen_mode(cfg1.mode);
  assign pos1      = i_vec.first ? '0 : pos_r;
  assign short1    = (pos1 == '0) || (cfg1.diff2 && (pos1 == POS_W'(1)));

  // A level load at a chirp start also drops any result whose block ended
  // before it, including one still in the pipeline. Such a result falls due
  // fewer than LAG seen vectors after the load, and is refused there.
  assign load_init = seen1 && i_vec.first && (!cfg1.level_carry || !seen_any_r);
  assign since_ok  = (since_r >= LAG_SINCE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r <= '0;
    end else if (i_vec.valid) begin
      pos_r <= (pos1 == POS_FULL) ? POS_FULL : pos1 + POS_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r      <= '0;
      since_r    <= SINCE_FULL;
      seen_any_r <= 1'b0;
    end else if (seen1) begin
      seq_r      <= seq_r + SEQ_W'(1);
      seen_any_r <= 1'b1;
      if (load_init) begin
        since_r <= SINCE_W'(1);
      end else if (since_r != SINCE_FULL) begin
        since_r <= since_r + SINCE_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_vec_r   <= '0;
      s1_seen_r  <= 1'b0;
      s1_short_r <= 1'b0;
      s1_load_r  <= 1'b0;
      s1_seq_r   <= '0;
    end else begin
      s1_vec_r   <= i_vec;
      s1_seen_r  <= seen1;
      s1_short_r <= short1;
      s1_load_r  <= load_init;
      s1_seq_r   <= seq_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_diff2_r      <= cfg1.diff2;
    s1_clip_level_r <= cfg1.clip_level;
  end

  // ==========================================================================
  // Stage 2: vote settings
  // ==========================================================================

  assign cfg2 = i_active[s1_vec_r.sel];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_vec_r   <= '0;
      s2_seen_r  <= 1'b0;
      s2_short_r <= 1'b0;
      s2_load_r  <= 1'b0;
      s2_seq_r   <= '0;
    end else begin
      s2_vec_r   <= s1_vec_r;
      s2_seen_r  <= s1_seen_r;
      s2_short_r <= s1_short_r;
      s2_load_r  <= s1_load_r;
      s2_seq_r   <= s1_seq_r;
    end
  end

  // The stage 3 settings are taken here to keep the settings select off
  // the compares and the vote
  always_ff @(posedge i_clk) begin
    s2_enable_r    <= cfg2.ch_en[NUM_RX-1:0];
    s2_joint_r     <= cfg2.joint;
    s2_need_r      <= (cfg2.votes == '0) ? NEED_W'(1) : NEED_W'(cfg2.votes);
    s2_thr_floor_r <= cfg2.thr_floor;
  end

  // ==========================================================================
  // Stage 3: votes, hold-off of the clean test
  // ==========================================================================

  always_comb begin
    votes = '0;
    for (int c = 0; c < NUM_RX; c++) begin
      votes += VOTE_W'(hit[c]);
    end
  end

  always_comb begin
    det = '0;
    if (s2_seen_r) begin
      if (!s2_joint_r) begin
        det = hit;
      end else if (NEED_W'(votes) >= s2_need_r) begin
        det = s2_enable_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_vec_r   <= '0;
      s3_det_r   <= '0;
      s3_seen_r  <= 1'b0;
      s3_short_r <= 1'b0;
      s3_load_r  <= 1'b0;
      s3_seq_r   <= '0;
    end else begin
      s3_vec_r   <= s2_vec_r;
      s3_det_r   <= det;
      s3_seen_r  <= s2_seen_r;
      s3_short_r <= s2_short_r;
      s3_load_r  <= s2_load_r;
      s3_seq_r   <= s2_seq_r;
    end
  end

  // The hold-off max(POST, GAP) is formed a stage ahead of the clean test,
  // which then compares against a register
  assign cfg3 = i_active[s2_vec_r.sel];
  assign hold = (RIM_HOLD_W'(cfg3.gap) > RIM_HOLD_W'(cfg3.post)) ? RIM_HOLD_W'(cfg3.gap) :
                                                                  RIM_HOLD_W'(cfg3.post);

  always_ff @(posedge i_clk) begin
    s3_hold_r <= hold;
  end

  assign o_vec = s3_vec_r;
  assign o_det = s3_det_r;

  // ==========================================================================
  // Channel lanes
  // ==========================================================================

  assign cfg4  = i_active[s3_vec_r.sel];

  for (genvar c = 0; c < NUM_RX; c++) begin : g_lane
    fw_rim_detect_lane #(
      .SEQ_W(SEQ_W)
    ) u_lane (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_vec.valid),
      .i_seen      (seen1),
      .i_sample    (i_data[c*RIM_SMP_W+:RIM_SMP_W]),
      .i_load_init (load_init),
      .i_level_init(cfg1.level_init),
      .i_seq       (seq_r),
      .i_since_ok  (since_ok),
      .i_thr_mult  (cfg1.thr_mult),
      .i_short     (s1_short_r),
      .i_diff2     (s1_diff2_r),
      .i_clip_level(s1_clip_level_r),
      .i_enable    (s2_enable_r[c]),
      .i_thr_floor (s2_thr_floor_r),
      .o_hit       (hit[c]),
      .i_blk_seen  (s3_seen_r),
      .i_blk_first (s3_vec_r.first),
      .i_blk_load  (s3_load_r),
      .i_blk_usable(cfg4.ch_en[c] && !s3_short_r),
      .i_blk_det   (s3_det_r[c]),
      .i_blk_hold  (s3_hold_r),
      .i_blk_shift (cfg4.level_shift),
      .i_blk_seq   (s3_seq_r),
      .o_level     (o_level[c])
    );
  end

  // Each stage reads only its own fields of the settings
  assign unused_ok = ^{cfg1, cfg2, cfg3, cfg4};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Clock and reset of the checks
  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_latency :
  assert property (i_rst_n [* RIM_DET_LAT + 1] |-> (o_vec == $past(i_vec, RIM_DET_LAT)))
  else $error("fw_rim_detect: vector out of its detection latency");

  a_det_seen :
  assert property ((o_det != '0) |-> o_vec.valid && seen_mode(i_active[o_vec.sel].mode))
  else $error("fw_rim_detect: detection on a vector that is not seen");

  a_det_enabled :
  assert property ((o_det & ~i_active[o_vec.sel].ch_en[NUM_RX-1:0]) == '0)
  else $error("fw_rim_detect: detection on a disabled channel");

  a_first_seen_loads :
  assert property (seen1 && !seen_any_r |-> i_vec.first && load_init)
  else $error("fw_rim_detect: first seen vector after reset is not a chirp start");
`endif

endmodule
