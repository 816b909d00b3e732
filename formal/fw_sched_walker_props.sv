// ============================================================================
// fw_sched_walker_props.sv : descriptor handshake, chirp count and times
// ============================================================================

module fw_sched_walker_props
  import fw_pkg::*;
#(
  parameter int NUM_PROFILES = 16
) (
  input logic                            i_clk,
  input logic                            i_rst_n,
  input logic                            i_start,
  input logic                            i_flush,
  input subframe_t   [MAX_SUBFRAMES-1:0] i_subframes,
  input logic        [   SUBFRAME_W-1:0] i_last_subframe,
  input txrx_cfg_t                       i_txrx,
  input profile_t    [ MAX_PROFILES-1:0] i_profiles,
  input chirp_desc_t                     o_desc,
  input logic        [         FT_W-1:0] o_frame_end_time,
  input logic                            o_valid,
  input logic                            i_ready,
  input logic                            walking_r,
  input logic                            stage_busy,
  input logic                            stage_legal,
  input logic                            stage_early,
  input logic                            stage_read,
  input logic                            stage_done,
  input logic                            in_flight,
  input logic        [             31:0] idx_r,
  input logic                            first_r,
  input logic        [         FT_W-1:0] start_time_r,
  input chirp_desc_t                     work_r,
  input logic        [         FT_W-1:0] work_gap_r,
  input logic        [         FT_W-1:0] work_fe_r
);

  localparam int PRODUCT_W = CYC16_W + ADC_DIV_W;

  // The solver does not finish comparing the ADC window product with the
  // resolver's split multiply, so the proof leaves A_OFF to simulation.
`ifdef FORMAL
  localparam bit SKIP_WINDOW = 1'b1;
`else
  localparam bit SKIP_WINDOW = 1'b0;
`endif

  // ==========================================================================
  // Reset
  // ==========================================================================

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end
`endif

  // ==========================================================================
  // Previous output
  // ==========================================================================

  logic                         past_valid_r;
  logic                         hold_r;
  logic                         loaded_r;
  logic                         loaded;
  chirp_desc_t                  desc_r;
  logic        [      FT_W-1:0] frame_end_r;
  logic        [          31:0] count_r;
  logic                         fresh_r;
  logic        [      FT_W-1:0] prev_end_r;
  logic                         prev_burst_end_r;
  logic        [SUBFRAME_W-1:0] prev_subframe_r;

  // A descriptor is new when the output was free or taken in the last cycle
  assign loaded = loaded_r && o_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      past_valid_r <= 1'b0;
      hold_r       <= 1'b0;
      loaded_r     <= 1'b0;
    end else begin
      past_valid_r <= 1'b1;
      hold_r       <= o_valid && !i_ready && !i_flush && !i_start;
      loaded_r     <= !i_flush && !i_start && (!o_valid || i_ready);
    end
  end

  always_ff @(posedge i_clk) begin
    desc_r      <= o_desc;
    frame_end_r <= o_frame_end_time;
  end

  // Chirps handed over since the walk started, the index wraps like idx
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      count_r          <= '0;
      fresh_r          <= 1'b1;
      prev_end_r       <= '0;
      prev_burst_end_r <= 1'b0;
      prev_subframe_r  <= '0;
    end else if (loaded) begin
      count_r          <= count_r + 1'b1;
      fresh_r          <= 1'b0;
      prev_end_r       <= o_desc.t_end;
      prev_burst_end_r <= o_desc.last_of_burst;
      prev_subframe_r  <= o_desc.subframe;
    end
  end

  // ==========================================================================
  // Configuration held through a walk
  // ==========================================================================

  subframe_t [MAX_SUBFRAMES-1:0] subframes_r;
  logic      [   SUBFRAME_W-1:0] last_subframe_r;
  txrx_cfg_t                     txrx_r;
  profile_t  [ NUM_PROFILES-1:0] profiles_r;
  logic                          walk_busy;
  logic                          config_held;

  always_ff @(posedge i_clk) begin
    subframes_r     <= i_subframes;
    last_subframe_r <= i_last_subframe;
    txrx_r          <= i_txrx;
    profiles_r      <= i_profiles[NUM_PROFILES-1:0];
  end

  // The active copy changes only at a swap, which waits for the frame end
  assign walk_busy = walking_r || stage_busy || loaded;
  assign config_held = (i_subframes == subframes_r) && (i_last_subframe == last_subframe_r)
                    && (i_txrx == txrx_r) && (i_profiles[NUM_PROFILES-1:0] == profiles_r);

