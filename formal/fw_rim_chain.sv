// ============================================================================
// fw_rim_chain.sv : block sample path at a reduced store size
// ============================================================================

module fw_rim_chain
  import fw_rim_pkg::*;
#(
  parameter int NUM_RX = RIM_MAX_RX,
  parameter int DEPTH  = RIM_DEPTH,
  parameter int DELAY  = RIM_DELAY
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  rim_settings_t                 i_shadow,
  input  logic                          i_pending,
  input  logic                          i_smp_valid,
  input  logic                          i_smp_first,
  input  logic                          i_smp_last,
  input  logic [NUM_RX*RIM_SMP_W-1:0]   i_smp_data,
  output logic                          o_smp_valid,
  output logic                          o_smp_first,
  output logic                          o_smp_last,
  output logic [NUM_RX*RIM_SMP_W-1:0]   o_smp_data,
  output logic [NUM_RX-1:0]             o_smp_mask,
  output logic                          o_rpt_valid,
  output logic [RIM_RPT_W-1:0]          o_rpt_masked,
  output logic [RIM_RPT_W-1:0]          o_rpt_bursts,
  output logic                          o_rpt_heavy,
  output logic                          o_rpt_tag_error
);

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  // Net names follow fw_rim_top, so that one property module binds to both.
  // The register unit is left out: its shadow and PENDING are free inputs.
  localparam int DATA_W = NUM_RX * RIM_SMP_W;

  logic                                 take;
  rim_settings_t [1:0]                  active;

  rim_vec_t                             in_vec;
  logic [DATA_W-1:0]                    in_data;
  rim_tag_events_t                      tag_events;
  logic                                 open;
  rim_mode_e                            mode;

  rim_vec_t                             det_vec;
  logic [NUM_RX-1:0]                    det;
  logic [NUM_RX-1:0][RIM_LEVEL_W-1:0]   level;

  logic [DEPTH-1:0][NUM_RX-1:0]         flags;
  rim_launch_t                          launch;
  logic [DATA_W-1:0]                    rd_data;
  logic                                 busy;

  rim_mask_info_t                       mask_info;
  logic [NUM_RX-1:0]                    mask;
  logic [NUM_RX-1:0][RIM_DIST_W-1:0]    taper_dist;

  // ==========================================================================
  // Units
  // ==========================================================================

  fw_rim_in #(
    .NUM_RX(NUM_RX)
  ) u_in (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_smp_valid  (i_smp_valid),
    .i_smp_first  (i_smp_first),
    .i_smp_last   (i_smp_last),
    .i_smp_data   (i_smp_data),
    .i_shadow     (i_shadow),
    .i_pending    (i_pending),
    .o_take       (take),
    .o_active     (active),
    .o_vec        (in_vec),
    .o_data       (in_data),
    .o_tag_events (tag_events),
    .o_open       (open),
    .o_mode       (mode)
  );

  fw_rim_detect #(
    .NUM_RX(NUM_RX)
  ) u_detect (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_active (active),
    .i_vec    (in_vec),
    .i_data   (in_data),
    .o_vec    (det_vec),
    .o_det    (det),
    .o_level  (level)
  );

  fw_rim_store #(
    .NUM_RX(NUM_RX),
    .DEPTH (DEPTH),
    .DELAY (DELAY)
  ) u_store (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_vec      (in_vec),
    .i_data     (in_data),
    .i_flag_vec (det_vec),
    .i_det      (det),
    .o_flags    (flags),
    .o_launch   (launch),
    .o_rd_data  (rd_data),
    .o_busy     (busy)
  );

  fw_rim_mask #(
    .NUM_RX(NUM_RX),
    .DEPTH (DEPTH),
    .DELAY (DELAY)
  ) u_mask (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_active (active),
    .i_launch (launch),
    .i_flags  (flags),
    .o_info   (mask_info),
    .o_mask   (mask),
    .o_dist   (taper_dist)
  );

  fw_rim_out #(
    .NUM_RX(NUM_RX)
  ) u_out (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_active        (active),
    .i_info          (mask_info),
    .i_mask          (mask),
    .i_dist          (taper_dist),
    .i_rd_data       (rd_data),
    .o_smp_valid     (o_smp_valid),
    .o_smp_first     (o_smp_first),
    .o_smp_last      (o_smp_last),
    .o_smp_data      (o_smp_data),
    .o_smp_mask      (o_smp_mask),
    .o_rpt_valid     (o_rpt_valid),
    .o_rpt_masked    (o_rpt_masked),
    .o_rpt_bursts    (o_rpt_bursts),
    .o_rpt_heavy     (o_rpt_heavy),
    .o_rpt_tag_error (o_rpt_tag_error)
  );

endmodule
