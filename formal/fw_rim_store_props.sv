// ============================================================================
// fw_rim_store_props.sv : store launch order, data and drain bound
// ============================================================================

module fw_rim_store_props
  import fw_rim_pkg::*;
#(
  parameter int NUM_RX = RIM_MAX_RX,
  parameter int DEPTH  = RIM_DEPTH,
  parameter int DELAY  = RIM_DELAY,
  parameter int ADDR_W = $clog2(DEPTH),
  parameter int CNT_W  = ADDR_W + 1,
  parameter int PEND_W = $clog2(DELAY + 2),
  parameter int RD_LAT = RIM_MASK_LAT - 1
) (
  input logic                                       i_clk,
  input logic                                       i_rst_n,
  input rim_vec_t                                   i_vec,
  input logic [NUM_RX*RIM_SMP_W-1:0]                i_data,
  input rim_vec_t                                   i_flag_vec,
  input rim_launch_t                                o_launch,
  input logic [NUM_RX*RIM_SMP_W-1:0]                o_rd_data,
  input logic                                       launch,
  input logic [ CNT_W-1:0]                          held_r,
  input logic [ CNT_W-1:0]                          ready_r,
  input logic [PEND_W-1:0]                          pend_r,
  input logic [ADDR_W-1:0]                          ptr_r,
  input rim_vec_t                                   wr_vec_r,
  input logic [ DEPTH-1:0]                          slot_first_r,
  input logic [ DEPTH-1:0]                          slot_sel_r,
  input logic [ DEPTH-1:0]                          slot_last_r,
  input logic [ DEPTH-1:0]                          slot_tag_r,
  input logic [RD_LAT-1:0]                          rd_valid_r,
  input logic [RD_LAT-1:0][ADDR_W-1:0]              rd_slot_r,
  input logic [ DEPTH-1:0][NUM_RX*RIM_SMP_W-1:0]    ram_mem
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int DATA_W = NUM_RX * RIM_SMP_W;
  localparam int AGE_W  = $clog2(DELAY + 5);

  // A close presented in cycle C reaches the store in cycle C + 2. Every
  // vector of its chirp is launched by C + DELAY + 5, and so leaves the
  // block by C + OUT_LAT + DELAY.
  localparam int LAUNCH_BY  = DELAY + 3;
  localparam int HELD_MAX   = DELAY + 3;
  localparam int READ_END   = RD_LAT + 2;

  // A new vector is followed only once the last one has left the block, so
  // that the stream properties can follow the same vector to the output
  localparam int FOLLOW_END = RIM_MASK_LAT + RIM_OUT_STAGES + 1;

  localparam logic [AGE_W-1:0] AGE_FULL = AGE_W'(LAUNCH_BY + 1);

  typedef logic [ADDR_W-1:0] slot_t;

  function automatic logic [CNT_W-1:0] span(input slot_t from, input slot_t to);
    return CNT_W'(slot_t'(to - from));
  endfunction

  // Tags of an accepted vector against the chirp state before it
  function automatic logic tags_ok(input rim_vec_t vec, input logic open);
    if (!vec.valid) begin
      return vec == '0;
    end
    return vec.first ? (vec.err_close == open) : (open && !vec.err_close);
  endfunction

  function automatic logic closes(input rim_vec_t vec);
    return vec.valid && (vec.last || vec.err_close);
  endfunction

  // ==========================================================================
  // Reset and tracking choice
  // ==========================================================================

  // The solver chooses which written vector to follow. In simulation about
  // one vector in eight is followed, chosen by a generator of its own so that
  // the bench's random stream stays as it is without the properties.
  logic mark;

