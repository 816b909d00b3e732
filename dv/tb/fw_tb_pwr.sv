// ============================================================================
// fw_tb_pwr.sv : power controller model with programmable latency
// ============================================================================

module fw_tb_pwr
  import fw_tb_pkg::*;
#(
    parameter int NUM_DOMAINS = 4
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic        [NUM_DOMAINS-1:0] i_req,
    input  int unsigned                   i_wake_lat  [NUM_DOMAINS],
    input  int unsigned                   i_off_lat   [NUM_DOMAINS],
    input  pwr_mode_e                     i_mode      [NUM_DOMAINS],
    input  int unsigned                   i_slow_off  [NUM_DOMAINS],
    input  logic        [NUM_DOMAINS-1:0] i_ack_enable,
    input  logic        [NUM_DOMAINS-1:0] i_ack_drop,
    output logic        [NUM_DOMAINS-1:0] o_ack
);

  logic            [NUM_DOMAINS-1:0] ack_r;
  int unsigned                       count_r    [NUM_DOMAINS];
  int unsigned                       random_r   [NUM_DOMAINS];
  longint unsigned                   draw_state;

  // ==========================================================================
  // Random source
  // ==========================================================================

  // The model keeps a generator of its own, so adding it to a test leaves
  // the test's own random choices for a seed unchanged.
  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    draw_state = 64'hD1B5_4A32_D192_ED03 ^ {32'h0, seed} ^ ({32'h0, seed} << 23);
    if (draw_state == 0) draw_state = 64'h1;
  end

  function automatic int unsigned draw();
    draw_state = draw_state ^ (draw_state >> 12);
    draw_state = draw_state ^ (draw_state << 25);
    draw_state = draw_state ^ (draw_state >> 27);
    return 32'(((draw_state * 64'h2545_F491_4F6C_DD1D) >> 32));
  endfunction

  // ==========================================================================
  // Latency of the next transition
  // ==========================================================================

  // A random draw is kept per domain and renewed after every transition, so
  // the latency is known in the cycle the request changes.
  function automatic int unsigned rise_latency(input int d);
    if (i_mode[d] == PWR_RANDOM) return random_r[d] % (i_wake_lat[d] + 1);
    return i_wake_lat[d];
  endfunction

  function automatic int unsigned fall_latency(input int d);
    case (i_mode[d])
      PWR_RANDOM:    return random_r[d] % (i_off_lat[d] + 1);
      PWR_SLOW_DROP: return i_slow_off[d];
      default:       return i_off_lat[d];
    endcase
  endfunction

  function automatic bit withheld(input int d);
    return i_mode[d] == PWR_NEVER || !i_ack_enable[d];
  endfunction

  // ==========================================================================
  // Acknowledge per domain
  // ==========================================================================

  // A latency of zero answers in the same cycle, so the acknowledge then
  // follows the request combinationally. A drop holds the pin low and leaves
  // the controller's state alone, so the pin shows the acknowledge again as
  // soon as the drop ends.
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (i_ack_drop[d]) begin
        o_ack[d] = 1'b0;
      end else if (i_req[d] && !ack_r[d] && !withheld(d) && rise_latency(d) == 0) begin
        o_ack[d] = 1'b1;
      end else if (!i_req[d] && ack_r[d] && fall_latency(d) == 0) begin
        o_ack[d] = 1'b0;
      end else begin
        o_ack[d] = ack_r[d];
      end
    end
  end

  // A withheld acknowledge keeps counting, so it comes at once when the
  // controller is released after its latency has passed.
  always @(posedge i_clk) begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (!i_rst_n) begin
        ack_r[d]    <= 1'b0;
        count_r[d]  <= 0;
        random_r[d] <= draw();
      end else if (i_req[d] != ack_r[d]) begin
        if (i_req[d] && withheld(d)) begin
          if (count_r[d] != '1) count_r[d] <= count_r[d] + 1;
        end else if (count_r[d] + 1 >= (i_req[d] ? rise_latency(d) : fall_latency(d))) begin
          ack_r[d]    <= i_req[d];
          count_r[d]  <= 0;
          random_r[d] <= draw();
        end else begin
          count_r[d] <= count_r[d] + 1;
        end
      end else begin
        count_r[d] <= 0;
      end
    end
  end

endmodule
