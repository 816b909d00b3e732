// ============================================================================
// fw_fifo.sv : synchronous flop FIFO
// ============================================================================

module fw_fifo #(
  parameter int WIDTH   = 32,
  parameter int DEPTH   = 16,
  parameter int LEVEL_W = $clog2(DEPTH + 1)
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic               i_push,
  input  logic [  WIDTH-1:0] i_data,
  input  logic               i_pop,
  output logic [  WIDTH-1:0] o_data,
  output logic               o_empty,
  output logic               o_full,
  output logic [LEVEL_W-1:0] o_level
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [  DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [  PTR_W-1:0]            wr_ptr_r;
  logic [  PTR_W-1:0]            rd_ptr_r;
  logic [LEVEL_W-1:0]            level_r;
  logic                          do_push;
  logic                          do_pop;
  logic [  WIDTH-1:0]            head;

  assign do_pop  = i_pop && !o_empty;
  assign do_push = i_push && (!o_full || do_pop);

  // Storage (data only, not reset)
  always_ff @(posedge i_clk) begin
    if (do_push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  // Pointers and level
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      level_r  <= '0;
    end else begin
      if (do_push) begin
        wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      end
      level_r <= level_r + LEVEL_W'(do_push) - LEVEL_W'(do_pop);
    end
  end

  // Head read
  if (DEPTH == (1 << PTR_W)) begin : g_head_direct
    assign head = mem_r[rd_ptr_r];
  end else begin : g_head_padded
    // Pad the storage to the pointer's range so that the read has a defined
    // value for every pointer. The pointers never pass DEPTH - 1, so the
    // zero entries are never selected.
    logic [(1 << PTR_W)-1:0][WIDTH-1:0] mem_padded;

    always_comb begin
      mem_padded            = '0;
      mem_padded[DEPTH-1:0] = mem_r;
    end

    assign head = mem_padded[rd_ptr_r];
  end

  assign o_data  = o_empty ? '0 : head;
  assign o_empty = (level_r == '0);
  assign o_full  = (level_r == LEVEL_W'(DEPTH));
  assign o_level = level_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full || i_pop)
  else $error("fw_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
  else $error("fw_fifo: pop while empty");

  a_level_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= LEVEL_W'(DEPTH))
  else $error("fw_fifo: level out of range");
`endif

endmodule
