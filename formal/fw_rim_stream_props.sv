// ============================================================================
// fw_rim_stream_props.sv : block stream order, drain bound and settings
// ============================================================================

module fw_rim_stream_props
  import fw_rim_pkg::*;
#(
  parameter int NUM_RX     = RIM_MAX_RX,
  parameter int DEPTH      = RIM_DEPTH,
  parameter int DELAY      = RIM_DELAY,
  parameter int APPLY_GAP  = RIM_APPLY_GAP,
  parameter int ADDR_W     = $clog2(DEPTH),
  parameter int CNT_W      = ADDR_W + 1,
  parameter int AGE_W      = $clog2(DELAY + 5),
  parameter int GAP_W      = $clog2(APPLY_GAP) + 1,
  parameter int OUT_TAGS_W = 2 * RIM_RPT_W + 4,
  parameter int NEXT_W     = $clog2(RIM_GAP_MAX + 1)
) (
  input logic                              i_clk,
  input logic                              i_rst_n,
  input logic                              i_smp_valid,
  input logic                              i_smp_first,
  input logic                              i_smp_last,
  input logic [NUM_RX*RIM_SMP_W-1:0]       i_smp_data,
  input logic                              o_smp_valid,
  input logic                              o_smp_first,
  input logic                              o_smp_last,
  input logic [NUM_RX*RIM_SMP_W-1:0]       o_smp_data,
  input logic                              o_rpt_valid,
  input logic                              o_rpt_tag_error,
  input logic                              take,
  input rim_settings_t [1:0]               active,
  input rim_vec_t                          in_vec,
  input logic [NUM_RX*RIM_SMP_W-1:0]       in_data,
  input rim_launch_t                       launch,
  input logic [NUM_RX*RIM_SMP_W-1:0]       rd_data,
  input rim_mask_info_t                    mask_info,

  // Input unit
  input logic                              in_valid_r,
  input logic                              in_first_r,
  input logic                              in_last_r,
  input logic [NUM_RX*RIM_SMP_W-1:0]       in_data_r,
  input logic                              in_open_r,
  input logic [RIM_IDX_W-1:0]              in_ptr_r,
  input logic [GAP_W-1:0]                  in_gap_r,
  input logic                              in_sel_r,
  input logic                              in_accept,

  // Detector stages
  input rim_vec_t                          det_1_r,
  input rim_vec_t                          det_2_r,
  input rim_vec_t                          det_3_r,

  // Store and its followed vector
  input logic                              follow_r,
  input logic                              start_follow,
  input logic                              follow_launch,
  input logic [3:0]                        read_phase_r,
  input logic [ADDR_W-1:0]                 slot_r,
  input logic [NUM_RX*RIM_SMP_W-1:0]       data_r,
  input logic                              first_r,
  input logic                              sel_r,
  input logic                              last_r,
  input logic                              tag_r,
  input logic [AGE_W-1:0]                  close_age_r,
  input logic [ADDR_W-1:0]                 write_slot_r,
  input logic                              write_open_r,
  input rim_vec_t                          vec_1_r,
  input rim_vec_t                          vec_2_r,
  input rim_vec_t                          vec_3_r,

  // Mask stages
  input logic [4:1]                        mask_valid,
  input logic [4:1]                        mask_first,
  input logic [4:1]                        mask_last,
  input logic [4:1]                        mask_tag,
  input logic [4:1]                        mask_sel,
  input logic [NUM_RX-1:0]                 bridge_found,
  input logic [NUM_RX-1:0][NEXT_W-1:0]     bridge_next,

  // Output stages
  input logic [2:1]                        out_valid,
  input logic [2:1][OUT_TAGS_W-1:0]        out_tags,
  input logic [2:1][NUM_RX*RIM_SMP_W-1:0]  out_sample,
  input logic [2:1][NUM_RX-1:0]            out_zero,
  input logic [2:1][NUM_RX-1:0]            out_taper
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int DATA_W        = NUM_RX * RIM_SMP_W;

  // The close of a chirp presented in cycle C reaches fw_rim_in's output in
  // cycle C + 2, where the age counts from, so the drain bound of
  // C + OUT_LAT + DELAY is an age of LEAVE_BY
  localparam int LEAVE_BY      = RIM_OUT_LAT + DELAY - RIM_IN_LAT;
  localparam int LAUNCH_BY     = DELAY + 3;
  localparam int POST_END      = RIM_MASK_LAT + RIM_OUT_STAGES + 1;
  localparam int TOP_AGE_W     = $clog2(LEAVE_BY + 2);
  localparam int BEHIND_W      = $clog2(LEAVE_BY + 2);

  // Vectors accepted after one that is still in flight, at most
  localparam int STALE_GAP_MAX = LAUNCH_BY + POST_END;

  localparam logic [TOP_AGE_W-1:0] TOP_AGE_FULL = TOP_AGE_W'(LEAVE_BY + 1);

  typedef logic [ADDR_W-1:0] slot_t;

  function automatic logic [CNT_W-1:0] span(input slot_t from, input slot_t to);
    return CNT_W'(slot_t'(to - from));
  endfunction

  function automatic logic closes(input rim_vec_t vec);
    return vec.valid && (vec.last || vec.err_close);
  endfunction

  // ==========================================================================
  // Reference of the input tags
  // ==========================================================================

  // Presented vectors one and two cycles back, with the outcome of 3.1
  typedef struct packed {
    logic              valid;
    logic              first;
    logic              last;
    logic              accept;
    logic              err_close;
    logic [DATA_W-1:0] data;
  } present_t;

  present_t present;
  present_t present_1_r;
  present_t present_2_r;
  logic     open_r;

  always_comb begin
    present.valid     = i_smp_valid;
    present.first     = i_smp_first;
    present.last      = i_smp_last;
    present.accept    = i_smp_valid && (i_smp_first || open_r);
    present.err_close = i_smp_valid && i_smp_first && open_r;
    present.data      = i_smp_data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      present_1_r <= '0;
      present_2_r <= '0;
      open_r      <= 1'b0;
    end else begin
      present_1_r <= present;
      present_2_r <= present_1_r;
      if (present.accept) begin
        open_r <= !i_smp_last;
      end
    end
  end

  // ==========================================================================
  // Followed vector after its launch
  // ==========================================================================

  // The store's property module picks the followed vector as it enters the
  // store and holds its tags and data until it leaves the block. post_r
  // counts the cycles from its launch, and the output is in cycle POST_END.
  logic                   in_flight;
  logic [3:0]             post_r;
  logic [TOP_AGE_W-1:0]   top_age_r;
  logic [BEHIND_W-1:0]    behind_r;
  logic [7:0]             launched_r;
  logic                   suppress;
  logic                   leaving;

  assign in_flight = follow_r || (post_r != '0);
  assign suppress  = (active[sel_r].mode == RIM_MODE_SUPPRESS);
  assign leaving   = (post_r == 4'(POST_END));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      post_r <= '0;
    end else if (follow_launch) begin
      post_r <= 4'd1;
    end else if (leaving) begin
      post_r <= '0;
    end else if (post_r != '0) begin
      post_r <= post_r + 4'd1;
    end
  end

  // Cycles since the close of the followed vector's chirp at fw_rim_in's
  // output, and vectors accepted after it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      top_age_r <= '0;
      behind_r  <= '0;
    end else if (start_follow) begin
      top_age_r <= in_vec.last ? TOP_AGE_W'(1) : '0;
      behind_r  <= BEHIND_W'(in_accept);
    end else begin
      if (in_flight && (top_age_r == '0) && closes(in_vec)) begin
        top_age_r <= TOP_AGE_W'(1);
      end else if ((top_age_r != '0) && (top_age_r != TOP_AGE_FULL)) begin
        top_age_r <= top_age_r + TOP_AGE_W'(1);
      end
      if (in_flight && in_accept && (behind_r != '1)) begin
        behind_r <= behind_r + BEHIND_W'(1);
      end
    end
  end

  // Launches of the last eight cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launched_r <= '0;
    end else begin
      launched_r <= {launched_r[6:0], launch.valid};
    end
  end

  // ==========================================================================
  // Look-ahead of the vector in mask stage 4
  // ==========================================================================

  // The bridge takes the nearest detection after the vector, at offset
  // bridge_next + 1, which must lie within the launch's look-ahead
  logic [3:1][RIM_LOOK_W-1:0] ahead_r;
  logic [NUM_RX-1:0]          bridge_in_chirp;

  always_ff @(posedge i_clk) begin
    ahead_r <= {ahead_r[2:1], launch.ahead};
  end

  always_comb begin
    for (int c = 0; c < NUM_RX; c++) begin
      bridge_in_chirp[c] = !bridge_found[c] || (RIM_LOOK_W'(bridge_next[c]) < ahead_r[3]);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // verilog_format: off
`ifdef FORMAL
  // Accepted vectors as section 3.1 names them
  f_in_regs : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (in_valid_r == present_1_r.valid) && (in_first_r == (present_1_r.valid && present_1_r.first))
    && (in_last_r == (present_1_r.valid && present_1_r.last))
    && (!present_1_r.valid || (in_data_r == present_1_r.data))
    && (open_r == (present_1_r.accept ? !present_1_r.last : in_open_r)));

  f_in_accept : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (in_vec.valid == present_2_r.accept) && (in_vec.first == (present_2_r.accept && present_2_r.first))
    && (in_vec.last == (present_2_r.accept && present_2_r.last))
    && (in_vec.err_close == present_2_r.err_close) && (!in_vec.valid || (in_data == present_2_r.data)));

  f_in_slot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (in_ptr_r[ADDR_W-1:0] == write_slot_r + slot_t'(in_vec.valid))
    && (!in_vec.valid || ((in_vec.idx == in_ptr_r - RIM_IDX_W'(1)) && (in_vec.sel == in_sel_r)))
    && (in_open_r == (in_vec.valid ? !in_vec.last : write_open_r)));

  f_det_stages : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (det_1_r == vec_1_r) && (det_2_r == vec_2_r) && (det_3_r == vec_3_r));

  // One output for every launch, RIM_MASK_LAT + RIM_OUT_STAGES cycles later
  f_out_stages : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (mask_valid == launched_r[3:0]) && (mask_info.valid == launched_r[4])
    && (out_valid == launched_r[6:5]) && (o_smp_valid == launched_r[7]));

  // Followed vector after its launch
  f_post_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (post_r == read_phase_r) && !(follow_r && (post_r != '0)));

  f_post_mask : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !((post_r >= 4'd2) && (post_r <= 4'd5))
    || (mask_valid[post_r-1] && (mask_first[post_r-1] == first_r)
        && (mask_last[post_r-1] == last_r) && (mask_tag[post_r-1] == tag_r)
        && (mask_sel[post_r-1] == sel_r)));

  f_post_info : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (post_r != 4'd6)
    || (mask_info.valid && (mask_info.first == first_r) && (mask_info.last == last_r)
        && (mask_info.tag_error == tag_r) && (mask_info.sel == sel_r)
        && (rd_data == data_r)));

  f_post_out : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !((post_r == 4'd7) || (post_r == 4'd8))
    || (out_valid[post_r-6] && (out_tags[post_r-6][OUT_TAGS_W-1] == first_r)
        && (out_tags[post_r-6][OUT_TAGS_W-2] == last_r)
        && (out_tags[post_r-6][OUT_TAGS_W-3] == tag_r)
        && (out_sample[post_r-6] == data_r)
        && (suppress || ((out_zero[post_r-6] == '0) && (out_taper[post_r-6] == '0)))));

  // Every accepted vector leaves in order with its own tags and data, which
  // only SUPPRESS changes
  f_leave : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !leaving
    || (o_smp_valid && (o_smp_first == first_r) && (o_smp_last == last_r)
        && (o_rpt_valid == last_r) && (o_rpt_tag_error == (last_r && tag_r))
        && (suppress || (o_smp_data == data_r))));

  // Drain bound from the close
  f_age_store : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !follow_r || (TOP_AGE_W'(close_age_r) == top_age_r));

  f_age_post : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (post_r == '0) || (top_age_r == '0) || (top_age_r <= TOP_AGE_W'(LAUNCH_BY) + TOP_AGE_W'(post_r)));

  f_drain_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(in_flight && (top_age_r != '0))
    || ((top_age_r <= TOP_AGE_W'(LEAVE_BY)) && ((top_age_r < TOP_AGE_W'(LEAVE_BY)) || leaving)));

  // No settings copy is replaced while a vector that uses it is in flight
  f_behind_store : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !follow_r || (CNT_W'(behind_r) == span(slot_r + slot_t'(1), write_slot_r) + CNT_W'(in_vec.valid)));

  f_behind_post : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (post_r == '0) || (behind_r <= BEHIND_W'(LAUNCH_BY) + BEHIND_W'(post_r)));

  f_gap_behind : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(in_flight && (sel_r != in_sel_r)) || (GAP_W'(behind_r) >= in_gap_r));

  f_take_clear : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(in_flight && take) || (sel_r == in_sel_r));

  // Any APPLY_GAP above DELAY + 12 keeps the copies apart
  f_stale_gap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(in_flight && (sel_r != in_sel_r)) || (in_gap_r <= GAP_W'(STALE_GAP_MAX)));

  // The bridge never reaches a detection past the chirp's end
  f_bridge_reach : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !mask_valid[3] || (bridge_in_chirp == '1));
`else
  a_in_accept : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_vec.valid == present_2_r.accept && in_vec.first == (present_2_r.accept && present_2_r.first)
    && in_vec.last == (present_2_r.accept && present_2_r.last)
    && in_vec.err_close == present_2_r.err_close && (!in_vec.valid || in_data == present_2_r.data))
  else $error("fw_rim_stream_props: accepted vector differs from the tag rules");

  a_out_stages : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    launched_r[7] || o_smp_valid |-> launched_r[7] && o_smp_valid)
  else $error("fw_rim_stream_props: output %0d, launch eight cycles before %0d", o_smp_valid,
              launched_r[7]);

  a_leave : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    leaving |-> o_smp_valid && o_smp_first == first_r && o_smp_last == last_r
                && o_rpt_valid == last_r && o_rpt_tag_error == (last_r && tag_r)
                && (suppress || o_smp_data == data_r))
  else $error("fw_rim_stream_props: output %h is not the followed vector %h", o_smp_data,
              data_r);

  a_drain_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_flight && top_age_r != '0 |->
      top_age_r <= TOP_AGE_W'(LEAVE_BY) && (top_age_r < TOP_AGE_W'(LEAVE_BY) || leaving))
  else $error("fw_rim_stream_props: vector of a closed chirp held past the drain bound");

  a_take_clear : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_flight && take |-> sel_r == in_sel_r)
  else $error("fw_rim_stream_props: settings copy %0d replaced under a vector in flight",
              sel_r);

  a_stale_gap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_flight && sel_r != in_sel_r |-> in_gap_r <= GAP_W'(STALE_GAP_MAX))
  else $error("fw_rim_stream_props: %0d vectors accepted since a change under a vector in flight",
              in_gap_r);

  a_bridge_reach : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mask_valid[3] |-> bridge_in_chirp == '1)
  else $error("fw_rim_stream_props: bridge to a detection past the chirp's end, look-ahead %0d",
              ahead_r[3]);
`endif
  // verilog_format: on

endmodule

bind fw_rim_top fw_rim_stream_props #(
  .NUM_RX   (NUM_RX),
  .DEPTH    (DEPTH),
  .DELAY    (DELAY),
  .APPLY_GAP(APPLY_GAP)
) u_stream_props (
  .i_clk          (i_clk),
  .i_rst_n        (i_rst_n),
  .i_smp_valid    (i_smp_valid),
  .i_smp_first    (i_smp_first),
  .i_smp_last     (i_smp_last),
  .i_smp_data     (i_smp_data),
  .o_smp_valid    (o_smp_valid),
  .o_smp_first    (o_smp_first),
  .o_smp_last     (o_smp_last),
  .o_smp_data     (o_smp_data),
  .o_rpt_valid    (o_rpt_valid),
  .o_rpt_tag_error(o_rpt_tag_error),
  .take           (take),
  .active         (active),
  .in_vec         (in_vec),
  .in_data        (in_data),
  .launch         (launch),
  .rd_data        (rd_data),
  .mask_info      (mask_info),
  .in_valid_r     (u_in.in_valid_r),
  .in_first_r     (u_in.in_first_r),
  .in_last_r      (u_in.in_last_r),
  .in_data_r      (u_in.in_data_r),
  .in_open_r      (u_in.open_r),
  .in_ptr_r       (u_in.wr_ptr_r),
  .in_gap_r       (u_in.gap_r),
  .in_sel_r       (u_in.sel_r),
  .in_accept      (u_in.accept),
  .det_1_r        (u_detect.s1_vec_r),
  .det_2_r        (u_detect.s2_vec_r),
  .det_3_r        (det_vec),
  .follow_r       (u_store.u_store_props.follow_r),
  .start_follow   (u_store.u_store_props.start_follow),
  .follow_launch  (u_store.u_store_props.follow_launch),
  .read_phase_r   (u_store.u_store_props.read_phase_r),
  .slot_r         (u_store.u_store_props.slot_r),
  .data_r         (u_store.u_store_props.data_r),
  .first_r        (u_store.u_store_props.first_r),
  .sel_r          (u_store.u_store_props.sel_r),
  .last_r         (u_store.u_store_props.last_r),
  .tag_r          (u_store.u_store_props.tag_r),
  .close_age_r    (u_store.u_store_props.close_age_r),
  .write_slot_r   (u_store.u_store_props.write_slot_r),
  .write_open_r   (u_store.u_store_props.write_open_r),
  .vec_1_r        (u_store.u_store_props.vec_1_r),
  .vec_2_r        (u_store.u_store_props.vec_2_r),
  .vec_3_r        (u_store.u_store_props.vec_3_r),
  .mask_valid     ({u_mask.s4_valid_r, u_mask.s3_valid_r, u_mask.s2_valid_r, u_mask.s1_valid_r}),
  .mask_first     ({u_mask.s4_first_r, u_mask.s3_first_r, u_mask.s2_first_r, u_mask.s1_first_r}),
  .mask_last      ({u_mask.s4_last_r, u_mask.s3_last_r, u_mask.s2_last_r, u_mask.s1_last_r}),
  .mask_tag       ({u_mask.s4_tag_r, u_mask.s3_tag_r, u_mask.s2_tag_r, u_mask.s1_tag_r}),
  .mask_sel       ({u_mask.s4_sel_r, u_mask.s3_sel_r, u_mask.s2_sel_r, u_mask.s1_sel_r}),
  .bridge_found   (u_mask.s3_next_found_r),
  .bridge_next    (u_mask.s3_next_r),
  .out_valid      ({u_out.s2_valid_r, u_out.s1_valid_r}),
  .out_tags       ({u_out.s2_tags_r, u_out.s1_tags_r}),
  .out_sample     ({u_out.s2_sample_r, u_out.s1_sample_r}),
  .out_zero       ({u_out.s2_zero_r, u_out.s1_zero_r}),
  .out_taper      ({u_out.s2_taper_r, u_out.s1_taper_r})
);
