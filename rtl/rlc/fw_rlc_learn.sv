// ============================================================================
// fw_rlc_learn.sv : calibration learning from the PLL frequency error
// ============================================================================

module fw_rlc_learn
  import fw_rlc_pkg::*;
#(
  parameter int NUM_PROFILES = 16
) (
  input  logic                                     i_clk,
  input  logic                                     i_rst_n,
  input  logic               [      RLC_ERR_W-1:0] i_err,
  input  logic                                     i_err_valid,
  input  rlc_learn_cfg_t                           i_cfg,
  input  rlc_play_to_learn_t                       i_from_play,
  output rlc_learn_to_play_t                       o_to_play,
  output rlc_learn_write_t                         o_wr,
  output logic               [RLC_IN_FLIGHT_W-1:0] o_in_flight,
  output rlc_learn_events_t                        o_events
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  // Stamps cover MEAS_LAT + LEAD + 2 cycles
  localparam int TS_W = RLC_LEAD_W + 1;

  localparam logic [RLC_IN_FLIGHT_W-1:0] MAX_FLIGHT = RLC_IN_FLIGHT_W'(RLC_RECORD_DEPTH);

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic              [           TS_W-1:0] now_r;
  logic              [      RLC_ERR_W-1:0] err_1_r;
  logic                                    err_valid_1_r;
  logic              [      RLC_ERR_W-1:0] err_2_r;
  logic                                    err_valid_2_r;

  logic                                    tau_valid;
  logic              [     RLC_NODE_W-1:0] tau_corr;
  logic                                    mark;
  logic              [     RLC_NODE_W-1:0] mark_node;
  logic                                    mark_close;
  logic                                    mark_open;
  logic                                    mark_end;
  logic                                    replay_idle;

  logic              [   RLC_SAMPLE_W-1:0] sample_r;
  logic                                    sample_used_r;

  logic                                    in_window;
  logic                                    close;
  logic              [     RLC_NODE_W-1:0] close_node;
  logic              [ RLC_NODE_IDX_W-1:0] close_index;
  logic                                    ramp_end;
  logic              [  RLC_PROFILE_W-1:0] ramp_profile;
  logic                                    window_idle;

  rlc_learn_events_t                       events;
  logic                                    update_idle;

  logic              [RLC_IN_FLIGHT_W-1:0] flight_r;

  // ==========================================================================
  // Time and samples
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r         <= '0;
      err_1_r       <= '0;
      err_valid_1_r <= 1'b0;
      err_2_r       <= '0;
      err_valid_2_r <= 1'b0;
    end else begin
      now_r         <= now_r + TS_W'(1);
      err_1_r       <= i_err;
      err_valid_1_r <= i_err_valid;
      err_2_r       <= err_1_r;
      err_valid_2_r <= err_valid_1_r;
    end
  end

  // ==========================================================================
  // Replay at the measurement instant
  // ==========================================================================

  fw_rlc_learn_replay u_replay (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_now       (now_r[RLC_MEAS_LAT_W-1:0]),
    .i_meas_lat  (i_cfg.meas_lat),
    .i_word      (i_from_play.word),
    .i_word_start(i_from_play.word_start),
    .i_word_sat  (i_from_play.word_sat),
    .i_seg_shift (i_from_play.seg_shift),
    .i_node_push (i_from_play.node_push),
    .i_node_value(i_from_play.node_value),
    .o_tau_valid (tau_valid),
    .o_tau_corr  (tau_corr),
    .o_mark      (mark),
    .o_mark_node (mark_node),
    .o_mark_close(mark_close),
    .o_mark_open (mark_open),
    .o_mark_end  (mark_end),
    .o_idle      (replay_idle)
  );

  // Error against the nominal ramp, two cycles after the sample
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_r      <= '0;
      sample_used_r <= 1'b0;
    end else begin
      sample_r      <= RLC_SAMPLE_W'($signed(err_2_r)) + RLC_SAMPLE_W'($signed(tau_corr));
      sample_used_r <= err_valid_2_r && tau_valid;
    end
  end

  // ==========================================================================
  // Windows at the window instant
  // ==========================================================================

  fw_rlc_learn_window #(
    .NUM_PROFILES(NUM_PROFILES),
    .TS_W        (TS_W)
  ) u_window (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_now        (now_r),
    .i_meas_lat   (i_cfg.meas_lat),
    .i_lead       (i_cfg.lead),
    .i_start      (i_from_play.word && i_from_play.word_start),
    .i_profile    (i_from_play.profile),
    .i_mark       (mark),
    .i_mark_node  (mark_node),
    .i_mark_close (mark_close),
    .i_mark_open  (mark_open),
    .i_mark_end   (mark_end),
    .o_in_window  (in_window),
    .o_close      (close),
    .o_close_node (close_node),
    .o_close_index(close_index),
    .o_end        (ramp_end),
    .o_profile    (ramp_profile),
    .o_idle       (window_idle)
  );

  // ==========================================================================
  // Sums and node updates
  // ==========================================================================

  fw_rlc_learn_update u_update (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_gain_shift (i_cfg.gain_shift),
    .i_node_limit (i_cfg.node_limit),
    .i_sample     (sample_r),
    .i_sample_used(sample_used_r),
    .i_in_window  (in_window),
    .i_close      (close),
    .i_close_node (close_node),
    .i_close_index(close_index),
    .i_end        (ramp_end),
    .i_profile    (ramp_profile),
    .o_wr         (o_wr),
    .o_events     (events),
    .o_idle       (update_idle)
  );

  assign o_events = events;

  // ==========================================================================
  // Ramps in flight
  // ==========================================================================

  // A ramp counts from the cycle after its start update to its retire cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r <= flight_r + RLC_IN_FLIGHT_W'(i_from_play.learn_start) -
                  RLC_IN_FLIGHT_W'(events.retired);
    end
  end

  assign o_in_flight    = flight_r;
  assign o_to_play.room = (flight_r != MAX_FLIGHT);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_flight_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_r <= MAX_FLIGHT)
  else $error("fw_rlc_learn: more than %0d learned ramps in flight", RLC_RECORD_DEPTH);

  a_flight_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_from_play.learn_start |-> o_to_play.room)
  else $error("fw_rlc_learn: ramp learned without room");

  a_retire_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) events.retired |-> (flight_r != '0))
  else $error("fw_rlc_learn: retire with nothing in flight");

  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (flight_r == '0) |-> replay_idle && window_idle && update_idle)
  else $error("fw_rlc_learn: learning state left with nothing in flight");
`endif

endmodule