`ifdef FORMAL
  (* anyseq *) logic mark_free;
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  assign mark = mark_free;
`else
  localparam logic [15:0] LFSR_TAPS = 16'hB400;

  logic [15:0] lfsr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_r <= 16'hACE1;
    end else begin
      lfsr_r <= (lfsr_r >> 1) ^ (lfsr_r[0] ? LFSR_TAPS : '0);
    end
  end

  assign mark = (lfsr_r[2:0] == '0);
`endif

  // ==========================================================================
  // Reference view of the stream
  // ==========================================================================

  // The store's input three, two and one cycles back, the write and flag
  // slots, and each side's open chirp. flag_count_r counts the flagged
  // vectors of the chirp open on the flag side, saturated at DEPTH.
  rim_vec_t          vec_1_r;
  rim_vec_t          vec_2_r;
  rim_vec_t          vec_3_r;
  slot_t             write_slot_r;
  slot_t             flag_slot_r;
  slot_t             launch_slot_r;
  logic              write_open_r;
  logic              flag_open_r;
  logic [CNT_W-1:0]  flag_count_r;
  logic [CNT_W-1:0]  pipe_count;
  logic [CNT_W-1:0]  pend_count;
  logic [CNT_W-1:0]  flag_count_nxt;
  logic              open_2;
  logic              open_1;

  assign pipe_count = CNT_W'(vec_1_r.valid) + CNT_W'(vec_2_r.valid) + CNT_W'(vec_3_r.valid);
  assign pend_count = CNT_W'(pend_r);

  // Chirp state before the second and the first vector back
  assign open_2 = vec_3_r.valid ? !vec_3_r.last : flag_open_r;
  assign open_1 = vec_2_r.valid ? !vec_2_r.last : open_2;

  always_comb begin
    flag_count_nxt = flag_count_r;
    if (i_flag_vec.first) begin
      flag_count_nxt = CNT_W'(1);
    end else if (flag_count_r != CNT_W'(DEPTH)) begin
      flag_count_nxt = flag_count_r + CNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vec_1_r       <= '0;
      vec_2_r       <= '0;
      vec_3_r       <= '0;
      write_slot_r  <= '0;
      flag_slot_r   <= '0;
      launch_slot_r <= '0;
      write_open_r  <= 1'b0;
      flag_open_r   <= 1'b0;
      flag_count_r  <= '0;
    end else begin
      vec_1_r <= i_vec;
      vec_2_r <= vec_1_r;
      vec_3_r <= vec_2_r;
      if (i_vec.valid) begin
        write_slot_r <= write_slot_r + slot_t'(1);
        write_open_r <= !i_vec.last;
      end
      if (i_flag_vec.valid) begin
        flag_slot_r  <= flag_slot_r + slot_t'(1);
        flag_open_r  <= !i_flag_vec.last;
        flag_count_r <= i_flag_vec.last ? '0 : flag_count_nxt;
      end
      if (o_launch.valid) begin
        launch_slot_r <= launch_slot_r + slot_t'(1);
      end
    end
  end

  // ==========================================================================
  // Followed vector
  // ==========================================================================

  // follow_r is set from the write of the followed vector to its launch,
  // and read_phase_r counts the cycles from its launch to its RAM data.
  // close_age_r counts the cycles since the close of its chirp reached the
  // store, from one in the cycle after it, and is zero while it is open.
  logic                   follow_r;
  logic                   start_follow;
  logic                   follow_launch;
  logic [CNT_W-1:0]       ahead_r;
  slot_t                  slot_r;
  logic [DATA_W-1:0]      data_r;
  logic                   first_r;
  logic                   sel_r;
  logic                   last_r;
  logic                   tag_r;
  logic [1:0]             write_age_r;
  logic [AGE_W-1:0]       close_age_r;
  logic [3:0]             read_phase_r;
  logic                   next_vec;
  logic                   last_owed;
  logic [CNT_W-1:0]       back;
  rim_vec_t               closer;

  assign start_follow  = i_vec.valid && mark && !follow_r && (read_phase_r == '0);
  assign follow_launch = follow_r && launch && (ahead_r == '0);
  assign next_vec      = i_vec.valid && (i_vec.idx[ADDR_W-1:0] == slot_r + slot_t'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      follow_r     <= 1'b0;
      ahead_r      <= '0;
      slot_r       <= '0;
      data_r       <= '0;
      first_r      <= 1'b0;
      sel_r        <= 1'b0;
      last_r       <= 1'b0;
      tag_r        <= 1'b0;
      write_age_r  <= '0;
      close_age_r  <= '0;
      read_phase_r <= '0;
    end else if (start_follow) begin
      follow_r     <= 1'b1;
      ahead_r      <= held_r - CNT_W'(launch);
      slot_r       <= i_vec.idx[ADDR_W-1:0];
      data_r       <= i_data;
      first_r      <= i_vec.first;
      sel_r        <= i_vec.sel;
      last_r       <= i_vec.last;
      tag_r        <= 1'b0;
      write_age_r  <= 2'd1;
      close_age_r  <= i_vec.last ? AGE_W'(1) : '0;
    end else begin
      if (write_age_r != 2'd3) begin
        write_age_r <= write_age_r + 2'd1;
      end
      if (follow_r && next_vec && !last_r && i_vec.err_close) begin
        last_r <= 1'b1;
        tag_r  <= 1'b1;
      end
      if (follow_r && (close_age_r == '0) && closes(i_vec)) begin
        close_age_r <= AGE_W'(1);
      end else if ((close_age_r != '0) && (close_age_r != AGE_FULL)) begin
        close_age_r <= close_age_r + AGE_W'(1);
      end
      if (follow_launch) begin
        follow_r     <= 1'b0;
        read_phase_r <= 4'd1;
      end else if (follow_r && launch) begin
        ahead_r <= ahead_r - CNT_W'(1);
      end
      if (read_phase_r == 4'(FOLLOW_END)) begin
        read_phase_r <= '0;
      end else if (read_phase_r != '0) begin
        read_phase_r <= read_phase_r + 4'd1;
      end
    end
  end

  // Distance back from the flag slot to the followed vector, and the vector
  // that closed its chirp while that close is on its way to the flags
  assign back = span(slot_r, flag_slot_r);

  always_comb begin
    case (close_age_r)
      AGE_W'(1): closer = vec_1_r;
      AGE_W'(2): closer = vec_2_r;
      default:   closer = vec_3_r;
    endcase
  end

  // The record of an error close is written a cycle after the close
  assign last_owed = vec_1_r.valid && vec_1_r.err_close &&
                     (vec_1_r.idx[ADDR_W-1:0] == slot_r + slot_t'(1));

  // ==========================================================================
  // Properties
  // ==========================================================================

  // verilog_format: off
`ifdef FORMAL
  // Input stream as fw_rim_in and fw_rim_detect send it. The proof of the
  // store alone takes these as given, and the stream proof checks them.
`ifdef FW_RIM_STORE_ALONE
  f_in_slot : assume property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_vec.valid || (i_vec.idx[ADDR_W-1:0] == write_slot_r));

  f_in_tags : assume property (@(posedge i_clk) disable iff (!i_rst_n)
    tags_ok(i_vec, write_open_r));

  f_in_flags : assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flag_vec == vec_3_r);
`else
  f_in_slot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_vec.valid || (i_vec.idx[ADDR_W-1:0] == write_slot_r));

  f_in_tags : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tags_ok(i_vec, write_open_r));

  f_in_flags : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flag_vec == vec_3_r);
