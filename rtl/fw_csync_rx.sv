// ============================================================================
// fw_csync_rx.sv : link symbol receiver with edge timing
// ============================================================================

module fw_csync_rx
  import fw_pkg::*;
  import fw_csync_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic    [THERM_W-1:0] i_therm,
  input  logic    [CYCLE_W-1:0] i_now,
  output logic                  o_rise,
  output logic                  o_stuck,
  output symbol_t               o_symbol
);

  localparam int ONES_W = $clog2(THERM_W + 1);

  localparam logic [PULSE_W-1:0] PROBE_MIN = PULSE_W'(WIDTH_PROBE * 512 - WIDTH_TOL);
  localparam logic [PULSE_W-1:0] PROBE_MAX = PULSE_W'(WIDTH_PROBE * 512 + WIDTH_TOL);
  localparam logic [PULSE_W-1:0] ROUND_MIN = PULSE_W'(WIDTH_ROUND * 512 - WIDTH_TOL);
  localparam logic [PULSE_W-1:0] ROUND_MAX = PULSE_W'(WIDTH_ROUND * 512 + WIDTH_TOL);
  localparam logic [PULSE_W-1:0] FS_MIN = PULSE_W'(WIDTH_FS * 512 - WIDTH_TOL);
  localparam logic [PULSE_W-1:0] FS_MAX = PULSE_W'(WIDTH_FS * 512 + WIDTH_TOL);

  localparam int LONGEST = WIDTH_FS * 512 + WIDTH_TOL;
  localparam int LONG_CYCLES = LONGEST / 512;
  localparam int LONG_ONES = (LONGEST % 512) / 64;
  localparam int HIGH_W = $clog2(LONG_CYCLES + 1);
  localparam int WAKE_W = 2;

  // ==========================================================================
  // Stage 1: sampler vector and edge reading
  // ==========================================================================

  logic [THERM_W-1:0] therm_r;
  logic               last_r;
  logic [ WAKE_W-1:0] wake_r;
  logic               edge_rise;
  logic               edge_fall;
  logic [ ONES_W-1:0] ones;
  logic [ ONES_W-1:0] bin_count;
  logic               rise_early;
  logic [LTIME_W-1:0] edge_time;

  // The last level resets high so that a pulse already on the wire when
  // reset ends gives no rising edge and no symbol. wake_r[1] marks the
  // first vector after reset, from which such a pulse is timed instead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      therm_r <= '1;
      last_r  <= 1'b1;
      wake_r  <= WAKE_W'(1);
    end else begin
      therm_r <= i_therm;
      last_r  <= therm_r[THERM_W-1];
      wake_r  <= {wake_r[WAKE_W-2:0], 1'b0};
    end
  end

  always_comb begin
    ones = '0;
    for (int bit_idx = 0; bit_idx < THERM_W; bit_idx++) begin
      ones = ones + ONES_W'(therm_r[bit_idx]);
    end
  end

  assign edge_rise  = !last_r && therm_r[THERM_W-1];
  assign edge_fall  = last_r && !therm_r[THERM_W-1];
  assign bin_count  = edge_rise ? ones : ONES_W'(THERM_W) - ones;
  assign rise_early = (ones > ONES_W'(LONG_ONES));

  // The vector in register now belongs to cycle i_now - 1, and its bit 0
  // sampled the wire PHY_RX_LAT cycles before that. A full vector puts the
  // edge half a bin before bit 0, in the previous cycle.
  always_comb begin
    if (bin_count == ONES_W'(THERM_W)) begin
      edge_time = {i_now - CYCLE_W'(PHY_RX_LAT + 2), FRAC_W'(480)};
    end else begin
      edge_time = {i_now - CYCLE_W'(PHY_RX_LAT + 1), FRAC_W'(480 - 64 * int'(bin_count))};
    end
  end

  // ==========================================================================
  // Stage 2: pulse pairing and width check
  // ==========================================================================

  logic               rise_r;
  logic               fall_r;
  logic               rise_early_r;
  logic [LTIME_W-1:0] edge_time_r;
  logic               high_r;
  logic               held_r;
  logic               reset_high;
  logic [ HIGH_W-1:0] high_cycles_r;
  logic [LTIME_W-1:0] rise_time_r;
  logic               stuck;
  logic [PULSE_W-1:0] width;
  sym_e               kind;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rise_r <= 1'b0;
      fall_r <= 1'b0;
    end else begin
      rise_r <= edge_rise;
      fall_r <= edge_fall;
    end
  end

  always_ff @(posedge i_clk) begin
    edge_time_r  <= edge_time;
    rise_early_r <= rise_early;
    if (rise_r) begin
      rise_time_r <= edge_time_r;
    end
  end

  // A pulse is stuck once even a falling edge in the next vector would make
  // it wider than an FS. That vector comes LONG_CYCLES after the rising edge
  // when the rising vector holds more than LONG_ONES ones, and one later
  // otherwise, so the count of an early edge starts at one. The pulse is
  // dropped there, and its falling edge finds high_r low and makes nothing.
  //
  // A wire high in the first vector after reset is held in held_r and timed
  // as an early edge in that vector. held_r is set a cycle sooner than high_r
  // would be, so its count starts at zero. It never makes a symbol, and only
  // the stuck limit can report the pulse.
  assign reset_high = wake_r[WAKE_W-1] && therm_r[THERM_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      high_r        <= 1'b0;
      held_r        <= 1'b0;
      high_cycles_r <= '0;
    end else if (rise_r) begin
      high_r        <= 1'b1;
      high_cycles_r <= HIGH_W'(rise_early_r);
    end else if (reset_high) begin
      held_r        <= 1'b1;
      high_cycles_r <= '0;
    end else if (fall_r || stuck) begin
      high_r <= 1'b0;
      held_r <= 1'b0;
    end else if (high_r || held_r) begin
      high_cycles_r <= high_cycles_r + 1'b1;
    end
  end

  assign stuck = (high_r || held_r) && !fall_r && (high_cycles_r == HIGH_W'(LONG_CYCLES));
  assign width = edge_time_r[PULSE_W-1:0] - rise_time_r[PULSE_W-1:0];

  always_comb begin
    if ((width >= PROBE_MIN) && (width <= PROBE_MAX)) begin
      kind = SYM_PROBE;
    end else if ((width >= ROUND_MIN) && (width <= ROUND_MAX)) begin
      kind = SYM_ROUND;
    end else if ((width >= FS_MIN) && (width <= FS_MAX)) begin
      kind = SYM_FS;
    end else begin
      kind = SYM_BAD;
    end
  end

  // ==========================================================================
  // Stage 3: symbol out
  // ==========================================================================

  logic               sym_valid_r;
  logic               stuck_r;
  sym_e               sym_kind_r;
  logic [LTIME_W-1:0] sym_rise_r;
  logic [PULSE_W-1:0] sym_width_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sym_valid_r <= 1'b0;
      stuck_r     <= 1'b0;
    end else begin
      sym_valid_r <= fall_r && high_r;
      stuck_r     <= stuck;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fall_r && high_r) begin
      sym_kind_r  <= kind;
      sym_rise_r  <= rise_time_r;
      sym_width_r <= width;
    end
  end

  assign o_rise         = rise_r;
  assign o_stuck        = stuck_r;
  assign o_symbol.valid = sym_valid_r;
  assign o_symbol.kind  = sym_kind_r;
  assign o_symbol.rise  = sym_rise_r;
  assign o_symbol.width = sym_width_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_edge_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rise_r && fall_r))
  else $error("fw_csync_rx: rising and falling edge in one cycle");

  a_rise_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rise_r |-> !(high_r || held_r))
  else $error("fw_csync_rx: rising edge while the pulse is high");

  a_stuck_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (high_r || held_r) |-> (high_cycles_r <= HIGH_W'(LONG_CYCLES)))
  else $error("fw_csync_rx: pulse kept past the stuck limit");

  a_held_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(high_r && held_r))
  else $error("fw_csync_rx: pulse from reset and a new pulse at once");

  a_symbol_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sym_valid_r |-> (sym_width_r < PULSE_W'(LONGEST + 512)))
  else $error("fw_csync_rx: symbol wider than a stuck pulse");

  a_bin_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (edge_rise || edge_fall) |-> (bin_count != '0))
  else $error("fw_csync_rx: edge with an empty bin count");
`endif

endmodule
