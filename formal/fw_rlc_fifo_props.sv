// ============================================================================
// fw_rlc_fifo_props.sv : fw_fifo pointer range at any depth
// ============================================================================

module fw_rlc_fifo_props #(
  parameter int DEPTH = 16,
  parameter int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic [PTR_W-1:0] wr_ptr_r,
  input logic [PTR_W-1:0] rd_ptr_r
);

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A depth that is not a power of two leaves pointer values that reset never
  // reaches. The induction needs them excluded, or it starts from a pointer
  // that wraps past DEPTH.

  // verilog_format: off
`ifdef FORMAL
  f_pointer_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(wr_ptr_r) < DEPTH) && (32'(rd_ptr_r) < DEPTH));
`else
  a_pointer_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(wr_ptr_r) < DEPTH) && (32'(rd_ptr_r) < DEPTH))
  else $error("fw_rlc_fifo_props: pointer past DEPTH %0d", DEPTH);
`endif
  // verilog_format: on

endmodule

bind fw_fifo fw_rlc_fifo_props #(
  .DEPTH(DEPTH),
  .PTR_W(PTR_W)
) u_range_props (
  .i_clk   (i_clk),
  .i_rst_n (i_rst_n),
  .wr_ptr_r(wr_ptr_r),
  .rd_ptr_r(rd_ptr_r)
);