`ifdef FORMAL
  always_comb begin
    if (i_rst_n && past_valid_r && walk_busy) begin
      assume (config_held);
    end
  end
`endif

  // ==========================================================================
  // Expected chirp times
  // ==========================================================================

  // Times of a resolved chirp from its own start time
  function automatic logic shape_ok(input chirp_desc_t desc, input logic [FT_W-1:0] frame_end,
                                    input profile_t [MAX_PROFILES-1:0] profiles,
                                    input txrx_cfg_t txrx, input logic window_ok);
    profile_t                 profile;
    logic     [     FT_W-1:0] ramp;
    logic     [     FT_W-1:0] ramp_end;
    logic     [     FT_W-1:0] adc_on;
    logic     [     FT_W-1:0] adc_off;
    logic     [PRODUCT_W-1:0] adc_len;
    logic     [   LEAD_W-1:0] max_lag;
    logic                     adc_used;

    profile  = profiles[desc.profile];
    ramp     = desc.t_start + (FT_W'(profile.idle) << 2);
    ramp_end = ramp + (FT_W'(profile.steps) << 2);
    adc_on   = ramp + FT_W'(profile.adc_start);
    adc_len  = PRODUCT_W'(profile.adc_count) * PRODUCT_W'(txrx.adc_div);
    adc_off  = adc_on + FT_W'(adc_len);
    max_lag  = (txrx.tx_lag > txrx.rx_lag) ? txrx.tx_lag : txrx.rx_lag;
    adc_used = (profile.adc_count != '0);

    return (32'(desc.profile) < NUM_PROFILES)
        && (desc.t_ramp == ramp)
        && (desc.t_end == ramp_end)
        && (desc.t_tx_on == ramp - FT_W'(txrx.tx_lead))
        && (desc.t_tx_off == ramp_end + FT_W'(txrx.tx_lag))
        && (frame_end == ramp_end + FT_W'(max_lag))
        && (desc.adc_used == adc_used)
        && (!adc_used || ((desc.t_adc_on == adc_on)
                          && (window_ok || (desc.t_adc_off == adc_off))
                          && (desc.t_rx_on == adc_on - FT_W'(txrx.rx_lead))
                          && (desc.t_rx_off == desc.t_adc_off + FT_W'(txrx.rx_lag))));
  endfunction

  // The last chirp handed over is the output while it is being loaded
  logic [      FT_W-1:0] last_end;
  logic                  last_burst_end;
  logic [SUBFRAME_W-1:0] last_subframe;
  logic [          31:0] handed;
  logic                  none_handed;
  logic [      FT_W-1:0] next_start;
  logic [      FT_W-1:0] out_start;
  logic [      FT_W-1:0] work_gap;
  logic                  out_ok;
  logic                  done_ok;

  assign last_end = loaded ? o_desc.t_end : prev_end_r;
  assign last_burst_end = loaded ? o_desc.last_of_burst : prev_burst_end_r;
  assign last_subframe = loaded ? o_desc.subframe : prev_subframe_r;
  assign handed = count_r + 32'(loaded);
  assign none_handed = fresh_r && !loaded;
  assign next_start     = none_handed ? '0 : last_end
                        + (last_burst_end ? (i_subframes[last_subframe].burst_idle << 2) : '0);
  assign out_start      = fresh_r ? '0 : prev_end_r
                        + (prev_burst_end_r ? (i_subframes[prev_subframe_r].burst_idle << 2) : '0);
  assign work_gap = work_r.last_of_burst ? (i_subframes[work_r.subframe].burst_idle << 2) : '0;

  assign out_ok = (o_desc.t_start == out_start) && shape_ok(
      o_desc, o_frame_end_time, i_profiles, i_txrx, SKIP_WINDOW
  );
  assign done_ok = shape_ok(
      work_r, work_fe_r, i_profiles, i_txrx, SKIP_WINDOW
  ) && (start_time_r == work_r.t_end + work_gap);

  // ==========================================================================
  // Properties
  // ==========================================================================

  // verilog_format: off
`ifdef FORMAL
  f_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(past_valid_r && hold_r) || (o_valid && (o_desc == desc_r)
                                  && (o_frame_end_time == frame_end_r)));

  f_chirp_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !loaded || ((o_desc.idx == count_r) && (o_desc.first_of_frame == fresh_r)));

  f_chirp_times : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !loaded || out_ok);

  // Helper invariants for the induction
  f_stage_legal : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_legal && (!stage_read || walking_r));

  f_next_chirp : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(walking_r && stage_early) || ((idx_r == handed) && (first_r == none_handed)
                                     && (start_time_r == next_start)));

  f_work_chirp : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !in_flight || ((work_r.idx == handed) && (idx_r == handed + 1'b1) && !first_r
                   && (work_r.first_of_frame == none_handed)
                   && (work_r.t_start == next_start) && (work_gap_r == work_gap)));

  f_done_chirp : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !stage_done || done_ok);

  f_out_chirp : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_valid && !loaded) || ((o_desc.idx + 1'b1 == count_r) && !fresh_r && (prev_end_r == o_desc.t_end)
                              && (prev_burst_end_r == o_desc.last_of_burst)
                              && (prev_subframe_r == o_desc.subframe)));
`else
  a_env_config : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_valid_r && walk_busy |-> config_held)
  else $error("fw_sched_walker_props: configuration changed during a walk");

  a_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready && !i_flush && !i_start |=>
      o_valid && (o_desc == desc_r) && (o_frame_end_time == frame_end_r))
  else $error("fw_sched_walker_props: descriptor dropped or changed before it was taken");

  a_chirp_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    loaded |-> (o_desc.idx == count_r) && (o_desc.first_of_frame == fresh_r))
  else $error("fw_sched_walker_props: chirp %0d handed over as number %0d", count_r,
              o_desc.idx);

  a_chirp_times : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    loaded |-> out_ok)
  else $error("fw_sched_walker_props: chirp %0d times differ from the datasheet", o_desc.idx);

  a_stage_legal : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_legal && (!stage_read || walking_r))
  else $error("fw_sched_walker_props: table read outside a walk");

  a_next_chirp : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walking_r && stage_early |-> (idx_r == handed) && (first_r == none_handed)
                                && (start_time_r == next_start))
  else $error("fw_sched_walker_props: next chirp %0d out of step", idx_r);

  a_work_chirp : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_flight |-> (work_r.idx == handed) && (idx_r == handed + 1'b1) && !first_r
                  && (work_r.first_of_frame == none_handed)
                  && (work_r.t_start == next_start) && (work_gap_r == work_gap))
  else $error("fw_sched_walker_props: chirp %0d resolved out of step", work_r.idx);

  a_done_chirp : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_done |-> done_ok)
  else $error("fw_sched_walker_props: chirp %0d resolved wrongly", work_r.idx);

  a_out_chirp : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !loaded |-> (o_desc.idx + 1'b1 == count_r) && !fresh_r && (prev_end_r == o_desc.t_end)
                           && (prev_burst_end_r == o_desc.last_of_burst)
                           && (prev_subframe_r == o_desc.subframe))
  else $error("fw_sched_walker_props: output chirp %0d not counted", o_desc.idx);
`endif
  // verilog_format: on

endmodule

bind fw_sched_walker fw_sched_walker_props #(
  .NUM_PROFILES(NUM_PROFILES)
) u_walker_props (
  .i_clk           (i_clk),
  .i_rst_n         (i_rst_n),
  .i_start         (i_start),
  .i_flush         (i_flush),
  .i_subframes     (i_subframes),
  .i_last_subframe (i_last_subframe),
  .i_txrx          (i_txrx),
  .i_profiles      (i_profiles),
  .o_desc          (o_desc),
  .o_frame_end_time(o_frame_end_time),
  .o_valid         (o_valid),
  .i_ready         (i_ready),
  .walking_r       (walking_r),
  .stage_busy      (stage_r != STAGE_IDLE),
  .stage_legal     (stage_r <= STAGE_DONE),
  .stage_early     ((stage_r == STAGE_IDLE) || (stage_r == STAGE_READ)),
  .stage_read      (stage_r == STAGE_READ),
  .stage_done      (stage_r == STAGE_DONE),
  .in_flight       (stage_r > STAGE_READ),
  .idx_r           (idx_r),
  .first_r         (first_r),
  .start_time_r    (start_time_r),
  .work_r          (work_r),
  .work_gap_r      (work_gap_r),
  .work_fe_r       (work_fe_r)
);
