// ============================================================================
// fw_rim_detect_lane.sv : one channel's high-pass, hit and level
// ============================================================================

module fw_rim_detect_lane
  import fw_rim_pkg::*;
#(
  parameter int SEQ_W = 4
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  // Level select and difference, stage 1
  input  logic                   i_valid,
  input  logic                   i_seen,
  input  logic [  RIM_SMP_W-1:0] i_sample,
  input  logic                   i_load_init,
  input  logic [RIM_LEVEL_W-1:0] i_level_init,
  input  logic [      SEQ_W-1:0] i_seq,
  input  logic                   i_since_ok,
  input  logic [ RIM_MULT_W-1:0] i_thr_mult,
  // Magnitude and threshold, stage 2
  input  logic                   i_short,
  input  logic                   i_diff2,
  input  logic [ RIM_CLIP_W-1:0] i_clip_level,
  // Hit, stage 3
  input  logic                   i_enable,
  input  logic [RIM_LEVEL_W-1:0] i_thr_floor,
  output logic                   o_hit,
  // Clean test, stage 4
  input  logic                   i_blk_seen,
  input  logic                   i_blk_first,
  input  logic                   i_blk_load,
  input  logic                   i_blk_usable,
  input  logic                   i_blk_det,
  input  logic [ RIM_HOLD_W-1:0] i_blk_hold,
  input  logic [RIM_SHIFT_W-1:0] i_blk_shift,
  input  logic [      SEQ_W-1:0] i_blk_seq,
  output logic [RIM_LEVEL_W-1:0] o_level
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  localparam int DIFF_W = RIM_H_W;
  localparam int PROD_W = RIM_LEVEL_W + RIM_MULT_W;
  localparam int RUN_W = RIM_HOLD_W + 1;
  localparam int COUNT_W = RIM_SHIFT_MAX;
  localparam int LOW_W = RIM_SUM_W / 2;
  localparam int HIGH_W = RIM_SUM_W - LOW_W;

  // A run of 2^HOLD_W vectors is longer than any hold-off, so the run
  // counter stops there and that value also stands for a chirp without
  // detection
  localparam logic [RUN_W-1:0] RUN_NONE = {1'b1, {RIM_HOLD_W{1'b0}}};

  localparam logic [SEQ_W-1:0] LAG_SEQ = SEQ_W'(RIM_LAG);

  localparam logic [RIM_STARVE_W-1:0] STARVE_LAST = RIM_STARVE_W'(RIM_STARVE - 1);
  localparam logic [RIM_LEVEL_W-1:0] LEVEL_MAX = '1;

  // Carry-save add of three words
  function automatic logic [2*PROD_W-1:0] compress(input logic [PROD_W-1:0] a, b, c);
    logic [PROD_W-1:0] sum;
    logic [PROD_W-1:0] carry;
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
    return {sum, carry};
  endfunction

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic [   RIM_SMP_W-1:0] prev1_r;
  logic [   RIM_SMP_W-1:0] prev2_r;
  logic [      DIFF_W-1:0] sample_ext;
  logic [      DIFF_W-1:0] prev1_ext;
  logic [      DIFF_W-1:0] prev2_ext;
  logic [      DIFF_W-1:0] diff1;
  logic [      DIFF_W-1:0] diff2;
  logic [   RIM_SMP_W-1:0] sample_abs;

  logic                    pending_r;
  logic [ RIM_LEVEL_W-1:0] pending_level_r;
  logic [       SEQ_W-1:0] pending_seq_r;
  logic                    pending_match;
  logic                    pending_due;
  logic                    pending_take;
  logic [ RIM_LEVEL_W-1:0] level;
  logic [ RIM_LEVEL_W-1:0] level_r;
  logic [ RIM_LEVEL_W-1:0] factor;
  logic [      PROD_W-1:0] prod_sum;
  logic [      PROD_W-1:0] prod_carry;

  logic [      DIFF_W-1:0] s1_diff1_r;
  logic [      DIFF_W-1:0] s1_diff2_r;
  logic [   RIM_SMP_W-1:0] s1_abs_r;
  logic [      PROD_W-1:0] s1_prod_sum_r;
  logic [      PROD_W-1:0] s1_prod_carry_r;

  logic [      DIFF_W-1:0] diff;
  logic [     RIM_H_W-1:0] magnitude;
  logic [      PROD_W-1:0] product;

  logic [     RIM_H_W-1:0] s2_h_r;
  logic                    s2_clip_r;
  logic [   RIM_THR_W-1:0] s2_thr_r;

  logic                    above_level;
  logic                    above_floor;

  logic [     RIM_H_W-1:0] s3_h_r;

  logic [       RUN_W-1:0] run_r;
  logic [       RUN_W-1:0] run_now;
  logic                    clean;
  logic                    counted;

  logic                    s4_clean_r;
  logic                    s4_restart_r;
  logic                    s4_counted_r;
  logic                    s4_load_r;
  logic [     RIM_H_W-1:0] s4_h_r;
  logic [ RIM_SHIFT_W-1:0] s4_shift_r;
  logic [       SEQ_W-1:0] s4_seq_r;

  logic [       LOW_W-1:0] add_low;
  logic [      HIGH_W-1:0] add_high;
  logic [         LOW_W:0] low_sum;
  logic [      HIGH_W-1:0] high_sum;
  logic [     COUNT_W-1:0] count_last;
  logic                    complete;
  logic                    starve;
  logic [RIM_STARVE_W-1:0] starve_r;

  logic [       LOW_W-1:0] sum_low_r;
  logic                    sum_carry_r;
  logic [      HIGH_W-1:0] sum_high_r;
  logic [     COUNT_W-1:0] count_r;

  logic                    done_r;
  logic [       LOW_W-1:0] done_low_r;
  logic                    done_carry_r;
  logic [      HIGH_W-1:0] done_high_r;
  logic [ RIM_SHIFT_W-1:0] done_shift_r;
  logic [       SEQ_W-1:0] done_seq_r;
  logic                    done_max_r;

  logic [   RIM_SUM_W-1:0] block_sum;
  logic [   RIM_SUM_W-1:0] block_mean;
  logic [ RIM_LEVEL_W-1:0] block_result;
  logic                    unused_ok;

  // ==========================================================================
  // Stage 1: difference and level select
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      prev1_r <= i_sample;
      prev2_r <= prev1_r;
    end
  end

  // Both orders are formed here and chosen in stage 2, which keeps the
  // settings select off the adders
  assign sample_ext = DIFF_W'($signed(i_sample));
  assign prev1_ext  = DIFF_W'($signed(prev1_r));
  assign prev2_ext  = DIFF_W'($signed(prev2_r));
  assign diff1      = sample_ext - prev1_ext;
  assign diff2      = sample_ext - (prev1_ext << 1) + prev2_ext;

  // |-32768| is 32768, which still fits as an unsigned sample
  assign sample_abs = i_sample[RIM_SMP_W-1] ? (RIM_SMP_W'(0) - i_sample) : i_sample;

  always_ff @(posedge i_clk) begin
    s1_diff1_r <= diff1;
    s1_diff2_r <= diff2;
    s1_abs_r   <= sample_abs;
  end

  // A pending result is due at the vector LAG seen vectors after its block,
  // whose sequence number it carries. It is dropped there, and is only taken
  // when no level load came in between.
  assign pending_match = pending_r && (pending_seq_r == i_seq);
  assign pending_due   = i_seen && pending_match;
  assign pending_take  = pending_match && i_since_ok;

  always_comb begin
    level = level_r;
    if (i_load_init) begin
      level = i_level_init;
    end else if (i_seen && pending_take) begin
      level = pending_level_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r <= RIM_LEVEL_RESET;
    end else begin
      level_r <= level;
    end
  end

  assign o_level = level_r;

  // The threshold product is split across the stage boundary. Its rows are
  // reduced to a sum and a carry word here, and stage 2 adds the two, because
  // the whole multiply does not fit in one cycle. The product leaves out the
  // level loads of a chirp start to keep the settings select off its path.
  // That is exact, because the first vector of a chirp has h = 0 and its
  // threshold is never used.
  assign factor  = pending_take ? pending_level_r : level_r;

  always_comb begin
    logic [PROD_W-1:0] rows   [RIM_MULT_W];
    logic [PROD_W-1:0] sum1;
    logic [PROD_W-1:0] carry1;
    logic [PROD_W-1:0] sum2;
    logic [PROD_W-1:0] carry2;
    logic [PROD_W-1:0] sum3;
    logic [PROD_W-1:0] carry3;
    logic [PROD_W-1:0] sum4;
    logic [PROD_W-1:0] carry4;
    logic [PROD_W-1:0] sum5;
    logic [PROD_W-1:0] carry5;
    for (int i = 0; i < RIM_MULT_W; i++) begin
      rows[i] = i_thr_mult[i] ? (PROD_W'(factor) << i) : '0;
    end
    {sum1, carry1}         = compress(rows[0], rows[1], rows[2]);
    {sum2, carry2}         = compress(rows[3], rows[4], rows[5]);
    {sum3, carry3}         = compress(sum1, carry1, sum2);
    {sum4, carry4}         = compress(carry2, rows[6], rows[7]);
    {sum5, carry5}         = compress(sum3, carry3, sum4);
    {prod_sum, prod_carry} = compress(sum5, carry5, carry4);
  end

  always_ff @(posedge i_clk) begin
    s1_prod_sum_r   <= prod_sum;
    s1_prod_carry_r <= prod_carry;
  end

  // ==========================================================================
  // Stage 2: magnitude, clip and threshold product
  // ==========================================================================

  assign diff      = i_diff2 ? s1_diff2_r : s1_diff1_r;
  assign magnitude = diff[DIFF_W-1] ? (RIM_H_W'(0) - diff) : diff;
  assign product   = s1_prod_sum_r + s1_prod_carry_r;

  always_ff @(posedge i_clk) begin
    s2_h_r    <= i_short ? '0 : magnitude;
    s2_clip_r <= (i_clip_level != '0) && (s1_abs_r >= i_clip_level);
    s2_thr_r  <= product[PROD_W-1:PROD_W-RIM_THR_W];
  end

  // ==========================================================================
  // Stage 3: hit
  // ==========================================================================

  // h > max(floor, thr) is taken as two compares side by side
  assign above_level = (s2_thr_r[RIM_THR_W-1:RIM_H_W] == '0) && (s2_h_r > s2_thr_r[RIM_H_W-1:0]);
  assign above_floor = s2_h_r > i_thr_floor;
  assign o_hit       = i_enable && ((above_level && above_floor) || s2_clip_r);

  always_ff @(posedge i_clk) begin
    s3_h_r <= s2_h_r;
  end

  // ==========================================================================
  // Stage 4: clean test
  // ==========================================================================

  assign run_now = i_blk_first ? RUN_NONE : run_r;
  assign clean   = i_blk_seen && i_blk_usable && !i_blk_det && (run_now > RUN_W'(i_blk_hold));
  assign counted = i_blk_seen && i_blk_usable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= RUN_NONE;
    end else if (i_blk_seen) begin
      if (i_blk_det) begin
        run_r <= RUN_W'(1);
      end else if (run_now != RUN_NONE) begin
        run_r <= run_now + RUN_W'(1);
      end else begin
        run_r <= RUN_NONE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_clean_r   <= 1'b0;
      s4_restart_r <= 1'b0;
      s4_counted_r <= 1'b0;
      s4_load_r    <= 1'b0;
    end else begin
      s4_clean_r   <= clean;
      s4_restart_r <= i_blk_seen && i_blk_first;
      s4_counted_r <= counted;
      s4_load_r    <= i_blk_seen && i_blk_load;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_h_r     <= s3_h_r;
    s4_shift_r <= i_blk_shift;
    s4_seq_r   <= i_blk_seq;
  end

  // ==========================================================================
  // Stage 5: block sum and count
  // ==========================================================================

  // The upper half adds the carry of the lower half one cycle late. A
  // completed block takes the add of its last vector and the open carry.
  assign add_low    = s4_clean_r ? s4_h_r[LOW_W-1:0] : '0;
  assign add_high   = s4_clean_r ? HIGH_W'(s4_h_r[RIM_H_W-1:LOW_W]) : '0;
  assign low_sum    = {1'b0, sum_low_r} + {1'b0, add_low};
  assign high_sum   = sum_high_r + add_high + HIGH_W'(sum_carry_r);
  assign count_last = COUNT_W'((COUNT_W + 1)'(1) << s4_shift_r) - COUNT_W'(1);
  assign complete   = s4_clean_r && (count_r == count_last);

  // A channel that has gone STARVE counted vectors without a clean one ends
  // its block like a completed one, with the largest level as its result
  assign starve     = s4_counted_r && !s4_clean_r && (starve_r == STARVE_LAST);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_low_r   <= '0;
      sum_carry_r <= 1'b0;
      sum_high_r  <= '0;
      count_r     <= '0;
    end else if (s4_restart_r || complete || starve) begin
      sum_low_r   <= '0;
      sum_carry_r <= 1'b0;
      sum_high_r  <= '0;
      count_r     <= '0;
    end else begin
      sum_low_r   <= low_sum[LOW_W-1:0];
      sum_carry_r <= low_sum[LOW_W];
      sum_high_r  <= high_sum;
      count_r     <= count_r + COUNT_W'(s4_clean_r);
    end
  end

  // Starve count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starve_r <= '0;
    end else if (s4_load_r || s4_clean_r || starve) begin
      starve_r <= '0;
    end else if (s4_counted_r) begin
      starve_r <= starve_r + RIM_STARVE_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= complete || starve;
    end
  end

  always_ff @(posedge i_clk) begin
    if (complete || starve) begin
      done_low_r   <= low_sum[LOW_W-1:0];
      done_carry_r <= low_sum[LOW_W];
      done_high_r  <= high_sum;
      done_shift_r <= s4_shift_r;
      done_seq_r   <= s4_seq_r;
      done_max_r   <= starve;
    end
  end

  // ==========================================================================
  // Stage 6: block result
  // ==========================================================================

  assign block_sum    = {done_high_r + HIGH_W'(done_carry_r), done_low_r};
  assign block_mean   = block_sum >> done_shift_r;

  assign block_result = done_max_r ? LEVEL_MAX : block_mean[RIM_LEVEL_W-1:0];

  // A result is never made while another is pending, because the earlier
  // one falls due before the next block can complete
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r       <= 1'b0;
      pending_level_r <= '0;
      pending_seq_r   <= '0;
    end else if (done_r) begin
      pending_r       <= 1'b1;
      pending_level_r <= block_result;
      pending_seq_r   <= done_seq_r + LAG_SEQ;
    end else if (i_load_init || pending_due) begin
      pending_r <= 1'b0;
    end
  end

  // The product is in eighths
  assign unused_ok = ^product[PROD_W-RIM_THR_W-1:0];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Clock and reset of the checks
  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_one_pending :
  assert property (done_r |-> !pending_r)
  else $error("fw_rim_detect_lane: block result made while another is pending");

  a_lag_room :
  assert property (done_r |-> (SEQ_W'(i_seq - done_seq_r) < LAG_SEQ))
  else $error("fw_rim_detect_lane: block result made after its first user");

  a_mean_range :
  assert property (done_r |-> (block_mean[RIM_SUM_W-1:RIM_LEVEL_W] == '0))
  else $error("fw_rim_detect_lane: block result wider than a level");

  a_count_range :
  assert property (s4_clean_r |-> (count_r <= count_last))
  else $error("fw_rim_detect_lane: block count past its block size");

  a_shift_range :
  assert property (
    s4_clean_r |-> (s4_shift_r >= RIM_SHIFT_W'(RIM_SHIFT_MIN)) &&
                   (s4_shift_r <= RIM_SHIFT_W'(RIM_SHIFT_MAX)))
  else $error("fw_rim_detect_lane: LEVEL_SHIFT outside its range");

  a_starve_range :
  assert property (starve_r <= STARVE_LAST)
  else $error("fw_rim_detect_lane: starve count past STARVE");

  a_starve_pending :
  assert property (done_r && done_max_r |=> pending_r && (pending_level_r == LEVEL_MAX))
  else $error("fw_rim_detect_lane: starved channel without its pending result");

  a_load_uncounted :
  assert property (s4_load_r |-> !s4_counted_r && s4_restart_r)
  else $error("fw_rim_detect_lane: level load on a counted vector");
`endif

endmodule
