// ============================================================================
// fw_rlc_table_props.sv : node table read data, APB wait and clear
// ============================================================================

module fw_rlc_table_props
  import fw_rlc_pkg::*;
#(
  parameter int NUM_PROFILES = 16,
  parameter int DEPTH        = NUM_PROFILES * RLC_NODES,
  parameter int RAM_ADDR_W   = $clog2(DEPTH),
  parameter int BUF_DEPTH    = RLC_WRITE_BUF_DEPTH,
  parameter int AGE_W        = $clog2(RLC_APB_MAX_WAIT) + 1
) (
  input logic                                i_clk,
  input logic                                i_rst_n,
  input logic                                i_rd_valid,
  input logic [RLC_TABLE_ADDR_W-1:0]         i_rd_addr,
  input logic [      RLC_NODE_W-1:0]         o_rd_data,
  input rlc_learn_write_t                    i_wr,
  input rlc_apb_table_req_t                  i_apb,
  input logic                                o_apb_ack,
  input logic                                i_clear,
  input logic                                o_clear_busy,
  input logic [      RAM_ADDR_W-1:0]         clear_addr_r,
  input logic                                buf_valid_r   [BUF_DEPTH],
  input logic [RLC_TABLE_ADDR_W-1:0]         buf_addr_r    [BUF_DEPTH],
  input logic [      RLC_NODE_W-1:0]         buf_data_r    [BUF_DEPTH],
  input logic                                drain,
  input logic                                apb_slot,
  input logic                                apb_taken_r,
  input logic [           AGE_W-1:0]         apb_age_r,
  input logic                                grant_1_r,
  input logic                                ack_r,
  input logic                                hit_1_r,
  input logic                                hit_2_r,
  input logic [      RLC_NODE_W-1:0]         hit_data_1_r,
  input logic [      RLC_NODE_W-1:0]         hit_data_2_r,
  input logic                                ram_ce_r,
  input logic                                ram_we_r,
  input logic [      RAM_ADDR_W-1:0]         ram_addr_r,
  input logic [      RLC_WORD_W-1:0]         ram_wdata_r,
  input logic [      RLC_WORD_W-1:0]         ram_rdata,
  input logic [           DEPTH-1:0][RLC_WORD_W-1:0] ram_mem
);

  localparam int CYCLE_W   = $clog2(DEPTH + 2);
  localparam int ACK_BOUND = RLC_APB_MAX_WAIT - RLC_REG_WAIT;
  localparam int WINDOW    = RLC_TICK_CYCLES - 1;

  function automatic logic in_build(input logic [RLC_TABLE_ADDR_W-1:0] addr);
    return int'(addr[RLC_TABLE_ADDR_W-1:RLC_NODE_IDX_W]) < NUM_PROFILES;
  endfunction

  // ==========================================================================
  // Unit contract
  // ==========================================================================

  // Reads and learning writes of the last three cycles, and the APB request
  // of the last cycle
  logic [     WINDOW-1:0] rd_history_r;
  logic [     WINDOW-1:0] wr_history_r;
  rlc_apb_table_req_t     apb_prev_r;
  logic                   ack_prev_r;
  logic                   rd_rate_ok;
  logic                   rd_place_ok;
  logic                   wr_rate_ok;
  logic                   wr_place_ok;
  logic                   apb_held_ok;
  logic                   apb_place_ok;
  logic                   clear_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_history_r <= '0;
      wr_history_r <= '0;
      apb_prev_r   <= '0;
      ack_prev_r   <= 1'b0;
    end else begin
      rd_history_r <= {rd_history_r[WINDOW-2:0], i_rd_valid};
      wr_history_r <= {wr_history_r[WINDOW-2:0], i_wr.valid};
      apb_prev_r   <= i_apb;
      ack_prev_r   <= o_apb_ack;
    end
  end

  // Every update brings at most two reads in the two cycles after it, and
  // updates are at least four cycles apart
  assign rd_rate_ok  = !i_rd_valid || ($countones(rd_history_r) <= 1);
  assign rd_place_ok = !i_rd_valid || (in_build(i_rd_addr) && !o_clear_busy);

  // Windows close on the four-cycle update grid, one node write each
  assign wr_rate_ok  = !i_wr.valid || (wr_history_r == '0);
  assign wr_place_ok = !i_wr.valid || (in_build(i_wr.addr) && !o_clear_busy && !i_clear);

  // The registers hold a request until its acknowledge and drop it after
  assign apb_held_ok  = (!apb_prev_r.req || ack_prev_r || (i_apb == apb_prev_r))
                     && !(ack_prev_r && i_apb.req);
  assign apb_place_ok = !i_apb.req || (!o_clear_busy && !i_clear);
  assign clear_ok     = !i_clear || !o_clear_busy;

  // ==========================================================================
  // Reset and followed word
  // ==========================================================================

  // One word of the table is followed, chosen by the solver or at random
  logic [RAM_ADDR_W-1:0] watch;

`ifdef FORMAL
  // A register that only holds its own value starts anywhere and stays there
  logic [RAM_ADDR_W-1:0] watch_r;
  logic                  init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r  <= 1'b0;
    watch_r <= watch_r;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (32'(watch_r) < DEPTH);
    if (i_rst_n) begin
      assume (rd_rate_ok);
      assume (rd_place_ok);
      assume (wr_rate_ok);
      assume (wr_place_ok);
      assume (apb_held_ok);
      assume (apb_place_ok);
      assume (clear_ok);
    end
  end

  assign watch = watch_r;
`else
  // Simulation follows node 0, 1 or 2 of a profile, which every applied ramp
  // reads
  logic [RAM_ADDR_W-1:0] watch_r;

  initial begin
    watch_r = RAM_ADDR_W'($urandom_range(NUM_PROFILES - 1) * RLC_NODES + $urandom_range(2));
  end

  assign watch = watch_r;
`endif

  // ==========================================================================
  // Reference word
  // ==========================================================================

  // An APB write lands in its slot and a learning write in its own cycle,
  // the learning write last when both meet. Both are visible from the next
  // cycle.
  logic [RLC_TABLE_ADDR_W-1:0] watch_addr;
  logic [      RLC_NODE_W-1:0] ref_word_r;

  assign watch_addr = RLC_TABLE_ADDR_W'(watch);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ref_word_r <= '0;
    end else if (i_wr.valid && (i_wr.addr == watch_addr)) begin
      ref_word_r <= i_wr.data;
    end else if (apb_slot && i_apb.write && (i_apb.addr == watch_addr)) begin
      ref_word_r <= i_apb.wdata;
    end
  end

  // ==========================================================================
  // Expected read data
  // ==========================================================================

  logic                        rd_hit;
  logic                        rd_1_r;
  logic [      RAM_ADDR_W-1:0] rd_addr_1_r;
  logic                        rd_hit_1_r;
  logic                        rd_hit_2_r;
  logic [      RLC_NODE_W-1:0] rd_expect_1_r;
  logic [      RLC_NODE_W-1:0] rd_expect_2_r;

  assign rd_hit = i_rd_valid && (i_rd_addr == watch_addr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_1_r     <= 1'b0;
      rd_hit_1_r <= 1'b0;
      rd_hit_2_r <= 1'b0;
    end else begin
      rd_1_r     <= i_rd_valid;
      rd_hit_1_r <= rd_hit;
      rd_hit_2_r <= rd_hit_1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_addr_1_r   <= i_rd_addr[RAM_ADDR_W-1:0];
    rd_expect_1_r <= ref_word_r;
    rd_expect_2_r <= rd_expect_1_r;
  end

  // ==========================================================================
  // Progress counters
  // ==========================================================================

  // Cycles since the clear started, and cycles the APB request has waited
  logic [CYCLE_W-1:0] since_clear_r;
  logic [  AGE_W-1:0] apb_waited_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      since_clear_r <= '0;
    end else if (since_clear_r != '1) begin
      since_clear_r <= since_clear_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_apb.req || o_apb_ack) begin
      apb_waited_r <= '0;
    end else if (apb_waited_r != '1) begin
      apb_waited_r <= apb_waited_r + 1'b1;
    end
  end

  // ==========================================================================
  // Stored word
  // ==========================================================================

  // Newest buffered write to the followed word, else a RAM write on its way,
  // else the RAM
  logic                  buf_hit;
  logic [RLC_NODE_W-1:0] buf_word;
  logic                  ram_pending;
  logic [RLC_NODE_W-1:0] ram_word;
  logic [RLC_NODE_W-1:0] stored_word;
  logic                  buf_ordered;
  logic                  buf_in_build;

  always_comb begin
    buf_hit      = 1'b0;
    buf_word     = '0;
    buf_ordered  = 1'b1;
    buf_in_build = 1'b1;
    for (int i = 0; i < BUF_DEPTH; i++) begin
      if (buf_valid_r[i] && (buf_addr_r[i] == watch_addr)) begin
        buf_hit  = 1'b1;
        buf_word = buf_data_r[i];
      end
      if (buf_valid_r[i] && !in_build(buf_addr_r[i])) begin
        buf_in_build = 1'b0;
      end
      if ((i > 0) && buf_valid_r[i] && !buf_valid_r[i-1]) begin
        buf_ordered = 1'b0;
      end
    end
  end

  assign ram_pending = ram_ce_r && ram_we_r && (ram_addr_r == watch);
  assign ram_word    = ram_pending ? ram_wdata_r[RLC_NODE_W-1:0] : ram_mem[watch][RLC_NODE_W-1:0];
  assign stored_word = buf_hit ? buf_word : ram_word;

  // ==========================================================================
  // Properties
  // ==========================================================================

  // verilog_format: off
`ifdef FORMAL
  // Playback reads
  f_read_slot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !rd_1_r || (ram_ce_r && !ram_we_r && (ram_addr_r == rd_addr_1_r)));

  f_read_data : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !rd_hit_2_r || (o_rd_data == rd_expect_2_r));

  // APB wait and write buffer
  f_apb_ack_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_apb.req && (apb_waited_r >= AGE_W'(ACK_BOUND))) || o_apb_ack);

  f_buffer_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_wr.valid && !i_clear) || !buf_valid_r[BUF_DEPTH-1] || drain);

  // Clear
  f_clear_length : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_clear_busy == (since_clear_r < CYCLE_W'(DEPTH)));

  // Helper invariants for the induction
  f_clear_state : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_clear_busy || ((CYCLE_W'(clear_addr_r) == since_clear_r) && (ref_word_r == '0)
                      && !buf_valid_r[0]));

  f_clear_done : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_clear_busy || (watch >= clear_addr_r) || (ram_word == '0));

  f_stored_word : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_clear_busy || (stored_word == ref_word_r));

  f_buffer_shape : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    buf_ordered && buf_in_build);

  f_read_pipe : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !rd_hit_1_r || (hit_1_r ? (hit_data_1_r == rd_expect_1_r)
                            : (ram_mem[watch][RLC_NODE_W-1:0] == rd_expect_1_r)));

  f_read_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !rd_hit_2_r || (hit_2_r ? (hit_data_2_r == rd_expect_2_r)
                            : (ram_rdata[RLC_NODE_W-1:0] == rd_expect_2_r)));

  f_apb_steps : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (apb_taken_r == (grant_1_r || ack_r)) && !(grant_1_r && ack_r)
    && (!apb_taken_r || i_apb.req) && (apb_age_r == apb_waited_r));
