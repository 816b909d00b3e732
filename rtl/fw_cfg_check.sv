// ============================================================================
// fw_cfg_check.sv : pipelined commit check over the shadow copy
// ============================================================================

module fw_cfg_check
  import fw_pkg::*;
#(
  parameter int MAX_DEV      = 8,
  parameter int NUM_PROFILES = 16,
  parameter int TABLE_DEPTH  = 512
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  logic                        i_start,
  /* verilator lint_off UNUSEDSIGNAL */
  input  cfg_t                        i_cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input  profile_t [MAX_PROFILES-1:0] i_profiles,
  output logic                        o_done,
  output logic                        o_pass,
  output rule_e                       o_rule,
  output logic     [ ERR_INDEX_W-1:0] o_index
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int PRF_W = PROFILE_IDX_W;
  localparam logic [PRF_W-1:0] LAST_PROFILE = PRF_W'(NUM_PROFILES - 1);
  localparam int LIMIT_W = TICKS_W + TICK_PHASE_W;
  localparam int PRODUCT_W = CYC16_W + ADC_DIV_W;
  localparam int HALF_W = CYC16_W / 2;
  localparam int PART_W = HALF_W + ADC_DIV_W;
  localparam int ADC_END_W = PRODUCT_W + 1;
  localparam int SF_END_W = SF_START_W + 1;
  localparam int NEED_W = CYC16_W + 1;
  localparam int DOM_LEAD_W = LAT_W + 1;
  localparam int FS_NEED_W = DOM_LEAD_W + 1;
  localparam int HOP_SHIFT = $clog2(HOP_CYCLES);
  localparam int PERIOD_HALF_W = PERIOD_W / 2;
  localparam int CMP_W = NEED_W + TICK_PHASE_W;
  localparam logic [SF_END_W-1:0] TABLE_LIMIT = SF_END_W'(TABLE_DEPTH);
  localparam logic [FS_NEED_W-1:0] FS_BASE = FS_NEED_W'(FS_MARGIN + SYNC_ALLOW);

  // ==========================================================================
  // Profile walk
  // ==========================================================================

  logic             walk_r;
  logic [PRF_W-1:0] walk_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r     <= 1'b0;
      walk_idx_r <= '0;
    end else if (i_start) begin
      walk_r     <= 1'b1;
      walk_idx_r <= '0;
    end else if (walk_r) begin
      walk_r     <= (walk_idx_r != LAST_PROFILE);
      walk_idx_r <= walk_idx_r + 1'b1;
    end
  end

  // ==========================================================================
  // Stage 1: registered profile select
  // ==========================================================================

  logic                 s1_valid_r;
  logic                 s1_last_r;
  logic [    PRF_W-1:0] s1_idx_r;
  logic [  TICKS_W-1:0] s1_idle_r;
  logic [  TICKS_W-1:0] s1_steps_r;
  logic [  CYC16_W-1:0] s1_adc_start_r;
  logic [  CYC16_W-1:0] s1_adc_count_r;
  logic [ADC_DIV_W-1:0] s1_adc_div_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_last_r  <= 1'b0;
    end else begin
      s1_valid_r <= walk_r;
      s1_last_r  <= walk_r && (walk_idx_r == LAST_PROFILE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_r) begin
      s1_idx_r       <= walk_idx_r;
      s1_idle_r      <= i_profiles[walk_idx_r].idle;
      s1_steps_r     <= i_profiles[walk_idx_r].steps;
      s1_adc_start_r <= i_profiles[walk_idx_r].adc_start;
      s1_adc_count_r <= i_profiles[walk_idx_r].adc_count;
      s1_adc_div_r   <= i_cfg.txrx.adc_div;
    end
  end

  // ==========================================================================
  // Stage 2: rules 1 to 3, ADC product
  // ==========================================================================

  logic [LEAD_W:0] tx_span_r;
  logic [LEAD_W:0] rx_span_r;

  // Lead and lag sums come straight from the shadow copy, which holds still
  // while a commit is busy.
  always_ff @(posedge i_clk) begin
    tx_span_r <= {1'b0, i_cfg.txrx.tx_lead} + {1'b0, i_cfg.txrx.tx_lag};
    rx_span_r <= {1'b0, i_cfg.txrx.rx_lead} + {1'b0, i_cfg.txrx.rx_lag};
  end

  logic               s2_valid_r;
  logic               s2_last_r;
  logic [  PRF_W-1:0] s2_idx_r;
  logic               s2_fail_steps_r;
  logic               s2_fail_tx_r;
  logic               s2_fail_rx_r;
  logic [ PART_W-1:0] s2_part_lo_r;
  logic [ PART_W-1:0] s2_part_hi_r;
  logic [CYC16_W-1:0] s2_adc_start_r;
  logic [LIMIT_W-1:0] s2_limit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_last_r  <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_last_r  <= s1_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_idx_r        <= s1_idx_r;
      s2_fail_steps_r <= (s1_steps_r < TICKS_W'(MIN_STEPS));
      s2_fail_tx_r    <= ({s1_idle_r, TICK_PHASE_W'(0)} <= LIMIT_W'(tx_span_r));
      s2_fail_rx_r    <= ({s1_idle_r, TICK_PHASE_W'(0)} <= LIMIT_W'(rx_span_r));
      // The 16x8 product does not fit one cycle, so it is formed as two 8x8
      // halves that stage 3 adds to the window start.
      s2_part_lo_r    <= s1_adc_count_r[HALF_W-1:0] * s1_adc_div_r;
      s2_part_hi_r    <= s1_adc_count_r[CYC16_W-1:HALF_W] * s1_adc_div_r;
      s2_adc_start_r  <= s1_adc_start_r;
      s2_limit_r      <= {s1_steps_r, TICK_PHASE_W'(0)};
    end
  end

  // ==========================================================================
  // Stage 3: ADC window end
  // ==========================================================================

  logic                 s3_valid_r;
  logic                 s3_last_r;
  logic [    PRF_W-1:0] s3_idx_r;
  logic                 s3_fail_steps_r;
  logic                 s3_fail_tx_r;
  logic                 s3_fail_rx_r;
  logic [ADC_END_W-1:0] s3_adc_end_r;
  logic [  LIMIT_W-1:0] s3_limit_r;
  logic [ADC_END_W-1:0] s2_adc_end;

  assign s2_adc_end = ADC_END_W'(s2_adc_start_r) + ADC_END_W'({s2_part_hi_r, HALF_W'(0)}) +
                      ADC_END_W'(s2_part_lo_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      s3_last_r  <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
      s3_last_r  <= s2_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_idx_r        <= s2_idx_r;
      s3_fail_steps_r <= s2_fail_steps_r;
      s3_fail_tx_r    <= s2_fail_tx_r;
      s3_fail_rx_r    <= s2_fail_rx_r;
      s3_adc_end_r    <= s2_adc_end;
      s3_limit_r      <= s2_limit_r;
    end
  end

  // ==========================================================================
  // Stage 4: rule 4, first profile failure
  // ==========================================================================

  rule_e             profile_rule;
  logic              found_r;
  rule_e             found_rule_r;
  logic  [PRF_W-1:0] found_idx_r;
  logic              finish_r;

  always_comb begin
    if (s3_fail_steps_r) begin
      profile_rule = RULE_STEPS;
    end else if (s3_fail_tx_r) begin
      profile_rule = RULE_TX_IDLE;
    end else if (s3_fail_rx_r) begin
      profile_rule = RULE_RX_IDLE;
    end else if (s3_adc_end_r > ADC_END_W'(s3_limit_r)) begin
      profile_rule = RULE_ADC_WINDOW;
    end else begin
      profile_rule = RULE_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      found_r      <= 1'b0;
      found_rule_r <= RULE_NONE;
      found_idx_r  <= '0;
      finish_r     <= 1'b0;
    end else begin
      finish_r <= s3_valid_r && s3_last_r;
      if (i_start) begin
        found_r      <= 1'b0;
        found_rule_r <= RULE_NONE;
        found_idx_r  <= '0;
      end else if (s3_valid_r && (profile_rule != RULE_NONE) && !found_r) begin
        found_r      <= 1'b1;
        found_rule_r <= profile_rule;
        found_idx_r  <= s3_idx_r;
      end
    end
  end

  // ==========================================================================
  // Sub-frame rules 5 and 6
  // ==========================================================================

  logic [MAX_SUBFRAMES-1:0][SF_END_W-1:0] sf_end_r;
  logic [MAX_SUBFRAMES-1:0]               sf_empty_r;
  logic [MAX_SUBFRAMES-1:0]               sf_fail_range_r;
  logic [MAX_SUBFRAMES-1:0]               sf_fail_repeat_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < MAX_SUBFRAMES; s++) begin
      sf_end_r[s]         <= SF_END_W'(i_cfg.sf[s].start) + SF_END_W'(i_cfg.sf[s].len);
      sf_empty_r[s]       <= (i_cfg.sf[s].len == '0);
      sf_fail_range_r[s]  <= sf_empty_r[s] || (sf_end_r[s] > TABLE_LIMIT);
      sf_fail_repeat_r[s] <= (i_cfg.sf[s].loops == '0) || (i_cfg.sf[s].bursts == '0);
    end
  end

  // ==========================================================================
  // Global rules 7 to 10
  // ==========================================================================

  logic                   fail_role_r;
  logic  [DOM_LEAD_W-1:0] lead_max_low_r;
  logic  [DOM_LEAD_W-1:0] lead_max_high_r;
  logic  [DOM_LEAD_W-1:0] lead_max_r;
  logic  [ FS_NEED_W-1:0] hop_base_r;
  logic  [ FS_NEED_W-1:0] hop_base_d_r;
  logic  [ FS_NEED_W-1:0] fs_need_r;
  logic                   fail_fs_r;
  logic  [    NEED_W-1:0] fs_span_r;
  logic                   fail_period_r;
  logic                   fail_div_r;
  role_e                  role;
  logic  [POSITION_W-1:0] position;
  logic  [DOM_LEAD_W-1:0] lead            [NUM_DOMAINS];
  logic  [  PERIOD_W-1:0] period;

  assign role     = i_cfg.csync.role;
  assign position = i_cfg.csync.position;
  assign period   = i_cfg.frame.frame_period;

  // A domain released at the end of one frame may need its whole power-down
  // latency before the next frame can wake it, so rule 8 covers both
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      lead[d] = DOM_LEAD_W'(i_cfg.pwr.wake_lat[d]) + DOM_LEAD_W'(i_cfg.pwr.off_lat[d]);
    end
  end

  always_ff @(posedge i_clk) begin
    fail_role_r <= (role == ROLE_RSVD)
                || (int'(position) >= MAX_DEV)
                || ((role != ROLE_SLAVE) && (position != '0))
                || ((role == ROLE_SLAVE) && (position == '0));

    // Rule 8 in three steps: pairwise max, final max, then the sum
    lead_max_low_r <= (lead[0] > lead[1]) ? lead[0] : lead[1];
    lead_max_high_r <= (lead[2] > lead[3]) ? lead[2] : lead[3];
    hop_base_r <= FS_NEED_W'({position, HOP_SHIFT'(0)}) + FS_BASE;
    lead_max_r <= (lead_max_low_r > lead_max_high_r) ? lead_max_low_r : lead_max_high_r;
    hop_base_d_r <= hop_base_r;
    fs_need_r <= hop_base_d_r + FS_NEED_W'(lead_max_r);
    fail_fs_r <= (FS_NEED_W'(i_cfg.csync.fs_latency) < fs_need_r);

    // 4 x FRAME_PERIOD is 34 bits, so the upper half is tested apart
    fs_span_r <= NEED_W'(FS_GUARD) + NEED_W'(i_cfg.csync.fs_latency);
    fail_period_r <= (period != '0) && (period[PERIOD_W-1:PERIOD_HALF_W] == '0)
                  && ({1'b0, period[PERIOD_HALF_W-1:0], TICK_PHASE_W'(0)} <= CMP_W'(fs_span_r));

    fail_div_r <= (i_cfg.txrx.adc_div == '0);
  end

  // ==========================================================================
  // Verdict
  // ==========================================================================

  rule_e                   verdict_rule;
  logic  [ERR_INDEX_W-1:0] verdict_index;

  always_comb begin
    verdict_rule  = RULE_NONE;
    verdict_index = '0;
    if (found_r) begin
      verdict_rule  = found_rule_r;
      verdict_index = ERR_INDEX_W'(found_idx_r);
    end else begin
      // Walk down so the lowest sub-frame and rule 5 before 6 win
      for (int s = MAX_SUBFRAMES - 1; s >= 0; s--) begin
        if (s <= int'(i_cfg.frame.last_subframe)) begin
          if (sf_fail_repeat_r[s]) begin
            verdict_rule  = RULE_SF_REPEAT;
            verdict_index = ERR_INDEX_W'(s);
          end
          if (sf_fail_range_r[s]) begin
            verdict_rule  = RULE_SF_RANGE;
            verdict_index = ERR_INDEX_W'(s);
          end
        end
      end
      if (verdict_rule == RULE_NONE) begin
        if (fail_role_r) begin
          verdict_rule = RULE_ROLE;
        end else if (fail_fs_r) begin
          verdict_rule = RULE_FS_LATENCY;
        end else if (fail_period_r) begin
          verdict_rule = RULE_PERIOD;
        end else if (fail_div_r) begin
          verdict_rule = RULE_ADC_DIV;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done  <= 1'b0;
      o_pass  <= 1'b0;
      o_rule  <= RULE_NONE;
      o_index <= '0;
    end else begin
      o_done <= finish_r;
      if (finish_r) begin
        o_pass  <= (verdict_rule == RULE_NONE);
        o_rule  <= verdict_rule;
        o_index <= verdict_index;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Clock and reset of the checks
  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  initial begin
    if ((NUM_PROFILES < 1) || (NUM_PROFILES > MAX_PROFILES)) begin
      $error("fw_cfg_check: NUM_PROFILES %0d out of range", NUM_PROFILES);
    end
  end

  a_start_idle :
  assert property (i_start |-> !walk_r && !s1_valid_r && !s2_valid_r && !s3_valid_r && !finish_r)
  else $error("fw_cfg_check: start while a check runs");

  a_done_latency :
  assert property (i_start |-> ##(NUM_PROFILES+5) o_done)
  else $error("fw_cfg_check: verdict not on time");

  a_done_pulse :
  assert property (o_done |=> !o_done)
  else $error("fw_cfg_check: verdict longer than one cycle");
`endif

endmodule
