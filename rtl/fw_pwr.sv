// ============================================================================
// fw_pwr.sv : power sequencer and deep idle
// ============================================================================

module fw_pwr
  import fw_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  pwr_cfg_t                      i_cfg,
  input  logic        [       FT_W-1:0] i_ft,
  input  logic                          i_fs_notice,
  input  logic        [       FT_W-1:0] i_fs_lead,
  input  logic                          i_frame_busy,
  // Deep idle is allowed between the frames of a run
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                          i_run_active,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                          i_round_active,
  input  logic        [   PERIOD_W-1:0] i_period_remaining,
  input  logic                          i_flush,
  input  wake_desc_t                    i_wake,
  input  logic                          i_wake_valid,
  output logic                          o_wake_ready,
  input  logic                          i_psel,
  input  logic                          i_trigger,
  input  logic                          i_link_activity,
  output logic        [NUM_DOMAINS-1:0] o_pwr_req,
  input  logic        [NUM_DOMAINS-1:0] i_pwr_ack,
  output logic        [NUM_DOMAINS-1:0] o_settled,
  output logic        [NUM_DOMAINS-1:0] o_settled_next,
  output logic                          o_cen_sched,
  output logic                          o_cen_chirp,
  output logic                          o_cen_round,
  output logic                          o_deep_idle,
  output logic                          o_error,
  output pwr_status_t                   o_status
);

  localparam int QUEUE_DEPTH = 4;
  localparam int LOOK_MARGIN = 16;
  // Settled state lags the synchronized acknowledge by one cycle
  localparam int SETTLE_LAG = 1;
  localparam int KEEP_EXTRA = 2 * SYNC_ALLOW + SETTLE_LAG;
  localparam int IDLE_ENTRY = 16;
  localparam int IDLE_CNT_W = $clog2(IDLE_ENTRY);
  localparam int HOLD_CYCLES = 3;
  localparam int INGEST_W = 3;

  typedef enum logic [INGEST_W-1:0] {
    ING_IDLE     = INGEST_W'(0),
    ING_GAP      = INGEST_W'(1),
    ING_GAP_HIGH = INGEST_W'(2),
    ING_CMP      = INGEST_W'(3),
    ING_APPLY    = INGEST_W'(4)
  } ingest_e;

  // ==========================================================================
  // Derived constants
  // ==========================================================================

  logic [NUM_DOMAINS-1:0][FT_W-1:0] wake_off_r;
  logic [NUM_DOMAINS-1:0][FT_W-1:0] rise_lead_r;
  logic [NUM_DOMAINS-1:0][FT_W-1:0] keep_r;
  logic [NUM_DOMAINS-1:0][FT_W-1:0] release_lead_r;
  logic [       FT_W-1:0]           hold_min_r;
  logic [       FT_W-1:0]           pair_max_lo_r;
  logic [       FT_W-1:0]           pair_max_hi_r;
  logic [       FT_W-1:0]           max_wake_off_r;
  logic [       FT_W-1:0]           look_r;
  logic [   PERIOD_W-1:0]           idle_limit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_off_r     <= '0;
      rise_lead_r    <= '0;
      keep_r         <= '0;
      release_lead_r <= '0;
      hold_min_r     <= '0;
      pair_max_lo_r  <= '0;
      pair_max_hi_r  <= '0;
      max_wake_off_r <= '0;
      look_r         <= '0;
      idle_limit_r   <= '0;
    end else begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        wake_off_r[d]     <= FT_W'(i_cfg.wake_lat[d]) + FT_W'(i_cfg.off_lat[d]);
        rise_lead_r[d]    <= FT_W'(i_cfg.wake_lat[d]) + FT_W'(SYNC_ALLOW + SETTLE_LAG + 3);
        keep_r[d]         <= wake_off_r[d] + hold_min_r + FT_W'(KEEP_EXTRA);
        release_lead_r[d] <= wake_off_r[d] + hold_min_r + FT_W'(KEEP_EXTRA + 2);
      end
      hold_min_r     <= FT_W'(i_cfg.hold_min);
      pair_max_lo_r  <= wake_off_r[0] > wake_off_r[1] ? wake_off_r[0] : wake_off_r[1];
      pair_max_hi_r  <= wake_off_r[2] > wake_off_r[3] ? wake_off_r[2] : wake_off_r[3];
      max_wake_off_r <= pair_max_lo_r > pair_max_hi_r ? pair_max_lo_r : pair_max_hi_r;
      look_r         <= max_wake_off_r + hold_min_r + FT_W'(KEEP_EXTRA + LOOK_MARGIN);
      idle_limit_r   <= PERIOD_W'(i_cfg.deep_idle_min) + PERIOD_W'(1);
    end
  end

  // ==========================================================================
  // Frame timer copy
  // ==========================================================================

  // FT of a pending frame is not on i_ft until the strobe, so the unit keeps
  // its own copy, started from the notice lead. It stops in deep idle.
  logic [       FT_W-1:0] ft_r;
  logic [       FT_W-1:0] ft_look_r;
  logic                   deep_idle_r;
  logic [HOLD_CYCLES-1:0] notice_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ft_r          <= '0;
      ft_look_r     <= '0;
      notice_hold_r <= '0;
    end else begin
      if (i_fs_notice) begin
        ft_r <= ~i_fs_lead + FT_W'(2);
      end else if (!deep_idle_r) begin
        ft_r <= ft_r + FT_W'(1);
      end
      ft_look_r     <= ft_r + look_r;
      notice_hold_r <= {notice_hold_r[HOLD_CYCLES-2:0], i_fs_notice};
    end
  end

  // ==========================================================================
  // Wake descriptor intake
  // ==========================================================================

  ingest_e               ing_state_r;
  wake_desc_t            wake_r;
  logic                  throttle_ok_r;
  logic       [FT_W-1:0] horizon_r;
  logic                  horizon_inf_r;
  logic                  wake_take;

  assign o_wake_ready = ing_state_r == ING_IDLE && throttle_ok_r && !i_flush;
  assign wake_take    = o_wake_ready && i_wake_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ing_state_r   <= ING_IDLE;
      throttle_ok_r <= 1'b0;
      horizon_r     <= '0;
      horizon_inf_r <= 1'b1;
    end else begin
      throttle_ok_r <= i_wake_valid && $signed(i_wake.t_start - ft_look_r) < 0;

      if (i_flush) begin
        ing_state_r <= ING_IDLE;
      end else begin
        unique case (ing_state_r)
          ING_IDLE:     ing_state_r <= wake_take ? ING_GAP : ING_IDLE;
          ING_GAP:      ing_state_r <= ING_GAP_HIGH;
          ING_GAP_HIGH: ing_state_r <= ING_CMP;
          ING_CMP:      ing_state_r <= ING_APPLY;
          ING_APPLY:    ing_state_r <= ING_IDLE;
          default:      ing_state_r <= ING_IDLE;
        endcase
      end

      // Horizon is a lower bound for the start of every use not yet taken
      if (i_flush) begin
        horizon_inf_r <= 1'b1;
      end else if (i_fs_notice) begin
        horizon_r     <= '0;
        horizon_inf_r <= 1'b0;
      end else if (ing_state_r == ING_APPLY) begin
        horizon_r     <= wake_r.t_end;
        horizon_inf_r <= wake_r.last_of_frame;
      end else if (ing_state_r == ING_IDLE && i_wake_valid && !horizon_inf_r) begin
        horizon_r <= i_wake.t_start;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wake_take) begin
      wake_r <= i_wake;
    end
  end

  // ==========================================================================
  // Domains
  // ==========================================================================

  logic [NUM_DOMAINS-1:0]           ack_sync;
  logic [NUM_DOMAINS-1:0]           use_valid;
  logic [NUM_DOMAINS-1:0][FT_W-1:0] use_start;
  logic [NUM_DOMAINS-1:0][FT_W-1:0] use_end;
  logic [NUM_DOMAINS-1:0]           dom_error;
  logic [NUM_DOMAINS-1:0]           dom_error_pulse;
  logic [NUM_DOMAINS-1:0]           dom_empty;
  logic                             release_hold;

  // Acknowledge synchronizer
  fw_sync #(
    .WIDTH(NUM_DOMAINS)
  ) u_ack_sync (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_async(i_pwr_ack),
    .o_sync (ack_sync)
  );

  always_comb begin
    use_valid[DOM_PLL] = 1'b1;
    use_start[DOM_PLL] = wake_r.t_start;
    use_end[DOM_PLL]   = wake_r.t_end;
    use_valid[DOM_TX]  = wake_r.tx_used;
    use_start[DOM_TX]  = wake_r.t_tx_on;
    use_end[DOM_TX]    = wake_r.t_tx_off;
    use_valid[DOM_RX]  = wake_r.rx_used;
    use_start[DOM_RX]  = wake_r.t_rx_on;
    use_end[DOM_RX]    = wake_r.t_rx_off;
    use_valid[DOM_ADC] = wake_r.adc_used;
    use_start[DOM_ADC] = wake_r.t_adc_on;
    use_end[DOM_ADC]   = wake_r.t_adc_off;
  end

  // Releases wait until the compares have seen the new frame timer
  assign release_hold = i_fs_notice || (|notice_hold_r);

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    fw_pwr_domain #(
      .DEPTH(QUEUE_DEPTH)
    ) u_domain (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ft          (ft_r),
      .i_rise_lead   (rise_lead_r[d]),
      .i_keep        (keep_r[d]),
      .i_release_lead(release_lead_r[d]),
      .i_ack_timeout (i_cfg.ack_timeout),
      .i_force       (i_cfg.force_on[d]),
      .i_flush       (i_flush),
      .i_hold        (release_hold),
      .i_horizon     (horizon_r),
      .i_horizon_inf (horizon_inf_r),
      .i_gap_stage   (ing_state_r == ING_GAP),
      .i_cmp_stage   (ing_state_r == ING_CMP),
      .i_apply_stage (ing_state_r == ING_APPLY),
      .i_use         (use_valid[d]),
      .i_use_start   (use_start[d]),
      .i_use_end     (use_end[d]),
      .i_ack_sync    (ack_sync[d]),
      .o_req         (o_pwr_req[d]),
      .o_settled     (o_settled[d]),
      .o_settled_next(o_settled_next[d]),
      .o_error       (dom_error[d]),
      .o_error_pulse (dom_error_pulse[d]),
      .o_empty       (dom_empty[d])
    );
  end

  // ==========================================================================
  // Deep idle
  // ==========================================================================

  logic                  trigger_prev_r;
  logic [IDLE_CNT_W-1:0] idle_cnt_r;
  logic                  entry_r;
  logic                  timer_near;
  logic                  wake_event;
  logic                  quiet;

  assign timer_near = i_period_remaining <= idle_limit_r;

  assign wake_event = i_psel || (i_trigger && !trigger_prev_r) || i_link_activity ||
                      i_fs_notice || i_frame_busy || i_round_active || timer_near ||
                      !i_cfg.deep_idle_en || (|i_cfg.force_on);

  assign quiet = !wake_event && !(|o_pwr_req) && !(|ack_sync) && (&dom_empty) &&
                 ing_state_r == ING_IDLE && !i_wake_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trigger_prev_r <= 1'b0;
      idle_cnt_r     <= '0;
      deep_idle_r    <= 1'b0;
      entry_r        <= 1'b0;
    end else begin
      trigger_prev_r <= i_trigger;
      entry_r        <= !deep_idle_r && quiet && idle_cnt_r == '1;

      if (!quiet) begin
        idle_cnt_r <= '0;
      end else if (idle_cnt_r != '1) begin
        idle_cnt_r <= idle_cnt_r + IDLE_CNT_W'(1);
      end

      if (deep_idle_r) begin
        deep_idle_r <= !wake_event;
      end else begin
        deep_idle_r <= quiet && idle_cnt_r == '1;
      end
    end
  end

  assign o_deep_idle = deep_idle_r;
  assign o_cen_sched = !deep_idle_r;
  assign o_cen_chirp = !deep_idle_r;
  assign o_cen_round = !deep_idle_r;

  // ==========================================================================
  // Status
  // ==========================================================================

  assign o_error     = |dom_error_pulse;

  always_comb begin
    o_status.req             = o_pwr_req;
    o_status.ack             = ack_sync;
    o_status.settled         = o_settled;
    o_status.error           = dom_error;
    o_status.deep_idle_entry = entry_r;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  logic                        ft_pending_q;
  logic                        offer_stall;
  logic [$bits(wake_desc_t):0] offer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ft_pending_q <= 1'b0;
    end else if (i_fs_notice) begin
      ft_pending_q <= 1'b1;
    end else if (ft_r == '0) begin
      ft_pending_q <= 1'b0;
    end
  end

  // Wake descriptor offer, held while it stalls
  assign offer_stall = i_wake_valid && !o_wake_ready && !i_flush;
  assign offer       = {i_wake_valid, i_wake};

  // Previous cycle. The checks that use it skip the first cycle after a
  // reset, whose previous cycle still holds the state from before the reset.
  logic                        rst_n_q;
  logic                        deep_idle_q;
  logic                        offer_stall_q;
  logic [$bits(wake_desc_t):0] offer_q;
  logic [     NUM_DOMAINS-1:0] settled_next_q;
  logic                        idle_rose;
  logic                        offer_held;
  logic                        settled_matches;

  always_ff @(posedge i_clk) begin
    rst_n_q        <= i_rst_n;
    deep_idle_q    <= deep_idle_r;
    offer_stall_q  <= offer_stall;
    offer_q        <= offer;
    settled_next_q <= o_settled_next;
  end

  assign idle_rose       = deep_idle_r && !deep_idle_q;
  assign offer_held      = !offer_stall_q || (offer == offer_q);
  assign settled_matches = o_settled == settled_next_q;

  a_cen_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_frame_busy || i_round_active |-> o_cen_sched && o_cen_chirp && o_cen_round);

  a_entry_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rst_n_q |-> entry_r == idle_rose);

  a_deep_idle_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deep_idle_r |-> !(|o_pwr_req));

  a_ft_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ft_pending_q && ft_r == '0 && !i_fs_notice |-> i_ft == '0);

  a_wake_ready_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wake_ready |-> ing_state_r == ING_IDLE);

  a_wake_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rst_n_q |-> offer_held);

  a_settled_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rst_n_q |-> settled_matches);

  a_notice_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fs_notice |-> ing_state_r == ING_IDLE && (&dom_empty));

`endif

endmodule