`endif

  // Ring and counts
  f_copy : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_vec_r == vec_1_r);

  f_pipe_slots : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (span(flag_slot_r, write_slot_r) == pipe_count)
    && (!vec_3_r.valid || (vec_3_r.idx[ADDR_W-1:0] == flag_slot_r))
    && (!vec_2_r.valid || (vec_2_r.idx[ADDR_W-1:0] == flag_slot_r + slot_t'(vec_3_r.valid)))
    && (!vec_1_r.valid || (vec_1_r.idx[ADDR_W-1:0] == write_slot_r - slot_t'(1))));

  f_pipe_tags : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tags_ok(vec_3_r, flag_open_r) && tags_ok(vec_2_r, open_2) && tags_ok(vec_1_r, open_1));

  f_write_open : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_open_r == (vec_1_r.valid ? !vec_1_r.last :
                     vec_2_r.valid ? !vec_2_r.last :
                     vec_3_r.valid ? !vec_3_r.last : flag_open_r));

  f_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (held_r == span(ptr_r, write_slot_r)) && (held_r <= CNT_W'(HELD_MAX)));

  f_flagged : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ready_r <= CNT_W'(DELAY)) && (span(ptr_r, flag_slot_r) == ready_r + pend_count)
    && (ready_r + pend_count <= CNT_W'(DELAY)));

  f_pending : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (flag_count_r <= CNT_W'(DEPTH))
    && (flag_open_r ? ((flag_count_r != '0)
                       && (pend_count == ((flag_count_r < CNT_W'(DELAY)) ? flag_count_r
                                                                         : CNT_W'(DELAY))))
                    : ((pend_r == '0) && (flag_count_r == '0))));

  f_launch_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !launch || (held_r != '0));

  // One launch a cycle, in slot order
  f_launch_slot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (launch_slot_r == ptr_r - slot_t'(o_launch.valid))
    && (!o_launch.valid || (o_launch.idx[ADDR_W-1:0] == launch_slot_r)));

  // Followed vector held in order
  f_follow_place : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !follow_r || ((slot_r == ptr_r + slot_t'(ahead_r)) && (ahead_r < held_r)));

  f_follow_record : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(follow_r && (write_age_r >= 2'd2))
    || ((slot_first_r[slot_r] == first_r) && (slot_sel_r[slot_r] == sel_r)
        && (slot_last_r[slot_r] == (last_r && !last_owed))
        && (slot_tag_r[slot_r] == (tag_r && !last_owed))));

  f_follow_fresh : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(follow_r && (write_age_r == 2'd1))
    || ((vec_1_r.idx[ADDR_W-1:0] == slot_r) && vec_1_r.valid && (vec_1_r.first == first_r)
        && (vec_1_r.sel == sel_r) && (vec_1_r.last == last_r) && !tag_r));

  f_follow_ram : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(follow_r || ((read_phase_r != '0) && (read_phase_r < 4'(READ_END))))
    || (ram_mem[slot_r] == data_r));

  f_follow_read : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (read_phase_r == '0) || (read_phase_r >= 4'(READ_END))
    || ((span(slot_r, ptr_r) >= CNT_W'(1)) && (span(slot_r, ptr_r) <= CNT_W'(read_phase_r))
        && (span(slot_r, write_slot_r) <= held_r + CNT_W'(read_phase_r))
        && ((read_phase_r == 4'd1) || (rd_valid_r[read_phase_r-2] && (rd_slot_r[read_phase_r-2] == slot_r)))));

  f_follow_one : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(follow_r && (read_phase_r != '0)) && (read_phase_r <= 4'(FOLLOW_END))
    && (close_age_r <= AGE_FULL));

  // Close of the followed vector's chirp on its way to the flags
  f_close_way : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(follow_r && (close_age_r != '0) && (close_age_r <= AGE_W'(3)))
    || (closes(closer) && (span(slot_r, closer.idx[ADDR_W-1:0]) < span(slot_r, write_slot_r))
        && ((closer.idx[ADDR_W-1:0] != slot_r) || closer.last)));

  f_close_open : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(follow_r && (close_age_r == '0)) || (write_open_r && !last_r && !tag_r));

  f_close_flags : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(follow_r && (close_age_r <= AGE_W'(3)) && (ahead_r < ready_r + pend_count))
    || (flag_open_r && (back <= flag_count_r)));

  f_close_done : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(follow_r && (close_age_r > AGE_W'(3)))
    || ((!flag_open_r || (flag_count_r < back)) && (ahead_r < ready_r)));

  // Drain bound from the close
  f_drain_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(follow_r && (close_age_r >= AGE_W'(3)))
    || ((CNT_W'(close_age_r) + ahead_r <= CNT_W'(LAUNCH_BY))
        && ((close_age_r != AGE_W'(LAUNCH_BY)) || follow_launch)));

  // The followed vector leaves with its own tags and data
  f_follow_launch : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (read_phase_r != 4'd1)
    || (o_launch.valid && (o_launch.idx[ADDR_W-1:0] == slot_r) && (o_launch.first == first_r)
        && (o_launch.sel == sel_r) && (o_launch.last == last_r) && (o_launch.tag_error == tag_r)));

  f_follow_data : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (read_phase_r != 4'(READ_END)) || (o_rd_data == data_r));
`else
  a_launch_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    launch |-> held_r != '0)
  else $error("fw_rim_store_props: launch with no vector held");

  a_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    held_r == span(ptr_r, write_slot_r) && held_r <= CNT_W'(HELD_MAX))
  else $error("fw_rim_store_props: %0d vectors held", held_r);

  a_flagged : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    span(ptr_r, flag_slot_r) == ready_r + pend_count && ready_r + pend_count <= CNT_W'(DELAY))
  else $error("fw_rim_store_props: ready %0d and pending %0d disagree with the flags",
              ready_r, pend_r);

  a_launch_slot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_launch.valid |-> o_launch.idx[ADDR_W-1:0] == launch_slot_r)
  else $error("fw_rim_store_props: launch of slot %0d, expected %0d", o_launch.idx,
              launch_slot_r);

  a_drain_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    follow_r && close_age_r >= AGE_W'(3) |->
      CNT_W'(close_age_r) + ahead_r <= CNT_W'(LAUNCH_BY)
      && (close_age_r != AGE_W'(LAUNCH_BY) || follow_launch))
  else $error("fw_rim_store_props: vector of a closed chirp held past the drain bound");

  a_follow_launch : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_phase_r == 4'd1 |->
      o_launch.valid && o_launch.idx[ADDR_W-1:0] == slot_r && o_launch.first == first_r
      && o_launch.sel == sel_r && o_launch.last == last_r && o_launch.tag_error == tag_r)
  else $error("fw_rim_store_props: launch of slot %0d is not the followed vector", o_launch.idx);

  a_follow_data : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_phase_r == 4'(READ_END) |-> o_rd_data == data_r)
  else $error("fw_rim_store_props: read data %h, expected %h", o_rd_data, data_r);
