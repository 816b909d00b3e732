// ============================================================================
// fw_txrx.sv : transmit, receive and ADC event sequencer
// ============================================================================

module fw_txrx
  import fw_pkg::*;
#(
  parameter int NUM_TX = 4
) (
  input  logic                                       i_clk,
  input  logic                                       i_rst_n,
  input  logic                                       i_cen,
  input  logic        [       FT_W-1:0]              i_ft,
  input  logic                                       i_flush,
  // Only ADC_DIV and the event fields of the descriptor are used here
  // verilator lint_off UNUSEDSIGNAL
  input  txrx_cfg_t                                  i_cfg,
  input  chirp_desc_t                                i_desc,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                                       i_desc_valid,
  output logic                                       o_desc_ready,
  // The PLL settled state is checked by the ramp
  // verilator lint_off UNUSEDSIGNAL
  input  logic        [NUM_DOMAINS-1:0]              i_settled,
  input  logic        [NUM_DOMAINS-1:0]              i_settled_next,
  // verilator lint_on UNUSEDSIGNAL
  output logic        [     NUM_TX-1:0]              o_tx_en,
  output logic        [     NUM_TX-1:0][PHASE_W-1:0] o_tx_phase,
  output logic                                       o_rx_en,
  output logic                                       o_adc_win,
  output logic                                       o_adc_sample,
  output logic                                       o_late_tx,
  output logic                                       o_late_rx,
  output logic                                       o_late_adc
);

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef logic [NUM_TX-1:0][PHASE_W-1:0] tx_phase_t;

  typedef struct packed {
    logic [FT_W-1:0]   t_start;
    logic [FT_W-1:0]   t_tx_on;
    logic [FT_W-1:0]   t_tx_off;
    logic [FT_W-1:0]   t_rx_on;
    logic [FT_W-1:0]   t_rx_off;
    logic [FT_W-1:0]   t_adc_on;
    logic [FT_W-1:0]   t_adc_off;
    logic              adc_used;
    logic [NUM_TX-1:0] tx_en;
    tx_phase_t         tx_phase;
    logic              first_of_frame;
    logic              last_of_frame;
  } txrx_slot_t;

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic                       gclk;

  txrx_slot_t [          1:0] slot_r;
  logic       [          1:0] slot_valid_r;
  logic       [          1:0] tx_done_r;
  logic       [          1:0] rx_done_r;
  logic                       write_idx;
  logic       [          1:0] slot_free;

  logic       [     FT_W-1:0] ft_next_r;

  logic       [          1:0] first_slot;
  logic       [          1:0] adc_slot;
  logic       [          1:0] hit_start;
  logic       [          1:0] hit_tx_on;
  logic       [          1:0] hit_tx_off;
  logic       [          1:0] hit_rx_on;
  logic       [          1:0] hit_rx_off;
  logic       [          1:0] hit_adc_on;
  logic       [          1:0] hit_adc_off;
  logic       [          1:0] tx_finished;
  logic       [          1:0] rx_finished;

  logic                       tx_settled;
  logic                       rx_settled;
  logic                       adc_settled;
  logic                       tx_settled_next;
  logic                       rx_settled_next;
  logic                       adc_settled_next;

  logic       [   NUM_TX-1:0] tx_rise_mask;
  logic       [   NUM_TX-1:0] tx_en_nxt;
  logic                       rx_en_nxt;
  logic                       adc_win_nxt;
  logic                       sample_due;
  logic       [ADC_DIV_W-1:0] div_reload;

  tx_phase_t                  phase_nxt;
  logic                       phase_due_nxt;

  logic       [   NUM_TX-1:0] tx_en_r;
  tx_phase_t                  tx_phase_r;
  logic                       phase_due_r;
  logic                       rx_en_r;
  logic                       adc_win_r;
  logic                       adc_sample_r;
  logic       [ADC_DIV_W-1:0] sample_count_r;
  logic                       late_tx_r;
  logic                       late_rx_r;
  logic                       late_adc_r;

  // ==========================================================================
  // Clock gate
  // ==========================================================================

  // Reset forces the gate open so that the synchronous reset always lands
  fw_clkgate u_clkgate (
    .i_clk (i_clk),
    .i_en  (i_cen || !i_rst_n),
    .o_gclk(gclk)
  );

  // ==========================================================================
  // Event matches
  // ==========================================================================

  // ft_next_r is FT + 1: a match in the cycle before an event time lets the
  // output flop change exactly at that time
  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      ft_next_r <= '0;
    end else begin
      ft_next_r <= i_ft + FT_W'(2);
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_match
    assign first_slot[s]  = slot_valid_r[s] && slot_r[s].first_of_frame;
    assign adc_slot[s]    = slot_valid_r[s] && slot_r[s].adc_used;

    assign hit_start[s]   = first_slot[s] && (ft_next_r == slot_r[s].t_start);
    assign hit_tx_on[s]   = slot_valid_r[s] && (ft_next_r == slot_r[s].t_tx_on);
    assign hit_tx_off[s]  = slot_valid_r[s] && (ft_next_r == slot_r[s].t_tx_off);
    assign hit_rx_on[s]   = adc_slot[s] && (ft_next_r == slot_r[s].t_rx_on);
    assign hit_rx_off[s]  = adc_slot[s] && (ft_next_r == slot_r[s].t_rx_off);
    assign hit_adc_on[s]  = adc_slot[s] && (ft_next_r == slot_r[s].t_adc_on);
    assign hit_adc_off[s] = adc_slot[s] && (ft_next_r == slot_r[s].t_adc_off);

    // The transmitter off time is never before E, and the receiver off
    // time is never before the ADC window closes
    assign tx_finished[s] = tx_done_r[s] || hit_tx_off[s];
    assign rx_finished[s] = !slot_r[s].adc_used || rx_done_r[s] || hit_rx_off[s];
    assign slot_free[s]   = slot_valid_r[s] && tx_finished[s] && rx_finished[s];
  end

  // ==========================================================================
  // Descriptor slots
  // ==========================================================================

  assign write_idx    = slot_valid_r[0];
  assign o_desc_ready = !(&slot_valid_r);

  always_ff @(posedge gclk) begin
    if (i_desc_valid) begin
      slot_r[write_idx].t_start        <= i_desc.t_start;
      slot_r[write_idx].t_tx_on        <= i_desc.t_tx_on;
      slot_r[write_idx].t_tx_off       <= i_desc.t_tx_off;
      slot_r[write_idx].t_rx_on        <= i_desc.t_rx_on;
      slot_r[write_idx].t_rx_off       <= i_desc.t_rx_off;
      slot_r[write_idx].t_adc_on       <= i_desc.t_adc_on;
      slot_r[write_idx].t_adc_off      <= i_desc.t_adc_off;
      slot_r[write_idx].adc_used       <= i_desc.adc_used;
      slot_r[write_idx].tx_en          <= i_desc.tx_en[NUM_TX-1:0];
      slot_r[write_idx].tx_phase       <= i_desc.tx_phase[NUM_TX-1:0];
      slot_r[write_idx].first_of_frame <= i_desc.first_of_frame;
      slot_r[write_idx].last_of_frame  <= i_desc.last_of_frame;
    end
  end

  always_ff @(posedge gclk) begin
    if (!i_rst_n || i_flush) begin
      slot_valid_r <= '0;
      tx_done_r    <= '0;
      rx_done_r    <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (slot_free[s]) begin
          slot_valid_r[s] <= 1'b0;
        end else if (i_desc_valid && (write_idx == 1'(s))) begin
          slot_valid_r[s] <= 1'b1;
          tx_done_r[s]    <= 1'b0;
          rx_done_r[s]    <= 1'b0;
        end else begin
          tx_done_r[s] <= tx_done_r[s] || hit_tx_off[s];
          rx_done_r[s] <= rx_done_r[s] || hit_rx_off[s];
        end
      end
    end
  end

  // ==========================================================================
  // Transmitters, receiver and ADC
  // ==========================================================================

  assign tx_settled = i_settled[DOM_TX];
  assign rx_settled = i_settled[DOM_RX];
  assign adc_settled = i_settled[DOM_ADC];
  assign tx_settled_next = i_settled_next[DOM_TX];
  assign rx_settled_next = i_settled_next[DOM_RX];
  assign adc_settled_next = i_settled_next[DOM_ADC];

  assign tx_rise_mask = (hit_tx_on[0] ? slot_r[0].tx_en : '0)
                      | (hit_tx_on[1] ? slot_r[1].tx_en : '0);

  // Windows of one output never overlap between chirps, so a rise and a
  // fall from different slots never meet in one cycle. A rise needs the
  // domain settled in the cycle before it. The settled state of the next
  // cycle clears the output register in time for the first cycle in which
  // the domain is not settled, and the output stays low to the end of its
  // window.
  always_comb begin
    tx_en_nxt = tx_en_r;
    if (|hit_tx_off) begin
      tx_en_nxt = '0;
    end
    if (|hit_tx_on) begin
      tx_en_nxt = tx_rise_mask;
    end
    if (!tx_settled || !tx_settled_next || i_flush) begin
      tx_en_nxt = '0;
    end

    rx_en_nxt = rx_en_r;
    if (|hit_rx_off) begin
      rx_en_nxt = 1'b0;
    end
    if (|hit_rx_on) begin
      rx_en_nxt = 1'b1;
    end
    if (!rx_settled || !rx_settled_next || i_flush) begin
      rx_en_nxt = 1'b0;
    end

    adc_win_nxt = adc_win_r;
    if (|hit_adc_off) begin
      adc_win_nxt = 1'b0;
    end
    if (|hit_adc_on) begin
      adc_win_nxt = 1'b1;
    end
    if (!adc_settled || !adc_settled_next || i_flush) begin
      adc_win_nxt = 1'b0;
    end
  end

  // Sample down-counter, reloaded with ADC_DIV - 1 at the window open and
  // at every sample
  assign sample_due = (|hit_adc_on) || (sample_count_r == '0);
  assign div_reload = i_cfg.adc_div - 1'b1;

  // ==========================================================================
  // Phase codes
  // ==========================================================================

  // Chirp 0 takes its codes at FT = 0. Every later chirp takes them at the
  // transmitter off time of the chirp before it, from the other slot, or
  // from the descriptor itself if it arrives only after that time.
  always_comb begin
    phase_nxt     = tx_phase_r;
    phase_due_nxt = phase_due_r;

    for (int s = 0; s < 2; s++) begin
      if (hit_start[s]) begin
        phase_nxt     = slot_r[s].tx_phase;
        phase_due_nxt = 1'b0;
      end
      if (hit_tx_off[s] && !slot_r[s].last_of_frame) begin
        if (slot_valid_r[1-s]) begin
          phase_nxt = slot_r[1-s].tx_phase;
        end else if (i_desc_valid) begin
          phase_nxt = i_desc.tx_phase[NUM_TX-1:0];
        end else begin
          phase_due_nxt = 1'b1;
        end
      end
    end

    if (phase_due_r && i_desc_valid) begin
      phase_nxt     = i_desc.tx_phase[NUM_TX-1:0];
      phase_due_nxt = 1'b0;
    end

    if (i_flush) begin
      phase_nxt     = tx_phase_r;
      phase_due_nxt = 1'b0;
    end
  end

  // ==========================================================================
  // Output registers
  // ==========================================================================

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      tx_en_r        <= '0;
      tx_phase_r     <= '0;
      phase_due_r    <= 1'b0;
      rx_en_r        <= 1'b0;
      adc_win_r      <= 1'b0;
      adc_sample_r   <= 1'b0;
      sample_count_r <= '0;
      late_tx_r      <= 1'b0;
      late_rx_r      <= 1'b0;
      late_adc_r     <= 1'b0;
    end else begin
      tx_en_r      <= tx_en_nxt;
      tx_phase_r   <= phase_nxt;
      phase_due_r  <= phase_due_nxt;
      rx_en_r      <= rx_en_nxt;
      adc_win_r    <= adc_win_nxt;
      adc_sample_r <= adc_win_nxt && sample_due;
      if (adc_win_nxt) begin
        sample_count_r <= sample_due ? div_reload : sample_count_r - 1'b1;
      end
      late_tx_r  <= !i_flush && !tx_settled && (|tx_rise_mask);
      late_rx_r  <= !i_flush && !rx_settled && (|hit_rx_on);
      late_adc_r <= !i_flush && !adc_settled && (|hit_adc_on);
    end
  end

  assign o_tx_en      = tx_en_r;
  assign o_tx_phase   = tx_phase_r;
  assign o_rx_en      = rx_en_r;
  assign o_adc_win    = adc_win_r;
  assign o_adc_sample = adc_sample_r;
  assign o_late_tx    = late_tx_r;
  assign o_late_rx    = late_rx_r;
  assign o_late_adc   = late_adc_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Ungated receiver window, and whether RX was lost inside it
  logic rx_window_r;
  logic rx_lost_r;
  logic rx_lost;

  always_ff @(posedge gclk) begin
    if (!i_rst_n || i_flush) begin
      rx_window_r <= 1'b0;
      rx_lost_r   <= 1'b0;
    end else begin
      if (|hit_rx_on) begin
        rx_window_r <= 1'b1;
        rx_lost_r   <= !rx_settled;
      end else begin
        if (|hit_rx_off) begin
          rx_window_r <= 1'b0;
        end
        rx_lost_r <= rx_lost_r || !rx_settled;
      end
    end
  end

  assign rx_lost = rx_lost_r || !rx_settled;

  // Previous cycle. The checks that use it skip the first cycle after a
  // reset, whose previous cycle still holds the state from before the reset.
  logic                   rst_n_q;
  logic                   tx_settled_q;
  logic                   rx_settled_q;
  logic                   adc_settled_q;
  tx_phase_t              tx_phase_q;
  logic                   adc_on;
  logic      [NUM_TX-1:0] phase_changed;

  always_ff @(posedge i_clk) begin
    rst_n_q       <= i_rst_n;
    tx_settled_q  <= tx_settled;
    rx_settled_q  <= rx_settled;
    adc_settled_q <= adc_settled;
  end

  always_ff @(posedge gclk) begin
    tx_phase_q <= o_tx_phase;
  end

  assign adc_on = o_adc_win || o_adc_sample;

  for (genvar t = 0; t < NUM_TX; t++) begin : g_phase_changed
    assign phase_changed[t] = rst_n_q && (o_tx_phase[t] != tx_phase_q[t]);
  end

  a_desc_slot :
  assert property (@(posedge gclk) disable iff (!i_rst_n) i_desc_valid |-> o_desc_ready)
  else $error("fw_txrx: descriptor accepted without a free slot");

  // The domain checks run on the free-running clock, so that they cover the
  // cycles of deep idle too
  a_tx_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|o_tx_en) |-> tx_settled)
  else $error("fw_txrx: transmitter enabled while TX is not settled");

  a_rx_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_en |-> rx_settled)
  else $error("fw_txrx: LNA enabled while RX is not settled");

  a_adc_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adc_on |-> adc_settled)
  else $error("fw_txrx: ADC window open while ADC is not settled");

  a_tx_settled_before :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rst_n_q && (|o_tx_en) |-> tx_settled_q)
  else $error("fw_txrx: transmitter enabled after a cycle in which TX was not settled");

  a_rx_settled_before :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rst_n_q && o_rx_en |-> rx_settled_q)
  else $error("fw_txrx: LNA enabled after a cycle in which RX was not settled");

  a_adc_settled_before :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rst_n_q && adc_on |-> adc_settled_q)
  else $error("fw_txrx: ADC window open after a cycle in which ADC was not settled");

  a_sample_in_window :
  assert property (@(posedge gclk) disable iff (!i_rst_n) o_adc_sample |-> o_adc_win)
  else $error("fw_txrx: ADC sample outside the window");

  a_rx_covers_adc :
  assert property (@(posedge gclk) disable iff (!i_rst_n)
    o_adc_win |-> rx_window_r && (o_rx_en || rx_lost))
  else $error("fw_txrx: ADC window outside the LNA window");

  a_flush_quiet :
  assert property (@(posedge gclk) disable iff (!i_rst_n)
    i_flush |=> !(|o_tx_en) && !o_rx_en && !o_adc_win && !o_adc_sample)
  else $error("fw_txrx: output left on after flush");

  for (genvar t = 0; t < NUM_TX; t++) begin : g_phase_check
    a_phase_stable :
    assert property (@(posedge gclk) disable iff (!i_rst_n) phase_changed[t] |-> !o_tx_en[t])
    else $error("fw_txrx: phase of transmitter %0d changed while enabled", t);
  end
`endif

endmodule
