// ============================================================================
// fw_rlc_learn_props.sv : node replay order and learned ramps in flight
// ============================================================================

module fw_rlc_learn_props
  import fw_rlc_pkg::*;
#(
  parameter int NUM_PROFILES = 16,
  parameter int TS_W         = RLC_LEAD_W + 1,
  parameter int SEG_W        = RLC_SHIFT_MAX,
  parameter int SEG_IDX_W    = RLC_NODE_IDX_W + 1,
  parameter int WORD_DEPTH   = (2 ** RLC_MEAS_LAT_W) / RLC_TICK_CYCLES,
  parameter int MARK_DEPTH   = 2 * RLC_RECORD_DEPTH
                             + (2 ** RLC_LEAD_W) / (RLC_TICK_CYCLES * (2 ** RLC_SHIFT_MIN)),
  parameter int WORD_LVL_W   = $clog2(WORD_DEPTH + 1),
  parameter int SHIFT_LVL_W  = $clog2(RLC_RECORD_DEPTH + 1),
  parameter int NODE_LVL_W   = $clog2(RLC_NODE_FIFO_DEPTH + 1),
  parameter int MARK_LVL_W   = $clog2(MARK_DEPTH + 1),
  parameter int WORD_PTR_W   = $clog2(WORD_DEPTH),
  parameter int SHIFT_PTR_W  = $clog2(RLC_RECORD_DEPTH),
  parameter int NODE_PTR_W   = $clog2(RLC_NODE_FIFO_DEPTH),
  parameter int MARK_PTR_W   = $clog2(MARK_DEPTH)
) (
  input logic                       i_clk,
  input logic                       i_rst_n,
  input rlc_learn_cfg_t             i_cfg,
  input rlc_play_to_learn_t         i_from_play,
  input rlc_learn_to_play_t         o_to_play,
  input logic                       retired,
  input logic                       wr_valid,
  input logic [RLC_IN_FLIGHT_W-1:0] flight_r,
  input logic [           TS_W-1:0] now_r,

  // Replay
  input logic                      node_pop,
  input logic                      start_now,
  input logic                      span_r,
  input logic                      win_r,
  input logic [               1:0] age_r,
  input logic [   RLC_SHIFT_W-1:0] shift_r,
  input logic [         SEG_W-1:0] pos_r,
  input logic [     SEG_IDX_W-1:0] seg_r,
  input logic                      second_r,
  input logic [     SEG_IDX_W-1:0] step_seg,
  input logic [RLC_MEAS_LAT_W-1:0] due_age_r,
  input logic                      word_empty,
  input logic [    WORD_LVL_W-1:0] word_level,
  input logic [RLC_MEAS_LAT_W-1:0] word_stamp,
  input logic                      word_start,
  input logic                      word_sat,
  input logic                      shift_empty,
  input logic [   SHIFT_LVL_W-1:0] shift_level,
  input logic [   RLC_SHIFT_W-1:0] shift_head,
  input logic                      node_empty,
  input logic [    NODE_LVL_W-1:0] node_level,
  input logic [    RLC_NODE_W-1:0] node_head,
  input logic                      mark,
  input logic                      mark_close,
  input logic                      mark_open,
  input logic                      mark_end,
  input logic [    WORD_PTR_W-1:0] word_wr_ptr,
  input logic [    WORD_PTR_W-1:0] word_rd_ptr,
  input logic [   SHIFT_PTR_W-1:0] shift_wr_ptr,
  input logic [   SHIFT_PTR_W-1:0] shift_rd_ptr,
  input logic [    NODE_PTR_W-1:0] node_wr_ptr,
  input logic [    NODE_PTR_W-1:0] node_rd_ptr,

  // Window
  input logic                  mark_empty,
  input logic [MARK_LVL_W-1:0] mark_level,
  input logic [      TS_W-1:0] mark_stamp,
  input logic                  mark_head_close,
  input logic                  mark_head_open,
  input logic                  mark_head_end,
  input logic [      TS_W-1:0] mark_age_r,
  input logic                  close_r,
  input logic                  end_r,
  input logic [MARK_PTR_W-1:0] mark_wr_ptr,
  input logic [MARK_PTR_W-1:0] mark_rd_ptr,

  // Update
  input logic u1_valid_r,
  input logic u1_last_r,
  input logic u2_valid_r,
  input logic u2_last_r,
  input logic u3_valid_r,
  input logic u3_last_r,
  input logic u4_valid_r,
  input logic u4_last_r
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  // The proof runs with short latencies, so few entries wait in each queue.
  // Simulation follows every setting.
`ifdef FORMAL
  localparam int LAT_MAX  = 3;
  localparam int LEAD_MAX = 3;
`else
  localparam int LAT_MAX  = (2 ** RLC_MEAS_LAT_W) - 1;
  localparam int LEAD_MAX = (2 ** RLC_LEAD_W) - 1;
`endif

  // Marks are followed through the update stages and the write history too
  localparam int LAT_HIST    = LAT_MAX + 1;
  localparam int MARK_HIST   = LEAD_MAX + 2 + 2 * RLC_TICK_CYCLES;
  localparam int LEARN_HIST  = LAT_HIST + RLC_OUT_LAT;
  localparam int RAMP_W      = 8;
  localparam int TAG_W       = RAMP_W + SEG_IDX_W;
  localparam int SUM_W       = 12;
  localparam int TRACK_AGE_W = RLC_MEAS_LAT_W + 2;

  localparam logic [          1:0] LAST_AGE   = 2'(RLC_TICK_CYCLES - 1);
  localparam logic [SEG_IDX_W-1:0] LAST_NODE  = SEG_IDX_W'(RLC_NODES - 1);
  localparam logic [SEG_IDX_W-1:0] PAST_NODES = SEG_IDX_W'(RLC_NODES);
  localparam logic [SEG_IDX_W-1:0] LAST_AHEAD = SEG_IDX_W'(RLC_NODES - 3);

  localparam logic [RLC_IN_FLIGHT_W-1:0] MAX_FLIGHT = RLC_IN_FLIGHT_W'(RLC_RECORD_DEPTH);

  // Word sequence state of the replay, and of the same sequence run on the
  // playback's words as they arrive
  typedef struct packed {
    logic                   span;
    logic                   win;
    logic [1:0]             age;
    logic [RLC_SHIFT_W-1:0] shift;
    logic [SEG_W-1:0]       pos;
    logic [SEG_IDX_W-1:0]   seg;
    logic                   second;
    logic [RAMP_W-1:0]      ramp;
  } walk_t;

  // ==========================================================================
  // Word sequence
  // ==========================================================================

  // Position after a word, the segment index stopping past the last node
  function automatic logic [SEG_W+SEG_IDX_W-1:0] walk_advance(input walk_t walk);
    logic [SEG_W-1:0]     mask;
    logic [SEG_W-1:0]     pos;
    logic [SEG_IDX_W-1:0] seg;
    mask = ~({SEG_W{1'b1}} << walk.shift);
    pos  = walk.pos + SEG_W'(1);
    seg  = walk.seg;
    if (walk.pos == mask) begin
      pos = '0;
      if (walk.seg != PAST_NODES) begin
        seg = walk.seg + SEG_IDX_W'(1);
      end
    end
    return {pos, seg};
  endfunction

  function automatic walk_t walk_step(input walk_t walk, input logic word, input logic start,
                                      input logic [RLC_SHIFT_W-1:0] shift);
    logic [SEG_W-1:0]     mask;
    logic [SEG_W-1:0]     half;
    logic [SEG_W-1:0]     pos;
    logic [SEG_IDX_W-1:0] seg;
    walk_t                next;
    mask        = ~({SEG_W{1'b1}} << walk.shift);
    half        = mask ^ (mask >> 1);
    {pos, seg}  = walk_advance(walk);
    next        = walk;
    next.second = 1'b0;
    if (walk.span && !(word && !start) && ((walk.age == LAST_AGE) || start)) begin
      next.span = 1'b0;
      next.win  = 1'b0;
    end
    if (start) begin
      next.span   = 1'b1;
      next.win    = 1'b1;
      next.age    = '0;
      next.shift  = shift;
      next.pos    = '0;
      next.seg    = '0;
      next.second = 1'b1;
      next.ramp   = walk.ramp + RAMP_W'(1);
    end else if (word) begin
      next.age = '0;
      next.pos = pos;
      next.seg = seg;
      if (walk.win && (pos == half) && (walk.seg == LAST_NODE)) begin
        next.win = 1'b0;
      end
    end else if (walk.span && (walk.age != LAST_AGE)) begin
      next.age = walk.age + 2'd1;
    end
    return next;
  endfunction

  // Node 0 comes with the first word, node 1 a cycle later, and node k + 2
  // with the second word of segment k
  function automatic logic walk_node(input walk_t walk, input logic word, input logic start);
    logic [SEG_W-1:0]     pos;
    logic [SEG_IDX_W-1:0] seg;
    {pos, seg} = walk_advance(walk);
    return start || walk.second
        || (word && !start && (pos == SEG_W'(1)) && (seg <= LAST_AHEAD));
  endfunction

  function automatic logic [TAG_W-1:0] walk_tag(input walk_t walk, input logic start);
    logic [SEG_W-1:0]     pos;
    logic [SEG_IDX_W-1:0] seg;
    {pos, seg} = walk_advance(walk);
    if (start) begin
      return {walk.ramp + RAMP_W'(1), SEG_IDX_W'(0)};
    end else if (walk.second) begin
      return {walk.ramp, SEG_IDX_W'(1)};
    end
    return {walk.ramp, seg + SEG_IDX_W'(2)};
  endfunction

  // A continuation comes four cycles after the last word of a span, and a
  // first word no earlier
  function automatic logic walk_legal(input walk_t walk, input logic word, input logic start);
    return (!(word && !start) || (walk.span && (walk.age == LAST_AGE)))
        && (!start || !walk.span || (walk.age == LAST_AGE));
  endfunction

  // ==========================================================================
  // Stream view at the playback side
  // ==========================================================================

  walk_t            walk_r;
  logic             in_start;
  logic             in_node;
  logic [TAG_W-1:0] in_tag;

  assign in_start = i_from_play.word && i_from_play.word_start;
  assign in_node  = walk_node(walk_r, i_from_play.word, in_start);
  assign in_tag   = walk_tag(walk_r, in_start);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r       <= '0;
      walk_r.shift <= RLC_SHIFT_W'(RLC_SHIFT_RESET);
    end else begin
      walk_r <= walk_step(walk_r, i_from_play.word, in_start, i_from_play.seg_shift);
    end
  end

  // ==========================================================================
  // History of the last cycles
  // ==========================================================================

  // Entry i holds the value of cycle t - 1 - i
  logic [       LEARN_HIST-1:0]                  learn_hist_r;
  logic [         LAT_HIST-1:0]                  word_hist_r;
  logic [         LAT_HIST-1:0]                  start_hist_r;
  logic [         LAT_HIST-1:0]                  sat_hist_r;
  logic [         LAT_HIST-1:0]                  push_hist_r;
  logic [         LAT_HIST-1:0][RLC_SHIFT_W-1:0] shift_hist_r;
  logic [        MARK_HIST-1:0]                  mark_hist_r;
  logic [        MARK_HIST-1:0]                  close_hist_r;
  logic [        MARK_HIST-1:0]                  open_hist_r;
  logic [        MARK_HIST-1:0]                  end_hist_r;
  rlc_learn_cfg_t                                cfg_prev_r;

  // A change of the learning settings finds no word, node or mark in the
  // pipeline, so the histories restart with it
  logic cfg_change;

  assign cfg_change = (i_cfg != cfg_prev_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      learn_hist_r <= '0;
    end else begin
      learn_hist_r <= {learn_hist_r[LEARN_HIST-2:0], i_from_play.learn_start};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cfg_change) begin
      word_hist_r  <= '0;
      start_hist_r <= '0;
      sat_hist_r   <= '0;
      push_hist_r  <= '0;
      shift_hist_r <= '0;
      mark_hist_r  <= '0;
      close_hist_r <= '0;
      open_hist_r  <= '0;
      end_hist_r   <= '0;
    end else begin
      word_hist_r  <= {word_hist_r[LAT_HIST-2:0], i_from_play.word};
      start_hist_r <= {start_hist_r[LAT_HIST-2:0], in_start};
      sat_hist_r   <= {sat_hist_r[LAT_HIST-2:0], i_from_play.word_sat};
      push_hist_r  <= {push_hist_r[LAT_HIST-2:0], i_from_play.node_push};
      shift_hist_r <= {shift_hist_r[LAT_HIST-2:0], i_from_play.seg_shift};
      mark_hist_r  <= {mark_hist_r[MARK_HIST-2:0], mark};
      close_hist_r <= {close_hist_r[MARK_HIST-2:0], mark_close};
      open_hist_r  <= {open_hist_r[MARK_HIST-2:0], mark_open};
      end_hist_r   <= {end_hist_r[MARK_HIST-2:0], mark_end};
    end
  end

  always_ff @(posedge i_clk) begin
    cfg_prev_r <= i_cfg;
  end

  // ==========================================================================
  // Unit contract
  // ==========================================================================

  // A learned ramp's words come every four cycles from its first word, four
  // cycles after its start update. Updates are at least four cycles apart.
  logic stream_ok;
  logic node_ok;
  logic field_ok;
  logic cfg_ok;

  assign stream_ok = !(i_from_play.word_start && !i_from_play.word)
                  && (i_from_play.word_start == learn_hist_r[3])
                  && walk_legal(walk_r, i_from_play.word, in_start)
                  && (!(i_from_play.word || i_from_play.learn_start) || (learn_hist_r[2:0] == '0))
                  && (!i_from_play.learn_start || o_to_play.room);
  assign node_ok   = (i_from_play.node_push == in_node);
  assign field_ok  = !in_start || ((i_from_play.seg_shift >= RLC_SHIFT_W'(RLC_SHIFT_MIN))
                                   && (i_from_play.seg_shift <= RLC_SHIFT_W'(RLC_SHIFT_MAX))
                                   && (32'(i_from_play.profile) < NUM_PROFILES));

  // Learning settings are refused while a learned ramp is in flight. A ramp
  // that starts between the verdict and the write has no word out yet.
  assign cfg_ok    = !cfg_change
                  || (flight_r == RLC_IN_FLIGHT_W'($countones(learn_hist_r[RLC_OUT_LAT-1:0])));

  // ==========================================================================
  // Reset and environment of the proof
  // ==========================================================================

  logic follow;

`ifdef FORMAL
  // The settings hold their first value, within the short latencies
  (* anyseq *)logic follow_free;
  rlc_learn_cfg_t cfg_r;
  logic           init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    cfg_r  <= cfg_r;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (i_cfg == cfg_r);
    assume (32'(cfg_r.meas_lat) <= LAT_MAX);
    assume (32'(cfg_r.lead) <= LEAD_MAX);
    if (i_rst_n) begin
      assume (stream_ok);
      assume (node_ok);
      assume (field_ok);
    end
  end

  assign follow = follow_free;
`else
  logic follow_r;

  always_ff @(posedge i_clk) begin
    follow_r <= ($urandom_range(7) == 0);
  end

  assign follow = follow_r;
`endif

  // ==========================================================================
  // Replay view
  // ==========================================================================

  logic [   RAMP_W-1:0] replay_ramp_r;
  walk_t                replay_walk;
  logic [    TAG_W-1:0] pop_tag;
  logic [          8:0] lat;
  logic [          9:0] lead;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_ramp_r <= '0;
    end else if (start_now) begin
      replay_ramp_r <= replay_ramp_r + RAMP_W'(1);
    end
  end

  assign replay_walk = '{span: span_r, win: win_r, age: age_r, shift: shift_r, pos: pos_r,
                         seg: seg_r, second: second_r, ramp: replay_ramp_r};

  always_comb begin
    if (start_now) begin
      pop_tag = {replay_ramp_r + RAMP_W'(1), SEG_IDX_W'(0)};
    end else if (second_r) begin
      pop_tag = {replay_ramp_r, SEG_IDX_W'(1)};
    end else begin
      pop_tag = {replay_ramp_r, step_seg + SEG_IDX_W'(2)};
    end
  end

  assign lat  = 9'(i_cfg.meas_lat) + 9'd1;
  assign lead = 10'(i_cfg.lead) + 10'd1;

  // ==========================================================================
  // Followed node
  // ==========================================================================

  // The solver chooses which pushed node to follow. In simulation about one
  // node in eight is followed.
  logic                  track_r;
  logic [     TAG_W-1:0] track_tag_r;
  logic [RLC_NODE_W-1:0] track_value_r;
  logic [ TRACK_AGE_W-1:0] track_age_r;
  logic [NODE_LVL_W-1:0] track_ahead_r;
  logic                  track_out;
  logic                  track_start;

  assign track_out   = track_r && node_pop && (track_ahead_r == '0);
  assign track_start = i_from_play.node_push && follow && (!track_r || track_out);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r       <= 1'b0;
      track_tag_r   <= '0;
      track_value_r <= '0;
      track_age_r   <= '0;
      track_ahead_r <= '0;
    end else if (track_start) begin
      track_r       <= 1'b1;
      track_tag_r   <= in_tag;
      track_value_r <= i_from_play.node_value;
      track_age_r   <= TRACK_AGE_W'(1);
      track_ahead_r <= node_level - NODE_LVL_W'(node_pop);
    end else if (track_out) begin
      track_r <= 1'b0;
    end else if (track_r) begin
      if (track_age_r != '1) begin
        track_age_r <= track_age_r + 1'b1;
      end
      if (node_pop) begin
        track_ahead_r <= track_ahead_r - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Node writes
  // ==========================================================================

  // The table takes one learning write in any four cycles
  logic [RLC_TICK_CYCLES-2:0] wr_hist_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_hist_r <= '0;
    end else begin
      wr_hist_r <= {wr_hist_r[RLC_TICK_CYCLES-3:0], wr_valid};
    end
  end

  // ==========================================================================
  // Ramps in the pipeline
  // ==========================================================================

  // A learned ramp waits for its first word, then as a start word, then as
  // the replay's span, then as its span end mark, and last in the update
  // stages until its retire event
  logic [SUM_W-1:0] word_count;
  logic [SUM_W-1:0] start_count;
  logic [SUM_W-1:0] push_count;
  logic [SUM_W-1:0] mark_count;
  logic [SUM_W-1:0] end_count;
  logic [SUM_W-1:0] ahead_count;
  logic [SUM_W-1:0] flight_expect;
  int               word_oldest;
  int               start_oldest;
  int               mark_oldest;

  always_comb begin
    word_count   = '0;
    start_count  = '0;
    push_count   = '0;
    ahead_count  = '0;
    word_oldest  = 0;
    start_oldest = 0;
    for (int i = 0; i < LAT_HIST; i++) begin
      if (i < 32'(lat)) begin
        word_count  = word_count + SUM_W'(word_hist_r[i]);
        start_count = start_count + SUM_W'(start_hist_r[i]);
        push_count  = push_count + SUM_W'(push_hist_r[i]);
        if (i >= 32'(track_age_r)) begin
          ahead_count = ahead_count + SUM_W'(push_hist_r[i]);
        end
        if (word_hist_r[i]) begin
          word_oldest = i;
        end
        if (start_hist_r[i]) begin
          start_oldest = i;
        end
      end
    end

    mark_count  = '0;
    end_count   = '0;
    mark_oldest = 0;
    for (int i = 0; i < MARK_HIST; i++) begin
      if (i < 32'(lead)) begin
        mark_count = mark_count + SUM_W'(mark_hist_r[i]);
        if (mark_hist_r[i]) begin
          mark_oldest = i;
        end
      end
      if (i <= 32'(lead)) begin
        end_count = end_count + SUM_W'(mark_hist_r[i] && end_hist_r[i]);
      end
    end

    flight_expect = SUM_W'($countones(learn_hist_r[RLC_OUT_LAT-1:0])) + start_count
                  + SUM_W'(span_r) + end_count + SUM_W'(u1_valid_r && u1_last_r)
                  + SUM_W'(u2_valid_r && u2_last_r) + SUM_W'(u3_valid_r && u3_last_r)
                  + SUM_W'(u4_last_r) + SUM_W'(retired);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // verilog_format: off
`ifdef FORMAL
  // Node order
  f_node_owned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !node_pop || !node_empty);

  f_node_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !track_out || (pop_tag == track_tag_r));

  f_node_time : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !track_r || ((track_out == (track_age_r == TRACK_AGE_W'(lat)))
                 && (track_age_r <= TRACK_AGE_W'(lat))));

  f_write_apart : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !wr_valid || (wr_hist_r == '0));

  // Ramps in flight
  f_flight_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flight_r <= MAX_FLIGHT);

  f_flight_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    SUM_W'(flight_r) == flight_expect);
`else
  a_env_stream : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stream_ok && node_ok && field_ok)
  else $error("fw_rlc_learn_props: playback stream off its contract");

  a_env_cfg : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cfg_change |-> cfg_ok)
  else $error("fw_rlc_learn_props: learning settings changed with a ramp in flight");

  a_node_owned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    node_pop |-> !node_empty)
  else $error("fw_rlc_learn_props: node popped from an empty queue");

  a_node_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    track_out |-> (pop_tag == track_tag_r) && (node_head == track_value_r))
  else $error("fw_rlc_learn_props: node %0d of ramp %0d used as node %0d of ramp %0d",
              track_tag_r[SEG_IDX_W-1:0], track_tag_r[TAG_W-1:SEG_IDX_W],
              pop_tag[SEG_IDX_W-1:0], pop_tag[TAG_W-1:SEG_IDX_W]);

  a_node_time : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    track_r |-> (track_out == (track_age_r == TRACK_AGE_W'(lat)))
                && (track_age_r <= TRACK_AGE_W'(lat)))
  else $error("fw_rlc_learn_props: node used %0d cycles after its push, not %0d", track_age_r,
              lat);

  a_write_apart : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_valid |-> wr_hist_r == '0)
  else $error("fw_rlc_learn_props: node writes closer than four cycles");

  a_flight_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flight_r <= MAX_FLIGHT)
  else $error("fw_rlc_learn_props: %0d learned ramps in flight", flight_r);

  a_flight_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    SUM_W'(flight_r) == flight_expect)
  else $error("fw_rlc_learn_props: %0d ramps in flight, %0d in the pipeline", flight_r,
              flight_expect);
`endif
  // verilog_format: on

  // ==========================================================================
  // Helper invariants
  // ==========================================================================

  // The replay walks the playback's word sequence MEAS_LAT + 1 cycles late.
  // The queues hold the words, shifts, nodes and marks of the last MEAS_LAT + 1
  // or LEAD + 1 cycles, heads first. They need the per-cycle state history,
  // so they run in the proof only.
`ifdef FORMAL
  walk_t [LAT_HIST-1:0]            walk_hist_r;
  logic  [LAT_HIST-1:0][TAG_W-1:0] tag_hist_r;
  logic                            settled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= 1'b0;
      for (int i = 0; i < LAT_HIST; i++) begin
        walk_hist_r[i]       <= '0;
        walk_hist_r[i].shift <= RLC_SHIFT_W'(RLC_SHIFT_RESET);
      end
      tag_hist_r <= '0;
    end else begin
      settled_r   <= 1'b1;
      walk_hist_r <= {walk_hist_r[LAT_HIST-2:0], walk_r};
      tag_hist_r  <= {tag_hist_r[LAT_HIST-2:0], in_tag};
    end
  end

  // The history is a run of the word sequence under the unit contract
  logic history_ok;

  always_comb begin
    history_ok = (walk_r == walk_step(walk_hist_r[0], word_hist_r[0], start_hist_r[0],
                                      shift_hist_r[0]));
    for (int i = 0; i < LAT_HIST; i++) begin
      if (i < LAT_HIST - 1) begin
        history_ok &= (walk_hist_r[i] == walk_step(walk_hist_r[i+1], word_hist_r[i+1],
                                                   start_hist_r[i+1], shift_hist_r[i+1]));
      end
      history_ok &= walk_legal(walk_hist_r[i], word_hist_r[i], start_hist_r[i]);
      history_ok &= (push_hist_r[i] == walk_node(walk_hist_r[i], word_hist_r[i],
                                                 start_hist_r[i]));
      history_ok &= !push_hist_r[i]
                 || (tag_hist_r[i] == walk_tag(walk_hist_r[i], start_hist_r[i]));
      history_ok &= (start_hist_r[i] == learn_hist_r[i+RLC_OUT_LAT]);
      history_ok &= (!start_hist_r[i] || word_hist_r[i]);
      for (int j = i + 1; (j <= i + 3) && (j < LEARN_HIST); j++) begin
        history_ok &= !(word_hist_r[i] && learn_hist_r[j]);
      end
    end
    for (int i = 0; i < LEARN_HIST; i++) begin
      for (int j = i + 1; (j <= i + 3) && (j < LEARN_HIST); j++) begin
        history_ok &= !(learn_hist_r[i] && learn_hist_r[j]);
      end
    end
  end

  // Marks come from words or span ends, at least four cycles apart
  logic marks_apart;

  always_comb begin
    marks_apart = !mark || ((mark_hist_r[2:0] == '0) && (mark_close || mark_end));
    for (int i = 0; i < MARK_HIST; i++) begin
      marks_apart &= !mark_hist_r[i] || close_hist_r[i] || end_hist_r[i];
      for (int j = i + 1; (j <= i + 3) && (j < MARK_HIST); j++) begin
        marks_apart &= !(mark_hist_r[i] && mark_hist_r[j]);
      end
    end
  end

  f_marks_apart : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    marks_apart);

  f_history : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    history_ok);

  f_replay_walk : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    replay_walk == walk_hist_r[lat-9'd1]);

  f_settings : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cfg == cfg_prev_r)
    && (!settled_r || ((9'(due_age_r) == lat) && (10'(mark_age_r) == lead))));

  f_word_queue : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (SUM_W'(word_level) == word_count)
    && (word_empty || ((word_stamp == RLC_MEAS_LAT_W'(now_r) - RLC_MEAS_LAT_W'(word_oldest + 1))
                       && (word_start == start_hist_r[word_oldest])
                       && (word_sat == sat_hist_r[word_oldest]))));

  f_shift_queue : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (SUM_W'(shift_level) == start_count)
    && (shift_empty || (shift_head == shift_hist_r[start_oldest])));

  f_node_queue : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    SUM_W'(node_level) == push_count);

  f_mark_queue : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (SUM_W'(mark_level) == mark_count)
    && (mark_empty || ((mark_stamp == now_r - TS_W'(mark_oldest + 1))
                       && (mark_head_close == close_hist_r[mark_oldest])
                       && (mark_head_open == open_hist_r[mark_oldest])
                       && (mark_head_end == end_hist_r[mark_oldest]))));

  // The mark queue's depth is not a power of two
  f_queue_pointers : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (word_wr_ptr - word_rd_ptr == WORD_PTR_W'(word_level))
    && (shift_wr_ptr - shift_rd_ptr == SHIFT_PTR_W'(shift_level))
    && (node_wr_ptr - node_rd_ptr == NODE_PTR_W'(node_level))
    && (32'(mark_level) <= MARK_DEPTH) && (32'(mark_wr_ptr) < MARK_DEPTH)
    && (32'(mark_rd_ptr) < MARK_DEPTH)
    && ((32'(mark_wr_ptr) + MARK_DEPTH - 32'(mark_rd_ptr)) % MARK_DEPTH
        == 32'(mark_level) % MARK_DEPTH));

  f_mark_out : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (end_r == (mark_hist_r[lead] && end_hist_r[lead]))
    && (close_r == (mark_hist_r[lead] && close_hist_r[lead])));

  // A mark moves through the update stages one a cycle, and a node write
  // leaves the last one
  logic stages_ok;

  always_comb begin
    stages_ok = (u1_valid_r == mark_hist_r[lead+10'd1])
             && (u2_valid_r == mark_hist_r[lead+10'd2])
             && (u3_valid_r == mark_hist_r[lead+10'd3])
             && (u4_valid_r == mark_hist_r[lead+10'd4]) && (!wr_valid || u4_valid_r);
    for (int j = 0; j < RLC_TICK_CYCLES - 1; j++) begin
      stages_ok &= !wr_hist_r[j] || mark_hist_r[lead+10'(j+5)];
    end
  end

  f_update_stages : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stages_ok);

  f_track_place : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !track_r || ((track_age_r != '0) && (track_age_r <= TRACK_AGE_W'(lat))
                 && push_hist_r[track_age_r-1'b1]
                 && (tag_hist_r[track_age_r-1'b1] == track_tag_r)
                 && (SUM_W'(track_ahead_r) == ahead_count)));
`endif

endmodule

bind fw_rlc_learn fw_rlc_learn_props #(
  .NUM_PROFILES(NUM_PROFILES),
  .TS_W        (TS_W)
) u_learn_props (
  .i_clk          (i_clk),
  .i_rst_n        (i_rst_n),
  .i_cfg          (i_cfg),
  .i_from_play    (i_from_play),
  .o_to_play      (o_to_play),
  .retired        (events.retired),
  .wr_valid       (o_wr.valid),
  .flight_r       (flight_r),
  .now_r          (now_r),
  .node_pop       (u_replay.node_pop),
  .start_now      (u_replay.start_now),
  .span_r         (u_replay.span_r),
  .win_r          (u_replay.win_r),
  .age_r          (u_replay.age_r),
  .shift_r        (u_replay.shift_r),
  .pos_r          (u_replay.pos_r),
  .seg_r          (u_replay.seg_r),
  .second_r       (u_replay.second_r),
  .step_seg       (u_replay.step_seg),
  .due_age_r      (u_replay.due_age_r),
  .word_empty     (u_replay.word_empty),
  .word_level     (u_replay.word_level),
  .word_stamp     (u_replay.word_head.stamp),
  .word_start     (u_replay.word_head.start),
  .word_sat       (u_replay.word_head.sat),
  .shift_empty    (u_replay.shift_empty),
  .shift_level    (u_replay.shift_level),
  .shift_head     (u_replay.shift_head),
  .node_empty     (u_replay.node_empty),
  .node_level     (u_replay.node_level),
  .node_head      (u_replay.node_head),
  .mark           (mark),
  .mark_close     (mark_close),
  .mark_open      (mark_open),
  .mark_end       (mark_end),
  .word_wr_ptr    (u_replay.u_words.wr_ptr_r),
  .word_rd_ptr    (u_replay.u_words.rd_ptr_r),
  .shift_wr_ptr   (u_replay.u_shifts.wr_ptr_r),
  .shift_rd_ptr   (u_replay.u_shifts.rd_ptr_r),
  .node_wr_ptr    (u_replay.u_nodes.wr_ptr_r),
  .node_rd_ptr    (u_replay.u_nodes.rd_ptr_r),
  .mark_empty     (u_window.mark_empty),
  .mark_level     (u_window.mark_level),
  .mark_stamp     (u_window.mark_head.stamp),
  .mark_head_close(u_window.mark_head.close),
  .mark_head_open (u_window.mark_head.open),
  .mark_head_end  (u_window.mark_head.ends),
  .mark_age_r     (u_window.mark_age_r),
  .close_r        (u_window.close_r),
  .end_r          (u_window.end_r),
  .mark_wr_ptr    (u_window.u_marks.wr_ptr_r),
  .mark_rd_ptr    (u_window.u_marks.rd_ptr_r),
  .u1_valid_r     (u_update.u1_valid_r),
  .u1_last_r      (u_update.u1_last_r),
  .u2_valid_r     (u_update.u2_valid_r),
  .u2_last_r      (u_update.u2_last_r),
  .u3_valid_r     (u_update.u3_valid_r),
  .u3_last_r      (u_update.u3_last_r),
  .u4_valid_r     (u_update.u4_valid_r),
  .u4_last_r      (u_update.u4_last_r)
);
