// ============================================================================
// fw_rim_store.sv : sample store, flag history and launch order
// ============================================================================

module fw_rim_store
  import fw_rim_pkg::*;
#(
  parameter int NUM_RX = RIM_MAX_RX,
  parameter int DEPTH  = RIM_DEPTH,
  parameter int DELAY  = RIM_DELAY
) (
  input  logic                                           i_clk,
  input  logic                                           i_rst_n,
  input  rim_vec_t                                       i_vec,
  input  logic        [NUM_RX*RIM_SMP_W-1:0]             i_data,
  input  rim_vec_t                                       i_flag_vec,
  input  logic        [          NUM_RX-1:0]             i_det,
  output logic        [           DEPTH-1:0][NUM_RX-1:0] o_flags,
  output rim_launch_t                                    o_launch,
  output logic        [NUM_RX*RIM_SMP_W-1:0]             o_rd_data,
  output logic                                           o_busy
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int WIDTH = NUM_RX * RIM_SMP_W;
  localparam int LOOK = (DELAY < RIM_LOOK) ? DELAY : RIM_LOOK;
  localparam int PEND_W = $clog2(DELAY + 2);
  localparam int CNT_W = ADDR_W + 1;
  localparam int RD_LAT = RIM_MASK_LAT - 1;
  localparam int TAIL = RIM_MASK_LAT + RIM_OUT_STAGES;
  localparam int TAIL_W = $clog2(TAIL + 1);

  localparam logic [PEND_W-1:0] PEND_FULL = PEND_W'(DELAY);
  localparam logic [ADDR_W-1:0] SPAN_MAX = '1;
  localparam logic [ADDR_W-1:0] LOOK_SPAN = ADDR_W'(LOOK);

  typedef logic [ADDR_W-1:0] slot_t;

  // ==========================================================================
  // Signals
  // ==========================================================================

  slot_t                        ram_slot;
  logic                         in_close;
  slot_t                        in_end;
  rim_vec_t                     wr_vec_r;
  slot_t                        wr_slot;
  slot_t                        wr_prev_slot;
  logic                         wr_start;
  logic                         wr_close_last;
  logic                         wr_close_err;
  logic                         close_r;
  slot_t                        close_end_r;
  slot_t                        wr_span_inc;
  slot_t                        wr_first_r;
  slot_t                        wr_span_r;

  logic        [     DEPTH-1:0] slot_first_r;
  logic        [     DEPTH-1:0] slot_sel_r;
  logic        [     DEPTH-1:0] slot_last_r;
  logic        [     DEPTH-1:0] slot_tag_r;
  logic        [     DEPTH-1:0] chirp_closed_r;
  slot_t       [     DEPTH-1:0] chirp_span_r;

  logic        [    PEND_W-1:0] pend_r;
  logic        [    PEND_W-1:0] pend_nxt;
  logic        [     CNT_W-1:0] ready_add;
  logic                         ready_any;
  logic        [     CNT_W-1:0] ready_r;
  logic                         launch;

  slot_t                        ptr_r;
  logic                         ptr_first;
  logic                         ptr_known;
  slot_t                        ptr_span;
  logic                         known_r;
  slot_t                        span_r;
  logic        [RIM_LOOK_W-1:0] ahead;
  rim_launch_t                  launch_r;

  logic        [    RD_LAT-1:0] rd_valid_r;
  slot_t       [    RD_LAT-1:0] rd_slot_r;

  logic        [     CNT_W-1:0] held_r;
  logic        [    TAIL_W-1:0] tail_r;
  logic                         busy_r;

  // The chirp's settings copy is taken on the write side, and small test
  // builds use only the low slot bits
  logic                         unused_bits;
  assign unused_bits = ^{i_flag_vec.sel, i_flag_vec.idx, i_vec.idx, wr_vec_r.idx};

  // ==========================================================================
  // Sample RAM
  // ==========================================================================

  assign ram_slot    = i_vec.idx[ADDR_W-1:0];

  fw_ram_2p #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_ram (
    .i_clk  (i_clk),
    .i_we   (i_vec.valid),
    .i_waddr(ram_slot),
    .i_wdata(i_data),
    .i_re   (rd_valid_r[RD_LAT-1]),
    .i_raddr(rd_slot_r[RD_LAT-1]),
    .o_rdata(o_rd_data)
  );

  // ==========================================================================
  // Flag history
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (i_flag_vec.valid) begin
      o_flags[i_flag_vec.idx[ADDR_W-1:0]] <= i_det;
    end
  end

  // ==========================================================================
  // Chirp bounds on the write side
  // ==========================================================================

  // The tags reach the store three cycles ahead of the flags, so the bounds
  // of a chirp are on record before any of its vectors can become ready.
  // The slot records are written from a registered copy of the tags, which
  // keeps their decode apart from the close that the launch takes.
  // chirp_span_r, held at the slot of a chirp's first vector, is the offset
  // of its last vector. wr_span_r saturates, because a chirp whose span
  // does not fit has launched its first vector long before its close.
  assign in_close      = i_vec.valid && (i_vec.first ? i_vec.err_close : i_vec.last);
  assign in_end        = i_vec.err_close ? ram_slot - slot_t'(1) : ram_slot;

  assign wr_slot       = wr_vec_r.idx[ADDR_W-1:0];
  assign wr_prev_slot  = wr_slot - slot_t'(1);
  assign wr_start      = wr_vec_r.valid && wr_vec_r.first;
  assign wr_close_last = wr_vec_r.valid && wr_vec_r.last && !wr_vec_r.first;
  assign wr_close_err  = wr_vec_r.valid && wr_vec_r.first && wr_vec_r.err_close;
  assign wr_span_inc   = (wr_span_r == SPAN_MAX) ? SPAN_MAX : wr_span_r + slot_t'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_vec_r    <= '0;
      wr_first_r  <= '0;
      wr_span_r   <= '0;
      close_r     <= 1'b0;
      close_end_r <= '0;
    end else begin
      wr_vec_r <= i_vec;
      if (wr_start) begin
        wr_first_r <= wr_slot;
        wr_span_r  <= '0;
      end else if (wr_vec_r.valid) begin
        wr_span_r <= wr_span_inc;
      end
      close_r     <= in_close;
      close_end_r <= in_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_first_r   <= '0;
      slot_sel_r     <= '0;
      slot_last_r    <= '0;
      slot_tag_r     <= '0;
      chirp_closed_r <= '0;
      chirp_span_r   <= '0;
    end else begin
      if (wr_close_err) begin
        slot_last_r[wr_prev_slot]  <= 1'b1;
        slot_tag_r[wr_prev_slot]   <= 1'b1;
        chirp_closed_r[wr_first_r] <= 1'b1;
        chirp_span_r[wr_first_r]   <= wr_span_r;
      end
      if (wr_close_last) begin
        chirp_closed_r[wr_first_r] <= 1'b1;
        chirp_span_r[wr_first_r]   <= wr_span_inc;
      end
      if (wr_vec_r.valid) begin
        slot_first_r[wr_slot] <= wr_vec_r.first;
        slot_sel_r[wr_slot]   <= wr_vec_r.sel;
        slot_last_r[wr_slot]  <= wr_vec_r.last;
        slot_tag_r[wr_slot]   <= 1'b0;
      end
      // A new chirp's own record wins over its predecessor's close when a
      // chirp of exactly DEPTH vectors puts both on one slot
      if (wr_start) begin
        chirp_closed_r[wr_slot] <= wr_vec_r.last;
        chirp_span_r[wr_slot]   <= '0;
      end
    end
  end

  // ==========================================================================
  // Ready count on the flag side
  // ==========================================================================

  // pend_r counts the vectors of the open chirp that are not ready yet. A
  // vector past DELAY in its chirp makes the one DELAY before it ready, and
  // a close makes every pending vector of its chirp ready.
  always_comb begin
    ready_add = '0;
    pend_nxt  = pend_r;
    if (i_flag_vec.valid) begin
      if (i_flag_vec.first) begin
        if (i_flag_vec.err_close) begin
          ready_add = CNT_W'(pend_r);
        end
        pend_nxt = PEND_W'(1);
      end else if (pend_r == PEND_FULL) begin
        ready_add = CNT_W'(1);
      end else begin
        pend_nxt = pend_r + PEND_W'(1);
      end
      if (i_flag_vec.last) begin
        ready_add = ready_add + CNT_W'(pend_nxt);
        pend_nxt  = '0;
      end
    end
  end

  // Same as ready_add != 0, without the adder in the way. An open chirp
  // always has a pending vector, so an error close always adds one.
  assign ready_any = i_flag_vec.valid &&
                     (i_flag_vec.last || (i_flag_vec.first && i_flag_vec.err_close) ||
                      (!i_flag_vec.first && (pend_r == PEND_FULL)));

  assign launch = ready_any || (ready_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r  <= '0;
      ready_r <= '0;
    end else begin
      pend_r  <= pend_nxt;
      ready_r <= ready_r + ready_add - CNT_W'(launch);
    end
  end

  // ==========================================================================
  // Launch
  // ==========================================================================

  // known_r and span_r describe the chirp of the last launched vector, as
  // seen from ptr_r: whether it is closed and the offset of its last vector
  // from ptr_r. A chirp that was still open when its vector left is the one
  // open on the write side, so the next close there is its close. The close
  // is registered straight from the tags, so it reaches the launch two
  // cycles before its flags, and the slot records one cycle before them.
  assign ptr_first = slot_first_r[ptr_r];

  always_comb begin
    if (ptr_first) begin
      ptr_known = chirp_closed_r[ptr_r] || close_r;
      ptr_span  = chirp_closed_r[ptr_r] ? chirp_span_r[ptr_r] : close_end_r - ptr_r;
    end else begin
      ptr_known = known_r || close_r;
      ptr_span  = known_r ? span_r : close_end_r - ptr_r;
    end
  end

  assign ahead = (ptr_known && (ptr_span < LOOK_SPAN)) ? RIM_LOOK_W'(ptr_span) : RIM_LOOK_W'(LOOK);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r    <= '0;
      known_r  <= 1'b1;
      span_r   <= '0;
      launch_r <= '0;
    end else begin
      launch_r <= '0;
      if (launch) begin
        ptr_r              <= ptr_r + slot_t'(1);
        known_r            <= ptr_known;
        span_r             <= ptr_span - slot_t'(1);
        launch_r.valid     <= 1'b1;
        launch_r.first     <= ptr_first;
        launch_r.last      <= slot_last_r[ptr_r];
        launch_r.tag_error <= slot_tag_r[ptr_r];
        launch_r.sel       <= slot_sel_r[ptr_r];
        launch_r.idx       <= RIM_IDX_W'(ptr_r);
        launch_r.ahead     <= ahead;
      end else if (!known_r && close_r) begin
        known_r <= 1'b1;
        span_r  <= close_end_r - ptr_r;
      end
    end
  end

  assign o_launch = launch_r;

  // ==========================================================================
  // RAM read
  // ==========================================================================

  // The read trails the launch so that the data meets the mask results
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= '0;
      rd_slot_r  <= '0;
    end else begin
      rd_valid_r <= {rd_valid_r[RD_LAT-2:0], launch_r.valid};
      rd_slot_r  <= {rd_slot_r[RD_LAT-2:0], launch_r.idx[ADDR_W-1:0]};
    end
  end

  // ==========================================================================
  // Busy
  // ==========================================================================

  // Vectors are counted from the RAM write to the launch, and the tail
  // covers the stages after the launch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      tail_r <= '0;
      busy_r <= 1'b0;
    end else begin
      held_r <= held_r + CNT_W'(i_vec.valid) - CNT_W'(launch);
      if (launch) begin
        tail_r <= TAIL_W'(TAIL);
      end else if (tail_r != '0) begin
        tail_r <= tail_r - TAIL_W'(1);
      end
      busy_r <= (held_r != '0) || (tail_r != '0) || i_vec.valid;
    end
  end

  assign o_busy = busy_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic  [ADDR_W-1:0] wr_count_r;
  logic  [ADDR_W-1:0] flag_count_r;
  slot_t              launch_slot;
  slot_t              next_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_count_r   <= '0;
      flag_count_r <= '0;
    end else begin
      wr_count_r   <= wr_count_r + ADDR_W'(i_vec.valid);
      flag_count_r <= flag_count_r + ADDR_W'(i_flag_vec.valid);
    end
  end

  assign launch_slot = launch_r.idx[ADDR_W-1:0];
  assign next_slot   = launch_slot + slot_t'(1);

  initial begin
    assert (DEPTH == (1 << ADDR_W))
    else $error("fw_rim_store: DEPTH must be a power of two");
    assert (DEPTH >= DELAY + RIM_MASK_LAT + 4)
    else $error("fw_rim_store: DEPTH too small for DELAY");
    assert (DELAY >= 1)
    else $error("fw_rim_store: DELAY must be at least one");
  end

  // Clock and reset of the checks
  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_write_slot :
  assert property (i_vec.valid |-> ram_slot == wr_count_r)
  else $error("fw_rim_store: vector written out of slot order");

  a_flag_slot :
  assert property (i_flag_vec.valid |-> i_flag_vec.idx[ADDR_W-1:0] == flag_count_r)
  else $error("fw_rim_store: flags written out of slot order");

  a_flags_follow :
  assert property (i_flag_vec.valid |-> flag_count_r != wr_count_r)
  else $error("fw_rim_store: flags of a vector that was never written");

  a_ring_room :
  assert property (held_r <= CNT_W'(DELAY + RIM_OUT_LAT))
  else $error("fw_rim_store: more vectors held than the ready rule allows");

  a_ready_held :
  assert property (ready_r <= held_r)
  else $error("fw_rim_store: more ready vectors than held ones");

  a_ready_any :
  assert property (ready_any == (ready_add != '0))
  else $error("fw_rim_store: ready shortcut disagrees with the count");

  a_err_pending :
  assert property (i_flag_vec.valid && i_flag_vec.err_close |-> pend_r != '0)
  else $error("fw_rim_store: error close without an open chirp");

  a_launch_held :
  assert property (launch |-> held_r != '0)
  else $error("fw_rim_store: launch of a vector that was never written");

  a_launch_next :
  assert property (launch_r.valid && $past(launch_r.valid) |-> launch_slot == $past(next_slot))
  else $error("fw_rim_store: launches out of order");

  a_last_span :
  assert property (launch |-> slot_last_r[ptr_r] == (ptr_known && (ptr_span == '0)))
  else $error("fw_rim_store: last tag and chirp span disagree");

  a_tag_last :
  assert property (launch_r.valid && launch_r.tag_error |-> launch_r.last)
  else $error("fw_rim_store: tag error off the last vector");

  a_ram_ports :
  assert property (i_vec.valid && rd_valid_r[RD_LAT-1] |-> ram_slot != rd_slot_r[RD_LAT-1])
  else $error("fw_rim_store: RAM read and write of one slot in one cycle");

  a_flag_ring :
  assert property (
    i_flag_vec.valid |-> CNT_W'(slot_t'(i_flag_vec.idx[ADDR_W-1:0] - ptr_r)) < held_r)
  else $error("fw_rim_store: flags written over a held vector");
`endif

endmodule
