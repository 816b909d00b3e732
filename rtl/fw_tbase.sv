// ============================================================================
// fw_tbase.sv : time base and timestamp FIFO
// ============================================================================

module fw_tbase
  import fw_pkg::*;
#(
  parameter int TS_DEPTH = 16
) (
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  tbase_cfg_t                      i_cfg,
  input  logic                            i_fs_strobe,
  input  logic          [     CODE_W-1:0] i_fs_code,
  input  logic                            i_frame_start,
  input  logic          [FRAME_IDX_W-1:0] i_frame_idx,
  input  logic                            i_chirp_start,
  // A timestamp keeps only the low 16 bits of the chirp index
  // verilator lint_off UNUSEDSIGNAL
  input  logic          [CHIRP_IDX_W-1:0] i_chirp_idx,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                            i_time_latch,
  input  logic                            i_ts_pop,
  output logic                            o_ts_level_hit,
  output logic                            o_ts_overflow,
  output tbase_status_t                   o_status
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  localparam int WORD_W = TIME_W / 2;
  localparam int INFO_W = 32;
  localparam int ENTRY_W = TIME_W + INFO_W;
  localparam int LEVEL_W = $clog2(TS_DEPTH + 1);
  localparam int CMP_W = TS_LEVEL_W + 1;

  localparam logic [TS_KIND_W-1:0] TS_TYPE_FRAME = TS_KIND_W'(0);
  localparam logic [TS_KIND_W-1:0] TS_TYPE_CHIRP = TS_KIND_W'(1);

  typedef struct packed {
    logic [TS_CHIRP_W-1:0]  chirp;
    logic [FRAME_IDX_W-1:0] frame;
    logic [TS_KIND_W-1:0]   kind;
    logic [TIME_FRAC_W-1:0] frac;
  } ts_info_t;

  typedef struct packed {
    ts_info_t          info;
    logic [TIME_W-1:0] stamp;
  } ts_entry_t;

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic      [     WORD_W-1:0] time_lo_r;
  logic      [     WORD_W-1:0] time_hi_r;
  logic      [TIME_FRAC_W-1:0] time_frac_r;
  logic                        lo_ones_r;

  logic      [     WORD_W-1:0] load_lo_dec_r;
  logic      [     WORD_W-1:0] load_lo_inc_r;
  logic                        load_borrow_r;
  logic                        load_carry_r;
  logic      [     WORD_W-1:0] load_hi_dec_r;
  logic      [     WORD_W-1:0] load_hi_inc_r;

  logic                        align;
  logic                        code_zero;
  logic      [     TIME_W-1:0] now_time;
  logic      [TIME_FRAC_W-1:0] now_frac;
  logic      [     TIME_W-1:0] align_next;

  logic      [     WORD_W-1:0] latch_hi_r;
  logic      [TIME_FRAC_W-1:0] latch_frac_r;

  logic                        want_frame;
  logic                        want_chirp;
  ts_entry_t                   frame_entry;
  ts_entry_t                   chirp_entry;
  logic                        stage_valid_r;
  ts_entry_t                   stage_entry_r;
  logic                        want_push;
  ts_entry_t                   push_entry;
  logic                        fifo_push;
  logic                        fifo_pop;
  logic                        drop;
  logic                        level_reached;
  ts_entry_t                   head_entry;
  logic                        fifo_empty;
  logic                        fifo_full;
  logic      [    LEVEL_W-1:0] fifo_level;

  logic                        level_hit_r;
  logic                        overflow_r;
  logic                        overflow_sticky_r;

  // ==========================================================================
  // Alignment values
  // ==========================================================================

  // TIME_LOAD - 1 and TIME_LOAD + 1 in two registered halves. The active
  // TIME_LOAD changes only at a swap, which is always far more than two
  // cycles ahead of the next frame-start strobe.
  always_ff @(posedge i_clk) begin
    load_lo_dec_r <= i_cfg.time_load[WORD_W-1:0] - 1'b1;
    load_lo_inc_r <= i_cfg.time_load[WORD_W-1:0] + 1'b1;
    load_borrow_r <= (i_cfg.time_load[WORD_W-1:0] == '0);
    load_carry_r  <= (i_cfg.time_load[WORD_W-1:0] == '1);
    load_hi_dec_r <= i_cfg.time_load[TIME_W-1:WORD_W] - WORD_W'(load_borrow_r);
    load_hi_inc_r <= i_cfg.time_load[TIME_W-1:WORD_W] + WORD_W'(load_carry_r);
  end

  // ==========================================================================
  // Time of the current cycle
  // ==========================================================================

  // The strobe is seen only in the strobe cycle itself, so the aligned time
  // of that cycle is taken from the precomputed values and the register
  // follows from the next cycle on
  assign align     = i_fs_strobe && i_cfg.time_align;
  assign code_zero = (i_fs_code == '0);

  always_comb begin
    now_time = {time_hi_r, time_lo_r};
    now_frac = time_frac_r;
    if (align) begin
      now_frac = TIME_FRAC_W'(0) - i_fs_code;
      if (code_zero) begin
        now_time = i_cfg.time_load;
      end else begin
        now_time = {load_hi_dec_r, load_lo_dec_r};
      end
    end
  end

  assign align_next = code_zero ? {load_hi_inc_r, load_lo_inc_r} : i_cfg.time_load;

  // Split increment, the carry into the high word is registered as lo_ones_r
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_lo_r   <= '0;
      time_hi_r   <= '0;
      time_frac_r <= '0;
      lo_ones_r   <= 1'b0;
    end else if (align) begin
      time_lo_r   <= align_next[WORD_W-1:0];
      time_hi_r   <= align_next[TIME_W-1:WORD_W];
      time_frac_r <= now_frac;
      lo_ones_r   <= (align_next[WORD_W-1:0] == '1);
    end else begin
      time_lo_r <= time_lo_r + 1'b1;
      time_hi_r <= time_hi_r + WORD_W'(lo_ones_r);
      lo_ones_r <= (time_lo_r == {{(WORD_W - 1) {1'b1}}, 1'b0});
    end
  end

  // ==========================================================================
  // Coherent read latch
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latch_hi_r   <= '0;
      latch_frac_r <= '0;
    end else if (i_time_latch) begin
      latch_hi_r   <= now_time[TIME_W-1:WORD_W];
      latch_frac_r <= now_frac;
    end
  end

  // ==========================================================================
  // Timestamp entries
  // ==========================================================================

  assign want_frame = i_frame_start && i_cfg.ts_frame_en;
  assign want_chirp = i_chirp_start && i_cfg.ts_chirp_en;

  always_comb begin
    frame_entry.stamp      = now_time;
    frame_entry.info.frame = i_frame_idx;
    frame_entry.info.chirp = '0;
    frame_entry.info.kind  = TS_TYPE_FRAME;
    frame_entry.info.frac  = now_frac;

    chirp_entry.stamp      = now_time;
    chirp_entry.info.frame = i_frame_idx;
    chirp_entry.info.chirp = i_chirp_idx[TS_CHIRP_W-1:0];
    chirp_entry.info.kind  = TS_TYPE_CHIRP;
    chirp_entry.info.frac  = now_frac;
  end

  // Chirp 0 starts in the frame-start cycle. Its entry waits one cycle in
  // the stage so that the frame-start entry is written first.
  always_comb begin
    want_push  = stage_valid_r || want_frame || want_chirp;
    push_entry = chirp_entry;
    if (stage_valid_r) begin
      push_entry = stage_entry_r;
    end else if (want_frame) begin
      push_entry = frame_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else begin
      stage_valid_r <= !stage_valid_r && want_frame && want_chirp;
    end
  end

  always_ff @(posedge i_clk) begin
    if (want_frame && want_chirp) begin
      stage_entry_r <= chirp_entry;
    end
  end

  // ==========================================================================
  // Timestamp FIFO
  // ==========================================================================

  assign fifo_pop      = i_ts_pop && !fifo_empty;
  assign fifo_push     = want_push && (!fifo_full || fifo_pop);
  assign drop          = want_push && fifo_full && !fifo_pop;

  assign level_reached = (CMP_W'(fifo_level) + 1'b1 == CMP_W'(i_cfg.ts_level));

  fw_fifo #(
    .WIDTH  (ENTRY_W),
    .DEPTH  (TS_DEPTH),
    .LEVEL_W(LEVEL_W)
  ) u_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (fifo_push),
    .i_data (push_entry),
    .i_pop  (fifo_pop),
    .o_data (head_entry),
    .o_empty(fifo_empty),
    .o_full (fifo_full),
    .o_level(fifo_level)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_hit_r       <= 1'b0;
      overflow_r        <= 1'b0;
      overflow_sticky_r <= 1'b0;
    end else begin
      level_hit_r       <= fifo_push && !fifo_pop && (i_cfg.ts_level != '0) && level_reached;
      overflow_r        <= drop;
      overflow_sticky_r <= overflow_sticky_r || drop;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_ts_level_hit = level_hit_r;
  assign o_ts_overflow  = overflow_r;

  always_comb begin
    o_status             = '0;
    o_status.time_lo     = now_time[WORD_W-1:0];
    o_status.time_hi     = latch_hi_r;
    o_status.time_frac   = latch_frac_r;
    o_status.ts_time_lo  = head_entry.stamp[WORD_W-1:0];
    o_status.ts_time_hi  = head_entry.stamp[TIME_W-1:WORD_W];
    o_status.ts_info     = head_entry.info;
    o_status.ts_level    = TS_LEVEL_W'(fifo_level);
    o_status.ts_overflow = overflow_sticky_r;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Expected time and fraction, from the cycle before
  logic [     TIME_W-1:0] time_next_q;
  logic [TIME_FRAC_W-1:0] frac_q;
  logic                   time_stepped;

  always_ff @(posedge i_clk) begin
    time_next_q <= now_time + 1'b1;
    frac_q      <= time_frac_r;
  end

  assign time_stepped = ({time_hi_r, time_lo_r} == time_next_q);

  a_time_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |=> time_stepped)
  else $error("fw_tbase: time did not advance by one cycle");

  a_frac_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !align |=> (time_frac_r == frac_q))
  else $error("fw_tbase: fraction changed outside an alignment");

  a_lo_ones :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lo_ones_r == (time_lo_r == '1))
  else $error("fw_tbase: registered carry out of step with the low word");

  a_stage_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_valid_r |-> !want_frame && !want_chirp)
  else $error("fw_tbase: timestamp event while the stage is full");

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> !fifo_full || fifo_pop)
  else $error("fw_tbase: push into a full FIFO");

  a_drop_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop |-> fifo_full)
  else $error("fw_tbase: entry dropped with room in the FIFO");

  a_level_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ts_level_hit |-> (CMP_W'(fifo_level) == CMP_W'(i_cfg.ts_level)))
  else $error("fw_tbase: level pulse at the wrong level");
`endif

endmodule
