// ============================================================================
// fw_fifo_props.sv : fw_fifo order, loss and level properties
// ============================================================================

module fw_fifo_props #(
  parameter int WIDTH   = 32,
  parameter int DEPTH   = 16,
  parameter int LEVEL_W = $clog2(DEPTH + 1),
  parameter int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic                          i_clk,
  input logic                          i_rst_n,
  input logic                          i_push,
  input logic [  WIDTH-1:0]            i_data,
  input logic                          i_pop,
  input logic [  WIDTH-1:0]            o_data,
  input logic                          o_empty,
  input logic                          o_full,
  input logic [LEVEL_W-1:0]            o_level,
  input logic [  PTR_W-1:0]            wr_ptr_r,
  input logic [  PTR_W-1:0]            rd_ptr_r,
  input logic [  DEPTH-1:0][WIDTH-1:0] mem_r
);

  // ==========================================================================
  // Reset and tracking choice
  // ==========================================================================

  // The solver chooses which accepted push to follow. In simulation about one
  // push in eight is followed.
  logic mark;

`ifdef FORMAL
  (* anyseq *)logic mark_free;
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
  logic mark_r;

  always_ff @(posedge i_clk) begin
    mark_r <= ($urandom_range(7) == 0);
  end

  assign mark = mark_r;
`endif

  // ==========================================================================
  // Reference view of the queue
  // ==========================================================================

  logic               accept_push;
  logic               accept_pop;
  logic               tracked_r;
  logic [LEVEL_W-1:0] ahead_r;
  logic [  WIDTH-1:0] tracked_data_r;
  logic               tracked_out;
  logic               start_track;
  logic [  PTR_W-1:0] tracked_slot;

  assign accept_pop  = i_pop && !o_empty;
  assign accept_push = i_push && (!o_full || accept_pop);
  assign tracked_out = tracked_r && accept_pop && (ahead_r == '0);
  assign start_track = accept_push && mark && (!tracked_r || tracked_out);

  // Entries ahead of the followed one, counted from the level seen at its push
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r      <= 1'b0;
      ahead_r        <= '0;
      tracked_data_r <= '0;
    end else if (start_track) begin
      tracked_r      <= 1'b1;
      ahead_r        <= o_level - LEVEL_W'(accept_pop);
      tracked_data_r <= i_data;
    end else if (tracked_out) begin
      tracked_r <= 1'b0;
    end else if (tracked_r && accept_pop) begin
      ahead_r <= ahead_r - 1'b1;
    end
  end

  if (DEPTH == (1 << PTR_W)) begin : g_pow2
    assign tracked_slot = rd_ptr_r + PTR_W'(ahead_r);
  end else begin : g_any
    assign tracked_slot = PTR_W'((int'(rd_ptr_r) + int'(ahead_r)) % DEPTH);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // verilog_format: off
`ifdef FORMAL
  f_level_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_level <= LEVEL_W'(DEPTH)) && (o_full == (o_level == LEVEL_W'(DEPTH)))
    && (o_empty == (o_level == '0)));

  f_pointer_gap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    PTR_W'((int'(wr_ptr_r) - int'(rd_ptr_r) + DEPTH) % DEPTH) == PTR_W'(int'(o_level) % DEPTH));

  f_tracked_inside : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !tracked_r || (ahead_r < o_level));

  f_tracked_stored : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !tracked_r || (mem_r[tracked_slot] == tracked_data_r));

  f_tracked_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(tracked_r && (ahead_r == '0)) || (o_data == tracked_data_r));

  f_full_drop : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_full && i_push && !i_pop) || !accept_push);
`else
  a_level_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_level <= LEVEL_W'(DEPTH)) && (o_full == (o_level == LEVEL_W'(DEPTH)))
    && (o_empty == (o_level == '0)))
  else $error("fw_fifo_props: level %0d out of range or flags wrong", o_level);

  a_pointer_gap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    PTR_W'((int'(wr_ptr_r) - int'(rd_ptr_r) + DEPTH) % DEPTH) == PTR_W'(int'(o_level) % DEPTH))
  else $error("fw_fifo_props: pointers disagree with level %0d", o_level);

  a_tracked_inside : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tracked_r |-> ahead_r < o_level)
  else $error("fw_fifo_props: followed entry lost");

  a_tracked_stored : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tracked_r |-> mem_r[tracked_slot] == tracked_data_r)
  else $error("fw_fifo_props: followed entry overwritten");

  a_tracked_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tracked_r && (ahead_r == '0) |-> o_data == tracked_data_r)
  else $error("fw_fifo_props: head %h, expected the followed entry %h", o_data,
              tracked_data_r);

  a_full_drop : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_full && i_push && !i_pop |=> o_level == LEVEL_W'(DEPTH))
  else $error("fw_fifo_props: push accepted while full");
`endif
  // verilog_format: on

endmodule

bind fw_fifo fw_fifo_props #(
  .WIDTH  (WIDTH),
  .DEPTH  (DEPTH),
  .LEVEL_W(LEVEL_W),
  .PTR_W  (PTR_W)
) u_fifo_props (
  .i_clk   (i_clk),
  .i_rst_n (i_rst_n),
  .i_push  (i_push),
  .i_data  (i_data),
  .i_pop   (i_pop),
  .o_data  (o_data),
  .o_empty (o_empty),
  .o_full  (o_full),
  .o_level (o_level),
  .wr_ptr_r(wr_ptr_r),
  .rd_ptr_r(rd_ptr_r),
  .mem_r   (mem_r)
);