`else
  // The stored-word invariants need the flop RAM and run in the proof only
  a_env_reads : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |-> rd_rate_ok && rd_place_ok)
  else $error("fw_rlc_table_props: playback read off its contract");

  a_env_writes : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr.valid |-> wr_rate_ok && wr_place_ok)
  else $error("fw_rlc_table_props: learning write off its contract");

  a_env_apb : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb.req || ack_prev_r |-> apb_held_ok && apb_place_ok)
  else $error("fw_rlc_table_props: APB request off its contract");

  a_env_clear : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear |-> clear_ok)
  else $error("fw_rlc_table_props: clear command while a clear runs");

  a_read_slot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |=> ram_ce_r && !ram_we_r && (ram_addr_r == rd_addr_1_r))
  else $error("fw_rlc_table_props: playback read did not take the next slot");

  a_read_data : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_hit |-> ##2 o_rd_data == rd_expect_2_r)
  else $error("fw_rlc_table_props: playback read %h, expected %h", o_rd_data, rd_expect_2_r);

  a_apb_ack_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb.req && (apb_waited_r >= AGE_W'(ACK_BOUND)) |-> o_apb_ack)
  else $error("fw_rlc_table_props: APB table access waited past %0d cycles", ACK_BOUND);

  a_buffer_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr.valid && !i_clear |-> !buf_valid_r[BUF_DEPTH-1] || drain)
  else $error("fw_rlc_table_props: learning write with the buffer full");

  a_clear_length : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_clear_busy == (since_clear_r < CYCLE_W'(DEPTH)))
  else $error("fw_rlc_table_props: clear did not take %0d cycles", DEPTH);

  a_clear_state : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_clear_busy |-> (CYCLE_W'(clear_addr_r) == since_clear_r) && (ref_word_r == '0)
                     && !buf_valid_r[0])
  else $error("fw_rlc_table_props: clear overlapped another table user");

  a_buffer_shape : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    buf_ordered && buf_in_build)
  else $error("fw_rlc_table_props: write buffer out of order or outside the build");

  a_apb_steps : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (apb_taken_r == (grant_1_r || ack_r)) && !(grant_1_r && ack_r)
    && (!apb_taken_r || i_apb.req) && (apb_age_r == apb_waited_r))
  else $error("fw_rlc_table_props: APB grant and acknowledge out of step");
`endif
  // verilog_format: on

