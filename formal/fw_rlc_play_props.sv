// ============================================================================
// fw_rlc_play_props.sv : node reads and the stream to learning
// ============================================================================

module fw_rlc_play_props
  import fw_rlc_pkg::*;
#(
  parameter int NUM_PROFILES = 16,
  parameter int SEG_W        = RLC_SHIFT_MAX,
  parameter int SEG_IDX_W    = RLC_NODE_IDX_W + 1,
  parameter int GAP_W        = 3
) (
  input logic                        i_clk,
  input logic                        i_rst_n,
  input logic                        i_fcw_valid,
  input rlc_shadow_t                 i_shadow,
  input logic                        o_rd_valid,
  input logic [RLC_TABLE_ADDR_W-1:0] o_rd_addr,
  input rlc_play_to_learn_t          o_to_learn,
  input rlc_learn_to_play_t          i_from_learn,
  input logic                        live_r,
  input logic [           GAP_W-1:0] gap_r,
  input logic                        applied_r,
  input logic                        learned_r,
  input logic [   RLC_PROFILE_W-1:0] profile_r,
  input logic [     RLC_SHIFT_W-1:0] shift_r,
  input logic [           SEG_W-1:0] pos_r,
  input logic [       SEG_IDX_W-1:0] seg_r,
  input logic                        s1_valid_r,
  input logic                        s2_valid_r,
  input logic                        s3_valid_r,
  input logic                        ret_read,
  input logic                        data_read
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int RAMP_W = 8;
  localparam int DELAY  = RLC_OUT_LAT;

  localparam logic [          1:0] LAST_AGE   = 2'(RLC_TICK_CYCLES - 1);
  localparam logic [SEG_IDX_W-1:0] LAST_NODE  = SEG_IDX_W'(RLC_NODES - 1);
  localparam logic [SEG_IDX_W-1:0] PAST_NODES = SEG_IDX_W'(RLC_NODES);
  localparam logic [SEG_IDX_W-1:0] LAST_AHEAD = SEG_IDX_W'(RLC_NODES - 3);

  // Word sequence state of the stream, as fw_rlc_learn_props follows it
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

  // Ramp state of the playback at an update
  typedef struct packed {
    logic                   learned;
    logic [GAP_W-1:0]       gap;
    logic [RLC_SHIFT_W-1:0] shift;
    logic [SEG_W-1:0]       pos;
    logic [SEG_IDX_W-1:0]   seg;
  } ramp_t;

  // ==========================================================================
  // Word sequence
  // ==========================================================================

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

  function automatic logic walk_node(input walk_t walk, input logic word, input logic start);
    logic [SEG_W-1:0]     pos;
    logic [SEG_IDX_W-1:0] seg;
    {pos, seg} = walk_advance(walk);
    return start || walk.second
        || (word && !start && (pos == SEG_W'(1)) && (seg <= LAST_AHEAD));
  endfunction

  function automatic logic walk_legal(input walk_t walk, input logic word, input logic start);
    return (!(word && !start) || (walk.span && (walk.age == LAST_AGE)))
        && (!start || !walk.span || (walk.age == LAST_AGE));
  endfunction

  // ==========================================================================
  // Stream to learning
  // ==========================================================================

  walk_t                       walk_r;
  logic                        out_start;
  logic [RLC_TICK_CYCLES-1:0]  learn_hist_r;
  logic [RLC_TICK_CYCLES-2:0]  fcw_hist_r;
  logic [RLC_TICK_CYCLES-2:0]  rd_hist_r;
  logic                        stream_ok;
  logic                        node_ok;
  logic                        field_ok;
  logic                        read_ok;

  assign out_start = o_to_learn.word && o_to_learn.word_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r       <= '0;
      walk_r.shift <= RLC_SHIFT_W'(RLC_SHIFT_RESET);
      learn_hist_r <= '0;
      fcw_hist_r   <= '0;
      rd_hist_r    <= '0;
    end else begin
      walk_r       <= walk_step(walk_r, o_to_learn.word, out_start, o_to_learn.seg_shift);
      learn_hist_r <= {learn_hist_r[RLC_TICK_CYCLES-2:0], o_to_learn.learn_start};
      fcw_hist_r   <= {fcw_hist_r[RLC_TICK_CYCLES-3:0], i_fcw_valid};
      rd_hist_r    <= {rd_hist_r[RLC_TICK_CYCLES-3:0], o_rd_valid};
    end
  end

  // The contract that fw_rlc_learn_props takes for the learning unit
  assign stream_ok = !(o_to_learn.word_start && !o_to_learn.word)
                  && (o_to_learn.word_start == learn_hist_r[RLC_TICK_CYCLES-1])
                  && walk_legal(walk_r, o_to_learn.word, out_start)
                  && (!(o_to_learn.word || o_to_learn.learn_start)
                      || (learn_hist_r[RLC_TICK_CYCLES-2:0] == '0))
                  && (!o_to_learn.learn_start || i_from_learn.room);
  assign node_ok   = (o_to_learn.node_push == walk_node(walk_r, o_to_learn.word, out_start));
  assign field_ok  = !out_start || ((o_to_learn.seg_shift >= RLC_SHIFT_W'(RLC_SHIFT_MIN))
                                    && (o_to_learn.seg_shift <= RLC_SHIFT_W'(RLC_SHIFT_MAX))
                                    && (32'(o_to_learn.profile) < NUM_PROFILES));

  // The contract that fw_rlc_table_props takes for the node table
  assign read_ok = !o_rd_valid || (($countones(rd_hist_r) <= 1)
                                   && (32'(o_rd_addr[RLC_TABLE_ADDR_W-1:RLC_NODE_IDX_W])
                                       < NUM_PROFILES));

  // ==========================================================================
  // Reset and environment of the proof
  // ==========================================================================

  // Updates are at least four cycles apart, and the registers keep the
  // segment shift of every profile of the build within its limits
  logic shift_ok;

  always_comb begin
    shift_ok = 1'b1;
    for (int q = 0; q < NUM_PROFILES; q++) begin
      shift_ok &= (i_shadow.seg_shift[q] >= RLC_SHIFT_W'(RLC_SHIFT_MIN))
               && (i_shadow.seg_shift[q] <= RLC_SHIFT_W'(RLC_SHIFT_MAX));
    end
  end

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_fcw_valid || (fcw_hist_r == '0));
      assume (shift_ok);
    end
  end
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================

  // verilog_format: off
`ifdef FORMAL
  f_stream : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stream_ok && node_ok && field_ok);

  f_reads : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_ok);
`else
  a_env_updates : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fcw_valid |-> fcw_hist_r == '0)
  else $error("fw_rlc_play_props: updates closer than four cycles");

  a_env_shift : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    shift_ok)
  else $error("fw_rlc_play_props: segment shift outside its limits");

  a_stream : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stream_ok && node_ok && field_ok)
  else $error("fw_rlc_play_props: stream to learning off its contract");

  a_reads : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_valid |-> read_ok)
  else $error("fw_rlc_play_props: node read off the table's contract");
`endif
  // verilog_format: on

  // ==========================================================================
  // Ramp state four cycles back
  // ==========================================================================

  // The stream describes the playback's ramp four cycles late
  ramp_t [DELAY-1:0] ramp_hist_r;
  ramp_t             ramp_now;
  ramp_t             ramp_out;
  logic              state_ok;
  logic              pipes_ok;
  logic              ramp_ok;

  assign ramp_now = '{learned: learned_r && live_r, gap: gap_r, shift: shift_r, pos: pos_r,
                      seg: seg_r};
  assign ramp_out = ramp_hist_r[DELAY-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ramp_hist_r <= '0;
      for (int i = 0; i < DELAY; i++) begin
        ramp_hist_r[i].shift <= RLC_SHIFT_W'(RLC_SHIFT_RESET);
      end
    end else begin
      ramp_hist_r <= {ramp_hist_r[DELAY-2:0], ramp_now};
    end
  end

  assign state_ok = (walk_r.span == ramp_out.learned)
                 && (!walk_r.span || ((32'(walk_r.age) + 1 == 32'(ramp_out.gap))
                                      && (walk_r.shift == ramp_out.shift)
                                      && (walk_r.pos == ramp_out.pos)
                                      && (walk_r.seg == ramp_out.seg)));
  assign pipes_ok = ({s3_valid_r, s2_valid_r, s1_valid_r} == fcw_hist_r)
                 && ({data_read, ret_read} == rd_hist_r[1:0]);
  assign ramp_ok  = (!learned_r || applied_r) && (!applied_r || (32'(profile_r) < NUM_PROFILES))
                 && (!live_r || (gap_r != '0)) && (32'(gap_r) <= RLC_TICK_CYCLES);

  // ==========================================================================
  // Helper invariants
  // ==========================================================================

  // verilog_format: off
`ifdef FORMAL
  f_stream_state : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_ok);

  f_pipelines : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pipes_ok);

  f_ramp_state : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ramp_ok);
`else
  a_stream_state : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_ok)
  else $error("fw_rlc_play_props: stream out of step with the ramp four cycles back");

  a_pipelines : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pipes_ok)
  else $error("fw_rlc_play_props: update or read pipeline out of step");

  a_ramp_state : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ramp_ok)
  else $error("fw_rlc_play_props: ramp state inconsistent");
`endif
  // verilog_format: on

endmodule

bind fw_rlc_play fw_rlc_play_props #(
  .NUM_PROFILES(NUM_PROFILES),
  .SEG_W       (SEG_W),
  .SEG_IDX_W   (SEG_IDX_W),
  .GAP_W       (GAP_W)
) u_play_props (
  .i_clk       (i_clk),
  .i_rst_n     (i_rst_n),
  .i_fcw_valid (i_fcw_valid),
  .i_shadow    (i_shadow),
  .o_rd_valid  (o_rd_valid),
  .o_rd_addr   (o_rd_addr),
  .o_to_learn  (o_to_learn),
  .i_from_learn(i_from_learn),
  .live_r      (live_r),
  .gap_r       (gap_r),
  .applied_r   (applied_r),
  .learned_r   (learned_r),
  .profile_r   (profile_r),
  .shift_r     (shift_r),
  .pos_r       (pos_r),
  .seg_r       (seg_r),
  .s1_valid_r  (s1_valid_r),
  .s2_valid_r  (s2_valid_r),
  .s3_valid_r  (s3_valid_r),
  .ret_read    (ret_kind_r != RD_NONE),
  .data_read   (data_kind_r != RD_NONE)
);
