// ============================================================================
// fw_rim_out.sv : taper multiply, zeroing and output registers
// ============================================================================

module fw_rim_out
  import fw_rim_pkg::*;
#(
  parameter int NUM_RX = RIM_MAX_RX
) (
  input  logic                                                  i_clk,
  input  logic                                                  i_rst_n,
  input  rim_settings_t  [                 1:0]                 i_active,
  input  rim_mask_info_t                                        i_info,
  input  logic           [          NUM_RX-1:0]                 i_mask,
  input  logic           [          NUM_RX-1:0][RIM_DIST_W-1:0] i_dist,
  input  logic           [NUM_RX*RIM_SMP_W-1:0]                 i_rd_data,
  output logic                                                  o_smp_valid,
  output logic                                                  o_smp_first,
  output logic                                                  o_smp_last,
  output logic           [NUM_RX*RIM_SMP_W-1:0]                 o_smp_data,
  output logic           [          NUM_RX-1:0]                 o_smp_mask,
  output logic                                                  o_rpt_valid,
  output logic           [       RIM_RPT_W-1:0]                 o_rpt_masked,
  output logic           [       RIM_RPT_W-1:0]                 o_rpt_bursts,
  output logic                                                  o_rpt_heavy,
  output logic                                                  o_rpt_tag_error
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  // The weight is taken in radix-4 digits, each selecting 0, x, 2x or 3x,
  // with 3x formed in stage 1. Stage 2 reduces the rows in carry-save form
  // without any carry chain, and stage 3 adds the two words with the carry
  // of the lower half selecting between two upper sums. A plain 16 x 15
  // multiply misses the 600 MHz clock even when split over two stages,
  // because synthesis builds its final adders as ripple chains.
  localparam int MULT_W = RIM_SMP_W + 2;
  localparam int SUM_W = RIM_SMP_W + RIM_WEIGHT_W;
  localparam int DIGIT_W = 2;
  localparam int NUM_DIGITS = (RIM_WEIGHT_W + 1) / DIGIT_W;
  localparam int NUM_ROWS = NUM_DIGITS + 1;
  localparam int SPLIT = RIM_WEIGHT_W;

  // Rounding term of (x W + 2^14) >>> 15
  localparam logic [SUM_W-1:0] ROUND = SUM_W'(1) << (RIM_WEIGHT_W - 1);

  typedef logic signed [RIM_SMP_W-1:0] sample_t;
  typedef logic signed [MULT_W-1:0] multiple_t;
  typedef logic [SUM_W-1:0] word_t;
  typedef logic [RIM_WEIGHT_W-1:0] weight_t;
  typedef word_t [NUM_ROWS-1:0] rows_t;

  typedef struct packed {
    word_t save;
    word_t carry;
  } pair_t;

  // Vector fields that ride along with the samples
  typedef struct packed {
    logic                 first;
    logic                 last;
    logic                 tag_error;
    logic [RIM_RPT_W-1:0] rpt_masked;
    logic [RIM_RPT_W-1:0] rpt_bursts;
    logic                 rpt_heavy;
  } tags_t;

  // Three words to two of the same sum, modulo 2^SUM_W. The product always
  // fits SUM_W signed bits, so the carries dropped at the top do not matter.
  function automatic pair_t compress(input word_t a, input word_t b, input word_t c);
    pair_t pair;
    pair.save  = a ^ b ^ c;
    pair.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return pair;
  endfunction

  // Radix-4 partial products of x W and the rounding term, sign-extended
  function automatic rows_t rows_of(input sample_t x, input multiple_t triple, input weight_t w);
    logic      [DIGIT_W*NUM_DIGITS-1:0] digits;
    multiple_t                          multiple;
    rows_t                              rows;
    digits = (DIGIT_W * NUM_DIGITS)'(w);
    for (int k = 0; k < NUM_DIGITS; k++) begin
      case (digits[DIGIT_W*k+:DIGIT_W])
        DIGIT_W'(0): multiple = '0;
        DIGIT_W'(1): multiple = MULT_W'(x);
        DIGIT_W'(2): multiple = MULT_W'(x) <<< 1;
        default:     multiple = triple;
      endcase
      rows[k] = SUM_W'(multiple) << (DIGIT_W * k);
    end
    rows[NUM_DIGITS] = ROUND;
    return rows;
  endfunction

  // Nine rows to two words in four levels of 3:2 compressors
  function automatic pair_t reduce(input rows_t rows);
    pair_t a;
    pair_t b;
    pair_t c;
    pair_t d;
    pair_t e;
    pair_t f;
    pair_t g;
    a = compress(rows[0], rows[1], rows[2]);
    b = compress(rows[3], rows[4], rows[5]);
    c = compress(rows[6], rows[7], rows[8]);
    d = compress(a.save, a.carry, b.save);
    e = compress(b.carry, c.save, c.carry);
    f = compress(d.save, d.carry, e.save);
    g = compress(f.save, f.carry, e.carry);
    return g;
  endfunction

  // ==========================================================================
  // Signals
  // ==========================================================================

  // Only MODE and TAPER of the settings matter here
  /* verilator lint_off UNUSEDSIGNAL */
  rim_settings_t                                          settings;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                   suppress;
  logic                                                   show_mask;
  tags_t                                                  tags;
  logic          [          NUM_RX-1:0][RIM_WEIGHT_W-1:0] weight;
  logic          [          NUM_RX-1:0]                   taper;
  logic          [          NUM_RX-1:0]                   zero;
  sample_t       [          NUM_RX-1:0]                   rd_sample;

  logic                                                   s1_valid_r;
  tags_t                                                  s1_tags_r;
  logic          [          NUM_RX-1:0]                   s1_mask_r;
  logic          [          NUM_RX-1:0]                   s1_taper_r;
  logic          [          NUM_RX-1:0]                   s1_zero_r;
  logic          [          NUM_RX-1:0][RIM_WEIGHT_W-1:0] s1_weight_r;
  sample_t       [          NUM_RX-1:0]                   s1_sample_r;
  multiple_t     [          NUM_RX-1:0]                   s1_triple_r;

  logic                                                   s2_valid_r;
  tags_t                                                  s2_tags_r;
  logic          [          NUM_RX-1:0]                   s2_mask_r;
  logic          [          NUM_RX-1:0]                   s2_taper_r;
  logic          [          NUM_RX-1:0]                   s2_zero_r;
  pair_t         [          NUM_RX-1:0]                   s2_pair_r;
  sample_t       [          NUM_RX-1:0]                   s2_sample_r;

  // Only the carry out of the lower half is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [          NUM_RX-1:0][         SPLIT:0] lower;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [          NUM_RX-1:0][   RIM_SMP_W-1:0] upper;
  logic          [          NUM_RX-1:0][   RIM_SMP_W-1:0] upper_inc;
  logic          [          NUM_RX-1:0][   RIM_SMP_W-1:0] result;

  logic                                                   smp_valid_r;
  logic                                                   smp_first_r;
  logic                                                   smp_last_r;
  logic          [NUM_RX*RIM_SMP_W-1:0]                   smp_data_r;
  logic          [          NUM_RX-1:0]                   smp_mask_r;
  logic                                                   rpt_valid_r;
  logic          [       RIM_RPT_W-1:0]                   rpt_masked_r;
  logic          [       RIM_RPT_W-1:0]                   rpt_bursts_r;
  logic                                                   rpt_heavy_r;
  logic                                                   rpt_tag_error_r;

  // ==========================================================================
  // Stage 1: weight lookup and 3x
  // ==========================================================================

  assign settings        = i_active[i_info.sel];
  assign suppress        = (settings.mode == RIM_MODE_SUPPRESS);
  assign show_mask       = (settings.mode == RIM_MODE_DETECT) || suppress;

  assign tags.first      = i_info.first;
  assign tags.last       = i_info.last;
  assign tags.tag_error  = i_info.tag_error;
  assign tags.rpt_masked = i_info.rpt_masked;
  assign tags.rpt_bursts = i_info.rpt_bursts;
  assign tags.rpt_heavy  = i_info.rpt_heavy;

  for (genvar c = 0; c < NUM_RX; c++) begin : g_lookup
    assign rd_sample[c] = i_rd_data[c*RIM_SMP_W+:RIM_SMP_W];

    fw_rim_weights u_weights (
      .i_taper (settings.taper),
      .i_dist  (i_dist[c]),
      .o_weight(weight[c])
    );

    assign taper[c] = suppress && !i_mask[c] && (i_dist[c] != '0);
    assign zero[c]  = suppress && i_mask[c];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_info.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_tags_r   <= tags;
    s1_mask_r   <= show_mask ? i_mask : '0;
    s1_taper_r  <= taper;
    s1_zero_r   <= zero;
    s1_weight_r <= weight;
    for (int c = 0; c < NUM_RX; c++) begin
      s1_sample_r[c] <= rd_sample[c];
      s1_triple_r[c] <= MULT_W'(rd_sample[c]) + (MULT_W'(rd_sample[c]) <<< 1);
    end
  end

  // ==========================================================================
  // Stage 2: partial products in carry-save form
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_tags_r   <= s1_tags_r;
    s2_mask_r   <= s1_mask_r;
    s2_taper_r  <= s1_taper_r;
    s2_zero_r   <= s1_zero_r;
    s2_sample_r <= s1_sample_r;
    for (int c = 0; c < NUM_RX; c++) begin
      s2_pair_r[c] <= reduce(rows_of(s1_sample_r[c], s1_triple_r[c], s1_weight_r[c]));
    end
  end

  // ==========================================================================
  // Stage 3: final add, zeroing and output registers
  // ==========================================================================

  // (x W + 2^14) >>> 15 is the upper half of the sum
  always_comb begin
    for (int c = 0; c < NUM_RX; c++) begin
      logic [RIM_SMP_W-1:0] save_upper;
      logic [RIM_SMP_W-1:0] carry_upper;
      save_upper   = s2_pair_r[c].save[SUM_W-1:SPLIT];
      carry_upper  = s2_pair_r[c].carry[SUM_W-1:SPLIT];
      lower[c]     = {1'b0, s2_pair_r[c].save[SPLIT-1:0]} + {1'b0, s2_pair_r[c].carry[SPLIT-1:0]};
      upper[c]     = save_upper + carry_upper;
      upper_inc[c] = save_upper + carry_upper + RIM_SMP_W'(1);
      if (s2_zero_r[c]) begin
        result[c] = '0;
      end else if (s2_taper_r[c]) begin
        result[c] = lower[c][SPLIT] ? upper_inc[c] : upper[c];
      end else begin
        result[c] = s2_sample_r[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      smp_valid_r     <= 1'b0;
      smp_first_r     <= 1'b0;
      smp_last_r      <= 1'b0;
      smp_data_r      <= '0;
      smp_mask_r      <= '0;
      rpt_valid_r     <= 1'b0;
      rpt_masked_r    <= '0;
      rpt_bursts_r    <= '0;
      rpt_heavy_r     <= 1'b0;
      rpt_tag_error_r <= 1'b0;
    end else begin
      smp_valid_r     <= s2_valid_r;
      smp_first_r     <= s2_valid_r && s2_tags_r.first;
      smp_last_r      <= s2_valid_r && s2_tags_r.last;
      smp_data_r      <= s2_valid_r ? result : '0;
      smp_mask_r      <= s2_valid_r ? s2_mask_r : '0;
      rpt_valid_r     <= s2_valid_r && s2_tags_r.last;
      rpt_masked_r    <= (s2_valid_r && s2_tags_r.last) ? s2_tags_r.rpt_masked : '0;
      rpt_bursts_r    <= (s2_valid_r && s2_tags_r.last) ? s2_tags_r.rpt_bursts : '0;
      rpt_heavy_r     <= s2_valid_r && s2_tags_r.last && s2_tags_r.rpt_heavy;
      rpt_tag_error_r <= s2_valid_r && s2_tags_r.last && s2_tags_r.tag_error;
    end
  end

  assign o_smp_valid     = smp_valid_r;
  assign o_smp_first     = smp_first_r;
  assign o_smp_last      = smp_last_r;
  assign o_smp_data      = smp_data_r;
  assign o_smp_mask      = smp_mask_r;
  assign o_rpt_valid     = rpt_valid_r;
  assign o_rpt_masked    = rpt_masked_r;
  assign o_rpt_bursts    = rpt_bursts_r;
  assign o_rpt_heavy     = rpt_heavy_r;
  assign o_rpt_tag_error = rpt_tag_error_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    if (NUM_ROWS != 9) $error("fw_rim_out: the reduction tree takes nine rows, not %0d", NUM_ROWS);
  end

  logic [NUM_RX-1:0] dist_set;
  logic [NUM_RX-1:0] weight_set;

  for (genvar c = 0; c < NUM_RX; c++) begin : g_check
    assign dist_set[c]   = (i_dist[c] != '0);
    assign weight_set[c] = (weight[c] != '0);
  end

  // Clock and reset of the checks
  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_latency :
  assert property (i_rst_n && i_info.valid ##1 i_rst_n [* RIM_OUT_STAGES - 1] |=> o_smp_valid)
  else $error("fw_rim_out: vector without an output three cycles later");

  a_source :
  assert property (o_smp_valid |-> $past(i_info.valid, RIM_OUT_STAGES))
  else $error("fw_rim_out: output without a vector three cycles earlier");

  // Checked in reset as well
  a_zero_in_reset :
  assert property (disable iff (1'b0)
    !i_rst_n |=> !o_smp_valid && !o_smp_first && !o_smp_last && (o_smp_data == '0)
                 && (o_smp_mask == '0) && !o_rpt_valid && (o_rpt_masked == '0)
                 && (o_rpt_bursts == '0) && !o_rpt_heavy && !o_rpt_tag_error)
  else $error("fw_rim_out: output not zero after a reset edge");

  a_report_with_last :
  assert property (o_rpt_valid == (o_smp_valid && o_smp_last))
  else $error("fw_rim_out: report strobe apart from the last vector");

  a_samples_zero_idle :
  assert property (
    !o_smp_valid |-> !o_smp_first && !o_smp_last && (o_smp_data == '0) && (o_smp_mask == '0))
  else $error("fw_rim_out: sample output not zero without its strobe");

  a_report_zero_idle :
  assert property (
    !o_rpt_valid |-> (o_rpt_masked == '0) && (o_rpt_bursts == '0) && !o_rpt_heavy
                     && !o_rpt_tag_error)
  else $error("fw_rim_out: report output not zero without its strobe");

  a_dist_unmasked :
  assert property (i_info.valid |-> (i_mask & dist_set) == '0)
  else $error("fw_rim_out: taper distance on a masked sample");

  a_dist_in_taper :
  assert property (i_info.valid |-> (dist_set & ~weight_set) == '0)
  else $error("fw_rim_out: taper distance beyond TAPER");
`endif

endmodule
