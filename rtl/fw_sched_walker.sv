// ============================================================================
// fw_sched_walker.sv : chirp sequence walker and time resolver
// ============================================================================

module fw_sched_walker
  import fw_pkg::*;
#(
  parameter int NUM_TX       = 4,
  parameter int NUM_PROFILES = 16
) (
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_start,
  input  logic                            i_flush,
  input  logic                            i_hold,
  input  subframe_t   [MAX_SUBFRAMES-1:0] i_subframes,
  input  logic        [   SUBFRAME_W-1:0] i_last_subframe,
  input  txrx_cfg_t                       i_txrx,
  input  profile_t    [ MAX_PROFILES-1:0] i_profiles,
  output logic                            o_tbl_req,
  output logic        [  TABLE_IDX_W-1:0] o_tbl_addr,
  input  logic                            i_tbl_grant,
  input  logic        [   APB_DATA_W-1:0] i_tbl_rdata,
  output chirp_desc_t                     o_desc,
  output logic        [         FT_W-1:0] o_frame_end_time,
  output logic                            o_valid,
  input  logic                            i_ready
);

  // ==========================================================================
  // Constants and types
  // ==========================================================================

  localparam logic [MAX_TX-1:0] TX_LIMIT = MAX_TX'((1 << NUM_TX) - 1);
  localparam logic [PROFILE_IDX_W-1:0] PROFILE_MASK = PROFILE_IDX_W'(NUM_PROFILES - 1);
  localparam int RESOLVE_LIMIT = 32;
  localparam int PRODUCT_W = CYC16_W + ADC_DIV_W;
  localparam int HALF_W = CYC16_W / 2;
  localparam int PART_W = HALF_W + ADC_DIV_W;
  localparam int HALF_FT_W = FT_W / 2;
  localparam int STAGE_W = 4;

  typedef enum logic [STAGE_W-1:0] {
    STAGE_IDLE,
    STAGE_READ,
    STAGE_WAIT,
    STAGE_ENTRY,
    STAGE_PROFILE,
    STAGE_RAMP,
    STAGE_END,
    STAGE_TAIL,
    STAGE_LAST,
    STAGE_RX,
    STAGE_DONE
  } stage_e;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  stage_e                           stage_r;
  stage_e                           stage_nxt;

  logic                             walking_r;
  logic                             first_r;
  logic         [   SUBFRAME_W-1:0] subframe_r;
  logic         [  TABLE_IDX_W-1:0] entry_r;
  logic         [   SF_COUNT_W-1:0] entries_left_r;
  logic         [   SF_COUNT_W-1:0] loops_left_r;
  logic         [   SF_COUNT_W-1:0] bursts_left_r;
  logic         [      PHASE_W-1:0] m_r;
  logic         [  CHIRP_IDX_W-1:0] idx_r;
  logic         [         FT_W-1:0] start_time_r;
  logic         [      HALF_FT_W:0] start_low_r;

  // Only the table index bits of START are used, and the reserved bits of a
  // table entry have no effect.
  /* verilator lint_off UNUSEDSIGNAL */
  subframe_t                        subframe_now;
  subframe_t                        subframe_next;
  table_entry_t                     entry_word_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             last_of_loop;
  logic                             last_of_burst;
  logic                             last_of_subframe;
  logic                             last_of_frame;
  logic                             issue;
  logic                             handoff;
  logic         [         FT_W-1:0] burst_gap;

  chirp_desc_t                      work_r;
  logic         [      PHASE_W-1:0] work_m_r;
  logic         [         FT_W-1:0] work_gap_r;
  logic         [         FT_W-1:0] work_fe_r;
  profile_t                         profile_r;
  logic         [       PART_W-1:0] adc_part_lo_r;
  logic         [       PART_W-1:0] adc_part_hi_r;
  logic         [    PRODUCT_W-1:0] adc_len_r;
  logic         [      HALF_FT_W:0] adc_off_low_r;
  logic         [       LEAD_W-1:0] max_lag_r;
  logic         [PROFILE_IDX_W-1:0] profile_sel;

  chirp_desc_t                      out_r;
  logic         [         FT_W-1:0] out_fe_r;
  logic                             out_valid_r;

  // ==========================================================================
  // Sequence position
  // ==========================================================================

  assign subframe_now     = i_subframes[subframe_r];
  assign subframe_next    = i_subframes[subframe_r+1'b1];

  assign last_of_loop     = (entries_left_r == SF_COUNT_W'(1));
  assign last_of_burst    = last_of_loop && (loops_left_r == SF_COUNT_W'(1));
  assign last_of_subframe = last_of_burst && (bursts_left_r == SF_COUNT_W'(1));
  assign last_of_frame    = last_of_subframe && (subframe_r == i_last_subframe);
  assign burst_gap        = FT_W'({subframe_now.burst_idle, TICK_PHASE_W'(0)});

  assign o_tbl_req        = (stage_r == STAGE_READ);
  assign o_tbl_addr       = entry_r;
  assign issue            = o_tbl_req && i_tbl_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      walking_r      <= 1'b0;
      first_r        <= 1'b0;
      subframe_r     <= '0;
      entry_r        <= '0;
      entries_left_r <= '0;
      loops_left_r   <= '0;
      bursts_left_r  <= '0;
      m_r            <= '0;
      idx_r          <= '0;
      start_time_r   <= '0;
      start_low_r    <= '0;
    end else if (i_start) begin
      walking_r      <= 1'b1;
      first_r        <= 1'b1;
      subframe_r     <= '0;
      entry_r        <= TABLE_IDX_W'(i_subframes[0].start);
      entries_left_r <= i_subframes[0].len;
      loops_left_r   <= i_subframes[0].loops;
      bursts_left_r  <= i_subframes[0].bursts;
      m_r            <= '0;
      idx_r          <= '0;
      start_time_r   <= '0;
      start_low_r    <= '0;
    end else begin

      // Advance to the next chirp
      if (issue) begin
        first_r <= 1'b0;
        idx_r   <= idx_r + 1'b1;
        m_r     <= m_r + 1'b1;
        if (!last_of_loop) begin
          entry_r        <= entry_r + 1'b1;
          entries_left_r <= entries_left_r - 1'b1;
        end else if (!last_of_subframe) begin
          entry_r        <= TABLE_IDX_W'(subframe_now.start);
          entries_left_r <= subframe_now.len;
          if (!last_of_burst) begin
            loops_left_r <= loops_left_r - 1'b1;
          end else begin
            loops_left_r  <= subframe_now.loops;
            bursts_left_r <= bursts_left_r - 1'b1;
          end
        end else if (!last_of_frame) begin
          subframe_r     <= subframe_r + 1'b1;
          entry_r        <= TABLE_IDX_W'(subframe_next.start);
          entries_left_r <= subframe_next.len;
          loops_left_r   <= subframe_next.loops;
          bursts_left_r  <= subframe_next.bursts;
          m_r            <= '0;
        end else begin
          walking_r <= 1'b0;
        end
      end

      // The next start time is summed in two halves over STAGE_TAIL and
      // STAGE_LAST to keep the carry chain short.
      if (stage_r == STAGE_TAIL) begin
        start_low_r <= (HALF_FT_W + 1)'(work_r.t_end[HALF_FT_W-1:0]) +
                       (HALF_FT_W + 1)'(work_gap_r[HALF_FT_W-1:0]);
      end
      if (stage_r == STAGE_LAST) begin
        start_time_r <= {
          work_r.t_end[FT_W-1:HALF_FT_W] + work_gap_r[FT_W-1:HALF_FT_W] +
              HALF_FT_W'(start_low_r[HALF_FT_W]),
          start_low_r[HALF_FT_W-1:0]
        };
      end
    end
  end

  // ==========================================================================
  // Resolver stages
  // ==========================================================================

  assign handoff = (stage_r == STAGE_DONE) && (!out_valid_r || i_ready);

  always_comb begin
    stage_nxt = stage_r;
    case (stage_r)
      STAGE_IDLE:    stage_nxt = (walking_r && !i_hold) ? STAGE_READ : STAGE_IDLE;
      STAGE_READ:    stage_nxt = i_tbl_grant ? STAGE_WAIT : STAGE_READ;
      STAGE_WAIT:    stage_nxt = STAGE_ENTRY;
      STAGE_ENTRY:   stage_nxt = STAGE_PROFILE;
      STAGE_PROFILE: stage_nxt = STAGE_RAMP;
      STAGE_RAMP:    stage_nxt = STAGE_END;
      STAGE_END:     stage_nxt = STAGE_TAIL;
      STAGE_TAIL:    stage_nxt = STAGE_LAST;
      STAGE_LAST:    stage_nxt = STAGE_RX;
      STAGE_RX:      stage_nxt = STAGE_DONE;
      STAGE_DONE: begin
        if (handoff) begin
          stage_nxt = (walking_r && !i_hold) ? STAGE_READ : STAGE_IDLE;
        end
      end
      default:       stage_nxt = STAGE_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      stage_r <= STAGE_IDLE;
    end else if (i_start) begin
      stage_r <= STAGE_READ;
    end else begin
      stage_r <= stage_nxt;
    end
  end

  assign profile_sel = entry_word_r.profile & PROFILE_MASK;

  // Working descriptor, one chirp in flight
  always_ff @(posedge i_clk) begin
    max_lag_r <= (i_txrx.tx_lag > i_txrx.rx_lag) ? i_txrx.tx_lag : i_txrx.rx_lag;

    case (stage_r)
      STAGE_READ: begin
        work_r.idx              <= idx_r;
        work_r.subframe         <= subframe_r;
        work_r.t_start          <= start_time_r;
        work_r.first_of_frame   <= first_r;
        work_r.last_of_burst    <= last_of_burst;
        work_r.last_of_subframe <= last_of_subframe;
        work_r.last_of_frame    <= last_of_frame;
        work_m_r                <= m_r;
        work_gap_r              <= last_of_burst ? burst_gap : '0;
      end

      STAGE_ENTRY: begin
        entry_word_r <= table_entry_t'(i_tbl_rdata);
      end

      STAGE_PROFILE: begin
        profile_r      <= i_profiles[profile_sel];
        work_r.profile <= profile_sel;
      end

      STAGE_RAMP: begin
        work_r.t_ramp     <= work_r.t_start + FT_W'({profile_r.idle, TICK_PHASE_W'(0)});
        work_r.tx_en      <= entry_word_r.tx_en & profile_r.tx_mask & TX_LIMIT;
        work_r.adc_used   <= (profile_r.adc_count != '0);
        work_r.start_word <= profile_r.start;
        work_r.slope      <= profile_r.slope;
        work_r.steps      <= profile_r.steps;
        work_r.ret_slope  <= profile_r.ret_slope;
        // The 16x8 window product is too slow for one cycle, so it is formed
        // as two 8x8 halves that STAGE_END adds.
        adc_part_lo_r     <= profile_r.adc_count[HALF_W-1:0] * i_txrx.adc_div;
        adc_part_hi_r     <= profile_r.adc_count[CYC16_W-1:HALF_W] * i_txrx.adc_div;
        for (int t = 0; t < MAX_TX; t++) begin
          if (t < NUM_TX) begin
            work_r.tx_phase[t] <= phase_code(profile_r.ph_init[t], profile_r.ph_inc[t], work_m_r,
                                             entry_word_r.bpm[t]);
          end else begin
            work_r.tx_phase[t] <= '0;
          end
        end
      end

      STAGE_END: begin
        work_r.t_end    <= work_r.t_ramp + FT_W'({profile_r.steps, TICK_PHASE_W'(0)});
        work_r.t_adc_on <= work_r.t_ramp + FT_W'(profile_r.adc_start);
        work_r.t_tx_on  <= work_r.t_ramp - FT_W'(i_txrx.tx_lead);
        adc_len_r       <= {adc_part_hi_r, HALF_W'(0)} + PRODUCT_W'(adc_part_lo_r);
      end

      STAGE_TAIL: begin
        work_r.t_tx_off <= work_r.t_end + FT_W'(i_txrx.tx_lag);
        adc_off_low_r <= (HALF_FT_W + 1)'(work_r.t_adc_on[HALF_FT_W-1:0]) +
                         (HALF_FT_W + 1)'(adc_len_r[HALF_FT_W-1:0]);
        work_r.t_rx_on <= work_r.t_adc_on - FT_W'(i_txrx.rx_lead);
        work_fe_r <= work_r.t_end + FT_W'(max_lag_r);
      end

      // The ADC window end is summed in halves over STAGE_TAIL and STAGE_LAST,
      // which moves the receiver off time to STAGE_RX.
      STAGE_LAST: begin
        work_r.t_adc_off <= {
          work_r.t_adc_on[FT_W-1:HALF_FT_W] + HALF_FT_W'(adc_len_r[PRODUCT_W-1:HALF_FT_W]) +
              HALF_FT_W'(adc_off_low_r[HALF_FT_W]),
          adc_off_low_r[HALF_FT_W-1:0]
        };
      end

      STAGE_RX: begin
        work_r.t_rx_off <= work_r.t_adc_off + FT_W'(i_txrx.rx_lag);
      end

      default: begin
      end
    endcase
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      out_valid_r <= 1'b0;
    end else if (handoff) begin
      out_valid_r <= 1'b1;
    end else if (i_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (handoff) begin
      out_r    <= work_r;
      out_fe_r <= work_fe_r;
    end
  end

  assign o_desc           = out_r;
  assign o_frame_end_time = out_fe_r;
  assign o_valid          = out_valid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  int unsigned            resolve_cycles;
  logic                   out_stall;
  logic signed [FT_W-1:0] ramp_delay;
  logic signed [FT_W-1:0] ramp_length;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || stage_r == STAGE_IDLE || stage_r == STAGE_DONE) begin
      resolve_cycles <= 0;
    end else begin
      resolve_cycles <= resolve_cycles + 1;
    end
  end

  assign out_stall   = o_valid && !i_ready && !i_flush && !i_start;
  assign ramp_delay  = o_desc.t_ramp - o_desc.t_start;
  assign ramp_length = o_desc.t_end - o_desc.t_ramp;

  a_resolve_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resolve_cycles < RESOLVE_LIMIT)
  else
    $error("fw_sched_walker: chirp %0d not resolved within %0d cycles", work_r.idx, RESOLVE_LIMIT);

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_stall |=> o_valid && $stable(o_desc))
  else $error("fw_sched_walker: output dropped or changed before it was taken");

  a_ramp_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> ramp_delay > 0)
  else $error("fw_sched_walker: chirp %0d ramp start not after its start", o_desc.idx);

  a_end_after_ramp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> ramp_length > 0)
  else $error("fw_sched_walker: chirp %0d ramp end not after its ramp start", o_desc.idx);

  a_read_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tbl_req |-> walking_r)
  else $error("fw_sched_walker: table read after the last chirp");
`endif

endmodule
