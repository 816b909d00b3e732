// ============================================================================
// fw_sched.sv : frame scheduler
// ============================================================================

module fw_sched
  import fw_pkg::*;
#(
  parameter int NUM_TX       = 4,
  parameter int NUM_PROFILES = 16,
  parameter int TABLE_DEPTH  = 512
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic                             i_cen,
  // Only the frame, sub-frame, transmit and cascade fields are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input  cfg_t                             i_cfg,
  input  cfg_t                             i_cfg_next,
  /* verilator lint_on UNUSEDSIGNAL */
  input  profile_t      [MAX_PROFILES-1:0] i_profiles,
  output logic                             o_tbl_rd,
  output logic          [ TABLE_IDX_W-1:0] o_tbl_addr,
  input  logic          [  APB_DATA_W-1:0] i_tbl_rdata,
  input  logic                             i_cmd_start,
  input  logic                             i_cmd_stop,
  input  logic                             i_cmd_abort,
  input  logic                             i_trigger,
  output logic                             o_start_req,
  input  logic                             i_fs_notice,
  input  logic          [        FT_W-1:0] i_fs_lead,
  output logic                             o_frame_busy,
  output logic                             o_run_active,
  output logic                             o_flush,
  output logic          [        FT_W-1:0] o_ft,
  output logic          [    PERIOD_W-1:0] o_period_remaining,
  output chirp_desc_t                      o_desc,
  output logic                             o_desc_valid,
  input  logic                             i_desc_ready,
  output wake_desc_t                       o_wake,
  output logic                             o_wake_valid,
  input  logic                             i_wake_ready,
  output logic                             o_frame_start,
  output logic                             o_frame_end,
  output logic                             o_run_end,
  output logic                             o_chirp_start,
  output logic          [ CHIRP_IDX_W-1:0] o_chirp_idx,
  output logic          [ FRAME_IDX_W-1:0] o_frame_idx,
  output logic                             o_late_desc,
  output sched_status_t                    o_status
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int EVENT_DEPTH = 4;
  localparam int EVENT_LEVEL_W = $clog2(EVENT_DEPTH + 1);
  localparam int FT_AHEAD = 2;
  localparam int COUNT_PART_W = 4;
  localparam int COUNT_PARTS = COUNT_W / COUNT_PART_W;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic                            gclk;
  logic                            gate_en;

  logic                            requester;
  logic                            trigger_prev_r;
  logic                            trigger_req_r;
  logic                            period_req;
  logic                            period_arm;
  logic                            period_disarm;
  logic                            period_stop;
  logic                            more_frames;

  logic        [         FT_W-1:0] ft_r;
  logic        [         FT_W-1:0] ft_ahead_r;

  logic                            notice_r;
  logic                            notice_take;
  logic                            stop_r;
  logic                            flush_r;
  logic                            late_r;
  logic                            late_detect;

  logic                            run_active_r;
  logic                            run_active_nxt;
  logic                            stop_pending_r;
  logic                            stop_pending_nxt;
  logic                            run_end_r;
  logic                            run_end_nxt;
  logic        [      COUNT_W-1:0] frames_done_r;
  logic        [      COUNT_W-1:0] frames_done_nxt;
  logic        [      COUNT_W-1:0] frames_started_r;
  logic        [      COUNT_W-1:0] frames_started_nxt;
  logic        [      COUNT_W-1:0] frame_count_m1_r;
  logic                            last_frame;
  logic                            run_start;
  logic                            run_live;
  logic                            count_end;
  logic        [  COUNT_PARTS-1:0] count_above_r;
  logic        [  COUNT_PARTS-1:0] count_equal_r;
  logic        [  COUNT_PARTS-1:0] count_set_r;
  logic                            count_at_or_above;
  logic                            count_reached;

  logic                            frame_busy_r;
  logic                            frame_active_r;
  logic        [  FRAME_IDX_W-1:0] frame_idx_r;

  logic                            start_match_r;
  logic                            frame_starting;
  logic                            frame_start_r;
  logic                            chirp_match;
  logic                            chirp_match_r;
  logic                            chirp_start_r;
  logic        [  CHIRP_IDX_W-1:0] chirp_count_r;
  logic        [  CHIRP_IDX_W-1:0] chirp_idx_r;
  logic                            end_match;
  logic                            end_match_r;
  logic                            frame_ending;
  logic                            frame_end_r;
  logic        [         FT_W-1:0] frame_end_time_r;
  logic                            frame_end_known_r;

  logic                            main_req;
  logic        [  TABLE_IDX_W-1:0] main_addr;
  logic                            wake_req;
  logic        [  TABLE_IDX_W-1:0] wake_addr;
  logic        [         FT_W-1:0] main_fe;
  // The look-ahead walker feeds only the times and flags of the wake stream
  /* verilator lint_off UNUSEDSIGNAL */
  chirp_desc_t                     wake_chirp;
  logic        [         FT_W-1:0] wake_fe;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            desc_accept;

  logic                            event_rst_n;
  logic        [         FT_W-1:0] event_head;
  logic                            event_empty;
  logic                            event_full;
  logic        [EVENT_LEVEL_W-1:0] event_level;
  logic                            event_hold;

  // ==========================================================================
  // Clock gate
  // ==========================================================================

  // The walkers and the event queue also run in reset and on the cycles that
  // start or flush a frame, so they never miss those while i_cen is low.
  assign gate_en = i_cen || !i_rst_n || notice_r || flush_r;

  fw_clkgate u_clkgate (
    .i_clk (i_clk),
    .i_en  (gate_en),
    .o_gclk(gclk)
  );

  // ==========================================================================
  // Start sources
  // ==========================================================================

  assign requester = (i_cfg.csync.role == ROLE_SINGLE) || (i_cfg.csync.role == ROLE_MASTER);

  // Rising edge of the synchronized trigger, registered once more
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trigger_prev_r <= 1'b0;
      trigger_req_r  <= 1'b0;
    end else begin
      trigger_prev_r <= i_trigger;
      trigger_req_r  <= i_trigger && !trigger_prev_r;
    end
  end

  // Every earlier frame of a run has ended when the next one starts, so the
  // compare of the frames ended stands for the frames started here.
  assign more_frames   = requester && (i_cfg.frame.frame_period != '0) &&
                         ((i_cfg.frame.frame_count == '0) ||
                          !((frames_started_r == frame_count_m1_r) || count_reached));
  assign period_arm = frame_starting && more_frames;
  assign period_stop = run_active_r && count_reached;

  // STOP and ABORT disarm the timer in their command cycle, because its
  // request is registered a cycle ahead and would still go out in the next.
  assign period_disarm = !run_active_r || stop_pending_r || stop_r || flush_r || i_cmd_stop ||
                         i_cmd_abort || period_stop || (frame_starting && !more_frames);

  fw_sched_period u_period (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_period    (i_cfg.frame.frame_period),
    .i_fs_latency(i_cfg.csync.fs_latency),
    .i_arm       (period_arm),
    .i_disarm    (period_disarm),
    .o_req       (period_req),
    .o_remaining (o_period_remaining)
  );

  // The timer's request is dropped in a cycle in which a flush or a lowered
  // FRAME_COUNT ends the run.
  assign o_start_req = requester && ((i_cmd_start && i_cfg.frame.src_sw) ||
                                     (trigger_req_r && i_cfg.frame.src_trig) ||
                                     (period_req && !flush_r && !period_stop));

  // ==========================================================================
  // Frame timer
  // ==========================================================================

  // ft_ahead_r runs FT_AHEAD cycles ahead of FT, so every event is an
  // equality match two cycles early followed by two register stages.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ft_r       <= '0;
      ft_ahead_r <= FT_W'(FT_AHEAD);
    end else if (i_fs_notice) begin
      ft_r       <= FT_W'(1) - i_fs_lead;
      ft_ahead_r <= FT_W'(1 + FT_AHEAD) - i_fs_lead;
    end else begin
      ft_r       <= ft_r + 1'b1;
      ft_ahead_r <= ft_ahead_r + 1'b1;
    end
  end

  assign o_ft = ft_r;

  // ==========================================================================
  // Commands and flush
  // ==========================================================================

  // Commands are taken one cycle after their pulse, so a request accepted in
  // the command cycle belongs to the run that STOP or ABORT ends.
  assign late_detect = frame_busy_r && !flush_r && o_desc_valid && !i_desc_ready &&
                       (ft_ahead_r == o_desc.t_start);
  assign notice_take = i_fs_notice && !flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      notice_r <= 1'b0;
      stop_r   <= 1'b0;
      flush_r  <= 1'b0;
      late_r   <= 1'b0;
    end else begin
      notice_r <= notice_take;
      stop_r   <= i_cmd_stop;
      flush_r  <= i_cmd_abort || late_detect;
      late_r   <= late_detect;
    end
  end

  assign o_flush        = flush_r;
  assign o_late_desc    = late_r;

  // ==========================================================================
  // Frame events
  // ==========================================================================

  assign chirp_match    = frame_busy_r && !event_empty && (ft_ahead_r == event_head);
  assign end_match      = frame_active_r && frame_end_known_r && (ft_ahead_r == frame_end_time_r);
  assign frame_starting = start_match_r && !flush_r;
  assign frame_ending   = end_match_r && !flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_match_r     <= 1'b0;
      frame_start_r     <= 1'b0;
      chirp_match_r     <= 1'b0;
      chirp_start_r     <= 1'b0;
      chirp_count_r     <= '0;
      chirp_idx_r       <= '0;
      end_match_r       <= 1'b0;
      frame_end_r       <= 1'b0;
      frame_end_time_r  <= '0;
      frame_end_known_r <= 1'b0;
      frame_busy_r      <= 1'b0;
      frame_active_r    <= 1'b0;
      frame_idx_r       <= '0;
    end else begin
      start_match_r <= frame_busy_r && !frame_active_r && !flush_r && (ft_ahead_r == '0);
      frame_start_r <= frame_starting;
      chirp_match_r <= chirp_match && !flush_r;
      chirp_start_r <= chirp_match_r && !flush_r;
      end_match_r   <= end_match && !flush_r;
      frame_end_r   <= frame_ending;

      // Chirp index
      if (notice_take) begin
        chirp_count_r <= '0;
      end else if (chirp_match_r && !flush_r) begin
        chirp_count_r <= chirp_count_r + 1'b1;
        chirp_idx_r   <= chirp_count_r;
      end

      // Frame end time from the last descriptor
      if (flush_r || notice_take || frame_end_r) begin
        frame_end_known_r <= 1'b0;
      end else if (desc_accept && o_desc.last_of_frame) begin
        frame_end_time_r  <= main_fe;
        frame_end_known_r <= 1'b1;
      end

      // Pending and running
      if (flush_r || frame_end_r) begin
        frame_busy_r   <= 1'b0;
        frame_active_r <= 1'b0;
      end else begin
        if (notice_take) begin
          frame_busy_r <= 1'b1;
        end
        if (frame_starting) begin
          frame_active_r <= 1'b1;
          frame_idx_r    <= frames_started_r[FRAME_IDX_W-1:0];
        end
      end
    end
  end

  assign o_frame_busy  = frame_busy_r;
  assign o_frame_start = frame_start_r;
  assign o_chirp_start = chirp_start_r;
  assign o_chirp_idx   = chirp_idx_r;
  assign o_frame_end   = frame_end_r;
  assign o_frame_idx   = frame_idx_r;

  // ==========================================================================
  // Run state
  // ==========================================================================

  // FRAME_COUNT reached. The frames ended are compared with the FRAME_COUNT
  // of the next cycle in 4-bit parts, which are joined one cycle later. This
  // keeps the compare off the swap path and still gives the count of the new
  // copy in the cycle after a swap.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_above_r <= '0;
      count_equal_r <= '0;
      count_set_r   <= '0;
    end else begin
      for (int p = 0; p < COUNT_PARTS; p++) begin
        count_above_r[p] <= frames_done_r[p*COUNT_PART_W+:COUNT_PART_W] >
                            i_cfg_next.frame.frame_count[p*COUNT_PART_W+:COUNT_PART_W];
        count_equal_r[p] <= frames_done_r[p*COUNT_PART_W+:COUNT_PART_W] ==
                            i_cfg_next.frame.frame_count[p*COUNT_PART_W+:COUNT_PART_W];
        count_set_r[p] <= i_cfg_next.frame.frame_count[p*COUNT_PART_W+:COUNT_PART_W] != '0;
      end
    end
  end

  always_comb begin
    count_at_or_above = 1'b1;
    for (int p = 0; p < COUNT_PARTS; p++) begin
      count_at_or_above = count_above_r[p] || (count_equal_r[p] && count_at_or_above);
    end
  end

  assign count_reached = (count_set_r != '0) && count_at_or_above;
  assign last_frame    = (i_cfg.frame.frame_count != '0) &&
                         ((frames_done_r == frame_count_m1_r) || count_reached);

  // A swap between frames that lowers FRAME_COUNT to the frames ended ends
  // the run in the next cycle. A frame accepted in the swap cycle is the
  // last of its run instead.
  assign count_end = run_active_r && !frame_busy_r && !i_fs_notice && count_reached;
  assign run_live = run_active_r && !count_end;

  // A notice that meets STOP belongs to the run that STOP ends. With no run
  // active its frame plays outside any run and counts in no FRAME_STATUS.
  assign run_start = notice_take && !run_active_r && !stop_r;

  always_comb begin
    run_active_nxt     = run_live;
    stop_pending_nxt   = stop_pending_r;
    run_end_nxt        = 1'b0;
    frames_done_nxt    = frames_done_r;
    frames_started_nxt = frames_started_r;

    // Run start. A frame outside any run is numbered 0 too.
    if (notice_take && !run_active_r) begin
      frames_started_nxt = '0;
    end
    if (run_start) begin
      run_active_nxt   = 1'b1;
      stop_pending_nxt = 1'b0;
      frames_done_nxt  = '0;
    end

    if (frame_starting) begin
      frames_started_nxt = frames_started_r + 1'b1;
    end

    // Frame end, STOP
    if (frame_ending && run_active_r) begin
      frames_done_nxt = frames_done_r + 1'b1;
      if (last_frame || stop_pending_r || stop_r) begin
        run_active_nxt   = 1'b0;
        stop_pending_nxt = 1'b0;
        run_end_nxt      = 1'b1;
      end
    end else if (stop_r && run_live) begin
      if ((frame_busy_r && !frame_end_r) || notice_take) begin
        stop_pending_nxt = 1'b1;
      end else begin
        run_active_nxt   = 1'b0;
        stop_pending_nxt = 1'b0;
        run_end_nxt      = 1'b1;
      end
    end

    // ABORT or a late descriptor
    if (flush_r) begin
      run_active_nxt   = 1'b0;
      stop_pending_nxt = 1'b0;
      run_end_nxt      = run_live;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_active_r     <= 1'b0;
      stop_pending_r   <= 1'b0;
      run_end_r        <= 1'b0;
      frames_done_r    <= '0;
      frames_started_r <= '0;
      frame_count_m1_r <= '0;
    end else begin
      run_active_r     <= run_active_nxt;
      stop_pending_r   <= stop_pending_nxt;
      run_end_r        <= run_end_nxt;
      frames_done_r    <= frames_done_nxt;
      frames_started_r <= frames_started_nxt;
      frame_count_m1_r <= i_cfg.frame.frame_count - 1'b1;
    end
  end

  assign o_run_active           = run_live;
  assign o_run_end              = run_end_r || count_end;

  assign o_status.run_active    = run_live;
  assign o_status.frame_pending = (frame_busy_r && !frame_active_r) || i_fs_notice;
  assign o_status.frame_active  = frame_active_r;
  assign o_status.stop_pending  = stop_pending_r;
  assign o_status.frames_done   = frames_done_r;

  // ==========================================================================
  // Walkers and table port
  // ==========================================================================

  // The play walker has priority on the table port, the look-ahead walker
  // reads in the cycles it leaves free.
  fw_sched_walker #(
    .NUM_TX      (NUM_TX),
    .NUM_PROFILES(NUM_PROFILES)
  ) u_main (
    .i_clk           (gclk),
    .i_rst_n         (i_rst_n),
    .i_start         (notice_r),
    .i_flush         (flush_r),
    .i_hold          (event_hold),
    .i_subframes     (i_cfg.sf),
    .i_last_subframe (i_cfg.frame.last_subframe),
    .i_txrx          (i_cfg.txrx),
    .i_profiles      (i_profiles),
    .o_tbl_req       (main_req),
    .o_tbl_addr      (main_addr),
    .i_tbl_grant     (1'b1),
    .i_tbl_rdata     (i_tbl_rdata),
    .o_desc          (o_desc),
    .o_frame_end_time(main_fe),
    .o_valid         (o_desc_valid),
    .i_ready         (i_desc_ready)
  );

  fw_sched_walker #(
    .NUM_TX      (NUM_TX),
    .NUM_PROFILES(NUM_PROFILES)
  ) u_wake (
    .i_clk           (gclk),
    .i_rst_n         (i_rst_n),
    .i_start         (notice_r),
    .i_flush         (flush_r),
    .i_hold          (1'b0),
    .i_subframes     (i_cfg.sf),
    .i_last_subframe (i_cfg.frame.last_subframe),
    .i_txrx          (i_cfg.txrx),
    .i_profiles      (i_profiles),
    .o_tbl_req       (wake_req),
    .o_tbl_addr      (wake_addr),
    .i_tbl_grant     (!main_req),
    .i_tbl_rdata     (i_tbl_rdata),
    .o_desc          (wake_chirp),
    .o_frame_end_time(wake_fe),
    .o_valid         (o_wake_valid),
    .i_ready         (i_wake_ready)
  );

  assign o_tbl_rd             = main_req || wake_req;
  assign o_tbl_addr           = main_req ? main_addr : wake_addr;

  assign o_wake.t_start       = wake_chirp.t_start;
  assign o_wake.t_end         = wake_chirp.t_end;
  assign o_wake.tx_used       = (wake_chirp.tx_en != '0);
  assign o_wake.t_tx_on       = wake_chirp.t_tx_on;
  assign o_wake.t_tx_off      = wake_chirp.t_tx_off;
  assign o_wake.rx_used       = wake_chirp.adc_used;
  assign o_wake.t_rx_on       = wake_chirp.t_rx_on;
  assign o_wake.t_rx_off      = wake_chirp.t_rx_off;
  assign o_wake.adc_used      = wake_chirp.adc_used;
  assign o_wake.t_adc_on      = wake_chirp.t_adc_on;
  assign o_wake.t_adc_off     = wake_chirp.t_adc_off;
  assign o_wake.last_of_frame = wake_chirp.last_of_frame;

  // ==========================================================================
  // Chirp start queue
  // ==========================================================================

  // Start times of accepted descriptors wait here for their chirp start.
  // The play walker holds back while the queue could overflow.
  assign desc_accept          = o_desc_valid && i_desc_ready;
  assign event_rst_n          = i_rst_n && !flush_r;
  assign event_hold           = (event_level >= EVENT_LEVEL_W'(EVENT_DEPTH - 1));

  fw_fifo #(
    .WIDTH(FT_W),
    .DEPTH(EVENT_DEPTH)
  ) u_events (
    .i_clk  (gclk),
    .i_rst_n(event_rst_n),
    .i_push (desc_accept),
    .i_data (o_desc.t_start),
    .i_pop  (chirp_match),
    .o_data (event_head),
    .o_empty(event_empty),
    .o_full (event_full),
    .o_level(event_level)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic        [FT_W-1:0] last_end_r;
  logic                   last_end_known_r;
  logic                   rst_n_prev_q;
  logic        [FT_W-1:0] ft_prev_q;
  logic        [FT_W-1:0] fs_lead_prev_q;
  chirp_desc_t            desc_prev_q;
  wake_desc_t             wake_prev_q;

  logic                   desc_stall;
  logic                   desc_held;
  logic                   wake_stall;
  logic                   wake_held;
  logic                   order_check;
  logic signed [FT_W-1:0] start_gap;
  logic                   ft_loaded;
  logic                   ft_free_run;
  logic                   ft_stepped;
  logic                   count_used;
  logic                   count_true;
  logic                   timer_off;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || notice_r || flush_r) begin
      last_end_known_r <= 1'b0;
    end else if (desc_accept) begin
      last_end_r       <= o_desc.t_end;
      last_end_known_r <= 1'b1;
    end
  end

  // Last-cycle values, used in place of $past and $stable to keep each
  // property on one line
  always_ff @(posedge i_clk) begin
    rst_n_prev_q   <= i_rst_n;
    ft_prev_q      <= o_ft;
    fs_lead_prev_q <= i_fs_lead;
    desc_prev_q    <= o_desc;
    wake_prev_q    <= o_wake;
  end

  assign desc_stall  = o_desc_valid && !i_desc_ready && !o_flush;
  assign desc_held   = o_desc_valid && (o_desc === desc_prev_q);
  assign wake_stall  = o_wake_valid && !i_wake_ready && !o_flush && !notice_r;
  assign wake_held   = o_wake_valid && (o_wake === wake_prev_q);
  assign order_check = desc_accept && last_end_known_r;
  assign start_gap   = o_desc.t_start - last_end_r;
  assign ft_loaded   = (o_ft == FT_W'(1) - fs_lead_prev_q);
  assign ft_free_run = rst_n_prev_q && !i_fs_notice;
  assign ft_stepped  = (o_ft == ft_prev_q + 1'b1);
  assign count_used  = frame_starting || frame_ending || count_end;
  assign count_true  = |i_cfg.frame.frame_count && (frames_done_r >= i_cfg.frame.frame_count);
  assign timer_off   = i_cmd_stop || i_cmd_abort || period_stop;

  a_desc_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_stall |=> desc_held)
  else $error("fw_sched: descriptor dropped or changed before it was accepted");

  a_wake_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wake_stall |=> wake_held)
  else $error("fw_sched: wake descriptor dropped or changed before it was accepted");

  a_chirp_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_check |-> start_gap >= 0)
  else $error("fw_sched: chirp %0d starts before the previous ramp end", o_desc.idx);

  a_first_desc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fs_notice && !flush_r |-> ##[1:32] (o_desc_valid || o_flush))
  else $error("fw_sched: chirp 0 not resolved within 32 cycles of the notice");

  a_no_late_desc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_late_desc)
  else $error("fw_sched: descriptor %0d late for its chirp start", o_desc.idx);

  a_slave_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start_req |-> requester)
  else $error("fw_sched: frame-start request on a slave");

  a_ft_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fs_notice |=> ft_loaded)
  else $error("fw_sched: frame timer not loaded from the notice lead");

  a_ft_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ft_free_run |=> ft_stepped)
  else $error("fw_sched: frame timer skipped a cycle");

  a_ft_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ft_ahead_r == ft_r + FT_W'(FT_AHEAD))
  else $error("fw_sched: look-ahead timer out of step");

  a_frame_start_ft :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_frame_start |-> o_ft == '0)
  else $error("fw_sched: frame start away from FT = 0");

  a_lead_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fs_notice |-> i_fs_lead >= FT_W'(FS_MARGIN))
  else $error("fw_sched: notice lead below %0d cycles", FS_MARGIN);

  a_notice_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fs_notice |-> !frame_busy_r)
  else $error("fw_sched: notice while a frame is pending or running");

  a_event_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush_r) desc_accept |-> !event_full)
  else $error("fw_sched: chirp start queue overflow");

  a_queue_empty_at_notice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) notice_r |-> event_empty)
  else $error("fw_sched: chirp starts left over from the last frame");

  a_cen_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_busy_r |-> i_cen)
  else $error("fw_sched: clock enable low while a frame is pending or running");

  a_table_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tbl_rd |-> int'(o_tbl_addr) < TABLE_DEPTH)
  else $error("fw_sched: table address %0d outside the table", o_tbl_addr);

  a_count_reached :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_used |-> count_reached == count_true)
  else $error("fw_sched: split FRAME_COUNT compare out of step");

  a_stop_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop_pending_r |-> run_active_r)
  else $error("fw_sched: STOP pending outside a run");

  a_timer_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) timer_off |=> !period_req)
  else $error("fw_sched: period request after STOP, ABORT or the last frame");

  a_event_pulses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_frame_start |=> !o_frame_start) and (o_frame_end |=> !o_frame_end) and
    (o_run_end |=> !o_run_end))
  else $error("fw_sched: event longer than one cycle");
`endif

endmodule
