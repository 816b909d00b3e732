// ============================================================================
// fw_tb_pwr.sv : power controller model with programmable latency
// ============================================================================

module fw_tb_pwr #(
    parameter int NUM_DOMAINS = 4
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic        [NUM_DOMAINS-1:0] i_req,
    input  int unsigned                   i_wake_lat  [NUM_DOMAINS],
    input  int unsigned                   i_off_lat   [NUM_DOMAINS],
    input  logic        [NUM_DOMAINS-1:0] i_ack_enable,
    output logic        [NUM_DOMAINS-1:0] o_ack
);

  logic        [NUM_DOMAINS-1:0] ack_r;
  int unsigned                   count_r[NUM_DOMAINS];

  // ==========================================================================
  // Acknowledge delay per domain
  // ==========================================================================

  // A latency of zero answers in the same cycle, so the acknowledge then
  // follows the request combinationally.
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (i_req[d] && !ack_r[d] && i_wake_lat[d] == 0) begin
        o_ack[d] = i_ack_enable[d];
      end else if (!i_req[d] && ack_r[d] && i_off_lat[d] == 0) begin
        o_ack[d] = 1'b0;
      end else begin
        o_ack[d] = ack_r[d];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (!i_rst_n) begin
        ack_r[d]   <= 1'b0;
        count_r[d] <= 0;
      end else if (i_req[d] != ack_r[d]) begin
        if (count_r[d] + 1 >= (i_req[d] ? i_wake_lat[d] : i_off_lat[d])) begin
          if (!i_req[d] || i_ack_enable[d]) ack_r[d] <= i_req[d];
          count_r[d] <= 0;
        end else begin
          count_r[d] <= count_r[d] + 1;
        end
      end else begin
        count_r[d] <= 0;
      end
    end
  end

endmodule
