// ============================================================================
// fw_cfg_table_props.sv : chirp table ownership, data and progress
// ============================================================================

module fw_cfg_table_props
  import fw_pkg::*;
#(
  parameter int TABLE_DEPTH = 512,
  parameter int ADDR_W      = $clog2(TABLE_DEPTH),
  parameter int NUM_BANKS   = 2
) (
  input logic                                   i_clk,
  input logic                                   i_rst_n,
  input logic                                   i_swap,
  input logic                                   o_busy,
  input logic                                   i_tbl_rd,
  input logic [TABLE_IDX_W-1:0]                 i_tbl_addr,
  input logic [ APB_DATA_W-1:0]                 o_tbl_rdata,
  input logic                                   i_apb_req,
  input logic                                   i_apb_write,
  input logic [TABLE_IDX_W-1:0]                 i_apb_addr,
  input logic [ APB_DATA_W-1:0]                 i_apb_wdata,
  input logic [ APB_DATA_W-1:0]                 o_apb_rdata,
  input logic                                   active_r,
  input logic                                   clearing_r,
  input logic [     ADDR_W-1:0]                 clear_idx_r,
  input logic                                   mirror_run_r,
  input logic [     ADDR_W-1:0]                 mirror_idx_r,
  input logic                                   mirror_write_r,
  input logic [     ADDR_W-1:0]                 mirror_write_idx_r,
  input logic [  NUM_BANKS-1:0]                 bank_ce,
  input logic [  NUM_BANKS-1:0]                 bank_we,
  input logic [  NUM_BANKS-1:0][    ADDR_W-1:0] bank_addr,
  input logic [  NUM_BANKS-1:0][APB_DATA_W-1:0] bank_rdata,
  input logic                                   sched_rd_r,
  input logic                                   sched_bank_r,
  input logic                                   sched_zero_r,
  input logic [TABLE_DEPTH-1:0][APB_DATA_W-1:0] bank0_mem,
  input logic [TABLE_DEPTH-1:0][APB_DATA_W-1:0] bank1_mem
);

  localparam int CYCLE_W = $clog2(2 * TABLE_DEPTH + 4);

  // ==========================================================================
  // Reset and environment
  // ==========================================================================

  // One table address is followed, chosen by the solver or at random
  logic [ADDR_W-1:0] watch;

`ifdef FORMAL
  // A register that only holds its own value starts anywhere and stays there
  logic [ADDR_W-1:0] watch_r;
  logic              init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r  <= 1'b0;
    watch_r <= watch_r;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  assign watch = watch_r;

  // fw_cfg requests the table and swaps only while it is idle, and refuses
  // table writes while a commit is busy, which covers the swap cycle
  always_comb begin
    if (i_rst_n) begin
      assume (!i_apb_req || (!o_busy && (32'(i_apb_addr) < TABLE_DEPTH)));
      assume (!i_swap || !o_busy);
      assume (!(i_swap && i_apb_req && i_apb_write));
    end
  end
`else
  logic [ADDR_W-1:0] watch_r;

  initial begin
    watch_r = ADDR_W'($urandom_range(TABLE_DEPTH - 1));
  end

  assign watch = watch_r;
