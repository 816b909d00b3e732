// ============================================================================
// fw_pwr_domain.sv : one power domain, use intervals and request
// ============================================================================

module fw_pwr_domain
  import fw_pkg::*;
#(
  parameter int DEPTH = 4
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [ FT_W-1:0] i_ft,
  input  logic [ FT_W-1:0] i_rise_lead,
  input  logic [ FT_W-1:0] i_keep,
  input  logic [ FT_W-1:0] i_release_lead,
  input  logic [LAT_W-1:0] i_ack_timeout,
  input  logic             i_force,
  input  logic             i_flush,
  input  logic             i_hold,
  input  logic [ FT_W-1:0] i_horizon,
  input  logic             i_horizon_inf,
  input  logic             i_gap_stage,
  input  logic             i_cmp_stage,
  input  logic             i_apply_stage,
  input  logic             i_use,
  input  logic [ FT_W-1:0] i_use_start,
  input  logic [ FT_W-1:0] i_use_end,
  input  logic             i_ack_sync,
  output logic             o_req,
  output logic             o_settled,
  output logic             o_settled_next,
  output logic             o_error,
  output logic             o_error_pulse,
  output logic             o_empty
);

  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int IDX_W = $clog2(DEPTH);
  localparam int SECOND = DEPTH > 1 ? 1 : 0;
  localparam int HALF_W = FT_W / 2;

  // ==========================================================================
  // State
  // ==========================================================================

  logic [DEPTH-1:0][FT_W-1:0] q_start_r;
  logic [DEPTH-1:0][FT_W-1:0] q_start_nxt;
  logic [DEPTH-1:0][FT_W-1:0] q_end_r;
  logic [DEPTH-1:0][FT_W-1:0] q_end_nxt;
  logic [CNT_W-1:0]           count_r;
  logic [CNT_W-1:0]           count_nxt;

  logic                       cur_valid_r;
  logic [ FT_W-1:0]           cur_end_cmp_r;

  logic [ FT_W-1:0]           last_end_r;

  logic [ FT_W-1:0]           head_rise_r;
  logic                       head_ok_r;
  logic                       rise_due_r;
  logic                       end_due_r;

  logic [ FT_W-1:0]           release_base_r;
  logic                       release_inf_r;
  logic                       release_ok_r;

  logic [ HALF_W:0]           gap_low_r;
  logic                       gap_high_stage_r;
  logic [ FT_W-1:0]           gap_r;
  logic                       join_r;

  logic                       req_r;
  logic                       req_nxt;
  logic                       settled_r;
  logic                       settled_nxt;
  logic [LAT_W-1:0]           wait_r;
  logic                       error_r;
  logic                       error_pulse_r;

  logic                       activate;
  logic                       in_use;
  logic                       need_on;
  logic                       release_now;
  logic                       head_change;
  logic                       head_insert;
  logic [CNT_W-1:0]           count_popped;
  logic [IDX_W-1:0]           free_idx;
  (* keep *)
  logic [ FT_W-1:0]           rise_stay;
  (* keep *)
  logic [ FT_W-1:0]           rise_shift;
  (* keep *)
  logic [ FT_W-1:0]           rise_insert;
  (* keep *)
  logic [ FT_W-1:0]           release_head;
  (* keep *)
  logic [ FT_W-1:0]           release_horizon;
  logic                       timeout_hit;
  logic                       queue_drained;
  logic                       end_passed;

  // ==========================================================================
  // Interval queue
  // ==========================================================================

  assign activate = rise_due_r;

  always_comb begin
    q_start_nxt  = q_start_r;
    q_end_nxt    = q_end_r;
    count_popped = count_r;

    if (activate) begin
      for (int i = 0; i < DEPTH - 1; i++) begin
        q_start_nxt[i] = q_start_r[i+1];
        q_end_nxt[i]   = q_end_r[i+1];
      end
      count_popped = count_r - CNT_W'(1);
    end
    count_nxt = count_popped;
    free_idx  = IDX_W'(count_popped);

    // A use that finds the queue full joins the last interval
    if (i_apply_stage && i_use) begin
      if ((join_r && count_popped != '0) || count_popped == CNT_W'(DEPTH)) begin
        q_end_nxt[IDX_W'(count_popped-CNT_W'(1))] = i_use_end;
      end else begin
        q_start_nxt[free_idx] = i_use_start;
        q_end_nxt[free_idx]   = i_use_end;
        count_nxt             = count_popped + CNT_W'(1);
      end
    end

    if (i_flush) begin
      count_nxt = '0;
    end
  end

  assign head_change = activate || i_flush || (count_r == '0 && count_nxt != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  // Entries are written before they are counted. The last use applied,
  // inserted or joined, always ends the queue, so the gap compare takes its
  // end from last_end_r instead of indexing the tail.
  always_ff @(posedge i_clk) begin
    q_start_r <= q_start_nxt;
    q_end_r   <= q_end_nxt;
    if (i_apply_stage && i_use) begin
      last_end_r <= i_use_end;
    end
  end

  // ==========================================================================
  // Use merge
  // ==========================================================================

  // The gap is subtracted in two halves, the low half with its borrow in the
  // gap stage and the high half in the cycle after, to keep the carry chain
  // short.
  always_ff @(posedge i_clk) begin
    if (i_gap_stage) begin
      gap_low_r <= (HALF_W + 1)'(i_use_start[HALF_W-1:0]) - (HALF_W + 1)'(last_end_r[HALF_W-1:0]);
    end
    if (gap_high_stage_r) begin
      gap_r <= {
        i_use_start[FT_W-1:HALF_W] - last_end_r[FT_W-1:HALF_W] - HALF_W'(gap_low_r[HALF_W]),
        gap_low_r[HALF_W-1:0]
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_high_stage_r <= 1'b0;
      join_r           <= 1'b0;
    end else begin
      gap_high_stage_r <= i_gap_stage && !i_flush;
      if (i_gap_stage) begin
        join_r <= 1'b0;
      end else if (i_cmp_stage) begin
        join_r <= count_r != '0 && $signed(gap_r) < $signed(i_keep);
      end
    end
  end

  // ==========================================================================
  // Rise, end and release compares
  // ==========================================================================

  // The rise time of every head candidate is formed in parallel and chosen
  // afterwards, because the pop and insert decision arrives late in the cycle.
  // The candidates are kept nets, so synthesis cannot share one subtractor
  // behind that late choice. The release bases are kept apart for the same
  // reason.
  assign queue_drained   = count_r == '0 || (count_r == CNT_W'(1) && activate);
  assign head_insert     = i_apply_stage && i_use && queue_drained;
  assign rise_stay       = q_start_r[0] - i_rise_lead;
  assign rise_shift      = q_start_r[SECOND] - i_rise_lead;
  assign rise_insert     = i_use_start - i_rise_lead;

  assign release_head    = q_start_r[0] - i_release_lead;
  assign release_horizon = i_horizon - i_release_lead;

  assign end_passed      = $signed(cur_end_cmp_r - i_ft) < 0;

  // A changed head or interval end suppresses its compare for one cycle, so
  // a flag never refers to the interval that was just replaced.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_rise_r    <= '0;
      head_ok_r      <= 1'b0;
      rise_due_r     <= 1'b0;
      cur_valid_r    <= 1'b0;
      cur_end_cmp_r  <= '0;
      end_due_r      <= 1'b0;
      release_base_r <= '0;
      release_inf_r  <= 1'b0;
      release_ok_r   <= 1'b0;
    end else begin
      head_rise_r <= head_insert ? rise_insert : activate ? rise_shift : rise_stay;
      head_ok_r   <= count_nxt != '0;
      rise_due_r  <= head_ok_r && !head_change && $signed(head_rise_r - i_ft) < 0;

      if (i_flush) begin
        cur_valid_r <= 1'b0;
      end else if (activate) begin
        cur_valid_r   <= 1'b1;
        cur_end_cmp_r <= q_end_r[0] - FT_W'(3);
      end else if (end_due_r) begin
        cur_valid_r <= 1'b0;
      end
      end_due_r      <= cur_valid_r && !activate && !end_due_r && !i_flush && end_passed;

      release_base_r <= count_r != '0 ? release_head : release_horizon;
      release_inf_r  <= count_r == '0 && i_horizon_inf;
      release_ok_r   <= !i_hold && (release_inf_r || $signed(release_base_r - i_ft) >= 0);
    end
  end

  // ==========================================================================
  // Request and acknowledge
  // ==========================================================================

  assign in_use      = cur_valid_r && !end_due_r;
  assign need_on     = activate || in_use || i_force;
  assign release_now = !i_force && (i_flush || (!in_use && !activate && release_ok_r));
  assign timeout_hit = req_r && !i_ack_sync && i_ack_timeout != '0 && wait_r == i_ack_timeout;

  always_comb begin
    req_nxt = req_r;
    if (!req_r) begin
      req_nxt = need_on && !i_ack_sync && !(i_flush && !i_force);
    end else if (release_now) begin
      req_nxt = 1'b0;
    end
  end

  // The settled state trails the synchronized acknowledge by one cycle
  // because settled_nxt feeds the output gates of fw_txrx, and only the
  // second synchronizer stage may reach those.
  assign settled_nxt = req_nxt && i_ack_sync;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r         <= 1'b0;
      settled_r     <= 1'b0;
      wait_r        <= '0;
      error_r       <= 1'b0;
      error_pulse_r <= 1'b0;
    end else begin
      req_r     <= req_nxt;
      settled_r <= settled_nxt;

      if (!req_r || i_ack_sync) begin
        wait_r <= '0;
      end else if (wait_r != '1) begin
        wait_r <= wait_r + LAT_W'(1);
      end

      if (!req_r || i_ack_sync) begin
        error_r <= 1'b0;
      end else if (timeout_hit) begin
        error_r <= 1'b1;
      end
      error_pulse_r <= timeout_hit && !error_r;
    end
  end

  assign o_req          = req_r;
  assign o_settled      = settled_r;
  assign o_settled_next = settled_nxt;
  assign o_error        = error_r;
  assign o_error_pulse  = error_pulse_r;
  assign o_empty        = count_r == '0 && !cur_valid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  // Previous cycle. The checks that use it skip the first cycle after a
  // reset, whose previous cycle still holds the state from before the reset.
  logic            rst_n_q;
  logic            req_q;
  logic            ack_sync_q;
  logic [FT_W-1:0] cur_start_q;
  logic [FT_W-1:0] head_rise_q;
  logic            force_q;
  logic            req_rose;
  logic            start_near;
  logic            last_end_at_tail;
  logic            head_ordered;

  always_ff @(posedge i_clk) begin
    rst_n_q     <= i_rst_n;
    req_q       <= req_r;
    ack_sync_q  <= i_ack_sync;
    head_rise_q <= q_start_nxt[0] - i_rise_lead;
    force_q     <= i_force;
  end

  always_ff @(posedge i_clk) begin
    if (activate) begin
      cur_start_q <= q_start_r[0];
    end
  end

  assign req_rose         = rst_n_q && req_r && !req_q;
  assign start_near       = $signed(cur_start_q - i_ft) <= $signed(i_rise_lead + FT_W'(13));
  assign last_end_at_tail = last_end_r == q_end_r[IDX_W'(count_r-CNT_W'(1))];
  assign head_ordered     = $signed(q_end_r[0] - q_start_r[0]) > 0;

  a_rise_ack_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_rose |-> !ack_sync_q);

  a_settled_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_settled |-> req_r);

  a_rise_not_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_rose && !force_q |-> start_near);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH));

  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) activate |-> count_r != '0);

  a_tail_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r != '0 |-> last_end_at_tail);

  a_head_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rst_n_q && head_ok_r |-> head_rise_r == head_rise_q);

  a_head_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r != '0 |-> head_ordered);

  a_pulse_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) error_pulse_r |=> !error_pulse_r);

`endif

endmodule
