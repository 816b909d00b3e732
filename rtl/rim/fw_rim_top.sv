// ============================================================================
// fw_rim_top.sv : receive interference mitigation block
// ============================================================================

module fw_rim_top
  import fw_rim_pkg::*;
#(
  parameter int NUM_RX    = RIM_MAX_RX,
  parameter int DEPTH     = RIM_DEPTH,
  parameter int DELAY     = RIM_DELAY,
  parameter int APPLY_GAP = RIM_APPLY_GAP
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  // APB4 slave
  input  logic                        i_psel,
  input  logic                        i_penable,
  input  logic                        i_pwrite,
  input  logic [  RIM_APB_ADDR_W-1:0] i_paddr,
  input  logic [  RIM_APB_DATA_W-1:0] i_pwdata,
  input  logic [                 3:0] i_pstrb,
  input  logic [                 2:0] i_pprot,
  output logic [  RIM_APB_DATA_W-1:0] o_prdata,
  output logic                        o_pready,
  output logic                        o_pslverr,
  output logic                        o_irq,
  // Input samples
  input  logic                        i_smp_valid,
  input  logic                        i_smp_first,
  input  logic                        i_smp_last,
  input  logic [NUM_RX*RIM_SMP_W-1:0] i_smp_data,
  // Output samples
  output logic                        o_smp_valid,
  output logic                        o_smp_first,
  output logic                        o_smp_last,
  output logic [NUM_RX*RIM_SMP_W-1:0] o_smp_data,
  output logic [          NUM_RX-1:0] o_smp_mask,
  // Chirp report
  output logic                        o_rpt_valid,
  output logic [       RIM_RPT_W-1:0] o_rpt_masked,
  output logic [       RIM_RPT_W-1:0] o_rpt_bursts,
  output logic                        o_rpt_heavy,
  output logic                        o_rpt_tag_error
);

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  localparam int DATA_W = NUM_RX * RIM_SMP_W;

  // Settings
  rim_settings_t                                    shadow;
  logic                                             pending;
  logic                                             take;
  rim_settings_t   [          1:0]                  active;

  // Accepted vectors
  rim_vec_t                                         in_vec;
  logic            [   DATA_W-1:0]                  in_data;
  rim_tag_events_t                                  tag_events;
  logic                                             open;
  rim_mode_e                                        mode;

  // Detection
  rim_vec_t                                         det_vec;
  logic            [   NUM_RX-1:0]                  det;
  logic            [   NUM_RX-1:0][RIM_LEVEL_W-1:0] level;

  // Store
  logic            [    DEPTH-1:0][     NUM_RX-1:0] flags;
  rim_launch_t                                      launch;
  logic            [   DATA_W-1:0]                  rd_data;
  logic                                             busy;

  // Mask
  rim_mask_info_t                                   mask_info;
  logic            [   NUM_RX-1:0]                  mask;
  logic            [   NUM_RX-1:0][ RIM_DIST_W-1:0] taper_dist;

  // Chirp report, also to the registers
  logic                                             rpt_valid;
  logic            [RIM_RPT_W-1:0]                  rpt_masked;
  logic            [RIM_RPT_W-1:0]                  rpt_bursts;
  logic                                             rpt_heavy;
  logic                                             rpt_tag_error;

  // ==========================================================================
  // Registers
  // ==========================================================================

  fw_rim_regs #(
    .NUM_RX(NUM_RX)
  ) u_regs (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_psel         (i_psel),
    .i_penable      (i_penable),
    .i_pwrite       (i_pwrite),
    .i_paddr        (i_paddr),
    .i_pwdata       (i_pwdata),
    .i_pstrb        (i_pstrb),
    .i_pprot        (i_pprot),
    .o_prdata       (o_prdata),
    .o_pready       (o_pready),
    .o_pslverr      (o_pslverr),
    .o_irq          (o_irq),
    .o_shadow       (shadow),
    .o_pending      (pending),
    .i_take         (take),
    .i_tag_events   (tag_events),
    .i_rpt_valid    (rpt_valid),
    .i_rpt_masked   (rpt_masked),
    .i_rpt_bursts   (rpt_bursts),
    .i_rpt_heavy    (rpt_heavy),
    .i_rpt_tag_error(rpt_tag_error),
    .i_open         (open),
    .i_busy         (busy),
    .i_mode         (mode),
    .i_level        (level)
  );

  // ==========================================================================
  // Input and settings copies
  // ==========================================================================

  fw_rim_in #(
    .NUM_RX   (NUM_RX),
    .APPLY_GAP(APPLY_GAP)
  ) u_in (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_smp_valid (i_smp_valid),
    .i_smp_first (i_smp_first),
    .i_smp_last  (i_smp_last),
    .i_smp_data  (i_smp_data),
    .i_shadow    (shadow),
    .i_pending   (pending),
    .o_take      (take),
    .o_active    (active),
    .o_vec       (in_vec),
    .o_data      (in_data),
    .o_tag_events(tag_events),
    .o_open      (open),
    .o_mode      (mode)
  );

  // ==========================================================================
  // Detection
  // ==========================================================================

  fw_rim_detect #(
    .NUM_RX(NUM_RX)
  ) u_detect (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_active(active),
    .i_vec   (in_vec),
    .i_data  (in_data),
    .o_vec   (det_vec),
    .o_det   (det),
    .o_level (level)
  );

  // ==========================================================================
  // Sample store and ready rule
  // ==========================================================================

  fw_rim_store #(
    .NUM_RX(NUM_RX),
    .DEPTH (DEPTH),
    .DELAY (DELAY)
  ) u_store (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_vec     (in_vec),
    .i_data    (in_data),
    .i_flag_vec(det_vec),
    .i_det     (det),
    .o_flags   (flags),
    .o_launch  (launch),
    .o_rd_data (rd_data),
    .o_busy    (busy)
  );

  // ==========================================================================
  // Mask and taper distance
  // ==========================================================================

  fw_rim_mask #(
    .NUM_RX(NUM_RX),
    .DEPTH (DEPTH),
    .DELAY (DELAY)
  ) u_mask (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_active(active),
    .i_launch(launch),
    .i_flags (flags),
    .o_info  (mask_info),
    .o_mask  (mask),
    .o_dist  (taper_dist)
  );

  // ==========================================================================
  // Output
  // ==========================================================================

  fw_rim_out #(
    .NUM_RX(NUM_RX)
  ) u_out (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_active       (active),
    .i_info         (mask_info),
    .i_mask         (mask),
    .i_dist         (taper_dist),
    .i_rd_data      (rd_data),
    .o_smp_valid    (o_smp_valid),
    .o_smp_first    (o_smp_first),
    .o_smp_last     (o_smp_last),
    .o_smp_data     (o_smp_data),
    .o_smp_mask     (o_smp_mask),
    .o_rpt_valid    (rpt_valid),
    .o_rpt_masked   (rpt_masked),
    .o_rpt_bursts   (rpt_bursts),
    .o_rpt_heavy    (rpt_heavy),
    .o_rpt_tag_error(rpt_tag_error)
  );

  assign o_rpt_valid     = rpt_valid;
  assign o_rpt_masked    = rpt_masked;
  assign o_rpt_bursts    = rpt_bursts;
  assign o_rpt_heavy     = rpt_heavy;
  assign o_rpt_tag_error = rpt_tag_error;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    if ((NUM_RX < 1) || (NUM_RX > RIM_MAX_RX)) begin
      $error("fw_rim_top: NUM_RX %0d outside 1 to %0d", NUM_RX, RIM_MAX_RX);
    end
  end

  // Cycles since reset, for the stage latency checks
  int unsigned since_reset;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset <= 0;
    end else if (since_reset < 16) begin
      since_reset <= since_reset + 1;
    end
  end

  logic       detect_settled;
  logic       mask_settled;
  logic       out_settled;
  logic [2:0] mask_strobes;
  logic [2:0] out_strobes;

  assign detect_settled  = since_reset >= RIM_DET_LAT;
  assign mask_settled    = since_reset >= RIM_MASK_LAT;
  assign out_settled     = since_reset >= RIM_OUT_STAGES;

  // Valid, first and last of the mask result and of the output
  assign mask_strobes[2] = mask_info.valid;
  assign mask_strobes[1] = mask_info.valid && mask_info.first;
  assign mask_strobes[0] = mask_info.valid && mask_info.last;
  assign out_strobes     = {o_smp_valid, o_smp_first, o_smp_last};

  // A detector vector must equal the input vector it came from wherever
  // either of them is valid
  function automatic logic vec_follows(input rim_vec_t late, input rim_vec_t early);
    return !(late.valid || early.valid) || (late == early);
  endfunction

  // Clock and reset of the checks
  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  // Checked in reset as well
  a_apb_low_in_reset :
  assert property (disable iff (1'b0)
    !i_rst_n |-> !o_pready && !o_pslverr && (o_prdata == '0) && !o_irq)
  else $error("fw_rim_top: APB output or interrupt high in reset");

  a_detect_latency :
  assert property (detect_settled |-> vec_follows(det_vec, $past(in_vec, RIM_DET_LAT)))
  else $error("fw_rim_top: detection stream not the input stream %0d cycles later", RIM_DET_LAT);

  a_mask_latency :
  assert property (mask_settled |-> (mask_info.valid == $past(launch.valid, RIM_MASK_LAT)))
  else $error("fw_rim_top: mask result not %0d cycles after its launch", RIM_MASK_LAT);

  a_out_latency :
  assert property (out_settled |-> (out_strobes == $past(mask_strobes, RIM_OUT_STAGES)))
  else $error("fw_rim_top: output not %0d cycles after the mask result", RIM_OUT_STAGES);

  a_report_with_last :
  assert property (o_rpt_valid == (o_smp_valid && o_smp_last))
  else $error("fw_rim_top: chirp report not with the last vector of a chirp");

  a_samples_zero_idle :
  assert property (
    !o_smp_valid |-> !o_smp_first && !o_smp_last && (o_smp_data == '0) && (o_smp_mask == '0))
  else $error("fw_rim_top: sample output not zero without its strobe");

  a_report_zero_idle :
  assert property (
    !o_rpt_valid |-> (o_rpt_masked == '0) && (o_rpt_bursts == '0) && !o_rpt_heavy
                     && !o_rpt_tag_error)
  else $error("fw_rim_top: report output not zero without its strobe");
`endif

endmodule
