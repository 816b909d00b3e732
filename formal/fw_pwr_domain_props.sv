// ============================================================================
// fw_pwr_domain_props.sv : power domain request and acknowledge handshake
// ============================================================================

module fw_pwr_domain_props #(
  parameter int CNT_W = 3,
  parameter int DEPTH = 4
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic             i_force,
  input logic             i_flush,
  input logic             i_ack_sync,
  input logic             o_req,
  input logic             o_settled,
  input logic             o_settled_next,
  input logic             o_error,
  input logic             o_error_pulse,
  input logic [CNT_W-1:0] count_r
);

  // ==========================================================================
  // Reset
  // ==========================================================================

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end
`endif

  // ==========================================================================
  // Previous cycle
  // ==========================================================================

  logic past_valid_r;
  logic req_r;
  logic ack_r;
  logic force_r;
  logic flush_r;
  logic error_r;
  logic settled_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      past_valid_r   <= 1'b0;
      req_r          <= 1'b0;
      ack_r          <= 1'b0;
      force_r        <= 1'b0;
      flush_r        <= 1'b0;
      error_r        <= 1'b0;
      settled_next_r <= 1'b0;
    end else begin
      past_valid_r   <= 1'b1;
      req_r          <= o_req;
      ack_r          <= i_ack_sync;
      force_r        <= i_force;
      flush_r        <= i_flush;
      error_r        <= o_error;
      settled_next_r <= o_settled_next;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // verilog_format: off
`ifdef FORMAL
  f_settled : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_settled == (o_req && ack_r));

  f_settled_next : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_settled == settled_next_r);

  f_rise_ack_low : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(past_valid_r && o_req && !req_r) || !ack_r);

  f_flush_release : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(past_valid_r && flush_r && !force_r) || !o_req);

  f_force_on : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(past_valid_r && force_r && (req_r || !ack_r)) || o_req);

  f_error_cause : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_error || (past_valid_r && req_r && !ack_r));

  f_error_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !past_valid_r || (o_error_pulse == (o_error && !error_r)));

  f_count_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r <= CNT_W'(DEPTH));
`else
  a_settled : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_settled == (o_req && ack_r))
  else $error("fw_pwr_domain_props: settled state differs from request and last acknowledge");

  a_settled_next : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_settled == settled_next_r)
  else $error("fw_pwr_domain_props: settled state differs from the one told a cycle before");

  a_rise_ack_low : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_valid_r && $rose(o_req) |-> !ack_r)
  else $error("fw_pwr_domain_props: request rose with the acknowledge high");

  a_flush_release : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flush && !i_force |=> !o_req)
  else $error("fw_pwr_domain_props: request held after a flush");

  a_force_on : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_force && (o_req || !i_ack_sync) |=> o_req)
  else $error("fw_pwr_domain_props: forced domain not requested");

  a_error_cause : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_error |-> past_valid_r && req_r && !ack_r)
  else $error("fw_pwr_domain_props: error without a missing acknowledge");

  a_error_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_valid_r |-> o_error_pulse == (o_error && !error_r))
  else $error("fw_pwr_domain_props: error reported twice");

  a_count_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r <= CNT_W'(DEPTH))
  else $error("fw_pwr_domain_props: interval queue overflow");
`endif
  // verilog_format: on

endmodule

bind fw_pwr_domain fw_pwr_domain_props #(
  .CNT_W(CNT_W),
  .DEPTH(DEPTH)
) u_domain_props (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_force       (i_force),
  .i_flush       (i_flush),
  .i_ack_sync    (i_ack_sync),
  .o_req         (o_req),
  .o_settled     (o_settled),
  .o_settled_next(o_settled_next),
  .o_error       (o_error),
  .o_error_pulse (o_error_pulse),
  .count_r       (count_r)
);