endmodule

// The engine's builds keep the table in macros, so only the proof, which
// runs a flop build, sees the stored words.
`ifdef FORMAL
bind fw_rlc_table fw_rlc_table_props #(
  .NUM_PROFILES(NUM_PROFILES),
  .DEPTH       (DEPTH),
  .RAM_ADDR_W  (RAM_ADDR_W),
  .BUF_DEPTH   (BUF_DEPTH),
  .AGE_W       (AGE_W)
) u_table_props (
  .i_clk       (i_clk),
  .i_rst_n     (i_rst_n),
  .i_rd_valid  (i_rd_valid),
  .i_rd_addr   (i_rd_addr),
  .o_rd_data   (o_rd_data),
  .i_wr        (i_wr),
  .i_apb       (i_apb),
  .o_apb_ack   (o_apb_ack),
  .i_clear     (i_clear),
  .o_clear_busy(o_clear_busy),
  .clear_addr_r(clear_addr_r),
  .buf_valid_r (buf_valid_r),
  .buf_addr_r  (buf_addr_r),
  .buf_data_r  (buf_data_r),
  .drain       (drain),
  .apb_slot    (apb_slot),
  .apb_taken_r (apb_taken_r),
  .apb_age_r   (apb_age_r),
  .grant_1_r   (grant_1_r),
  .ack_r       (ack_r),
  .hit_1_r     (hit_1_r),
  .hit_2_r     (hit_2_r),
  .hit_data_1_r(hit_data_1_r),
  .hit_data_2_r(hit_data_2_r),
  .ram_ce_r    (ram_ce_r),
  .ram_we_r    (ram_we_r),
  .ram_addr_r  (ram_addr_r),
  .ram_wdata_r (ram_wdata_r),
  .ram_rdata   (ram_rdata),
  .ram_mem     (u_ram.g_flops.mem_r)
);
`else
bind fw_rlc_table fw_rlc_table_props #(
  .NUM_PROFILES(NUM_PROFILES),
  .DEPTH       (DEPTH),
  .RAM_ADDR_W  (RAM_ADDR_W),
  .BUF_DEPTH   (BUF_DEPTH),
  .AGE_W       (AGE_W)
) u_table_props (
  .i_clk       (i_clk),
  .i_rst_n     (i_rst_n),
  .i_rd_valid  (i_rd_valid),
  .i_rd_addr   (i_rd_addr),
  .o_rd_data   (o_rd_data),
  .i_wr        (i_wr),
  .i_apb       (i_apb),
  .o_apb_ack   (o_apb_ack),
  .i_clear     (i_clear),
  .o_clear_busy(o_clear_busy),
  .clear_addr_r(clear_addr_r),
  .buf_valid_r (buf_valid_r),
  .buf_addr_r  (buf_addr_r),
  .buf_data_r  (buf_data_r),
  .drain       (drain),
  .apb_slot    (apb_slot),
  .apb_taken_r (apb_taken_r),
  .apb_age_r   (apb_age_r),
  .grant_1_r   (grant_1_r),
  .ack_r       (ack_r),
  .hit_1_r     (hit_1_r),
  .hit_2_r     (hit_2_r),
  .hit_data_1_r(hit_data_1_r),
  .hit_data_2_r(hit_data_2_r),
  .ram_ce_r    (ram_ce_r),
  .ram_we_r    (ram_we_r),
  .ram_addr_r  (ram_addr_r),
  .ram_wdata_r (ram_wdata_r),
  .ram_rdata   (ram_rdata),
  .ram_mem     ('0)
);
`endif