`endif

  // ==========================================================================
  // Reference banks at the followed address
  // ==========================================================================

  // Both words follow the datasheet view, in which a swap copies the new
  // active word into the new shadow word at once.
  logic                                 ref_active_r;
  logic [NUM_BANKS-1:0][APB_DATA_W-1:0] ref_word_r;
  logic                                 apb_hit;
  logic                                 sched_hit;

  assign apb_hit   = i_apb_req && (i_apb_addr == TABLE_IDX_W'(watch));
  assign sched_hit = i_tbl_rd && (i_tbl_addr == TABLE_IDX_W'(watch));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_active_r <= 1'b0;
      ref_word_r   <= '0;
    end else if (i_swap) begin
      ref_active_r             <= !ref_active_r;
      ref_word_r[ref_active_r] <= ref_word_r[!ref_active_r];
    end else if (apb_hit && i_apb_write) begin
      ref_word_r[!ref_active_r] <= i_apb_wdata;
    end
  end

  // ==========================================================================
  // Expected read data
  // ==========================================================================

  logic                  sched_hit_1_r;
  logic                  sched_hit_2_r;
  logic [APB_DATA_W-1:0] sched_expect_1_r;
  logic [APB_DATA_W-1:0] sched_expect_2_r;
  logic                  apb_read_r;
  logic [APB_DATA_W-1:0] apb_expect_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sched_hit_1_r <= 1'b0;
      sched_hit_2_r <= 1'b0;
      apb_read_r    <= 1'b0;
    end else begin
      sched_hit_1_r <= sched_hit;
      sched_hit_2_r <= sched_hit_1_r;
      apb_read_r    <= apb_hit && !i_apb_write;
    end
  end

  always_ff @(posedge i_clk) begin
    sched_expect_1_r <= ref_word_r[ref_active_r];
    sched_expect_2_r <= sched_expect_1_r;
    apb_expect_r     <= ref_word_r[!ref_active_r];
  end

  // ==========================================================================
  // Progress counters
  // ==========================================================================

  logic [CYCLE_W-1:0] since_reset_r;
  logic [CYCLE_W-1:0] mirror_free_r;
  logic               mirror_busy;

  assign mirror_busy = o_busy && !clearing_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset_r <= '0;
    end else if (since_reset_r != '1) begin
      since_reset_r <= since_reset_r + 1'b1;
    end
  end

  // Mirror cycles in which the scheduler left the active bank free
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_swap) begin
      mirror_free_r <= '0;
    end else if (mirror_busy && !i_tbl_rd && (mirror_free_r != '1)) begin
      mirror_free_r <= mirror_free_r + 1'b1;
    end
  end

  // ==========================================================================
  // Stored words
  // ==========================================================================

  logic [APB_DATA_W-1:0] active_word;
  logic [APB_DATA_W-1:0] shadow_word;
  logic                  shadow_valid;

  assign active_word = active_r ? bank1_mem[watch] : bank0_mem[watch];
  assign shadow_word = active_r ? bank0_mem[watch] : bank1_mem[watch];

  // The shadow word is settled unless the mirror has yet to write it
  assign shadow_valid = !clearing_r
                     && !(mirror_run_r && (watch >= mirror_idx_r))
                     && !(mirror_write_r && (watch == mirror_write_idx_r));

  // ==========================================================================
  // Properties
  // ==========================================================================

  // verilog_format: off
`ifdef FORMAL
  // Ownership
  f_active_read_only : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clearing_r || !(bank_ce[active_r] && bank_we[active_r]));

  f_apb_shadow : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_apb_req || (bank_ce[!active_r] && (bank_we[!active_r] == i_apb_write)
                   && (bank_addr[!active_r] == i_apb_addr[ADDR_W-1:0])));

  f_sched_active : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_tbl_rd || clearing_r || (bank_ce[active_r] && !bank_we[active_r]
                                && (bank_addr[active_r] == i_tbl_addr[ADDR_W-1:0])));

  // Read data
  f_sched_data : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !sched_hit_2_r || (o_tbl_rdata == sched_expect_2_r));

  f_apb_data : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !apb_read_r || (o_apb_rdata == apb_expect_r));

  // Progress
  f_clear_length : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clearing_r == (since_reset_r < CYCLE_W'(TABLE_DEPTH)));

  f_mirror_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !mirror_busy || i_tbl_rd || (mirror_free_r < CYCLE_W'(TABLE_DEPTH + 1)));

  // Helper invariants for the induction
  f_bank_pointer : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r == ref_active_r);

  f_active_word : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clearing_r || (active_word == ref_word_r[active_r]));

  f_shadow_word : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !shadow_valid || (shadow_word == ref_word_r[!active_r]));

  f_mirror_copy : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(mirror_run_r || mirror_write_r) || (ref_word_r[0] == ref_word_r[1]));

  f_mirror_in_flight : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(mirror_write_r && (watch == mirror_write_idx_r))
    || (bank_rdata[active_r] == ref_word_r[active_r]));

  f_mirror_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(mirror_run_r && mirror_write_r) || (mirror_write_idx_r + 1'b1 == mirror_idx_r));

  f_mirror_progress : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !mirror_run_r || (mirror_free_r == CYCLE_W'(mirror_idx_r)));

  f_clear_state : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !clearing_r || (!mirror_run_r && !mirror_write_r && !active_r
                    && (ref_word_r == '0) && (CYCLE_W'(clear_idx_r) == since_reset_r)));

  f_clear_done : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !clearing_r || (watch >= clear_idx_r) || ((bank0_mem[watch] == '0)
                                               && (bank1_mem[watch] == '0)));

  f_sched_pipe : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !sched_hit_1_r || !sched_rd_r || sched_zero_r
    || (bank_rdata[sched_bank_r] == sched_expect_1_r));

  f_sched_zero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !sched_hit_1_r || (sched_rd_r && (!sched_zero_r || (sched_expect_1_r == '0))));
`else
  // The stored-word invariants need the flop banks and run in the proof only
  a_env_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb_req || i_swap |-> !o_busy && !(i_swap && i_apb_req && i_apb_write))
  else $error("fw_cfg_table_props: table access or swap while busy, or write at the swap");

  a_active_read_only : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !clearing_r |-> !(bank_ce[active_r] && bank_we[active_r]))
  else $error("fw_cfg_table_props: write reached the active bank");

  a_apb_shadow : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb_req |-> bank_ce[!active_r] && (bank_we[!active_r] == i_apb_write)
                  && (bank_addr[!active_r] == i_apb_addr[ADDR_W-1:0]))
  else $error("fw_cfg_table_props: APB access missed the shadow bank");

  a_sched_active : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tbl_rd && !clearing_r |-> bank_ce[active_r] && !bank_we[active_r]
                                && (bank_addr[active_r] == i_tbl_addr[ADDR_W-1:0]))
  else $error("fw_cfg_table_props: scheduler read missed the active bank");

  a_sched_data : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sched_hit |-> ##2 o_tbl_rdata == sched_expect_2_r)
  else $error("fw_cfg_table_props: scheduler read %h, expected %h", o_tbl_rdata,
              sched_expect_2_r);

  a_apb_data : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    apb_hit && !i_apb_write |=> o_apb_rdata == apb_expect_r)
  else $error("fw_cfg_table_props: APB read %h, expected %h", o_apb_rdata, apb_expect_r);

  a_clear_length : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clearing_r == (since_reset_r < CYCLE_W'(TABLE_DEPTH)))
  else $error("fw_cfg_table_props: clear did not take %0d cycles", TABLE_DEPTH);

  a_mirror_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mirror_busy && !i_tbl_rd |-> mirror_free_r < CYCLE_W'(TABLE_DEPTH + 1))
  else $error("fw_cfg_table_props: mirror longer than %0d free cycles", TABLE_DEPTH + 1);

  a_bank_pointer : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r == ref_active_r)
  else $error("fw_cfg_table_props: bank pointer differs from the swap count");

  a_mirror_copy : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mirror_run_r || mirror_write_r |-> ref_word_r[0] == ref_word_r[1])
  else $error("fw_cfg_table_props: shadow written during the mirror");

  a_mirror_in_flight : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mirror_write_r && (watch == mirror_write_idx_r) |-> bank_rdata[active_r] == ref_word_r[active_r])
  else $error("fw_cfg_table_props: mirror copies a wrong word");

  a_mirror_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mirror_run_r && mirror_write_r |-> mirror_write_idx_r + 1'b1 == mirror_idx_r)
  else $error("fw_cfg_table_props: mirror write out of step");

  a_mirror_progress : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mirror_run_r |-> mirror_free_r == CYCLE_W'(mirror_idx_r))
  else $error("fw_cfg_table_props: mirror index out of step");

  a_clear_state : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clearing_r |-> !mirror_run_r && !mirror_write_r && !active_r
                   && (ref_word_r == '0) && (CYCLE_W'(clear_idx_r) == since_reset_r))
  else $error("fw_cfg_table_props: clear overlapped another engine");

  a_sched_pipe : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sched_hit_1_r && sched_rd_r && !sched_zero_r |-> bank_rdata[sched_bank_r] == sched_expect_1_r)
  else $error("fw_cfg_table_props: scheduler RAM data wrong");

  a_sched_zero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sched_hit_1_r |-> sched_rd_r && (!sched_zero_r || (sched_expect_1_r == '0)))
  else $error("fw_cfg_table_props: scheduler read answered zero for a cleared word");
`endif
  // verilog_format: on

endmodule

// The large build keeps the banks in macros, so only the proof, which runs
// a flop build, sees the stored words.
`ifdef FORMAL
bind fw_cfg_table fw_cfg_table_props #(
  .TABLE_DEPTH(TABLE_DEPTH),
  .ADDR_W     (ADDR_W),
  .NUM_BANKS  (NUM_BANKS)
) u_table_props (
  .i_clk             (i_clk),
  .i_rst_n           (i_rst_n),
  .i_swap            (i_swap),
  .o_busy            (o_busy),
  .i_tbl_rd          (i_tbl_rd),
  .i_tbl_addr        (i_tbl_addr),
  .o_tbl_rdata       (o_tbl_rdata),
  .i_apb_req         (i_apb_req),
  .i_apb_write       (i_apb_write),
  .i_apb_addr        (i_apb_addr),
  .i_apb_wdata       (i_apb_wdata),
  .o_apb_rdata       (o_apb_rdata),
  .active_r          (active_r),
  .clearing_r        (clearing_r),
  .clear_idx_r       (clear_idx_r),
  .mirror_run_r      (mirror_run_r),
  .mirror_idx_r      (mirror_idx_r),
  .mirror_write_r    (mirror_write_r),
  .mirror_write_idx_r(mirror_write_idx_r),
  .bank_ce           (bank_ce),
  .bank_we           (bank_we),
  .bank_addr         (bank_addr),
  .bank_rdata        (bank_rdata),
  .sched_rd_r        (sched_rd_r),
  .sched_bank_r      (sched_bank_r),
  .sched_zero_r      (sched_zero_r),
  .bank0_mem         (g_bank[0].u_ram.g_flops.mem_r),
  .bank1_mem         (g_bank[1].u_ram.g_flops.mem_r)
);
`else
bind fw_cfg_table fw_cfg_table_props #(
  .TABLE_DEPTH(TABLE_DEPTH),
  .ADDR_W     (ADDR_W),
  .NUM_BANKS  (NUM_BANKS)
) u_table_props (
  .i_clk             (i_clk),
  .i_rst_n           (i_rst_n),
  .i_swap            (i_swap),
  .o_busy            (o_busy),
  .i_tbl_rd          (i_tbl_rd),
  .i_tbl_addr        (i_tbl_addr),
  .o_tbl_rdata       (o_tbl_rdata),
  .i_apb_req         (i_apb_req),
  .i_apb_write       (i_apb_write),
  .i_apb_addr        (i_apb_addr),
  .i_apb_wdata       (i_apb_wdata),
  .o_apb_rdata       (o_apb_rdata),
  .active_r          (active_r),
  .clearing_r        (clearing_r),
  .clear_idx_r       (clear_idx_r),
  .mirror_run_r      (mirror_run_r),
  .mirror_idx_r      (mirror_idx_r),
  .mirror_write_r    (mirror_write_r),
  .mirror_write_idx_r(mirror_write_idx_r),
  .bank_ce           (bank_ce),
  .bank_we           (bank_we),
  .bank_addr         (bank_addr),
  .bank_rdata        (bank_rdata),
  .sched_rd_r        (sched_rd_r),
  .sched_bank_r      (sched_bank_r),
  .sched_zero_r      (sched_zero_r),
  .bank0_mem         ('0),
  .bank1_mem         ('0)
);
`endif