`endif
  // verilog_format: on

endmodule

// Only the proof, which runs a flop build, sees the stored words
`ifdef FORMAL
bind fw_rim_store fw_rim_store_props #(
  .NUM_RX(NUM_RX),
  .DEPTH (DEPTH),
  .DELAY (DELAY),
  .ADDR_W(ADDR_W),
  .CNT_W (CNT_W),
  .PEND_W(PEND_W),
  .RD_LAT(RD_LAT)
) u_store_props (
  .i_clk       (i_clk),
  .i_rst_n     (i_rst_n),
  .i_vec       (i_vec),
  .i_data      (i_data),
  .i_flag_vec  (i_flag_vec),
  .o_launch    (o_launch),
  .o_rd_data   (o_rd_data),
  .launch      (launch),
  .held_r      (held_r),
  .ready_r     (ready_r),
  .pend_r      (pend_r),
  .ptr_r       (ptr_r),
  .wr_vec_r    (wr_vec_r),
  .slot_first_r(slot_first_r),
  .slot_sel_r  (slot_sel_r),
  .slot_last_r (slot_last_r),
  .slot_tag_r  (slot_tag_r),
  .rd_valid_r  (rd_valid_r),
  .rd_slot_r   (rd_slot_r),
  .ram_mem     (u_ram.g_flops.mem_r)
);
`else
bind fw_rim_store fw_rim_store_props #(
  .NUM_RX(NUM_RX),
  .DEPTH (DEPTH),
  .DELAY (DELAY),
  .ADDR_W(ADDR_W),
  .CNT_W (CNT_W),
  .PEND_W(PEND_W),
  .RD_LAT(RD_LAT)
) u_store_props (
  .i_clk       (i_clk),
  .i_rst_n     (i_rst_n),
  .i_vec       (i_vec),
  .i_data      (i_data),
  .i_flag_vec  (i_flag_vec),
  .o_launch    (o_launch),
  .o_rd_data   (o_rd_data),
  .launch      (launch),
  .held_r      (held_r),
  .ready_r     (ready_r),
  .pend_r      (pend_r),
  .ptr_r       (ptr_r),
  .wr_vec_r    (wr_vec_r),
  .slot_first_r(slot_first_r),
  .slot_sel_r  (slot_sel_r),
  .slot_last_r (slot_last_r),
  .slot_tag_r  (slot_tag_r),
  .rd_valid_r  (rd_valid_r),
  .rd_slot_r   (rd_slot_r),
  .ram_mem     ('0)
);
`endif
