// ============================================================================
// fw_ramp.sv : ramp synthesizer with split 48-bit accumulator
// ============================================================================

module fw_ramp
  import fw_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_cen,
  input  logic        [         FT_W-1:0] i_ft,
  input  logic                            i_flush,
  // The ramp reads only its own fields of the descriptor
  // verilator lint_off UNUSEDSIGNAL
  input  chirp_desc_t                     i_desc,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                            i_desc_valid,
  output logic                            o_desc_ready,
  input  logic                            i_pll_settled,
  output logic        [        FCW_W-1:0] o_fcw,
  output logic                            o_fcw_valid,
  output logic                            o_fcw_start,
  output logic                            o_fcw_ramp,
  output logic        [PROFILE_IDX_W-1:0] o_fcw_profile,
  output logic                            o_late_return,
  output logic                            o_late_pll
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  localparam int HALF_W = ACC_W / 2;
  localparam int TICK_W = FT_W - TICK_PHASE_W;
  localparam int SEXT_W = ACC_W - SLOPE_W;
  localparam int OP_W = 3;

  // Cycle of the tick period, equal to FT modulo 4
  typedef enum logic [TICK_PHASE_W-1:0] {
    PH_DECIDE = TICK_PHASE_W'(0),
    PH_LOW    = TICK_PHASE_W'(1),
    PH_HIGH   = TICK_PHASE_W'(2),
    PH_OUTPUT = TICK_PHASE_W'(3)
  } tick_phase_e;

  typedef enum logic [OP_W-1:0] {
    OP_NONE   = OP_W'(0),
    OP_HOLD   = OP_W'(1),
    OP_LOAD   = OP_W'(2),
    OP_RAMP   = OP_W'(3),
    OP_RETURN = OP_W'(4)
  } ramp_op_e;

  typedef struct packed {
    logic [TICK_W-1:0]        start_tick;
    logic [TICK_W-1:0]        ramp_tick;
    logic [TICK_W-1:0]        end_tick;
    logic [FCW_W-1:0]         start_word;
    logic [SLOPE_W-1:0]       slope;
    logic [FCW_W-1:0]         ret_slope;
    logic [PROFILE_IDX_W-1:0] profile;
    logic                     first_of_frame;
    logic                     last_of_frame;
  } ramp_slot_t;

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic                            gclk;

  ramp_slot_t  [              1:0] slot_r;
  logic        [              1:0] slot_valid_r;
  logic                            head_r;
  logic                            write_idx;
  // Not every field of the head slot is needed after its chirp starts
  // verilator lint_off UNUSEDSIGNAL
  ramp_slot_t                      head;
  // verilator lint_on UNUSEDSIGNAL
  logic                            head_valid;

  logic        [         FT_W-1:0] ft_lead_r;
  tick_phase_e                     phase;
  logic        [       TICK_W-1:0] tick;

  logic                            ramp_hit;
  logic                            end_hit;
  logic                            at_start;
  logic        [              1:0] start_hit;
  logic        [              1:0] first_hit;
  logic        [        FCW_W-1:0] first_word;
  logic        [PROFILE_IDX_W-1:0] first_profile;
  ramp_op_e                        op_nxt;

  logic                            frame_on_r;
  logic                            ramping_r;
  ramp_op_e                        op_r;
  logic                            end_r;
  logic                            late_pending_r;

  logic        [        FCW_W-1:0] work_start_r;
  logic        [      SLOPE_W-1:0] work_step_r;
  logic        [        ACC_W-1:0] acc_r;
  logic                            carry_r;
  logic                            ret_up_r;
  logic                            ret_flow_r;
  logic        [        FCW_W-1:0] ret_sum_r;

  logic        [         HALF_W:0] low_sum;
  logic        [       HALF_W-1:0] step_high;
  logic        [       HALF_W-1:0] high_sum;
  logic        [        FCW_W-1:0] acc_word;
  logic                            ret_up;
  logic        [          FCW_W:0] ret_add;
  logic        [          FCW_W:0] ret_sub;
  logic                            ret_reached;
  logic                            ramp_start;

  logic        [        FCW_W-1:0] fcw_r;
  logic                            fcw_valid_r;
  logic                            fcw_start_r;
  logic                            fcw_ramp_r;
  logic        [PROFILE_IDX_W-1:0] fcw_profile_r;
  logic                            late_return_r;
  logic                            late_pll_r;

  // ==========================================================================
  // Clock gate
  // ==========================================================================

  // Reset forces the gate open so that the synchronous reset always lands
  fw_clkgate u_clkgate (
    .i_clk (i_clk),
    .i_en  (i_cen || !i_rst_n),
    .o_gclk(gclk)
  );

  // ==========================================================================
  // Tick timing
  // ==========================================================================

  // ft_lead_r is FT + 4, so its upper bits name the tick being computed in
  // all four cycles of the period and its lower bits give the phase
  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      ft_lead_r <= '0;
    end else begin
      ft_lead_r <= i_ft + FT_W'(TICK_CYCLES + 1);
    end
  end

  assign phase        = tick_phase_e'(ft_lead_r[TICK_PHASE_W-1:0]);
  assign tick         = ft_lead_r[FT_W-1:TICK_PHASE_W];

  // ==========================================================================
  // Descriptor slots
  // ==========================================================================

  assign head         = slot_r[head_r];
  assign head_valid   = slot_valid_r[head_r];
  assign write_idx    = slot_valid_r[head_r] ? !head_r : head_r;
  assign o_desc_ready = !(&slot_valid_r);

  always_ff @(posedge gclk) begin
    if (i_desc_valid) begin
      slot_r[write_idx].start_tick     <= i_desc.t_start[FT_W-1:TICK_PHASE_W];
      slot_r[write_idx].ramp_tick      <= i_desc.t_ramp[FT_W-1:TICK_PHASE_W];
      slot_r[write_idx].end_tick       <= i_desc.t_end[FT_W-1:TICK_PHASE_W];
      slot_r[write_idx].start_word     <= i_desc.start_word;
      slot_r[write_idx].slope          <= i_desc.slope;
      slot_r[write_idx].ret_slope      <= i_desc.ret_slope;
      slot_r[write_idx].profile        <= i_desc.profile;
      slot_r[write_idx].first_of_frame <= i_desc.first_of_frame;
      slot_r[write_idx].last_of_frame  <= i_desc.last_of_frame;
    end
  end

  // ==========================================================================
  // Tick decision
  // ==========================================================================

  assign ramp_hit = (tick == head.ramp_tick);
  assign end_hit  = (tick == head.end_tick);
  assign at_start = (acc_r == {head.start_word, ACC_FRAC_W'(0)});

  always_comb begin
    op_nxt = OP_NONE;
    if (frame_on_r) begin
      if (!head_valid) begin
        op_nxt = OP_HOLD;
      end else if (ramping_r) begin
        op_nxt = OP_RAMP;
      end else if (ramp_hit || head.first_of_frame) begin
        op_nxt = OP_LOAD;
      end else begin
        op_nxt = OP_RETURN;
      end
    end
  end

  // Chirp start and frame start, either slot
  for (genvar s = 0; s < 2; s++) begin : g_start
    assign start_hit[s] = slot_valid_r[s] && (tick == slot_r[s].start_tick);
    assign first_hit[s] = start_hit[s] && slot_r[s].first_of_frame;
  end

  assign first_word    = first_hit[0] ? slot_r[0].start_word : slot_r[1].start_word;
  assign first_profile = first_hit[0] ? slot_r[0].profile : slot_r[1].profile;

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      slot_valid_r   <= '0;
      head_r         <= 1'b0;
      frame_on_r     <= 1'b0;
      ramping_r      <= 1'b0;
      op_r           <= OP_NONE;
      end_r          <= 1'b0;
      late_pending_r <= 1'b0;
    end else if (i_flush) begin
      slot_valid_r   <= '0;
      head_r         <= 1'b0;
      frame_on_r     <= 1'b0;
      ramping_r      <= 1'b0;
      op_r           <= OP_NONE;
      end_r          <= 1'b0;
      late_pending_r <= 1'b0;
    end else begin
      if (i_desc_valid) begin
        slot_valid_r[write_idx] <= 1'b1;
      end

      case (phase)
        PH_DECIDE: begin
          op_r           <= op_nxt;
          end_r          <= (op_nxt == OP_RAMP) && end_hit;
          late_pending_r <= (op_nxt == OP_LOAD) && ramp_hit && !head.first_of_frame && !at_start;
          if ((op_nxt == OP_LOAD) && ramp_hit) begin
            ramping_r <= 1'b1;
          end else if ((op_nxt == OP_RAMP) && end_hit) begin
            ramping_r <= 1'b0;
          end
        end

        PH_OUTPUT: begin
          if (|first_hit) begin
            frame_on_r <= 1'b1;
          end
          if (end_r) begin
            slot_valid_r[head_r] <= 1'b0;
            head_r               <= !head_r;
            if (head.last_of_frame) begin
              frame_on_r <= 1'b0;
            end
          end
        end

        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Accumulator
  // ==========================================================================

  assign low_sum   = {1'b0, acc_r[HALF_W-1:0]} + {1'b0, work_step_r[HALF_W-1:0]};
  assign step_high = {{SEXT_W{work_step_r[SLOPE_W-1]}}, work_step_r[SLOPE_W-1:HALF_W]};
  assign high_sum  = acc_r[ACC_W-1:HALF_W] + step_high + HALF_W'(carry_r);

  // The return works on the upper 32 bits only, because the target and the
  // step have no fraction and the fraction of A rides along unchanged
  assign acc_word  = acc_r[ACC_W-1:ACC_FRAC_W];
  assign ret_up    = (acc_word < work_start_r);
  assign ret_add   = {1'b0, acc_word} + {1'b0, work_step_r};
  assign ret_sub   = {1'b0, acc_word} - {1'b0, work_step_r};

  // A carry or borrow out means the step passed the target
  always_comb begin
    if (ret_up_r) begin
      ret_reached = ret_flow_r || (ret_sum_r >= work_start_r);
    end else begin
      ret_reached = ret_flow_r || (ret_sum_r < work_start_r)
                 || ((ret_sum_r == work_start_r) && (acc_r[ACC_FRAC_W-1:0] == '0));
    end
  end

  always_ff @(posedge gclk) begin
    case (phase)
      PH_DECIDE: begin
        work_start_r <= head.start_word;
        work_step_r  <= ramping_r ? head.slope : head.ret_slope;
      end

      PH_LOW: begin
        if (op_r == OP_RAMP) begin
          acc_r[HALF_W-1:0] <= low_sum[HALF_W-1:0];
          carry_r           <= low_sum[HALF_W];
        end
        ret_up_r                <= ret_up;
        {ret_flow_r, ret_sum_r} <= ret_up ? ret_add : ret_sub;
      end

      PH_HIGH: begin
        case (op_r)
          OP_RAMP: acc_r[ACC_W-1:HALF_W] <= high_sum;
          OP_LOAD: acc_r <= {work_start_r, ACC_FRAC_W'(0)};
          OP_RETURN: begin
            if (ret_reached) begin
              acc_r <= {work_start_r, ACC_FRAC_W'(0)};
            end else begin
              acc_r[ACC_W-1:ACC_FRAC_W] <= ret_sum_r;
            end
          end
          default: ;
        endcase
      end

      PH_OUTPUT: begin
        if (|first_hit) begin
          acc_r <= {first_word, ACC_FRAC_W'(0)};
        end
      end

      default: ;
    endcase
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // ramping_r rises in the decision of a ramp start load and falls in that of
  // the end word, so together with OP_LOAD it marks R(n) alone
  assign ramp_start = (op_r == OP_LOAD) && ramping_r;

  // Chirp 0 may arrive as late as two cycles before FT = 0, so its first
  // word bypasses the accumulator pipeline
  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      fcw_r         <= '0;
      fcw_valid_r   <= 1'b0;
      fcw_start_r   <= 1'b0;
      fcw_ramp_r    <= 1'b0;
      fcw_profile_r <= '0;
      late_return_r <= 1'b0;
      late_pll_r    <= 1'b0;
    end else begin
      fcw_valid_r   <= 1'b0;
      late_return_r <= 1'b0;
      late_pll_r    <= 1'b0;
      if (!i_flush && (phase == PH_OUTPUT)) begin
        if (|first_hit) begin
          fcw_r         <= first_word;
          fcw_valid_r   <= 1'b1;
          fcw_start_r   <= 1'b0;
          fcw_ramp_r    <= 1'b0;
          fcw_profile_r <= first_profile;
        end else if (op_r != OP_NONE) begin
          fcw_r       <= acc_word;
          fcw_valid_r <= 1'b1;
          fcw_start_r <= ramp_start;
          fcw_ramp_r  <= ramp_start || (op_r == OP_RAMP);
          // A held update has no descriptor yet, so it keeps the last profile
          if (op_r != OP_HOLD) begin
            fcw_profile_r <= head.profile;
          end
        end
        late_return_r <= late_pending_r;
        late_pll_r    <= (|start_hit) && !i_pll_settled;
      end
    end
  end

  assign o_fcw         = fcw_r;
  assign o_fcw_valid   = fcw_valid_r;
  assign o_fcw_start   = fcw_start_r;
  assign o_fcw_ramp    = fcw_ramp_r;
  assign o_fcw_profile = fcw_profile_r;
  assign o_late_return = late_return_r;
  assign o_late_pll    = late_pll_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Reference end word of the chirp being ramped
  logic [ACC_W-1:0] model_end_r;

  always_ff @(posedge gclk) begin
    if ((phase == PH_DECIDE) && (op_nxt == OP_LOAD) && ramp_hit) begin
      model_end_r <= {head.start_word, ACC_FRAC_W'(0)} +
          ACC_W'($signed(head.slope)) * ACC_W'(head.end_tick - head.ramp_tick);
    end
  end

  // Tag fields of the output word
  logic [PROFILE_IDX_W+1:0] fcw_tag;

  assign fcw_tag = {o_fcw_start, o_fcw_ramp, o_fcw_profile};

  // Previous cycle. The checks that use it skip the first cycle after a
  // reset, whose previous cycle still holds the state from before the reset.
  logic                     rst_n_q;
  logic [        FCW_W-1:0] fcw_q;
  logic [PROFILE_IDX_W+1:0] fcw_tag_q;
  logic                     fcw_changed;
  logic                     tag_changed;

  always_ff @(posedge gclk) begin
    rst_n_q   <= i_rst_n;
    fcw_q     <= o_fcw;
    fcw_tag_q <= fcw_tag;
  end

  assign fcw_changed = rst_n_q && (o_fcw != fcw_q);
  assign tag_changed = rst_n_q && (fcw_tag != fcw_tag_q);

  a_end_word :
  assert property (@(posedge gclk) disable iff (!i_rst_n)
    (phase == PH_OUTPUT) && end_r |-> acc_r == model_end_r)
  else $error("fw_ramp: end word differs from start + slope x steps");

  a_desc_slot :
  assert property (@(posedge gclk) disable iff (!i_rst_n) i_desc_valid |-> o_desc_ready)
  else $error("fw_ramp: descriptor accepted without a free slot");

  a_head_valid :
  assert property (@(posedge gclk) disable iff (!i_rst_n) |slot_valid_r |-> slot_valid_r[head_r])
  else $error("fw_ramp: head slot empty while the other is full");

  a_valid_on_tick :
  assert property (@(posedge gclk) disable iff (!i_rst_n)
    o_fcw_valid |-> (i_ft[TICK_PHASE_W-1:0] == '0))
  else $error("fw_ramp: fcw_valid off the tick grid");

  a_fcw_with_valid :
  assert property (@(posedge gclk) disable iff (!i_rst_n) fcw_changed |-> o_fcw_valid)
  else $error("fw_ramp: fcw changed without fcw_valid");

  a_tag_with_valid :
  assert property (@(posedge gclk) disable iff (!i_rst_n) tag_changed |-> o_fcw_valid)
  else $error("fw_ramp: tag changed without fcw_valid");

  a_start_in_ramp :
  assert property (@(posedge gclk) disable iff (!i_rst_n) o_fcw_start |-> o_fcw_ramp)
  else $error("fw_ramp: ramp start outside the ramp");

  a_ramp_head :
  assert property (@(posedge gclk) disable iff (!i_rst_n) ramping_r |-> head_valid)
  else $error("fw_ramp: ramping without a descriptor");

  a_flush_quiet :
  assert property (@(posedge gclk) disable iff (!i_rst_n)
    i_flush |=> !o_fcw_valid && !o_late_return && !o_late_pll)
  else $error("fw_ramp: output pulse after flush");
`endif

endmodule
