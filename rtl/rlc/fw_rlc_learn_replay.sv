// ============================================================================
// fw_rlc_learn_replay.sv : correction replay at the measurement instant
// ============================================================================

module fw_rlc_learn_replay
  import fw_rlc_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  logic [RLC_MEAS_LAT_W-1:0] i_now,
  input  logic [RLC_MEAS_LAT_W-1:0] i_meas_lat,
  input  logic                      i_word,
  input  logic                      i_word_start,
  input  logic                      i_word_sat,
  input  logic [   RLC_SHIFT_W-1:0] i_seg_shift,
  input  logic                      i_node_push,
  input  logic [    RLC_NODE_W-1:0] i_node_value,
  output logic                      o_tau_valid,
  output logic [    RLC_NODE_W-1:0] o_tau_corr,
  output logic                      o_mark,
  output logic [    RLC_NODE_W-1:0] o_mark_node,
  output logic                      o_mark_close,
  output logic                      o_mark_open,
  output logic                      o_mark_end,
  output logic                      o_idle
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  localparam int STAMP_W = RLC_MEAS_LAT_W;
  localparam int SEG_W = RLC_SHIFT_MAX;
  localparam int FRAC_W = RLC_SHIFT_MAX;
  localparam int SEG_IDX_W = RLC_NODE_IDX_W + 1;
  localparam int INTERP_W = RLC_NODE_W + 2;
  localparam int AGE_W = $clog2(RLC_TICK_CYCLES);

  // A word waits at most MEAS_LAT + 1 cycles, and words are four cycles apart
  localparam int WORD_DEPTH = (2 ** RLC_MEAS_LAT_W) / RLC_TICK_CYCLES;
  localparam int WORD_LVL_W = $clog2(WORD_DEPTH + 1);
  localparam int SHIFT_LVL_W = $clog2(RLC_RECORD_DEPTH + 1);
  localparam int NODE_LVL_W = $clog2(RLC_NODE_FIFO_DEPTH + 1);

  // Every node waits exactly MEAS_LAT + 1 cycles. Within that many cycles at
  // most 16 learned ramps push their first three nodes, and the later nodes
  // of all ramps are at least 4 x 16 cycles apart.
  localparam int FIRST_NODES = 3;
  localparam int LATER_NODES = (2 ** RLC_MEAS_LAT_W) / (RLC_TICK_CYCLES * (2 ** RLC_SHIFT_MIN));
  localparam int NODE_BOUND = FIRST_NODES * RLC_RECORD_DEPTH + LATER_NODES;

  localparam logic [SEG_IDX_W-1:0] LAST_NODE = SEG_IDX_W'(RLC_NODES - 1);
  localparam logic [SEG_IDX_W-1:0] PAST_NODES = SEG_IDX_W'(RLC_NODES);
  localparam logic [SEG_IDX_W-1:0] LAST_AHEAD = SEG_IDX_W'(RLC_NODES - 3);
  localparam logic [AGE_W-1:0] LAST_AGE = AGE_W'(RLC_TICK_CYCLES - 1);
  localparam logic [FRAC_W-1:0] FRAC_HALF = {1'b1, {(FRAC_W - 1) {1'b0}}};

  // Low SEG_SHIFT bits of a value, left-aligned in FRAC_W bits by a shift
  // of FRAC_W - SEG_SHIFT
  function automatic logic [FRAC_W-1:0] frac_of(input logic [INTERP_W-1:0] value,
                                                input logic [RLC_SHIFT_W-1:0] align);
    return FRAC_W'(value << align);
  endfunction

  typedef struct packed {
    logic [STAMP_W-1:0] stamp;
    logic               start;
    logic               sat;
  } word_t;

  // ==========================================================================
  // Signals
  // ==========================================================================

  word_t                   word_in;
  word_t                   word_head;
  logic                    word_empty;
  logic                    word_full;
  logic  [RLC_SHIFT_W-1:0] shift_head;
  logic                    shift_empty;
  logic                    shift_full;
  logic  [ RLC_NODE_W-1:0] node_head;
  logic                    node_empty;
  logic                    node_full;
  logic  [ NODE_LVL_W-1:0] node_level;
  logic  [ WORD_LVL_W-1:0] word_level;
  // The shift queue level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [SHIFT_LVL_W-1:0] shift_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    node_pop;

  logic  [    STAMP_W-1:0] due_age_r;
  logic  [    STAMP_W-1:0] due_stamp_r;
  logic                    no_wait_r;
  logic                    word_due_r;
  word_t                   due_word_r;
  logic                    word_due;
  logic                    next_is_new;
  logic                    start_now;
  logic                    cont_now;
  logic                    span_ends;

  logic                    span_r;
  logic                    sat_r;
  logic                    win_r;
  logic  [      AGE_W-1:0] age_r;
  logic  [RLC_SHIFT_W-1:0] shift_r;
  logic  [      SEG_W-1:0] pos_r;
  logic  [  SEG_IDX_W-1:0] seg_r;
  logic  [ RLC_NODE_W-1:0] corr_r;
  logic  [     FRAC_W-1:0] frac_r;
  logic  [ RLC_NODE_W-1:0] cur_r;
  logic  [ RLC_NODE_W-1:0] next_r;
  logic  [ RLC_NODE_W-1:0] ahead_r;
  logic                    second_r;
  logic                    first_r;
  logic                    phase_a_r;
  logic                    phase_b_r;
  logic  [ RLC_NODE_W-1:0] base_r;
  logic  [ RLC_NODE_W-1:0] step_hi_r;
  logic  [ RLC_NODE_W-1:0] cand_corr_r;
  logic  [     FRAC_W-1:0] cand_frac_r;
  logic                    carry_r;
  logic  [ RLC_NODE_W-1:0] slope_hi_r;
  logic  [     FRAC_W-1:0] slope_lo_r;
  logic  [ RLC_NODE_W-1:0] first_hi_r;
  logic  [     FRAC_W-1:0] first_lo_r;
  logic  [RLC_SHIFT_W-1:0] align_r;
  logic  [     FRAC_W-1:0] second_lo_r;
  logic  [ RLC_NODE_W-1:0] second_hi_r;
  logic                    borrow_r;
  logic                    ahead_new_r;
  logic                    delta_new_r;
  logic  [   INTERP_W-1:0] delta_r;
  logic  [ RLC_NODE_W-1:0] ahead_hi_r;
  logic  [     FRAC_W-1:0] ahead_lo_r;

  logic                    span_nxt;
  logic                    sat_nxt;
  logic                    win_nxt;
  logic  [      AGE_W-1:0] age_nxt;
  logic  [RLC_SHIFT_W-1:0] shift_nxt;
  logic  [      SEG_W-1:0] pos_nxt;
  logic  [  SEG_IDX_W-1:0] seg_nxt;
  logic  [ RLC_NODE_W-1:0] corr_nxt;
  logic  [     FRAC_W-1:0] frac_nxt;
  logic  [ RLC_NODE_W-1:0] cur_nxt;
  logic  [ RLC_NODE_W-1:0] next_nxt;
  logic  [ RLC_NODE_W-1:0] ahead_nxt;
  logic                    second_nxt;
  logic                    first_nxt;

  logic  [      SEG_W-1:0] seg_mask;
  logic  [      SEG_W-1:0] seg_half;
  logic                    seg_wrap;
  logic  [      SEG_W-1:0] step_pos;
  logic  [  SEG_IDX_W-1:0] step_seg;
  logic                    ahead_pop;
  logic  [RLC_SHIFT_W-1:0] start_align;
  logic  [     FRAC_W-1:0] second_lo;
  logic  [     FRAC_W-1:0] first_diff;
  logic  [       FRAC_W:0] frac_sum;
  logic  [   INTERP_W-1:0] candidate_wide;
  logic  [   INTERP_W-1:0] step_wide;
  logic  [   INTERP_W-1:0] corr_sum;

  logic                    mark;
  logic  [ RLC_NODE_W-1:0] mark_node;
  logic                    mark_close;
  logic                    mark_open;

  // ==========================================================================
  // Queues
  // ==========================================================================

  assign word_in = '{stamp: i_now, start: i_word_start, sat: i_word_sat};

  fw_fifo #(
    .WIDTH($bits(word_t)),
    .DEPTH(WORD_DEPTH)
  ) u_words (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_word),
    .i_data (word_in),
    .i_pop  (word_due),
    .o_data (word_head),
    .o_empty(word_empty),
    .o_full (word_full),
    .o_level(word_level)
  );

  fw_fifo #(
    .WIDTH(RLC_SHIFT_W),
    .DEPTH(RLC_RECORD_DEPTH)
  ) u_shifts (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_word && i_word_start),
    .i_data (i_seg_shift),
    .i_pop  (start_now),
    .o_data (shift_head),
    .o_empty(shift_empty),
    .o_full (shift_full),
    .o_level(shift_level)
  );

  fw_fifo #(
    .WIDTH(RLC_NODE_W),
    .DEPTH(RLC_NODE_FIFO_DEPTH)
  ) u_nodes (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_node_push),
    .i_data (i_node_value),
    .i_pop  (node_pop),
    .o_data (node_head),
    .o_empty(node_empty),
    .o_full (node_full),
    .o_level(node_level)
  );

  // ==========================================================================
  // Replay instant
  // ==========================================================================

  // A word output in cycle x is replayed in cycle x + MEAS_LAT + 1, so the
  // registers below describe the measurement instant of the sample that
  // arrived two cycles earlier. MEAS_LAT only changes with nothing in flight.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_age_r   <= STAMP_W'(1);
      due_stamp_r <= '0;
      no_wait_r   <= 1'b1;
    end else begin
      due_age_r   <= i_meas_lat + STAMP_W'(1);
      due_stamp_r <= i_now - i_meas_lat;
      no_wait_r   <= (i_meas_lat == '0);
    end
  end

  // The word due in the next cycle is found one cycle ahead and registered
  // with its flags, so the replay decisions start from flops. due_stamp_r is
  // the stamp due now, so the one due next is due_stamp_r + 1. A word popped
  // now is followed by one at least four cycles younger, and with MEAS_LAT 0
  // a word is due in the cycle after its push, as the next head.
  assign next_is_new = word_empty || (word_due_r && (word_level == WORD_LVL_W'(1)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_due_r <= 1'b0;
      due_word_r <= '0;
    end else begin
      word_due_r <= (!word_empty && !word_due_r &&
                     (word_head.stamp == due_stamp_r + STAMP_W'(1))) ||
                    (next_is_new && i_word && no_wait_r);
      due_word_r <= next_is_new ? word_in : word_head;
    end
  end

  assign word_due  = word_due_r;
  assign start_now = word_due && due_word_r.start;
  assign cont_now  = word_due && !due_word_r.start;
  assign span_ends = span_r && !cont_now && ((age_r == LAST_AGE) || start_now);

  // ==========================================================================
  // Position in the segment
  // ==========================================================================

  assign seg_mask  = ~({SEG_W{1'b1}} << shift_r);
  assign seg_half  = seg_mask ^ (seg_mask >> 1);
  assign seg_wrap  = (pos_r == seg_mask);

  always_comb begin
    step_pos = pos_r + SEG_W'(1);
    step_seg = seg_r;
    if (seg_wrap) begin
      step_pos = '0;
      if (seg_r != PAST_NODES) begin
        step_seg = seg_r + SEG_IDX_W'(1);
      end
    end
  end

  // ==========================================================================
  // Word sequence
  // ==========================================================================

  always_comb begin
    span_nxt   = span_r;
    sat_nxt    = sat_r;
    win_nxt    = win_r;
    age_nxt    = age_r;
    shift_nxt  = shift_r;
    pos_nxt    = pos_r;
    seg_nxt    = seg_r;
    corr_nxt   = corr_r;
    frac_nxt   = frac_r;
    cur_nxt    = cur_r;
    next_nxt   = next_r;
    ahead_nxt  = ahead_r;
    second_nxt = 1'b0;
    first_nxt  = first_r;
    node_pop   = 1'b0;
    mark       = 1'b0;
    mark_node  = cur_r;
    mark_close = 1'b0;
    mark_open  = 1'b0;

    // Span end, which closes the open window with the node it lies on
    if (span_ends) begin
      span_nxt   = 1'b0;
      win_nxt    = 1'b0;
      mark       = 1'b1;
      mark_close = win_r;
      mark_node  = (pos_r < seg_half) ? cur_r : next_r;
    end

    if (start_now) begin
      span_nxt   = 1'b1;
      sat_nxt    = due_word_r.sat;
      win_nxt    = 1'b1;
      age_nxt    = '0;
      shift_nxt  = shift_head;
      pos_nxt    = '0;
      seg_nxt    = '0;
      corr_nxt   = node_head;
      cur_nxt    = node_head;
      frac_nxt   = FRAC_HALF;
      node_pop   = 1'b1;
      second_nxt = 1'b1;
      first_nxt  = 1'b1;
    end else if (cont_now) begin
      sat_nxt   = due_word_r.sat;
      age_nxt   = '0;
      pos_nxt   = step_pos;
      seg_nxt   = step_seg;
      first_nxt = 1'b0;

      // Segment start or the candidate computed during the last word
      if (seg_wrap) begin
        corr_nxt = next_r;
        frac_nxt = FRAC_HALF;
        cur_nxt  = next_r;
        if (step_seg < LAST_NODE) begin
          next_nxt = ahead_r;
        end
      end else begin
        corr_nxt = cand_corr_r;
        frac_nxt = cand_frac_r;
      end

      // Window change halfway through the segment. Node 63 has the last
      // window, and the ramp may run on past it.
      if (win_r && (step_pos == seg_half)) begin
        mark       = 1'b1;
        mark_close = 1'b1;
        mark_open  = (seg_r != LAST_NODE);
        if (seg_r == LAST_NODE) begin
          win_nxt = 1'b0;
        end
      end

      // The playback read a node ahead after this word
      if (ahead_pop) begin
        ahead_nxt = node_head;
        node_pop  = 1'b1;
      end
    end else if (span_r && (age_r != LAST_AGE)) begin
      age_nxt = age_r + AGE_W'(1);
    end

    // Node 1 follows node 0 by one cycle
    if (second_r) begin
      next_nxt = node_head;
      node_pop = 1'b1;
    end
  end

  // ==========================================================================
  // Interpolation ahead of the next word
  // ==========================================================================

  // The same split of the slope as in the playback, one word ahead. The
  // candidate for the next word is ready when that word is due, and every
  // register has at most one adder in front of it.
  assign candidate_wide = INTERP_W'($signed(cand_corr_r));
  assign step_wide      = INTERP_W'($signed(step_hi_r));
  assign ahead_pop      = cont_now && (step_pos == SEG_W'(1)) && (step_seg <= LAST_AHEAD);
  assign start_align    = RLC_SHIFT_W'(FRAC_W) - shift_head;
  assign second_lo      = frac_of(INTERP_W'($signed(node_head)), align_r);
  assign first_diff     = second_lo_r - first_lo_r;
  assign frac_sum       = {1'b0, frac_r} + {1'b0, slope_lo_r};
  assign corr_sum       = candidate_wide + step_wide + INTERP_W'(carry_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_corr_r <= '0;
      cand_frac_r <= '0;
      carry_r     <= 1'b0;
      slope_hi_r  <= '0;
      slope_lo_r  <= '0;
      first_hi_r  <= '0;
      first_lo_r  <= '0;
      align_r     <= RLC_SHIFT_W'(FRAC_W - RLC_SHIFT_RESET);
      second_lo_r <= '0;
      second_hi_r <= '0;
      borrow_r    <= 1'b0;
      base_r      <= '0;
      step_hi_r   <= '0;
      phase_a_r   <= 1'b0;
      phase_b_r   <= 1'b0;
      ahead_new_r <= 1'b0;
      delta_new_r <= 1'b0;
      delta_r     <= '0;
      ahead_hi_r  <= '0;
      ahead_lo_r  <= '0;
    end else begin
      // Node 0 split as it is popped, and the low parts of node 1 against it
      if (start_now) begin
        align_r    <= start_align;
        first_hi_r <= RLC_NODE_W'($signed(node_head) >>> shift_head);
        first_lo_r <= frac_of(INTERP_W'($signed(node_head)), start_align);
      end
      if (second_r) begin
        second_lo_r <= second_lo;
        second_hi_r <= RLC_NODE_W'($signed(node_head) >>> shift_r);
        borrow_r    <= (second_lo < first_lo_r);
        base_r      <= cur_r - first_hi_r;
      end

      // Step phases, the second and third cycle of a word
      phase_a_r <= span_nxt && (age_nxt == AGE_W'(1));
      phase_b_r <= span_nxt && (age_nxt == AGE_W'(2));

      // Step low part, with the adder's operands loaded
      if (phase_a_r) begin
        if (first_r) begin
          slope_lo_r  <= first_diff;
          cand_frac_r <= first_diff ^ FRAC_HALF;
          carry_r     <= first_diff[FRAC_W-1];
          cand_corr_r <= base_r;
          step_hi_r   <= second_hi_r - RLC_NODE_W'(borrow_r);
        end else begin
          cand_frac_r <= frac_sum[FRAC_W-1:0];
          carry_r     <= frac_sum[FRAC_W];
          cand_corr_r <= corr_r;
          step_hi_r   <= slope_hi_r;
        end
      end

      // Step high part
      if (phase_b_r) begin
        cand_corr_r <= corr_sum[RLC_NODE_W-1:0];
        if (first_r) begin
          slope_hi_r <= step_hi_r - first_hi_r;
        end
      end

      // Segment start
      if (cont_now && seg_wrap) begin
        if (step_seg < LAST_NODE) begin
          slope_hi_r <= ahead_hi_r;
          slope_lo_r <= ahead_lo_r;
        end else begin
          slope_hi_r <= '0;
          slope_lo_r <= '0;
        end
      end

      // Slope of the next segment
      ahead_new_r <= ahead_pop;
      delta_new_r <= ahead_new_r;
      if (ahead_new_r) begin
        delta_r <= INTERP_W'($signed(ahead_r)) - INTERP_W'($signed(next_r));
      end
      if (delta_new_r) begin
        ahead_hi_r <= RLC_NODE_W'($signed(delta_r) >>> shift_r);
        ahead_lo_r <= frac_of(delta_r, align_r);
      end
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_r   <= 1'b0;
      sat_r    <= 1'b0;
      win_r    <= 1'b0;
      age_r    <= '0;
      shift_r  <= RLC_SHIFT_W'(RLC_SHIFT_RESET);
      pos_r    <= '0;
      seg_r    <= '0;
      corr_r   <= '0;
      frac_r   <= '0;
      cur_r    <= '0;
      next_r   <= '0;
      ahead_r  <= '0;
      second_r <= 1'b0;
      first_r  <= 1'b0;
    end else begin
      span_r   <= span_nxt;
      sat_r    <= sat_nxt;
      win_r    <= win_nxt;
      age_r    <= age_nxt;
      shift_r  <= shift_nxt;
      pos_r    <= pos_nxt;
      seg_r    <= seg_nxt;
      corr_r   <= corr_nxt;
      frac_r   <= frac_nxt;
      cur_r    <= cur_nxt;
      next_r   <= next_nxt;
      ahead_r  <= ahead_nxt;
      second_r <= second_nxt;
      first_r  <= first_nxt;
    end
  end

  assign o_tau_valid  = span_r && !sat_r;
  assign o_tau_corr   = corr_r;
  assign o_mark       = mark;
  assign o_mark_node  = mark_node;
  assign o_mark_close = mark_close;
  assign o_mark_open  = mark_open;
  assign o_mark_end   = span_ends;
  assign o_idle       = word_empty && shift_empty && node_empty && !span_r && !second_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_word_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_word |-> !word_full || word_due)
  else $error("fw_rlc_learn_replay: word queue overflow");

  a_shift_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_word && i_word_start) |-> !shift_full || start_now)
  else $error("fw_rlc_learn_replay: shift queue overflow");

  a_node_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_node_push |-> !node_full || node_pop)
  else $error("fw_rlc_learn_replay: node queue overflow");

  a_node_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) node_level <= NODE_LVL_W'(NODE_BOUND))
  else $error("fw_rlc_learn_replay: node queue above its bound of %0d", NODE_BOUND);

  a_node_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) node_pop |-> !node_empty)
  else $error("fw_rlc_learn_replay: node missing at its replay");

  a_shift_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_now |-> !shift_empty)
  else $error("fw_rlc_learn_replay: ramp start without its segment shift");

  logic correction_fits;
  assign correction_fits = (corr_sum == INTERP_W'($signed(corr_sum[RLC_NODE_W-1:0])));

  a_corr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_b_r |-> correction_fits)
  else $error("fw_rlc_learn_replay: correction left the node range");

  a_word_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cont_now |-> span_r && (age_r == LAST_AGE))
  else $error("fw_rlc_learn_replay: ramp word off the four-cycle grid");

  a_single_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) second_r |-> !start_now && !ahead_pop)
  else $error("fw_rlc_learn_replay: two node pops in one cycle");

  a_word_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    word_due |-> !word_empty && (word_head == due_word_r) && (word_head.stamp == due_stamp_r))
  else $error("fw_rlc_learn_replay: word found ahead is not the head due now");

  a_word_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !word_empty |-> ((i_now - word_head.stamp - STAMP_W'(1)) <= (due_age_r - STAMP_W'(1))))
  else $error("fw_rlc_learn_replay: word passed its replay cycle");

  // Nodes popped for each ramp against the nodes pushed for it. Node 0 of a
  // ramp is pushed in the cycle its first word leaves the playback.
  int unsigned pushed_q[$];
  int unsigned popped;

  // verilator lint_off BLKSEQ
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_q.delete();
      popped = 0;
    end else begin
      if (i_word && i_word_start) begin
        a_first_push :
        assert (i_node_push)
        else $error("fw_rlc_learn_replay: first word without node 0");
        pushed_q.push_back(1);
      end else if (i_node_push) begin
        a_push_owner :
        assert (pushed_q.size() != 0)
        else $error("fw_rlc_learn_replay: node pushed outside a learned ramp");
        if (pushed_q.size() != 0) begin
          pushed_q[pushed_q.size()-1] = pushed_q[pushed_q.size()-1] + 1;
        end
      end
      if (span_ends) begin
        a_pop_count :
        assert ((pushed_q.size() != 0) && (popped == pushed_q[0]))
        else $error("fw_rlc_learn_replay: replay popped %0d nodes of a ramp", popped);
        if (pushed_q.size() != 0) begin
          void'(pushed_q.pop_front());
        end
      end
      if (start_now) begin
        popped = 1;
      end else if (node_pop) begin
        popped = popped + 1;
      end
    end
  end
  // verilator lint_on BLKSEQ
`endif

endmodule
