// ============================================================================
// fw_rim_in.sv : input tags, store slots and settings copies
// ============================================================================

module fw_rim_in
  import fw_rim_pkg::*;
#(
  parameter int NUM_RX    = RIM_MAX_RX,
  parameter int APPLY_GAP = RIM_APPLY_GAP
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  input  logic                                   i_smp_valid,
  input  logic                                   i_smp_first,
  input  logic                                   i_smp_last,
  input  logic            [NUM_RX*RIM_SMP_W-1:0] i_smp_data,
  input  rim_settings_t                          i_shadow,
  input  logic                                   i_pending,
  output logic                                   o_take,
  output rim_settings_t   [                 1:0] o_active,
  output rim_vec_t                               o_vec,
  output logic            [NUM_RX*RIM_SMP_W-1:0] o_data,
  output rim_tag_events_t                        o_tag_events,
  output logic                                   o_open,
  output rim_mode_e                              o_mode
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  localparam int DATA_W = NUM_RX * RIM_SMP_W;

  // The gap counter stops at APPLY_GAP, where its top bit alone says that a
  // change may be taken
  localparam int GAP_W = $clog2(APPLY_GAP) + 1;

  localparam logic [GAP_W-1:0] GAP_FULL = GAP_W'(APPLY_GAP);

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic                            in_valid_r;
  logic                            in_first_r;
  logic                            in_last_r;
  logic            [   DATA_W-1:0] in_data_r;

  logic                            open_r;
  logic            [RIM_IDX_W-1:0] wr_ptr_r;
  logic            [    GAP_W-1:0] gap_r;
  logic                            sel_r;
  rim_settings_t   [          1:0] active_r;

  logic                            accept;
  logic                            stray;
  logic                            early_first;
  logic                            take;
  logic                            sel_new;

  rim_vec_t                        vec_r;
  logic            [   DATA_W-1:0] data_r;
  rim_tag_events_t                 tag_events_r;

  // ==========================================================================
  // Input registers
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_first_r <= 1'b0;
      in_last_r  <= 1'b0;
    end else begin
      in_valid_r <= i_smp_valid;
      in_first_r <= i_smp_valid && i_smp_first;
      in_last_r  <= i_smp_valid && i_smp_last;
    end
  end

  always_ff @(posedge i_clk) begin
    in_data_r <= i_smp_data;
  end

  // ==========================================================================
  // Tags
  // ==========================================================================

  assign accept      = in_valid_r && (in_first_r || open_r);
  assign stray       = in_valid_r && !in_first_r && !open_r;
  assign early_first = in_valid_r && in_first_r && open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r   <= 1'b0;
      wr_ptr_r <= '0;
    end else if (accept) begin
      open_r   <= !in_last_r;
      wr_ptr_r <= wr_ptr_r + RIM_IDX_W'(1);
    end
  end

  // ==========================================================================
  // Settings copies
  // ==========================================================================

  // A first vector takes a pending change once APPLY_GAP vectors have been
  // accepted since the chirp start that took the previous one. The count
  // includes that chirp start, so it restarts from one.
  assign take    = in_valid_r && in_first_r && i_pending && gap_r[GAP_W-1];
  assign sel_new = take ? !sel_r : sel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= GAP_FULL;
    end else if (take) begin
      gap_r <= GAP_W'(1);
    end else if (accept && !gap_r[GAP_W-1]) begin
      gap_r <= gap_r + GAP_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_r    <= 1'b0;
      active_r <= {rim_settings_reset(NUM_RX), rim_settings_reset(NUM_RX)};
    end else if (take) begin
      sel_r            <= !sel_r;
      active_r[!sel_r] <= i_shadow;
    end
  end

  assign o_take   = take;
  assign o_active = active_r;
  assign o_open   = open_r;
  assign o_mode   = active_r[sel_r].mode;

  // ==========================================================================
  // Accepted vectors
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vec_r        <= '0;
      tag_events_r <= '0;
    end else begin
      vec_r.valid              <= accept;
      vec_r.first              <= accept && in_first_r;
      vec_r.last               <= accept && in_last_r;
      vec_r.err_close          <= early_first;
      vec_r.sel                <= accept && sel_new;
      vec_r.idx                <= accept ? wr_ptr_r : '0;
      tag_events_r.stray       <= stray;
      tag_events_r.early_first <= early_first;
    end
  end

  always_ff @(posedge i_clk) begin
    data_r <= in_data_r;
  end

  assign o_vec        = vec_r;
  assign o_data       = data_r;
  assign o_tag_events = tag_events_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    if (APPLY_GAP != (1 << (GAP_W - 1))) begin
      $error("fw_rim_in: APPLY_GAP %0d is not a power of two", APPLY_GAP);
    end
  end

  logic [RIM_IDX_W-1:0] wr_ptr_next;

  assign wr_ptr_next = wr_ptr_r + RIM_IDX_W'(1);

  // Clock and reset of the checks
  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_take_on_first :
  assert property (take |-> accept && in_first_r && i_pending)
  else $error("fw_rim_in: settings change taken off a chirp start");

  a_take_gap :
  assert property (take |=> !take [* APPLY_GAP - 1])
  else $error("fw_rim_in: two settings changes closer than APPLY_GAP cycles");

  // The reset edge itself loads the copies, so it starts no attempt
  a_sel_steady :
  assert property (i_rst_n && !take |=> $stable(sel_r) && $stable(active_r))
  else $error("fw_rim_in: settings copy changed without a take");

  a_vec_idle_zero :
  assert property (
    !o_vec.valid |-> !o_vec.first && !o_vec.last && !o_vec.err_close && !o_vec.sel
                     && (o_vec.idx == '0))
  else $error("fw_rim_in: vector fields set without valid");

  a_err_close_first :
  assert property (o_vec.err_close |-> o_vec.valid && o_vec.first)
  else $error("fw_rim_in: chirp closed by a vector that is not a first");

  a_slot_order :
  assert property (accept |=> (o_vec.idx == $past(wr_ptr_r)) && (wr_ptr_r == $past(wr_ptr_next)))
  else $error("fw_rim_in: store slot out of order");

  a_one_tag_event :
  assert property (!(o_tag_events.stray && o_tag_events.early_first))
  else $error("fw_rim_in: two tag errors on one vector");

  a_stray_dropped :
  assert property (o_tag_events.stray |-> !o_vec.valid)
  else $error("fw_rim_in: stray vector accepted");
`endif

endmodule
