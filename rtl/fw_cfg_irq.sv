// ============================================================================
// fw_cfg_irq.sv : interrupt controller and event counters
// ============================================================================

module fw_cfg_irq
  import fw_pkg::*;
#(
  parameter int CSYNC_ERR_W = 3
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic [    NUM_IRQ-1:0] i_events,
  input  logic [   NUM_LATE-1:0] i_late,
  input  logic                   i_overrun,
  input  logic [CSYNC_ERR_W-1:0] i_csync_errors,
  input  logic [    NUM_IRQ-1:0] i_raw_clear,
  input  logic                   i_enable_write,
  input  logic [    NUM_IRQ-1:0] i_enable_wdata,
  input  logic                   i_late_count_clear,
  input  logic [   NUM_LATE-1:0] i_late_cause_clear,
  input  logic                   i_overrun_clear,
  input  logic                   i_csync_err_clear,
  output logic [    NUM_IRQ-1:0] o_raw,
  output logic [    NUM_IRQ-1:0] o_enable,
  output logic [    COUNT_W-1:0] o_late_count,
  output logic [   NUM_LATE-1:0] o_late_cause,
  output logic [    COUNT_W-1:0] o_overrun_count,
  output logic [    COUNT_W-1:0] o_csync_err_count,
  output logic                   o_irq
);

  localparam int LATE_SUM_W = $clog2(NUM_LATE + 1);
  localparam int STEP_W = (CSYNC_ERR_W > LATE_SUM_W) ? CSYNC_ERR_W : LATE_SUM_W;

  // Add and clamp at all ones
  function automatic logic [COUNT_W-1:0] saturate_add(input logic [COUNT_W-1:0] count,
                                                      input logic [STEP_W-1:0] step);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + (COUNT_W + 1)'(step);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  // ==========================================================================
  // Raw, enable, level output
  // ==========================================================================

  logic [NUM_IRQ-1:0] raw_r;
  logic [NUM_IRQ-1:0] enable_r;
  logic [NUM_IRQ-1:0] raw_nxt;
  logic [NUM_IRQ-1:0] enable_nxt;
  logic               irq_r;

  // An event in the clear cycle sets the bit again
  assign raw_nxt    = (raw_r & ~i_raw_clear) | i_events;
  assign enable_nxt = i_enable_write ? i_enable_wdata : enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_r    <= '0;
      enable_r <= '0;
      irq_r    <= 1'b0;
    end else begin
      raw_r    <= raw_nxt;
      enable_r <= enable_nxt;
      irq_r    <= |(raw_nxt & enable_nxt);
    end
  end

  assign o_raw    = raw_r;
  assign o_enable = enable_r;
  assign o_irq    = irq_r;

  // ==========================================================================
  // Late events
  // ==========================================================================

  logic [LATE_SUM_W-1:0] late_sum;
  logic [   COUNT_W-1:0] late_count_r;
  logic [  NUM_LATE-1:0] late_cause_r;

  always_comb begin
    late_sum = '0;
    for (int i = 0; i < NUM_LATE; i++) begin
      late_sum = late_sum + LATE_SUM_W'(i_late[i]);
    end
  end

  // A clear keeps the events of its own cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_count_r <= '0;
      late_cause_r <= '0;
    end else begin
      late_count_r <= saturate_add(i_late_count_clear ? '0 : late_count_r, late_sum);
      late_cause_r <= (late_cause_r & ~i_late_cause_clear) | i_late;
    end
  end

  assign o_late_count = late_count_r;
  assign o_late_cause = late_cause_r;

  // ==========================================================================
  // Overrun and cascade error counts
  // ==========================================================================

  logic [COUNT_W-1:0] overrun_count_r;
  logic [COUNT_W-1:0] csync_err_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overrun_count_r   <= '0;
      csync_err_count_r <= '0;
    end else begin
      overrun_count_r <= saturate_add(
          i_overrun_clear ? '0 : overrun_count_r, LATE_SUM_W'(i_overrun)
      );
      csync_err_count_r <= saturate_add(
          i_csync_err_clear ? '0 : csync_err_count_r, STEP_W'(i_csync_errors)
      );
    end
  end

  assign o_overrun_count   = overrun_count_r;
  assign o_csync_err_count = csync_err_count_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Clock and reset of the checks
  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  // Property terms
  logic               error_counting;
  logic [COUNT_W-1:0] error_sum;

  assign error_counting = !i_csync_err_clear && (csync_err_count_r[COUNT_W-1:STEP_W] != '1);
  assign error_sum      = csync_err_count_r + COUNT_W'(i_csync_errors);

  a_irq_level :
  assert property (irq_r == |(raw_r & enable_r))
  else $error("fw_cfg_irq: o_irq does not follow RAW and EN");

  a_event_wins :
  assert property (i_events != '0 |=> ((raw_r & $past(i_events)) == $past(i_events)))
  else $error("fw_cfg_irq: event lost");

  a_late_saturates :
  assert property ((late_count_r == '1) && !i_late_count_clear |=> (late_count_r == '1))
  else $error("fw_cfg_irq: LATE_COUNT wrapped");

  a_csync_err_step :
  assert property (error_counting |=> (csync_err_count_r == $past(error_sum)))
  else $error("fw_cfg_irq: CSYNC_ERR_CNT missed errors of one cycle");
`endif

endmodule
