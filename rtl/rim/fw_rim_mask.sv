// ============================================================================
// fw_rim_mask.sv : sample mask, taper distance and chirp report
// ============================================================================

module fw_rim_mask
  import fw_rim_pkg::*;
#(
  parameter int NUM_RX = RIM_MAX_RX,
  parameter int DEPTH  = RIM_DEPTH,
  parameter int DELAY  = RIM_DELAY
) (
  input  logic                                        i_clk,
  input  logic                                        i_rst_n,
  input  rim_settings_t  [       1:0]                 i_active,
  input  rim_launch_t                                 i_launch,
  input  logic           [ DEPTH-1:0][    NUM_RX-1:0] i_flags,
  output rim_mask_info_t                              o_info,
  output logic           [NUM_RX-1:0]                 o_mask,
  output logic           [NUM_RX-1:0][RIM_DIST_W-1:0] o_dist
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int LOOK = (DELAY < RIM_LOOK) ? DELAY : RIM_LOOK;
  localparam int FINE_W = (ADDR_W < 3) ? ADDR_W : 3;
  localparam int FINE_N = 1 << FINE_W;
  localparam int HIGH_W = ADDR_W - FINE_W;
  localparam int HIGH_N = 1 << HIGH_W;
  localparam int WIN_N = RIM_LOOK + 1;
  localparam int COARSE_N = LOOK + FINE_N;
  localparam int PRE_N = RIM_PRE_MAX + 1;
  localparam int AFTER_N = RIM_TAPER_MAX;
  localparam int AFTER_W = $clog2(AFTER_N);
  localparam int SINCE_W = RIM_POST_W + 1;
  localparam int GAP_W = SINCE_W + 1;
  localparam int NEXT_N = RIM_GAP_MAX + 1;
  localparam int NEXT_W = $clog2(NEXT_N);
  localparam int SPAN_W = SINCE_W + 1;

  localparam logic [SINCE_W-1:0] SINCE_NONE = '1;
  localparam logic [RIM_RPT_W-1:0] RPT_MAX = '1;

  typedef logic [NUM_RX-1:0] lanes_t;
  typedef logic [NUM_RX-1:0][RIM_DIST_W-1:0] dists_t;
  typedef logic [WIN_N-1:0][NUM_RX-1:0] window_t;
  typedef logic [NUM_RX-1:0][NEXT_W-1:0] nexts_t;

  // Offset of the lowest set bit, and whether there is one
  typedef struct packed {
    logic               found;
    logic [AFTER_W-1:0] pos;
  } first_t;

  function automatic first_t first_set(input logic [AFTER_N-1:0] bits);
    logic   [AFTER_N-1:0] below;
    logic   [AFTER_N-1:0] lowest;
    first_t               result;
    below[0] = 1'b0;
    for (int k = 1; k < AFTER_N; k++) begin
      below[k] = below[k-1] || bits[k-1];
    end
    lowest       = bits & ~below;
    result.found = |bits;
    result.pos   = '0;
    for (int k = 0; k < AFTER_N; k++) begin
      result.pos = result.pos | (lowest[k] ? AFTER_W'(k) : '0);
    end
    return result;
  endfunction

  // Offset of the lowest set bit by a tree of halves, which keeps the
  // search over NEXT_N positions at log depth
  typedef struct packed {
    logic              found;
    logic [NEXT_W-1:0] pos;
  } next_t;

  function automatic next_t next_set(input logic [NEXT_N-1:0] bits);
    logic  [NEXT_N-1:0]             found;
    logic  [NEXT_N-1:0][NEXT_W-1:0] pos;
    next_t                          result;
    found = bits;
    pos   = '0;
    for (int level = 0; level < NEXT_W; level++) begin
      for (int k = 0; k < (NEXT_N >> (level + 1)); k++) begin
        pos[k]   = found[2*k] ? pos[2*k] : (pos[2*k+1] | NEXT_W'(1 << level));
        found[k] = found[2*k] || found[2*k+1];
      end
    end
    result.found = found[0];
    result.pos   = pos[0];
    return result;
  endfunction

  function automatic logic mode_on(input rim_mode_e mode);
    return (mode == RIM_MODE_DETECT) || (mode == RIM_MODE_SUPPRESS);
  endfunction

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic           [  RIM_PRE_W-1:0]              pre;
  logic           [ RIM_POST_W-1:0]              post;
  logic           [  RIM_GAP_W-1:0]              bridge_gap;
  rim_mode_e                                     chirp_mode;
  logic           [RIM_TAPER_W-1:0]              taper;
  logic           [  RIM_RPT_W-1:0]              heavy_limit;
  logic                                          unused_bits;

  logic           [     HIGH_W-1:0]              launch_high;
  logic           [   COARSE_N-1:0][ NUM_RX-1:0] coarse;
  logic           [         LOOK:0]              reach;

  logic                                          s1_valid_r;
  logic                                          s1_first_r;
  logic                                          s1_last_r;
  logic                                          s1_tag_r;
  logic                                          s1_sel_r;
  logic           [     FINE_W-1:0]              s1_fine_r;
  logic           [   COARSE_N-1:0][ NUM_RX-1:0] s1_coarse_r;
  logic           [         LOOK:0]              s1_reach_r;

  window_t                                       window;
  logic           [      PRE_N-1:0]              pre_span;

  logic                                          s2_valid_r;
  logic                                          s2_first_r;
  logic                                          s2_last_r;
  logic                                          s2_tag_r;
  logic                                          s2_sel_r;
  window_t                                       s2_window_r;
  logic           [      PRE_N-1:0]              s2_pre_span_r;
  logic           [  RIM_PRE_W-1:0]              s2_pre_r;

  window_t        [    RIM_PRE_W:0]              shift_stage;
  lanes_t                                        pre_hit;
  logic           [    AFTER_N-1:0][ NUM_RX-1:0] after_bits;
  lanes_t                                        next_found;
  nexts_t                                        next_pos;

  logic                                          s3_valid_r;
  logic                                          s3_first_r;
  logic                                          s3_last_r;
  logic                                          s3_tag_r;
  logic                                          s3_sel_r;
  lanes_t                                        s3_pre_hit_r;
  lanes_t                                        s3_det_r;
  logic           [    AFTER_N-1:0][ NUM_RX-1:0] s3_after_r;
  lanes_t                                        s3_next_found_r;
  nexts_t                                        s3_next_r;

  logic                                          s3_on;
  lanes_t                                        near;
  lanes_t                                        bridged;
  logic           [     NUM_RX-1:0][ SPAN_W-1:0] bridge_span;
  lanes_t                                        masked;
  lanes_t                                        after_found;
  dists_t                                        after_dist;
  lanes_t                                        before_near;
  dists_t                                        before_dist;
  logic           [     NUM_RX-1:0][SINCE_W-1:0] since_r;

  logic                                          s4_valid_r;
  logic                                          s4_first_r;
  logic                                          s4_last_r;
  logic                                          s4_tag_r;
  logic                                          s4_sel_r;
  logic                                          s4_on_r;
  lanes_t                                        s4_mask_r;
  lanes_t                                        s4_after_found_r;
  dists_t                                        s4_after_r;
  lanes_t                                        s4_before_near_r;
  dists_t                                        s4_before_r;

  dists_t                                        taper_dist;
  logic                                          vec_masked;
  logic                                          burst_start;
  logic           [  RIM_RPT_W-1:0]              masked_count;
  logic           [  RIM_RPT_W-1:0]              burst_count;
  logic                                          heavy;
  logic           [  RIM_RPT_W-1:0]              masked_count_r;
  logic           [  RIM_RPT_W-1:0]              burst_count_r;
  logic                                          prev_masked_r;

  rim_mask_info_t                                info_r;
  lanes_t                                        mask_r;
  dists_t                                        dist_r;

  // Settings of the vector in the stage that needs them. A copy never
  // changes while a vector of its chirps is in flight.
  assign pre         = i_active[s1_sel_r].pre;
  assign post        = i_active[s3_sel_r].post;
  assign bridge_gap  = i_active[s3_sel_r].gap;
  assign chirp_mode  = i_active[s3_sel_r].mode;
  assign taper       = i_active[s4_sel_r].taper;
  assign heavy_limit = i_active[s4_sel_r].heavy_limit;
  assign unused_bits = ^i_active;

  // ==========================================================================
  // Stage 1: coarse rotation
  // ==========================================================================

  // The ring is turned in steps of FINE_N slots here and by the remainder in
  // the next stage, so that position q of the coarse window is slot
  // idx - fine + q
  assign launch_high = i_launch.idx[ADDR_W-1:FINE_W];

  for (genvar q = 0; q < COARSE_N; q++) begin : g_coarse
    logic [HIGH_N-1:0][NUM_RX-1:0] choice;
    for (genvar h = 0; h < HIGH_N; h++) begin : g_choice
      assign choice[h] = i_flags[(h*FINE_N+q)%DEPTH];
    end
    assign coarse[q] = choice[launch_high];
  end

  // Positions past the chirp's end or the look-ahead are dropped
  assign reach[0] = 1'b1;

  for (genvar p = 1; p <= LOOK; p++) begin : g_reach
    assign reach[p] = (RIM_LOOK_W'(p) <= i_launch.ahead);
  end

  always_ff @(posedge i_clk) begin
    s1_fine_r   <= i_launch.idx[FINE_W-1:0];
    s1_coarse_r <= coarse;
    s1_reach_r  <= reach;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_first_r <= 1'b0;
      s1_last_r  <= 1'b0;
      s1_tag_r   <= 1'b0;
      s1_sel_r   <= 1'b0;
    end else begin
      s1_valid_r <= i_launch.valid;
      s1_first_r <= i_launch.first;
      s1_last_r  <= i_launch.last;
      s1_tag_r   <= i_launch.tag_error;
      s1_sel_r   <= i_launch.sel;
    end
  end

  // ==========================================================================
  // Stage 2: fine rotation
  // ==========================================================================

  for (genvar p = 0; p < WIN_N; p++) begin : g_window
    if (p <= LOOK) begin : g_in
      logic [FINE_N-1:0][NUM_RX-1:0] choice;
      for (genvar f = 0; f < FINE_N; f++) begin : g_choice
        assign choice[f] = s1_coarse_r[p+f];
      end
      assign window[p] = choice[s1_fine_r] & {NUM_RX{s1_reach_r[p]}};
    end else begin : g_out
      assign window[p] = '0;
    end
  end

  // PRE positions after the vector
  for (genvar k = 0; k < PRE_N; k++) begin : g_pre_span
    assign pre_span[k] = (k != 0) && (RIM_PRE_W'(k) <= pre);
  end

  always_ff @(posedge i_clk) begin
    s2_window_r   <= window;
    s2_pre_span_r <= pre_span;
    s2_pre_r      <= pre;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_first_r <= 1'b0;
      s2_last_r  <= 1'b0;
      s2_tag_r   <= 1'b0;
      s2_sel_r   <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_first_r <= s1_first_r;
      s2_last_r  <= s1_last_r;
      s2_tag_r   <= s1_tag_r;
      s2_sel_r   <= s1_sel_r;
    end
  end

  // ==========================================================================
  // Stage 3: look-ahead over PRE, window past PRE, next detection
  // ==========================================================================

  always_comb begin
    for (int c = 0; c < NUM_RX; c++) begin
      pre_hit[c] = 1'b0;
      for (int k = 1; k < PRE_N; k++) begin
        pre_hit[c] = pre_hit[c] | (s2_window_r[k][c] & s2_pre_span_r[k]);
      end
    end
  end

  // Log shifter by PRE, so that position k + 1 of the last stage is
  // position PRE + 1 + k of the window
  assign shift_stage[0] = s2_window_r;

  for (genvar b = 0; b < RIM_PRE_W; b++) begin : g_shift
    assign shift_stage[b+1] = s2_pre_r[b] ? (shift_stage[b] >> ((1 << b) * NUM_RX)) :
                                            shift_stage[b];
  end

  for (genvar k = 0; k < AFTER_N; k++) begin : g_after_bits
    assign after_bits[k] = shift_stage[RIM_PRE_W][k+1];
  end

  // Nearest detection after the vector, up to RIM_GAP_MAX positions ahead.
  // Positions past the chirp's end or the look-ahead are zero in the window.
  always_comb begin
    for (int c = 0; c < NUM_RX; c++) begin
      logic  [NEXT_N-1:0] ahead_bits;
      next_t              next_det;
      ahead_bits = '0;
      for (int k = 0; k < RIM_GAP_MAX; k++) begin
        ahead_bits[k] = s2_window_r[k+1][c];
      end
      next_det      = next_set(ahead_bits);
      next_found[c] = next_det.found;
      next_pos[c]   = next_det.pos;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_pre_hit_r    <= pre_hit;
    s3_det_r        <= s2_window_r[0];
    s3_after_r      <= after_bits;
    s3_next_found_r <= next_found;
    s3_next_r       <= next_pos;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      s3_first_r <= 1'b0;
      s3_last_r  <= 1'b0;
      s3_tag_r   <= 1'b0;
      s3_sel_r   <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
      s3_first_r <= s2_first_r;
      s3_last_r  <= s2_last_r;
      s3_tag_r   <= s2_tag_r;
      s3_sel_r   <= s2_sel_r;
    end
  end

  // ==========================================================================
  // Stage 4: POST run, bridge, mask, distances
  // ==========================================================================

  // since_r holds, per channel, the vectors since the last detection of the
  // chirp up to the previous vector, or SINCE_NONE. A detection further back
  // than POST + TAPER_MAX vectors gives no distance, and one further back
  // than GAP gives no bridge, so saturation is safe. bridge_span is the
  // distance between the detections on either side of the vector.
  assign s3_on = mode_on(chirp_mode);

  always_comb begin
    for (int c = 0; c < NUM_RX; c++) begin
      logic   [  GAP_W-1:0] gap;
      logic   [AFTER_N-1:0] column;
      first_t               next_det;
      gap            = {1'b0, since_r[c]} - GAP_W'(post);
      near[c]        = s3_det_r[c] || s3_pre_hit_r[c] || (!s3_first_r && gap[GAP_W-1]);
      bridge_span[c] = SPAN_W'(since_r[c]) + SPAN_W'(s3_next_r[c]) + SPAN_W'(2);
      bridged[c]     = !s3_first_r && s3_next_found_r[c] && (bridge_span[c] <= SPAN_W'(bridge_gap));
      masked[c]      = s3_on && (near[c] || bridged[c]);
      before_near[c] = !s3_first_r && !gap[GAP_W-1] && (gap < GAP_W'(AFTER_N));
      before_dist[c] = RIM_DIST_W'(gap) + RIM_DIST_W'(1);
      for (int k = 0; k < AFTER_N; k++) begin
        column[k] = s3_after_r[k][c];
      end
      next_det       = first_set(column);
      after_found[c] = next_det.found;
      after_dist[c]  = RIM_DIST_W'(next_det.pos) + RIM_DIST_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r <= '0;
    end else if (s3_valid_r) begin
      for (int c = 0; c < NUM_RX; c++) begin
        if (s3_det_r[c]) begin
          since_r[c] <= '0;
        end else if (s3_first_r || (since_r[c] == SINCE_NONE)) begin
          since_r[c] <= SINCE_NONE;
        end else begin
          since_r[c] <= since_r[c] + SINCE_W'(1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s4_after_found_r <= after_found;
    s4_after_r       <= after_dist;
    s4_before_near_r <= before_near;
    s4_before_r      <= before_dist;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
      s4_first_r <= 1'b0;
      s4_last_r  <= 1'b0;
      s4_tag_r   <= 1'b0;
      s4_sel_r   <= 1'b0;
      s4_on_r    <= 1'b0;
      s4_mask_r  <= '0;
    end else begin
      s4_valid_r <= s3_valid_r;
      s4_first_r <= s3_first_r;
      s4_last_r  <= s3_last_r;
      s4_tag_r   <= s3_tag_r;
      s4_sel_r   <= s3_sel_r;
      s4_on_r    <= s3_on;
      s4_mask_r  <= s3_valid_r ? masked : '0;
    end
  end

  // ==========================================================================
  // Stage 5: taper distance, chirp report
  // ==========================================================================

  always_comb begin
    for (int c = 0; c < NUM_RX; c++) begin
      logic [RIM_DIST_W-1:0] nearest;
      logic                  any;
      nearest = s4_before_r[c];
      if (s4_after_found_r[c] && (!s4_before_near_r[c] || (s4_after_r[c] < s4_before_r[c]))) begin
        nearest = s4_after_r[c];
      end
      any           = s4_after_found_r[c] || s4_before_near_r[c];
      taper_dist[c] = '0;
      if (s4_on_r && !s4_mask_r[c] && any && (nearest <= RIM_DIST_W'(taper))) begin
        taper_dist[c] = nearest;
      end
    end
  end

  // The count is compared before its increment, to keep the adder and the
  // comparator side by side. A count stuck at its top exceeds the limit
  // exactly when the count before did.
  assign vec_masked  = |s4_mask_r;
  assign burst_start = vec_masked && (s4_first_r || !prev_masked_r);

  always_comb begin
    if (s4_first_r) begin
      masked_count = RIM_RPT_W'(vec_masked);
      burst_count  = RIM_RPT_W'(vec_masked);
      heavy        = vec_masked && (heavy_limit == '0);
    end else begin
      masked_count = masked_count_r;
      burst_count  = burst_count_r;
      if (vec_masked && (masked_count_r != RPT_MAX)) begin
        masked_count = masked_count_r + RIM_RPT_W'(1);
      end
      if (burst_start && (burst_count_r != RPT_MAX)) begin
        burst_count = burst_count_r + RIM_RPT_W'(1);
      end
      heavy = (masked_count_r > heavy_limit) ||
              (vec_masked && (masked_count_r == heavy_limit) &&
               (masked_count_r != RPT_MAX));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      masked_count_r <= '0;
      burst_count_r  <= '0;
      prev_masked_r  <= 1'b0;
      info_r         <= '0;
      mask_r         <= '0;
      dist_r         <= '0;
    end else begin
      if (s4_valid_r) begin
        masked_count_r <= masked_count;
        burst_count_r  <= burst_count;
        prev_masked_r  <= vec_masked;
      end
      info_r <= '0;
      mask_r <= '0;
      dist_r <= '0;
      if (s4_valid_r) begin
        info_r.valid     <= 1'b1;
        info_r.first     <= s4_first_r;
        info_r.last      <= s4_last_r;
        info_r.tag_error <= s4_tag_r;
        info_r.sel       <= s4_sel_r;
        if (s4_last_r) begin
          info_r.rpt_masked <= masked_count;
          info_r.rpt_bursts <= burst_count;
          info_r.rpt_heavy  <= heavy;
        end
        mask_r <= s4_mask_r;
        dist_r <= taper_dist;
      end
    end
  end

  assign o_info = info_r;
  assign o_mask = mask_r;
  assign o_dist = dist_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  rim_mode_e                   out_mode;
  logic      [RIM_TAPER_W-1:0] out_taper;
  lanes_t                      out_ch_en;
  logic                        out_bypass;
  lanes_t                      out_dist_set;
  lanes_t                      out_dist_long;

  // Bridged samples followed to the output, and the mask of the output
  // vector before
  lanes_t                      s4_bridged_r;
  lanes_t                      out_bridged_r;
  lanes_t                      prev_bridged_r;
  lanes_t                      prev_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_bridged_r   <= '0;
      out_bridged_r  <= '0;
      prev_bridged_r <= '0;
      prev_mask_r    <= '0;
    end else begin
      s4_bridged_r  <= (s3_valid_r && s3_on) ? bridged : '0;
      out_bridged_r <= s4_valid_r ? s4_bridged_r : '0;
      if (info_r.valid) begin
        prev_bridged_r <= out_bridged_r;
        prev_mask_r    <= mask_r;
      end
    end
  end

  // Bridge cases in stage 4. A cut bridge is an unmasked sample whose chirp
  // ends less than GAP after the detection before it. ahead below LOOK marks
  // the true end of the chirp.
  logic   [RIM_LOOK_W-1:0] s1_ahead_r;
  logic   [RIM_LOOK_W-1:0] s2_ahead_r;
  logic   [RIM_LOOK_W-1:0] s3_ahead_r;
  logic                    s3_masking;
  logic                    cut_open;
  lanes_t                  bridge_in_chirp;
  lanes_t                  bridge_alone;
  lanes_t                  bridge_exact;
  lanes_t                  bridge_cut;

  always_ff @(posedge i_clk) begin
    s1_ahead_r <= i_launch.ahead;
    s2_ahead_r <= s1_ahead_r;
    s3_ahead_r <= s2_ahead_r;
  end

  assign s3_masking = s3_valid_r && s3_on;
  assign cut_open   = s3_masking && !s3_first_r && (s3_ahead_r < RIM_LOOK_W'(LOOK));

  always_comb begin
    for (int c = 0; c < NUM_RX; c++) begin
      logic [SPAN_W-1:0] cut_span;
      cut_span           = SPAN_W'(since_r[c]) + SPAN_W'(s3_ahead_r) + SPAN_W'(1);
      bridge_in_chirp[c] = SPAN_W'(s3_next_r[c]) < SPAN_W'(s3_ahead_r);
      bridge_alone[c]    = s3_masking && bridged[c] && !near[c];
      bridge_exact[c]    = s3_masking && bridged[c] && (bridge_span[c] == SPAN_W'(bridge_gap));
      bridge_cut[c]      = cut_open && !masked[c] && (cut_span < SPAN_W'(bridge_gap));
    end
  end

  assign out_mode   = i_active[info_r.sel].mode;
  assign out_taper  = i_active[info_r.sel].taper;
  assign out_ch_en  = i_active[info_r.sel].ch_en[NUM_RX-1:0];
  assign out_bypass = o_info.valid && !mode_on(out_mode);

  always_comb begin
    for (int c = 0; c < NUM_RX; c++) begin
      out_dist_set[c]  = (dist_r[c] != '0);
      out_dist_long[c] = (dist_r[c] > RIM_DIST_W'(out_taper));
    end
  end

  initial begin
    assert (DEPTH == (1 << ADDR_W) && HIGH_W >= 1)
    else $error("fw_rim_mask: DEPTH must be a power of two of at least 16");
    assert (LOOK < DEPTH)
    else $error("fw_rim_mask: look-ahead longer than the ring");
  end

  // Clock and reset of the checks
  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_latency :
  assert property (i_rst_n && i_launch.valid ##1 i_rst_n [* RIM_MASK_LAT - 1] |=> o_info.valid)
  else $error("fw_rim_mask: launch without a result RIM_MASK_LAT cycles later");

  a_source :
  assert property (o_info.valid |-> $past(i_launch.valid, RIM_MASK_LAT))
  else $error("fw_rim_mask: result without a launch RIM_MASK_LAT cycles earlier");

  a_ahead_range :
  assert property (i_launch.valid |-> i_launch.ahead <= RIM_LOOK_W'(LOOK))
  else $error("fw_rim_mask: look-ahead past the history");

  a_mask_or_dist :
  assert property ((o_mask & out_dist_set) == '0)
  else $error("fw_rim_mask: masked sample with a taper distance");

  a_dist_taper :
  assert property (o_info.valid |-> out_dist_long == '0)
  else $error("fw_rim_mask: taper distance above TAPER");

  a_bypass :
  assert property (
    out_bypass |->
      o_mask == '0 && out_dist_set == '0 && o_info.rpt_masked == '0 && o_info.rpt_bursts == '0)
  else $error("fw_rim_mask: mask, distance or count in a BYPASS chirp");

  a_enabled :
  assert property ((o_mask & ~out_ch_en) == '0)
  else $error("fw_rim_mask: mask on a disabled channel");

  a_idle_zero :
  assert property (!o_info.valid |-> o_info == '0 && o_mask == '0 && out_dist_set == '0)
  else $error("fw_rim_mask: output without its strobe");

  a_report_last :
  assert property (
    o_info.valid && !o_info.last |->
      o_info.rpt_masked == '0 && o_info.rpt_bursts == '0 && !o_info.rpt_heavy)
  else $error("fw_rim_mask: report off the last vector");

  a_bursts_masked :
  assert property (o_info.valid && o_info.last |-> o_info.rpt_bursts <= o_info.rpt_masked)
  else $error("fw_rim_mask: more bursts than masked vectors");

  // A bridged sample lies between two masked samples of its chirp, so it is
  // never the nearest masked sample of an unmasked one, and the distances,
  // which are taken from PRE and POST alone, stay exact
  a_bridge_before :
  assert property (o_info.valid |-> (out_bridged_r & ~(o_info.first ? '0 : prev_mask_r)) == '0)
  else $error("fw_rim_mask: bridged sample without a masked sample before it");

  a_bridge_after :
  assert property (o_info.valid |-> (prev_bridged_r & ~(o_info.first ? '0 : o_mask)) == '0)
  else $error("fw_rim_mask: bridged sample without a masked sample after it");

  a_bridge_reach :
  assert property (s3_valid_r && s3_on |-> (bridged & ~bridge_in_chirp) == '0)
  else $error("fw_rim_mask: bridge to a detection past the chirp's end");

  cp_bridge_sample :
  cover property (bridge_alone != '0);

  cp_bridge_exact_gap :
  cover property (bridge_exact != '0);

  cp_bridge_cut_end :
  cover property (bridge_cut != '0);
`endif

endmodule
