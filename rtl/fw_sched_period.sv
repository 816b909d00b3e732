// ============================================================================
// fw_sched_period.sv : frame period timer
// ============================================================================

module fw_sched_period
  import fw_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  logic [PERIOD_W-1:0] i_period,
  input  logic [ CYC16_W-1:0] i_fs_latency,
  input  logic                i_arm,
  input  logic                i_disarm,
  output logic                o_req,
  output logic [PERIOD_W-1:0] o_remaining
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  localparam int LEAD_TICKS_W = CYC16_W + 1;
  localparam int SHOWN_TICKS_W = PERIOD_W - TICK_PHASE_W;

  logic [LEAD_TICKS_W-1:0] lead_ticks_r;
  logic [    PERIOD_W-1:0] load_ticks_r;
  logic [TICK_PHASE_W-1:0] load_phase_r;
  logic [    PERIOD_W-1:0] reload_ticks_r;

  logic                    armed_r;
  logic [    PERIOD_W-1:0] ticks_r;
  logic [TICK_PHASE_W-1:0] phase_r;
  logic                    req_r;
  logic                    at_zero;
  logic                    at_one;

  // ==========================================================================
  // Load values
  // ==========================================================================

  // The remaining count is kept as ticks and a cycle phase because
  // 4 x FRAME_PERIOD needs 34 bits. The first request of a frame lies
  // 4 x FRAME_PERIOD - (32 + FS_LATENCY) cycles after FT = 0, which is
  // (FRAME_PERIOD - ceil(lead / 4)) ticks and (-FS_LATENCY mod 4) cycles.
  always_ff @(posedge i_clk) begin
    lead_ticks_r   <= (LEAD_TICKS_W'(i_fs_latency) + LEAD_TICKS_W'(FS_GUARD + 3)) >> 2;
    load_ticks_r   <= i_period - PERIOD_W'(lead_ticks_r);
    load_phase_r   <= TICK_PHASE_W'(0) - i_fs_latency[TICK_PHASE_W-1:0];
    reload_ticks_r <= i_period - 1'b1;
  end

  // ==========================================================================
  // Countdown
  // ==========================================================================

  assign at_zero = (ticks_r == '0) && (phase_r == '0);
  assign at_one  = (ticks_r == '0) && (phase_r == TICK_PHASE_W'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_disarm) begin
      armed_r <= 1'b0;
      ticks_r <= '0;
      phase_r <= '0;
      req_r   <= 1'b0;
    end else begin
      req_r <= armed_r && !i_arm && at_one;
      if (i_arm) begin
        armed_r <= 1'b1;
        ticks_r <= load_ticks_r;
        phase_r <= load_phase_r;
      end else if (armed_r) begin

        // A dropped request is repeated one period later
        if (at_zero) begin
          ticks_r <= reload_ticks_r;
          phase_r <= '1;
        end else if (phase_r == '0) begin
          ticks_r <= ticks_r - 1'b1;
          phase_r <= '1;
        end else begin
          phase_r <= phase_r - 1'b1;
        end
      end
    end
  end

  assign o_req = req_r;
  assign o_remaining = (!armed_r || (ticks_r[PERIOD_W-1:SHOWN_TICKS_W] != '0))
                     ? '1 : {ticks_r[SHOWN_TICKS_W-1:0], phase_r};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_req_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req |-> armed_r && at_zero)
  else $error("fw_sched_period: request away from the zero count");

  a_req_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req |=> !o_req)
  else $error("fw_sched_period: request longer than one cycle");
`endif

endmodule
