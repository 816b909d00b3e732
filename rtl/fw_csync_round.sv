// ============================================================================
// fw_csync_round.sv : probe slots, echo timing and round errors
// ============================================================================

module fw_csync_round
  import fw_pkg::*;
  import fw_csync_pkg::*;
(
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic        [ CYCLE_W-1:0] i_now,
  input  csync_cfg_t                 i_round_cfg,
  input  logic                       i_start_pending,
  input  logic        [ CYCLE_W-1:0] i_start_grid,
  input  logic        [ CYCLE_W-1:0] i_start_base,
  input  logic                       i_abort,
  input  logic signed [OFFSET_W-1:0] i_offset,
  input  logic signed [  QCYC_W-1:0] i_qcyc,
  input  logic        [  CODE_W-1:0] i_qcode,
  input  symbol_t                    i_up,
  input  logic                       i_up_stuck,
  input  symbol_t                    i_echo,
  input  logic                       i_echo_stuck,
  output logic                       o_active,
  output logic                       o_end,
  output logic                       o_end_error,
  output logic                       o_err_up,
  output logic                       o_err_dn,
  output logic                       o_echo_stuck,
  output launch_t                    o_launch,
  output logic                       o_clear,
  output logic                       o_up_valid,
  output logic signed [SAMPLE_W-1:0] o_up_sample,
  output logic                       o_dn_valid,
  output logic signed [SAMPLE_W-1:0] o_dn_sample,
  output logic                       o_commit_up,
  output logic                       o_commit_dn
);

  localparam int SLOT_W = $clog2(NUM_PROBES);
  localparam int INDEX_W = SLOT_W + 1;
  localparam int ROUND_AHEAD = HOP_CYCLES - LAUNCH_LEAD;
  localparam int FIRST_PROBE = 2 * SLOT_CYCLES;
  localparam int SLOT_CYCLE_W = $clog2(SLOT_CYCLES);
  localparam int SLOT_FIELD_W = RT_W - 1 - SLOT_CYCLE_W;
  localparam int SLOT_BITS = SLOT_CYCLE_W + FRAC_W;
  localparam int UP_GUARD_W = 2;
  localparam int UP_W = SLOT_BITS + SLOT_W + UP_GUARD_W;
  localparam int ROUNDS_LEFT_W = $bits(i_round_cfg.rounds);
  localparam int SWEEP_TAPS = 8;
  localparam int SWEEP_W = $clog2(SWEEP_TAPS);
  localparam int ECHO_CYCLE_W = 8;
  localparam int TRIP_W = ECHO_CYCLE_W + FRAC_W + 1;
  localparam int RISE_W = SAMPLE_W - 1;

  logic is_slave;
  logic is_master;
  logic up_side;
  logic dn_side;

  // Settings that the round started with, which a swap during it leaves alone
  assign is_slave  = (i_round_cfg.role == ROLE_SLAVE);
  assign is_master = (i_round_cfg.role == ROLE_MASTER);
  assign up_side   = is_slave;
  assign dn_side   = (is_slave || is_master) && !i_round_cfg.last;

  // ==========================================================================
  // Round sequence
  // ==========================================================================

  logic                            active_r;
  logic signed [         RT_W-1:0] time_r;
  logic        [      CYCLE_W-1:0] grid_r;
  logic        [  UP_W-FRAC_W-1:0] window_base_r;
  logic        [ROUNDS_LEFT_W-1:0] rounds_left_r;
  logic                            starting;
  logic                            ending;
  logic                            looping;
  logic                            take;
  logic                            at_end;
  logic                            repeat_round;
  logic                            final_err_up;
  logic                            final_err_dn;
  logic        [      INDEX_W-1:0] up_next_r;
  logic                            err_up_r;
  logic                            err_dn_r;

  // The clears and the round time leave the abort out, which keeps the
  // frame-start acceptance off their wide loads. A clear in an abort cycle
  // only empties state that the abort drops anyway.
  assign starting     = !active_r && i_start_pending;
  assign ending       = active_r && (time_r == RT_W'(ROUND_END - 1));
  assign looping      = ending && is_master && (rounds_left_r != '0);
  assign take         = starting && !i_abort;
  assign at_end       = ending && !i_abort;
  assign repeat_round = looping && !i_abort;
  assign o_clear      = starting || looping;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r      <= 1'b0;
      time_r        <= '0;
      grid_r        <= '0;
      window_base_r <= '0;
      rounds_left_r <= '0;
    end else begin
      if (i_abort) begin
        active_r      <= 1'b0;
        rounds_left_r <= '0;
      end else if (take) begin
        active_r      <= 1'b1;
        rounds_left_r <= is_master ? i_round_cfg.rounds - 1'b1 : '0;
      end else if (repeat_round) begin
        rounds_left_r <= rounds_left_r - 1'b1;
      end else if (at_end) begin
        active_r <= 1'b0;
      end

      // Round time and grid, unused once a round is aborted
      if (starting) begin
        time_r        <= RT_W'(i_now - i_start_grid + 1'b1);
        grid_r        <= i_start_grid;
        window_base_r <= (UP_W - FRAC_W)'(i_start_base + CYCLE_W'(SLOT_CYCLES / 2));
      end else if (looping) begin
        time_r <= RT_W'(ROUND_END - ROUND_PERIOD);
        grid_r <= grid_r + CYCLE_W'(ROUND_PERIOD);
      end else if (active_r && !ending) begin
        time_r <= time_r + 1'b1;
      end
    end
  end

  assign o_active = active_r;

  // ==========================================================================
  // Round end
  // ==========================================================================

  logic end_r;
  logic end_error_r;
  logic status_up_r;
  logic status_dn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_r       <= 1'b0;
      end_error_r <= 1'b0;
      status_up_r <= 1'b0;
      status_dn_r <= 1'b0;
    end else begin
      end_r       <= at_end;
      end_error_r <= at_end && (final_err_up || final_err_dn);
      if (at_end) begin
        status_up_r <= final_err_up;
        status_dn_r <= final_err_dn;
      end
    end
  end

  assign o_end       = end_r;
  assign o_end_error = end_error_r;
  assign o_err_up    = status_up_r;
  assign o_err_dn    = status_dn_r;
  assign o_commit_up = at_end && up_side && !final_err_up;
  assign o_commit_dn = at_end && dn_side && !final_err_dn;

  // ==========================================================================
  // Launch requests
  // ==========================================================================

  logic                             round_issued_r;
  logic                             issue_round;
  logic        [       INDEX_W-1:0] probe_index_r;
  logic        [       CYCLE_W-1:0] probe_grid_r;
  logic signed [      OFFSET_W-1:0] probe_value_r;
  logic signed [        QCYC_W-1:0] probe_qcyc;
  logic        [        CODE_W-1:0] probe_qcode;
  logic                             probe_slot;
  logic                             probe_calc;
  logic                             probe_issue;
  logic                             launch_valid_r;
  logic        [       CYCLE_W-1:0] launch_target_r;
  logic        [        CODE_W-1:0] launch_code_r;
  logic        [LAUNCH_WIDTH_W-1:0] launch_width_r;

  assign issue_round = active_r && is_master && dn_side && !round_issued_r
                       && (time_r >= RT_W'(ROUND_ISSUE)) && (time_r < RT_W'(0));

  // Probe j is requested in slot j + 1 of the round time and aimed at slot
  // j + 2, the slot in which it reaches the downstream device.
  assign probe_slot  = active_r && dn_side && !time_r[RT_W-1]
                       && (probe_index_r < INDEX_W'(NUM_PROBES))
                       && (time_r[RT_W-2:SLOT_CYCLE_W] == SLOT_FIELD_W'(probe_index_r + 1'b1));
  assign probe_calc = probe_slot && (time_r[SLOT_CYCLE_W-1:0] == SLOT_CYCLE_W'(PROBE_CALC));
  assign probe_issue = probe_slot && (time_r[SLOT_CYCLE_W-1:0] == SLOT_CYCLE_W'(PROBE_CALC + 1));

  // Sweep s = j mod 8 taps in 1/1024 units, plus a dither of 2i + 1
  // sixteenths of a tap for even i = floor(j / 8) and 2i for odd i. The
  // offset has 1/1024 steps, and eight odd sixteenths would leave the mean
  // launch of every odd offset a sixteenth late. The paired set keeps even
  // offsets exact and puts odd ones a sixteenth early or late by bit 1.
  always_ff @(posedge i_clk) begin
    if (probe_calc) begin
      probe_value_r <= i_offset
                       + OFFSET_W'({probe_index_r[SWEEP_W-1:0], {OFFSET_TAP_SHIFT{1'b0}}})
                       + OFFSET_W'({probe_index_r[SLOT_W-1:SWEEP_W], !probe_index_r[SWEEP_W]});
    end
  end

  assign probe_qcyc  = QCYC_W'(probe_value_r >>> OFFSET_FRAC_W);
  assign probe_qcode = probe_value_r[OFFSET_FRAC_W-1:OFFSET_TAP_SHIFT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_issued_r <= 1'b0;
      probe_index_r  <= '0;
      launch_valid_r <= 1'b0;
    end else begin
      launch_valid_r <= (issue_round || probe_issue) && !i_abort;
      if (o_clear) begin
        round_issued_r <= 1'b0;
        probe_index_r  <= '0;
      end else begin
        if (issue_round) begin
          round_issued_r <= 1'b1;
        end
        if (probe_issue) begin
          probe_index_r <= probe_index_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_clear) begin
      probe_grid_r <= starting ? i_start_grid + CYCLE_W'(FIRST_PROBE)
                           : grid_r + CYCLE_W'(ROUND_PERIOD + FIRST_PROBE);
    end else if (probe_issue) begin
      probe_grid_r <= probe_grid_r + CYCLE_W'(SLOT_CYCLES);
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_round) begin
      launch_target_r <= grid_r + CYCLE_W'(ROUND_AHEAD) + cycle_offset(i_qcyc);
      launch_code_r   <= i_qcode;
      launch_width_r  <= LAUNCH_WIDTH_W'(WIDTH_ROUND);
    end else if (probe_issue) begin
      launch_target_r <= probe_grid_r - CYCLE_W'(LAUNCH_LEAD) + cycle_offset(probe_qcyc);
      launch_code_r   <= probe_qcode;
      launch_width_r  <= LAUNCH_WIDTH_W'(WIDTH_PROBE);
    end
  end

  assign o_launch.valid  = launch_valid_r;
  assign o_launch.target = launch_target_r;
  assign o_launch.code   = launch_code_r;
  assign o_launch.width  = launch_width_r;

  // ==========================================================================
  // Echo windows
  // ==========================================================================

  // Each probe's pin time waits in the next slot until the previous probe's
  // echo window has closed, because a late echo of probe j can still be in
  // the receiver when probe j + 1 is requested.
  logic                           next_valid_r;
  logic        [ECHO_CYCLE_W-1:0] next_cycle_r;
  logic        [      CODE_W-1:0] next_code_r;
  logic                           cur_valid_r;
  logic                           cur_seen_r;
  logic        [ECHO_CYCLE_W-1:0] cur_cycle_r;
  logic        [      CODE_W-1:0] cur_code_r;
  logic                           echo_close;
  logic                           echo_event;
  logic signed [      TRIP_W-1:0] echo_trip;
  logic                           echo_good;

  assign echo_close = active_r && !time_r[RT_W-1]
                      && (time_r[SLOT_CYCLE_W-1:0] == SLOT_CYCLE_W'(ECHO_CLOSE));
  assign echo_event = active_r && dn_side && i_echo.valid;

  assign echo_trip = $signed(
      {i_echo.rise[FRAC_W+ECHO_CYCLE_W-1:FRAC_W] - cur_cycle_r, {FRAC_W{1'b0}}}
  ) + $signed(
      TRIP_W'(i_echo.rise[FRAC_W-1:0])
  ) - $signed(
      TRIP_W'({cur_code_r, {TAP_SHIFT{1'b0}}})
  );
  assign echo_good = (i_echo.kind == SYM_PROBE) && cur_valid_r && !cur_seen_r
                     && (echo_trip >= TRIP_W'(0)) && (echo_trip < TRIP_W'(ECHO_WINDOW));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
      cur_valid_r  <= 1'b0;
      cur_seen_r   <= 1'b0;
    end else if (o_clear) begin
      next_valid_r <= 1'b0;
      cur_valid_r  <= 1'b0;
      cur_seen_r   <= 1'b0;
    end else begin
      if (probe_issue) begin
        next_valid_r <= 1'b1;
      end else if (echo_close) begin
        next_valid_r <= 1'b0;
      end
      if (echo_close) begin
        cur_valid_r <= next_valid_r;
        cur_seen_r  <= 1'b0;
      end else if (echo_event && echo_good) begin
        cur_seen_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (probe_issue) begin
      next_cycle_r <= ECHO_CYCLE_W'(probe_grid_r + cycle_offset(probe_qcyc));
      next_code_r  <= probe_qcode;
    end
    if (echo_close) begin
      cur_cycle_r <= next_cycle_r;
      cur_code_r  <= next_code_r;
    end
  end

  // ==========================================================================
  // Upstream slot windows
  // ==========================================================================

  logic              up_event;
  logic [  UP_W-1:0] up_offset;
  logic [SLOT_W-1:0] up_slot;
  logic              up_good;

  assign up_event = active_r && up_side && i_up.valid && (i_up.kind != SYM_FS);
  assign up_offset = i_up.rise[UP_W-1:0] - {window_base_r, {FRAC_W{1'b0}}};
  assign up_slot = up_offset[SLOT_BITS+SLOT_W-1:SLOT_BITS];
  assign up_good   = (i_up.kind == SYM_PROBE) && (up_offset[UP_W-1:UP_W-UP_GUARD_W] == '0)
                     && (up_next_r < INDEX_W'(NUM_PROBES))
                     && (up_slot == up_next_r[SLOT_W-1:0]);

  // ==========================================================================
  // Errors
  // ==========================================================================

  logic up_stuck_event;
  logic echo_stuck_event;
  logic late_up;
  logic late_dn;
  logic up_missing;
  logic dn_missing;

  // The error flags lag their events by a cycle, so the round end also takes
  // the events of its own cycle. Every slot and echo window has closed by
  // then, so any symbol there is an error, and the window arithmetic stays
  // off the commit path. A side also fails on every slot without its probe,
  // counted upstream as accepted probes and downstream as launched ones.
  assign up_stuck_event   = active_r && up_side && i_up_stuck;
  assign echo_stuck_event = active_r && dn_side && i_echo_stuck;
  assign o_echo_stuck     = echo_stuck_event;
  assign late_up          = up_stuck_event || up_event;
  assign late_dn          = echo_stuck_event || echo_event;
  assign up_missing       = (up_next_r != INDEX_W'(NUM_PROBES));
  assign dn_missing       = (probe_index_r != INDEX_W'(NUM_PROBES));
  assign final_err_up     = up_side && (err_up_r || late_up || up_missing);
  assign final_err_dn     = dn_side && (err_dn_r || late_dn || dn_missing);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_next_r <= '0;
      err_up_r  <= 1'b0;
      err_dn_r  <= 1'b0;
    end else if (o_clear) begin
      up_next_r <= '0;
      err_up_r  <= 1'b0;
      err_dn_r  <= 1'b0;
    end else begin
      if (up_event) begin
        if (up_good) begin
          up_next_r <= up_next_r + 1'b1;
        end else begin
          err_up_r <= 1'b1;
        end
      end
      if (up_stuck_event) begin
        err_up_r <= 1'b1;
      end
      if ((echo_event && !echo_good) || (echo_close && cur_valid_r && !cur_seen_r)
          || echo_stuck_event) begin
        err_dn_r <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Samples
  // ==========================================================================

  // Both edges of a probe are folded into one value: twice the rising-edge
  // sample plus the width error, which equals the sum of the two samples.
  logic                       up_valid_r;
  logic signed [  RISE_W-1:0] up_rise_r;
  logic        [ PULSE_W-1:0] up_width_r;
  logic                       dn_valid_r;
  logic signed [  RISE_W-1:0] dn_rise_r;
  logic        [ PULSE_W-1:0] dn_width_r;
  logic                       up_add_r;
  logic signed [SAMPLE_W-1:0] up_sample_r;
  logic                       dn_add_r;
  logic signed [SAMPLE_W-1:0] dn_sample_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_valid_r <= 1'b0;
      dn_valid_r <= 1'b0;
      up_add_r   <= 1'b0;
      dn_add_r   <= 1'b0;
    end else begin
      up_valid_r <= up_event && up_good && !o_clear;
      dn_valid_r <= echo_event && echo_good && !o_clear;
      up_add_r   <= up_valid_r;
      dn_add_r   <= dn_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (up_event) begin
      up_rise_r <= $signed(
          RISE_W'(up_offset[SLOT_BITS-1:0])
      ) - RISE_W'(UP_WINDOW) - $signed(
          RISE_W'({up_slot[SWEEP_W-1:0], {TAP_SHIFT{1'b0}}})
      );
      up_width_r <= i_up.width;
    end
    if (echo_event) begin
      dn_rise_r  <= RISE_W'(echo_trip - TRIP_W'(PHY_LOOP));
      dn_width_r <= i_echo.width;
    end
    up_sample_r <= 2 * SAMPLE_W'(up_rise_r) + $signed(
        SAMPLE_W'(up_width_r)
    ) - SAMPLE_W'(WIDTH_PROBE * 512);
    dn_sample_r <= 2 * SAMPLE_W'(dn_rise_r) + $signed(
        SAMPLE_W'(dn_width_r)
    ) - SAMPLE_W'(WIDTH_PROBE * 512);
  end

  assign o_up_valid  = up_add_r;
  assign o_up_sample = up_sample_r;
  assign o_dn_valid  = dn_add_r;
  assign o_dn_sample = dn_sample_r;

  logic unused_bits;

  assign unused_bits = ^{i_round_cfg.position, i_round_cfg.auto_round, i_round_cfg.fs_latency,
                         i_up.rise[LTIME_W-1:UP_W], i_echo.rise[LTIME_W-1:FRAC_W+ECHO_CYCLE_W]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Last-tick values, with the cycle after reset left out
  logic run_q;
  logic end_q;

  always_ff @(posedge i_clk) begin
    run_q <= i_rst_n;
    end_q <= end_r;
  end

  a_probe_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) probe_index_r <= INDEX_W'(NUM_PROBES))
  else $error("fw_csync_round: probe index out of range");

  a_up_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) up_next_r <= INDEX_W'(NUM_PROBES))
  else $error("fw_csync_round: upstream slot out of range");

  a_time_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r |-> (time_r >= RT_W'(ROUND_END - ROUND_PERIOD)) && (time_r < RT_W'(ROUND_END)))
  else $error("fw_csync_round: round time out of range");

  a_all_probes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (at_end && dn_side) |-> (probe_index_r == INDEX_W'(NUM_PROBES)))
  else $error("fw_csync_round: round ended before every probe was launched");

  a_windows_closed_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    at_end |-> !cur_valid_r && !(up_event && up_good))
  else $error("fw_csync_round: slot or echo window still open at the round end");

  a_no_sample_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    at_end |-> !(up_valid_r || dn_valid_r || up_add_r || dn_add_r))
  else $error("fw_csync_round: sample still in flight at the round end");

  a_master_rounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take && is_master) |-> (i_round_cfg.rounds != '0))
  else $error("fw_csync_round: master rounds started with ROUNDS = 0");

  a_end_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (end_r && run_q) |-> !end_q)
  else $error("fw_csync_round: round end longer than one cycle");
`endif

endmodule
