// ============================================================================
// fw_csync_est.sv : phase and delay estimators
// ============================================================================

module fw_csync_est
  import fw_pkg::*;
  import fw_csync_pkg::*;
(
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic                       i_clear,
  input  logic                       i_up_valid,
  input  logic signed [SAMPLE_W-1:0] i_up_sample,
  input  logic                       i_dn_valid,
  input  logic signed [SAMPLE_W-1:0] i_dn_sample,
  input  logic                       i_commit_up,
  input  logic                       i_commit_dn,
  output logic        [   PHI_W-1:0] o_phi,
  output logic        [ DELAY_W-1:0] o_delay,
  output logic                       o_phi_valid,
  output logic                       o_delay_valid
);

  localparam int MEAN_W = SUM_W - MEAN_SHIFT;

  // ==========================================================================
  // Sums
  // ==========================================================================

  logic signed [SUM_W-1:0] up_sum_r;
  logic signed [SUM_W-1:0] dn_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      up_sum_r <= '0;
      dn_sum_r <= '0;
    end else begin
      if (i_up_valid) begin
        up_sum_r <= up_sum_r + SUM_W'(i_up_sample);
      end
      if (i_dn_valid) begin
        dn_sum_r <= dn_sum_r + SUM_W'(i_dn_sample);
      end
    end
  end

  // ==========================================================================
  // Rounded means
  // ==========================================================================

  // The 128 samples of a round always add up to a multiple of 64, so about
  // half the rounds end exactly half-way between two steps. Such ties go to
  // the even step, because rounding them up would bias PHI and D by a
  // quarter step.
  logic signed [  SUM_W-1:0] up_rounded;
  logic signed [  SUM_W-1:0] dn_rounded;
  logic                      up_tie;
  logic                      dn_tie;
  logic        [  PHI_W-1:0] phi_half_up;
  logic        [  PHI_W-1:0] phi_next;
  logic signed [ MEAN_W-1:0] dn_half_up;
  logic signed [ MEAN_W-1:0] dn_mean;
  logic        [DELAY_W-1:0] delay_next;

  assign up_rounded  = up_sum_r + SUM_W'(1 << (MEAN_SHIFT - 1));
  assign dn_rounded  = dn_sum_r + SUM_W'(1 << (MEAN_SHIFT - 1));
  assign up_tie      = (up_rounded[MEAN_SHIFT-1:0] == '0);
  assign dn_tie      = (dn_rounded[MEAN_SHIFT-1:0] == '0);

  assign phi_half_up = up_rounded[MEAN_SHIFT+PHI_W-1:MEAN_SHIFT];
  assign phi_next    = {phi_half_up[PHI_W-1:1], phi_half_up[0] && !up_tie};
  assign dn_half_up  = MEAN_W'(dn_rounded >>> MEAN_SHIFT);
  assign dn_mean     = {dn_half_up[MEAN_W-1:1], dn_half_up[0] && !dn_tie};
  assign delay_next  = dn_mean[MEAN_W-1] ? '0 : DELAY_W'(dn_mean);

  // ==========================================================================
  // Estimates
  // ==========================================================================

  logic [  PHI_W-1:0] phi_r;
  logic [DELAY_W-1:0] delay_r;
  logic               phi_valid_r;
  logic               delay_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phi_r         <= '0;
      delay_r       <= '0;
      phi_valid_r   <= 1'b0;
      delay_valid_r <= 1'b0;
    end else begin
      if (i_commit_up) begin
        phi_r       <= phi_next;
        phi_valid_r <= 1'b1;
      end
      if (i_commit_dn) begin
        delay_r       <= delay_next;
        delay_valid_r <= 1'b1;
      end
    end
  end

  assign o_phi         = phi_r;
  assign o_delay       = delay_r;
  assign o_phi_valid   = phi_valid_r;
  assign o_delay_valid = delay_valid_r;

  logic unused_bits;

  assign unused_bits = ^up_rounded[SUM_W-1:MEAN_SHIFT+PHI_W];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Last-tick values. A reset clears the estimates without a commit, so the
  // cycle after reset is left out.
  logic               run_q;
  logic [  PHI_W-1:0] phi_q;
  logic [DELAY_W-1:0] delay_q;
  logic               commit_up_q;
  logic               commit_dn_q;
  logic               phi_moved;
  logic               delay_moved;

  always_ff @(posedge i_clk) begin
    run_q       <= i_rst_n;
    phi_q       <= phi_r;
    delay_q     <= delay_r;
    commit_up_q <= i_commit_up;
    commit_dn_q <= i_commit_dn;
  end

  assign phi_moved   = run_q && (phi_r != phi_q);
  assign delay_moved = run_q && (delay_r != delay_q);

  a_phi_at_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phi_moved |-> commit_up_q)
  else $error("fw_csync_est: PHI changed outside a round end");

  a_delay_at_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) delay_moved |-> commit_dn_q)
  else $error("fw_csync_est: D changed outside a round end");

  a_commit_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_commit_up || i_commit_dn) |-> !(i_up_valid || i_dn_valid))
  else $error("fw_csync_est: sample added in the commit cycle");

  a_delay_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit_dn |-> (dn_mean < MEAN_W'(ECHO_WINDOW)))
  else $error("fw_csync_est: delay beyond the echo window");
`endif

endmodule
