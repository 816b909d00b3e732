// ============================================================================
// fw_rlc_table.sv : node table, write buffer and clear engine
// ============================================================================

module fw_rlc_table
  import fw_rlc_pkg::*;
#(
  parameter int NUM_PROFILES = 16
) (
  input logic i_clk,
  input logic i_rst_n,

  // Playback reads
  input  logic                        i_rd_valid,
  input  logic [RLC_TABLE_ADDR_W-1:0] i_rd_addr,
  output logic [      RLC_NODE_W-1:0] o_rd_data,

  // Learning writes
  input rlc_learn_write_t i_wr,

  // APB access
  input  rlc_apb_table_req_t                  i_apb,
  output logic                                o_apb_ack,
  output logic               [RLC_NODE_W-1:0] o_apb_rdata,

  // Clear
  input  logic i_clear,
  output logic o_clear_busy
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int DEPTH = NUM_PROFILES * RLC_NODES;
  localparam int RAM_ADDR_W = $clog2(DEPTH);
  localparam int BUF_DEPTH = RLC_WRITE_BUF_DEPTH;
  localparam int AGE_W = $clog2(RLC_APB_MAX_WAIT) + 1;
  localparam int ACK_BOUND = RLC_APB_MAX_WAIT - RLC_REG_WAIT;
  localparam int APB_URGENT = RLC_APB_MAX_WAIT / 2;
  localparam logic [RAM_ADDR_W-1:0] LAST_WORD = RAM_ADDR_W'(DEPTH - 1);

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic in_build(input logic [RLC_PROFILE_W-1:0] profile);
    return int'(profile) < NUM_PROFILES;
  endfunction

  // ==========================================================================
  // Clear engine
  // ==========================================================================

  // Playback never reads while the clear runs, so the clear takes exactly
  // DEPTH cycles. The busy flag resets high, which starts the post-reset clear
  // in the first cycle out of reset.
  logic                  clear_busy_r;
  logic [RAM_ADDR_W-1:0] clear_addr_r;
  logic                  clear_go;

  assign clear_go = clear_busy_r && !i_rd_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_busy_r <= 1'b1;
      clear_addr_r <= '0;
    end else if (i_clear) begin
      clear_busy_r <= 1'b1;
      clear_addr_r <= '0;
    end else if (clear_go) begin
      clear_busy_r <= (clear_addr_r != LAST_WORD);
      clear_addr_r <= clear_addr_r + 1'b1;
    end
  end

  assign o_clear_busy = clear_busy_r;

  // ==========================================================================
  // Slot arbitration
  // ==========================================================================

  // The winner of cycle c owns the RAM in cycle c + 1. Playback always wins,
  // then the clear, then a buffer drain. An APB access goes ahead of a drain
  // once it has waited APB_URGENT cycles. Playback leaves at least one slot in
  // three free, so the access is granted by its twelfth cycle and acknowledged
  // two cycles later, within ACK_BOUND.
  logic                        buf_valid_r [BUF_DEPTH];
  logic [RLC_TABLE_ADDR_W-1:0] buf_addr_r  [BUF_DEPTH];
  logic [      RLC_NODE_W-1:0] buf_data_r  [BUF_DEPTH];

  logic                        apb_taken_r;
  logic [           AGE_W-1:0] apb_age_r;

  logic                        slot_free;
  logic                        apb_wait;
  logic                        apb_absent;
  logic                        apb_urgent;
  logic                        apb_slot;
  logic                        apb_grant;
  logic                        drain;

  assign slot_free  = !i_rd_valid && !clear_busy_r;
  assign apb_wait   = i_apb.req && !apb_taken_r;
  assign apb_absent = !in_build(i_apb.addr[RLC_TABLE_ADDR_W-1:RLC_NODE_IDX_W]);
  assign apb_urgent = (apb_age_r >= AGE_W'(APB_URGENT));
  assign apb_slot   = apb_wait && !apb_absent && slot_free && (!buf_valid_r[0] || apb_urgent);
  assign apb_grant  = apb_wait && (apb_absent || apb_slot);
  assign drain      = slot_free && buf_valid_r[0] && !apb_slot;

  // ==========================================================================
  // Learning write buffer
  // ==========================================================================

  // Entries are kept in age order from entry 0, valid bits contiguous. An APB
  // write takes over the data of buffered writes to its word, because those
  // are older and would otherwise overwrite it when they drain. A clear
  // empties the buffer, since it zeroes every word after them.
  logic                        buf_valid_nxt[BUF_DEPTH];
  logic [RLC_TABLE_ADDR_W-1:0] buf_addr_nxt [BUF_DEPTH];
  logic [      RLC_NODE_W-1:0] buf_data_nxt [BUF_DEPTH];
  logic                        placed;

  always_comb begin
    for (int i = 0; i < BUF_DEPTH; i++) begin
      buf_valid_nxt[i] = buf_valid_r[i];
      buf_addr_nxt[i]  = buf_addr_r[i];
      buf_data_nxt[i]  = buf_data_r[i];
      if (apb_slot && i_apb.write && (buf_addr_r[i] == i_apb.addr)) begin
        buf_data_nxt[i] = i_apb.wdata;
      end
    end

    // Drain the head
    if (drain) begin
      for (int i = 0; i < BUF_DEPTH - 1; i++) begin
        buf_valid_nxt[i] = buf_valid_nxt[i+1];
        buf_addr_nxt[i]  = buf_addr_nxt[i+1];
        buf_data_nxt[i]  = buf_data_nxt[i+1];
      end
      buf_valid_nxt[BUF_DEPTH-1] = 1'b0;
    end

    // Append
    placed = 1'b0;
    for (int i = 0; i < BUF_DEPTH; i++) begin
      if (i_wr.valid && !placed && !buf_valid_nxt[i]) begin
        buf_valid_nxt[i] = 1'b1;
        buf_addr_nxt[i]  = i_wr.addr;
        buf_data_nxt[i]  = i_wr.data;
        placed           = 1'b1;
      end
    end

    if (i_clear) begin
      for (int i = 0; i < BUF_DEPTH; i++) begin
        buf_valid_nxt[i] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < BUF_DEPTH; i++) begin
      if (!i_rst_n) begin
        buf_valid_r[i] <= 1'b0;
      end else begin
        buf_valid_r[i] <= buf_valid_nxt[i];
      end
      buf_addr_r[i] <= buf_addr_nxt[i];
      buf_data_r[i] <= buf_data_nxt[i];
    end
  end

  // Newest buffered write to the word of a playback read
  logic                  search_hit;
  logic [RLC_NODE_W-1:0] search_data;

  always_comb begin
    search_hit  = 1'b0;
    search_data = '0;
    for (int i = 0; i < BUF_DEPTH; i++) begin
      if (buf_valid_r[i] && (buf_addr_r[i] == i_rd_addr)) begin
        search_hit  = 1'b1;
        search_data = buf_data_r[i];
      end
    end
  end

  // ==========================================================================
  // RAM
  // ==========================================================================

  logic                  ram_ce_r;
  logic                  ram_we_r;
  logic [RAM_ADDR_W-1:0] ram_addr_r;
  logic [RLC_WORD_W-1:0] ram_wdata_r;
  logic [RLC_WORD_W-1:0] ram_rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_ce_r <= 1'b0;
      ram_we_r <= 1'b0;
    end else begin
      ram_ce_r <= i_rd_valid || clear_go || drain || apb_slot;
      ram_we_r <= clear_go || drain || (apb_slot && i_apb.write);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      ram_addr_r <= i_rd_addr[RAM_ADDR_W-1:0];
    end else if (clear_busy_r) begin
      ram_addr_r  <= clear_addr_r;
      ram_wdata_r <= '0;
    end else if (drain) begin
      ram_addr_r  <= buf_addr_r[0][RAM_ADDR_W-1:0];
      ram_wdata_r <= RLC_WORD_W'(buf_data_r[0]);
    end else if (apb_slot) begin
      ram_addr_r  <= i_apb.addr[RAM_ADDR_W-1:0];
      ram_wdata_r <= RLC_WORD_W'(i_apb.wdata);
    end
  end

  fw_ram_sp #(
    .DEPTH(DEPTH),
    .WIDTH(RLC_WORD_W)
  ) u_ram (
    .i_clk  (i_clk),
    .i_ce   (ram_ce_r),
    .i_we   (ram_we_r),
    .i_addr (ram_addr_r),
    .i_wdata(ram_wdata_r),
    .o_rdata(ram_rdata)
  );

  // ==========================================================================
  // Playback read return
  // ==========================================================================

  logic                  hit_1_r;
  logic                  hit_2_r;
  logic [RLC_NODE_W-1:0] hit_data_1_r;
  logic [RLC_NODE_W-1:0] hit_data_2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_1_r <= 1'b0;
      hit_2_r <= 1'b0;
    end else begin
      hit_1_r <= i_rd_valid && search_hit;
      hit_2_r <= hit_1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    hit_data_1_r <= search_data;
    hit_data_2_r <= hit_data_1_r;
  end

  assign o_rd_data = hit_2_r ? hit_data_2_r : ram_rdata[RLC_NODE_W-1:0];

  // ==========================================================================
  // APB return
  // ==========================================================================

  logic grant_1_r;
  logic read_1_r;
  logic ack_r;
  logic read_2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_taken_r <= 1'b0;
      apb_age_r   <= '0;
      grant_1_r   <= 1'b0;
      read_1_r    <= 1'b0;
      ack_r       <= 1'b0;
      read_2_r    <= 1'b0;
    end else begin
      if (apb_grant) begin
        apb_taken_r <= 1'b1;
      end else if (ack_r) begin
        apb_taken_r <= 1'b0;
      end

      if (!i_apb.req || ack_r) begin
        apb_age_r <= '0;
      end else if (apb_age_r != '1) begin
        apb_age_r <= apb_age_r + 1'b1;
      end

      grant_1_r <= apb_grant;
      read_1_r  <= apb_slot && !i_apb.write;
      ack_r     <= grant_1_r;
      read_2_r  <= read_1_r;
    end
  end

  assign o_apb_ack   = ack_r;
  assign o_apb_rdata = read_2_r ? ram_rdata[RLC_NODE_W-1:0] : '0;

  // ==========================================================================
  // Unused bits
  // ==========================================================================

  // Words are stored zero-extended, so the top byte never matters
  logic unused_bits;
  assign unused_bits = ^ram_rdata[RLC_WORD_W-1:RLC_NODE_W];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_buffer_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr.valid && !i_clear |-> !buf_valid_r[BUF_DEPTH-1] || drain)
  else $error("fw_rlc_table: learning write with the buffer full");

  a_apb_ack_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb.req && (apb_age_r == AGE_W'(ACK_BOUND)) |-> o_apb_ack)
  else $error("fw_rlc_table: APB access not acknowledged in time");

  logic                  pending;
  logic [           3:0] ram_users;
  logic [RAM_ADDR_W-1:0] read_addr_q;
  logic                  read_in_build;
  logic                  write_in_build;

  assign pending        = i_apb.req && !o_apb_ack;
  assign ram_users      = {i_rd_valid, clear_go, drain, apb_slot};
  assign read_in_build  = in_build(i_rd_addr[RLC_TABLE_ADDR_W-1:RLC_NODE_IDX_W]);
  assign write_in_build = in_build(i_wr.addr[RLC_TABLE_ADDR_W-1:RLC_NODE_IDX_W]);

  // Playback read address of the cycle before
  always_ff @(posedge i_clk) begin
    read_addr_q <= i_rd_addr[RAM_ADDR_W-1:0];
  end

  a_apb_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending |=> i_apb.req && $stable(i_apb))
  else $error("fw_rlc_table: APB request dropped before its acknowledge");

  a_one_ram_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ram_users))
  else $error("fw_rlc_table: two RAM users in one slot");

  a_read_not_delayed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |=> ram_ce_r && !ram_we_r && (ram_addr_r == read_addr_q))
  else $error("fw_rlc_table: playback read delayed");

  a_no_read_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> !clear_busy_r)
  else $error("fw_rlc_table: playback read while the clear runs");

  a_no_write_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr.valid |-> !clear_busy_r && !i_clear)
  else $error("fw_rlc_table: learning write while the clear runs");

  a_no_apb_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb.req |-> !clear_busy_r && !i_clear)
  else $error("fw_rlc_table: APB access while the clear runs");

  a_read_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> read_in_build)
  else $error("fw_rlc_table: playback read of a profile the build lacks");

  a_write_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr.valid |-> write_in_build)
  else $error("fw_rlc_table: learning write to a profile the build lacks");
`endif

endmodule
