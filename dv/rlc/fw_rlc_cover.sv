// ============================================================================
// fw_rlc_cover.sv : calibration engine test plan cover points
// ============================================================================

module fw_rlc_cover
  import fw_rlc_pkg::*;
#(
    parameter int NUM_PROFILES = 16
) (
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input logic                                     i_psel,
    input logic                                     i_penable,
    input logic                                     i_pwrite,
    input logic               [ RLC_APB_ADDR_W-1:0] i_paddr,
    input logic               [ RLC_APB_DATA_W-1:0] i_pwdata,
    input logic               [                3:0] i_pstrb,
    input logic                                     i_pready,
    input logic                                     i_pslverr,
    input logic                                     i_fcw_valid,
    input logic                                     i_fcw_start,
    input logic                                     i_fcw_ramp,
    input logic               [  RLC_PROFILE_W-1:0] i_fcw_profile,
    input logic               [      RLC_FCW_W-1:0] i_fcw_out,
    input logic                                     i_err_valid,
    input rlc_shadow_t                              i_shadow,
    input rlc_mode_e                                i_active_mode,
    input logic               [RLC_IN_FLIGHT_W-1:0] i_in_flight,
    input logic                                     i_clear,
    input logic                                     i_clear_busy,
    // Only the ramp starts and learned words are of interest
    /* verilator lint_off UNUSEDSIGNAL */
    input rlc_play_to_learn_t                       i_to_learn,
    /* verilator lint_on UNUSEDSIGNAL */
    input rlc_play_events_t                         i_play_events,
    input rlc_learn_events_t                        i_learn_events
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int GAP_W      = 3;
  localparam int POS_W      = 20;
  localparam int WAIT_W     = 6;
  localparam int EVENT_LAT  = RLC_OUT_LAT + 1;
  localparam int FLIGHT_W   = RLC_IN_FLIGHT_W;
  localparam int NUM_COUNTS = 6;

  localparam logic [GAP_W-1:0] TICK = GAP_W'(RLC_TICK_CYCLES);

  // ==========================================================================
  // Ramp tracking
  // ==========================================================================

  // The tag rules of the input stream, kept apart from the playback's own
  logic                     start_upd;
  logic                     cont_upd;
  logic                     stray_upd;
  logic                     bad_profile;
  logic                     applied_start;
  logic                     ramp_open;

  logic                     live_r;
  logic [GAP_W-1:0]         gap_r;
  logic                     seen_r;
  logic [RLC_PROFILE_W-1:0] profile_r;
  logic                     applied_r;
  logic                     learned_r;
  logic [RLC_SHIFT_W-1:0]   shift_r;
  logic [POS_W-1:0]         pos_r;
  logic [POS_W-1:0]         last_node_pos;
  logic [POS_W-1:0]         last_window_end;

  assign start_upd     = i_fcw_valid && i_fcw_start;
  assign cont_upd      = i_fcw_valid && !i_fcw_start && i_fcw_ramp && live_r && (gap_r == TICK);
  assign stray_upd     = i_fcw_valid && !i_fcw_start && i_fcw_ramp && !cont_upd;
  assign bad_profile   = start_upd && (32'(i_fcw_profile) >= NUM_PROFILES);
  assign applied_start = start_upd && !bad_profile && !i_clear_busy
                         && ((i_shadow.mode == RLC_MODE_APPLY) || (i_shadow.mode == RLC_MODE_LEARN))
                         && i_shadow.prof_en[i_fcw_profile];
  assign ramp_open     = start_upd || cont_upd
                         || (live_r && (gap_r < TICK) && !(i_fcw_valid && !i_fcw_ramp));

  // Positions from 63 x L + L/2 on lie in no window
  assign last_node_pos   = POS_W'(RLC_NODES - 1) << shift_r;
  assign last_window_end = last_node_pos + (POS_W'(1) << (shift_r - 1'b1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r    <= 1'b0;
      gap_r     <= '0;
      seen_r    <= 1'b0;
      profile_r <= '0;
      applied_r <= 1'b0;
      learned_r <= 1'b0;
      shift_r   <= RLC_SHIFT_W'(RLC_SHIFT_RESET);
      pos_r     <= '0;
    end else begin
      live_r <= ramp_open;
      if (start_upd || cont_upd) begin
        gap_r <= GAP_W'(1);
      end else if (gap_r != TICK) begin
        gap_r <= gap_r + GAP_W'(1);
      end
      if (start_upd) begin
        seen_r    <= 1'b1;
        profile_r <= i_fcw_profile;
        applied_r <= applied_start;
        learned_r <= i_to_learn.learn_start;
        shift_r   <= i_shadow.seg_shift[i_fcw_profile];
        pos_r     <= '0;
      end else if (cont_upd && (pos_r != '1)) begin
        pos_r <= pos_r + POS_W'(1);
      end
    end
  end

  // ==========================================================================
  // Learned output span
  // ==========================================================================

  logic [GAP_W-1:0] word_age_r;
  logic             err_valid_r;
  logic             learned_span;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_age_r  <= TICK;
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= i_err_valid;
      if (i_to_learn.word) begin
        word_age_r <= '0;
      end else if (word_age_r != TICK) begin
        word_age_r <= word_age_r + GAP_W'(1);
      end
    end
  end

  assign learned_span = i_to_learn.word || (word_age_r < TICK - GAP_W'(1));

  // ==========================================================================
  // Learned ramps in flight by profile
  // ==========================================================================

  // Every retire names its profile, with or without a residual
  logic [FLIGHT_W-1:0] profile_flight_r[RLC_MAX_PROFILES];

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < RLC_MAX_PROFILES; q++) begin
      if (!i_rst_n) begin
        profile_flight_r[q] <= '0;
      end else begin
        profile_flight_r[q] <= profile_flight_r[q]
            + FLIGHT_W'(i_to_learn.learn_start && (i_fcw_profile == RLC_PROFILE_W'(q)))
            - FLIGHT_W'(i_learn_events.retired
                         && (i_learn_events.resid_profile == RLC_PROFILE_W'(q)));
      end
    end
  end

  // ==========================================================================
  // Tag error causes
  // ==========================================================================

  // The event follows its update by the output latency and one cycle
  logic [EVENT_LAT-1:0] profile_cause_r;
  logic [EVENT_LAT-1:0] orphan_cause_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      profile_cause_r <= '0;
      orphan_cause_r  <= '0;
    end else begin
      profile_cause_r <= {profile_cause_r[EVENT_LAT-2:0], bad_profile};
      orphan_cause_r  <= {orphan_cause_r[EVENT_LAT-2:0], stray_upd};
    end
  end

  // ==========================================================================
  // APB transfers
  // ==========================================================================

  logic                      access;
  logic                      first_access;
  logic                      table_addr;
  logic                      done_ok;
  logic                      done_refused;
  logic [WAIT_W-1:0]         wait_r;
  logic                      learn_busy_r;
  logic                      clear_busy_r;
  logic                      rst_prev_r;
  logic [RLC_COUNT_W-1:0]    conv_thresh_r;
  logic                      converged;
  logic [RLC_NUM_IRQ-1:0]    irq_events;
  logic [NUM_COUNTS-1:0]     count_events;

  assign access       = i_psel && i_penable;
  assign first_access = access && (wait_r == '0);
  assign table_addr   = (i_paddr >= RLC_REG_TABLE) && (i_paddr[1:0] == 2'b00);
  assign done_ok      = access && i_pready && !i_pslverr;
  assign done_refused = access && i_pready && i_pslverr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r        <= '0;
      learn_busy_r  <= 1'b0;
      clear_busy_r  <= 1'b0;
      rst_prev_r    <= 1'b0;
      conv_thresh_r <= '0;
    end else begin
      rst_prev_r <= 1'b1;
      if (!access || i_pready) begin
        wait_r <= '0;
      end else if (wait_r != '1) begin
        wait_r <= wait_r + WAIT_W'(1);
      end
      if (first_access) begin
        learn_busy_r <= (i_active_mode == RLC_MODE_LEARN) || (i_in_flight != '0);
        clear_busy_r <= i_clear_busy;
      end
      if (done_ok && i_pwrite && (i_paddr == RLC_REG_CONV_THRESH)) begin
        conv_thresh_r <= i_pwdata;
      end
    end
  end

  assign converged = i_learn_events.retired && i_learn_events.resid_valid
                     && (i_learn_events.residual <= conv_thresh_r);

  always_comb begin
    irq_events                    = '0;
    irq_events[RLC_IRQ_CONVERGED] = converged;
    irq_events[RLC_IRQ_NODE_SAT]  = i_learn_events.node_sat;
    irq_events[RLC_IRQ_FCW_SAT]   = i_play_events.fcw_sat;
    irq_events[RLC_IRQ_MISSING]   = i_learn_events.missing;
    irq_events[RLC_IRQ_SKIPPED]   = i_play_events.skipped;
    irq_events[RLC_IRQ_TAG_ERROR] = i_play_events.tag_error;

    // Counters in address order from LEARN_COUNT
    count_events    = '0;
    count_events[0] = i_learn_events.retired;
    count_events[1] = i_play_events.skipped;
    count_events[2] = i_learn_events.missing;
    count_events[3] = i_learn_events.node_sat;
    count_events[4] = i_play_events.fcw_sat;
    count_events[5] = i_play_events.tag_error;
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  // verilog_format: off
  // Ramps
  cp_b2b_profile_change:   cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start_upd && seen_r && live_r && (gap_r == TICK) && (i_fcw_profile != profile_r));
  cp_ramp_bypass:          cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start_upd && !bad_profile && (i_shadow.mode == RLC_MODE_BYPASS));
  cp_ramp_apply:           cover property (@(posedge i_clk) disable iff (!i_rst_n)
      applied_start && (i_shadow.mode == RLC_MODE_APPLY));
  cp_ramp_learn:           cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_to_learn.learn_start);
  cp_mode_change_in_ramp:  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      live_r && !start_upd && (i_shadow.mode != i_active_mode));
  cp_ramp_past_last_node:  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      cont_upd && applied_r && (pos_r + POS_W'(1) == last_node_pos));
  cp_learned_past_windows: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      cont_upd && learned_r && (pos_r + POS_W'(1) == last_window_end));
  cp_start_in_clear:       cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start_upd && i_clear_busy && (i_shadow.mode != RLC_MODE_BYPASS));

  // Learning
  cp_err_b2b_learned:      cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_err_valid && err_valid_r && learned_span);
  cp_missing:              cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_learn_events.missing);
  cp_node_sat:             cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_learn_events.node_sat);
  cp_same_profile_flight:  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_to_learn.learn_start && (profile_flight_r[i_fcw_profile] != '0));
  cp_flight_full:          cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_in_flight == FLIGHT_W'(RLC_RECORD_DEPTH));
  cp_converged:            cover property (@(posedge i_clk) disable iff (!i_rst_n)
      converged);
  cp_retired_no_sample:    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_learn_events.retired && !i_learn_events.resid_valid);

  // Playback events
  cp_fcw_sat_high:         cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_play_events.fcw_sat && (i_fcw_out == '1));
  cp_fcw_sat_low:          cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_play_events.fcw_sat && (i_fcw_out == '0));
  cp_skipped:              cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_play_events.skipped);
  cp_tag_error_profile:    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_play_events.tag_error && profile_cause_r[EVENT_LAT-1]);
  cp_tag_error_orphan:     cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_play_events.tag_error && orphan_cause_r[EVENT_LAT-1]);

  // Registers
  cp_table_wait_long:      cover property (@(posedge i_clk) disable iff (!i_rst_n)
      done_ok && table_addr && (wait_r > WAIT_W'(RLC_REG_WAIT)));
  cp_table_write_busy:     cover property (@(posedge i_clk) disable iff (!i_rst_n)
      done_refused && i_pwrite && table_addr && (i_pstrb == 4'hF) && learn_busy_r
      && !clear_busy_r);
  cp_table_in_clear:       cover property (@(posedge i_clk) disable iff (!i_rst_n)
      done_refused && table_addr && clear_busy_r);
  cp_clear_accepted:       cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear);
  cp_clear_refused:        cover property (@(posedge i_clk) disable iff (!i_rst_n)
      done_refused && i_pwrite && (i_paddr == RLC_REG_CMD) && i_pwdata[RLC_CMD_CLEAR]);
  cp_irq_clear_event:      cover property (@(posedge i_clk) disable iff (!i_rst_n)
      done_ok && i_pwrite && (i_paddr == RLC_REG_IRQ_STATUS)
      && |(i_pwdata[RLC_NUM_IRQ-1:0] & irq_events));
  cp_count_clear_event:    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      done_ok && i_pwrite && (i_paddr >= RLC_REG_LEARN_CNT) && (i_paddr <= RLC_REG_TAG_CNT)
      && count_events[i_paddr[4:2]]);

  // Reset
  cp_apb_after_reset:      cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && !i_penable && !rst_prev_r);
  cp_reset_in_ramp:        cover property (@(posedge i_clk)
      !i_rst_n && live_r);
  // verilog_format: on

endmodule

// ============================================================================
// Bind
// ============================================================================

bind fw_rlc_top fw_rlc_cover #(
    .NUM_PROFILES(NUM_PROFILES)
) u_rlc_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_psel        (i_psel),
    .i_penable     (i_penable),
    .i_pwrite      (i_pwrite),
    .i_paddr       (i_paddr),
    .i_pwdata      (i_pwdata),
    .i_pstrb       (i_pstrb),
    .i_pready      (o_pready),
    .i_pslverr     (o_pslverr),
    .i_fcw_valid   (i_fcw_valid),
    .i_fcw_start   (i_fcw_start),
    .i_fcw_ramp    (i_fcw_ramp),
    .i_fcw_profile (i_fcw_profile),
    .i_fcw_out     (o_fcw),
    .i_err_valid   (i_err_valid),
    .i_shadow      (shadow),
    .i_active_mode (active_mode),
    .i_in_flight   (in_flight),
    .i_clear       (clear),
    .i_clear_busy  (clear_busy),
    .i_to_learn    (play_to_learn),
    .i_play_events (play_events),
    .i_learn_events(learn_events)
);
