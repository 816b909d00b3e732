// ============================================================================
// fw_rlc_learn_window.sv : window tracking at the window instant
// ============================================================================

module fw_rlc_learn_window
  import fw_rlc_pkg::*;
#(
  parameter int NUM_PROFILES = 16,
  parameter int TS_W         = RLC_LEAD_W + 1
) (
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  logic [          TS_W-1:0] i_now,
  input  logic [RLC_MEAS_LAT_W-1:0] i_meas_lat,
  input  logic [    RLC_LEAD_W-1:0] i_lead,
  input  logic                      i_start,
  input  logic [ RLC_PROFILE_W-1:0] i_profile,
  input  logic                      i_mark,
  input  logic [    RLC_NODE_W-1:0] i_mark_node,
  input  logic                      i_mark_close,
  input  logic                      i_mark_open,
  input  logic                      i_mark_end,
  output logic                      o_in_window,
  output logic                      o_close,
  output logic [    RLC_NODE_W-1:0] o_close_node,
  output logic [RLC_NODE_IDX_W-1:0] o_close_index,
  output logic                      o_end,
  output logic [ RLC_PROFILE_W-1:0] o_profile,
  output logic                      o_idle
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  // A mark waits LEAD + 1 cycles. Within that many cycles each of at most
  // 16 learned ramps marks the end of its first window and its span end,
  // and all other marks are at least 4 x 16 cycles apart.
  localparam int EDGE_MARKS = 2;
  localparam int OTHER_MARKS = (2 ** RLC_LEAD_W) / (RLC_TICK_CYCLES * (2 ** RLC_SHIFT_MIN));
  localparam int MARK_DEPTH = EDGE_MARKS * RLC_RECORD_DEPTH + OTHER_MARKS;
  localparam int MARK_LVL_W = $clog2(MARK_DEPTH + 1);
  localparam int REC_LVL_W = $clog2(RLC_RECORD_DEPTH + 1);

  // Replay and window instants trail the sample by two and three cycles
  localparam int REC_WAIT = 2;
  localparam int MARK_WAIT = 1;

  typedef struct packed {
    logic [TS_W-1:0]          stamp;
    logic [RLC_PROFILE_W-1:0] profile;
  } record_t;

  typedef struct packed {
    logic [TS_W-1:0]       stamp;
    logic [RLC_NODE_W-1:0] node;
    logic                  close;
    logic                  open;
    logic                  ends;
  } mark_t;

  // ==========================================================================
  // Signals
  // ==========================================================================

  record_t                      rec_in;
  record_t                      rec_head;
  logic                         rec_empty;
  logic                         rec_full;
  logic                         rec_due;

  mark_t                        mark_in;
  mark_t                        mark_head;
  logic                         mark_empty;
  logic                         mark_full;
  logic                         mark_due;

  logic    [    MARK_LVL_W-1:0] mark_level;
  // The record queue level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [     REC_LVL_W-1:0] rec_level;
  /* verilator lint_on UNUSEDSIGNAL */

  logic    [          TS_W-1:0] rec_age_r;
  logic    [          TS_W-1:0] mark_age_r;
  logic    [          TS_W-1:0] rec_stamp_r;
  logic    [          TS_W-1:0] mark_stamp_r;
  logic                         no_lead_r;
  logic                         rec_due_r;
  record_t                      due_rec_r;
  logic                         mark_due_r;
  mark_t                        due_mark_r;
  logic                         mark_next_new;

  logic                         busy_r;
  logic                         in_win_r;
  logic    [RLC_NODE_IDX_W-1:0] index_r;
  logic    [ RLC_PROFILE_W-1:0] profile_r;
  logic                         busy_nxt;
  logic                         in_win_nxt;
  logic    [RLC_NODE_IDX_W-1:0] index_nxt;
  logic    [ RLC_PROFILE_W-1:0] profile_nxt;

  logic                         close_r;
  logic    [    RLC_NODE_W-1:0] close_node_r;
  logic    [RLC_NODE_IDX_W-1:0] close_index_r;
  logic                         end_r;
  logic    [ RLC_PROFILE_W-1:0] mark_profile_r;

  // ==========================================================================
  // Queues
  // ==========================================================================

  assign rec_in.stamp   = i_now;
  assign rec_in.profile = i_profile;
  assign mark_in.stamp  = i_now;
  assign mark_in.node   = i_mark_node;
  assign mark_in.close  = i_mark_close;
  assign mark_in.open   = i_mark_open;
  assign mark_in.ends   = i_mark_end;

  fw_fifo #(
    .WIDTH($bits(record_t)),
    .DEPTH(RLC_RECORD_DEPTH)
  ) u_records (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_start),
    .i_data (rec_in),
    .i_pop  (rec_due),
    .o_data (rec_head),
    .o_empty(rec_empty),
    .o_full (rec_full),
    .o_level(rec_level)
  );

  fw_fifo #(
    .WIDTH($bits(mark_t)),
    .DEPTH(MARK_DEPTH)
  ) u_marks (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_mark),
    .i_data (mark_in),
    .i_pop  (mark_due),
    .o_data (mark_head),
    .o_empty(mark_empty),
    .o_full (mark_full),
    .o_level(mark_level)
  );

  // ==========================================================================
  // Window instant
  // ==========================================================================

  // A first word output in cycle x opens its ramp's windows in cycle
  // x + MEAS_LAT + LEAD + 2, and a mark pushed by the replay takes effect
  // LEAD + 1 cycles later. Both settings only change with nothing in flight.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_age_r    <= TS_W'(REC_WAIT);
      mark_age_r   <= TS_W'(MARK_WAIT);
      rec_stamp_r  <= '0;
      mark_stamp_r <= '0;
      no_lead_r    <= 1'b1;
    end else begin
      rec_age_r    <= TS_W'(i_meas_lat) + TS_W'(i_lead) + TS_W'(REC_WAIT);
      mark_age_r   <= TS_W'(i_lead) + TS_W'(MARK_WAIT);
      rec_stamp_r  <= i_now - TS_W'(i_meas_lat) - TS_W'(i_lead) - TS_W'(REC_WAIT - 1);
      mark_stamp_r <= i_now - TS_W'(i_lead) - TS_W'(MARK_WAIT - 1);
      no_lead_r    <= (i_lead == '0);
    end
  end

  // The entries due in the next cycle are found one cycle ahead and
  // registered, as in the replay. A record waits at least two cycles, and
  // with LEAD 0 a mark is due in the cycle after its push, as the next head.
  assign mark_next_new = mark_empty || (mark_due_r && (mark_level == MARK_LVL_W'(1)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_due_r  <= 1'b0;
      due_rec_r  <= '0;
      mark_due_r <= 1'b0;
      due_mark_r <= '0;
    end else begin
      rec_due_r <= !rec_empty && !rec_due_r && (rec_head.stamp == rec_stamp_r + TS_W'(1));
      due_rec_r <= rec_head;
      mark_due_r <= (!mark_empty && !mark_due_r && (mark_head.stamp == mark_stamp_r + TS_W'(1))) ||
                    (mark_next_new && i_mark && no_lead_r);
      due_mark_r <= mark_next_new ? mark_in : mark_head;
    end
  end

  assign rec_due  = rec_due_r;
  assign mark_due = mark_due_r;

  // A ramp's span end and the next ramp's start can meet in one cycle
  always_comb begin
    busy_nxt    = busy_r;
    in_win_nxt  = in_win_r;
    index_nxt   = index_r;
    profile_nxt = profile_r;
    if (mark_due) begin
      if (due_mark_r.open) begin
        index_nxt = index_r + RLC_NODE_IDX_W'(1);
      end else begin
        in_win_nxt = 1'b0;
      end
      if (due_mark_r.ends) begin
        busy_nxt = 1'b0;
      end
    end
    if (rec_due) begin
      busy_nxt    = 1'b1;
      in_win_nxt  = 1'b1;
      index_nxt   = '0;
      profile_nxt = due_rec_r.profile;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r         <= 1'b0;
      in_win_r       <= 1'b0;
      index_r        <= '0;
      profile_r      <= '0;
      close_r        <= 1'b0;
      close_node_r   <= '0;
      close_index_r  <= '0;
      end_r          <= 1'b0;
      mark_profile_r <= '0;
    end else begin
      busy_r         <= busy_nxt;
      in_win_r       <= in_win_nxt;
      index_r        <= index_nxt;
      profile_r      <= profile_nxt;
      close_r        <= mark_due && due_mark_r.close;
      close_node_r   <= due_mark_r.node;
      close_index_r  <= index_r;
      end_r          <= mark_due && due_mark_r.ends;
      mark_profile_r <= profile_r;
    end
  end

  assign o_in_window   = in_win_r;
  assign o_close       = close_r;
  assign o_close_node  = close_node_r;
  assign o_close_index = close_index_r;
  assign o_end         = end_r;
  assign o_profile     = mark_profile_r;
  assign o_idle        = rec_empty && mark_empty && !busy_r && !close_r && !end_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_rec_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !rec_full || rec_due)
  else $error("fw_rlc_learn_window: record queue overflow");

  a_mark_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mark |-> !mark_full || mark_due)
  else $error("fw_rlc_learn_window: mark queue overflow");

  a_mark_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mark_due |-> busy_r && (in_win_r || !due_mark_r.close))
  else $error("fw_rlc_learn_window: window mark outside a learned ramp");

  a_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_due |-> !busy_r || (mark_due && due_mark_r.ends))
  else $error("fw_rlc_learn_window: ramp start while a ramp is open");

  a_due_heads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!rec_due || (!rec_empty && (rec_head == due_rec_r) && (rec_head.stamp == rec_stamp_r))) &&
    (!mark_due || (!mark_empty && (mark_head == due_mark_r) && (mark_head.stamp == mark_stamp_r))))
  else $error("fw_rlc_learn_window: entry found ahead is not the head due now");

  a_mark_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !mark_empty |-> ((i_now - mark_head.stamp) <= mark_age_r))
  else $error("fw_rlc_learn_window: mark passed its cycle");

  a_rec_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !rec_empty |-> ((i_now - rec_head.stamp) <= rec_age_r))
  else $error("fw_rlc_learn_window: ramp start passed its cycle");

  a_rec_profile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> (int'(i_profile) < NUM_PROFILES))
  else $error("fw_rlc_learn_window: learned ramp of a profile the build lacks");

  a_window_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mark_due && due_mark_r.open |-> (index_r != RLC_NODE_IDX_W'(RLC_NODES - 1)))
  else $error("fw_rlc_learn_window: more than 64 windows in a ramp");

  a_open_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mark && i_mark_open |-> i_mark_close && !i_mark_end)
  else $error("fw_rlc_learn_window: window opened at a span end");
`endif

endmodule
