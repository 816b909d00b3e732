// ============================================================================
// fw_cfg_table.sv : chirp table banks, clear and mirror engines
// ============================================================================

module fw_cfg_table
  import fw_pkg::*;
#(
  parameter int TABLE_DEPTH = 512
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_swap,
  output logic                   o_busy,
  input  logic                   i_tbl_rd,
  input  logic [TABLE_IDX_W-1:0] i_tbl_addr,
  output logic [ APB_DATA_W-1:0] o_tbl_rdata,
  input  logic                   i_apb_req,
  input  logic                   i_apb_write,
  input  logic [TABLE_IDX_W-1:0] i_apb_addr,
  input  logic [ APB_DATA_W-1:0] i_apb_wdata,
  output logic [ APB_DATA_W-1:0] o_apb_rdata
);

  localparam int ADDR_W = $clog2(TABLE_DEPTH);
  localparam int NUM_BANKS = 2;
  localparam logic [ADDR_W-1:0] LAST_ENTRY = ADDR_W'(TABLE_DEPTH - 1);

  // ==========================================================================
  // Bank pointer
  // ==========================================================================

  logic active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (i_swap) begin
      active_r <= !active_r;
    end
  end

  // ==========================================================================
  // Clear engine
  // ==========================================================================

  logic              clearing_r;
  logic [ADDR_W-1:0] clear_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r  <= 1'b1;
      clear_idx_r <= '0;
    end else if (clearing_r) begin
      clearing_r  <= (clear_idx_r != LAST_ENTRY);
      clear_idx_r <= clear_idx_r + 1'b1;
    end
  end

  // ==========================================================================
  // Mirror engine
  // ==========================================================================

  logic              mirror_run_r;
  logic [ADDR_W-1:0] mirror_idx_r;
  logic              mirror_read;
  logic              mirror_write_r;
  logic [ADDR_W-1:0] mirror_write_idx_r;

  // The scheduler owns the active bank whenever it reads
  assign mirror_read = mirror_run_r && !i_tbl_rd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mirror_run_r       <= 1'b0;
      mirror_idx_r       <= '0;
      mirror_write_r     <= 1'b0;
      mirror_write_idx_r <= '0;
    end else begin
      if (i_swap) begin
        mirror_run_r <= 1'b1;
        mirror_idx_r <= '0;
      end else if (mirror_read) begin
        mirror_run_r <= (mirror_idx_r != LAST_ENTRY);
        mirror_idx_r <= mirror_idx_r + 1'b1;
      end
      mirror_write_r     <= mirror_read;
      mirror_write_idx_r <= mirror_idx_r;
    end
  end

  assign o_busy = clearing_r || mirror_run_r || mirror_write_r;

  // ==========================================================================
  // Bank ports
  // ==========================================================================

  logic [ NUM_BANKS-1:0]                 bank_ce;
  logic [ NUM_BANKS-1:0]                 bank_we;
  logic [ NUM_BANKS-1:0][    ADDR_W-1:0] bank_addr;
  logic [ NUM_BANKS-1:0][APB_DATA_W-1:0] bank_wdata;
  logic [ NUM_BANKS-1:0][APB_DATA_W-1:0] bank_rdata;
  logic [APB_DATA_W-1:0]                 active_rdata;

  assign active_rdata = bank_rdata[active_r];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank

    always_comb begin
      bank_ce[b]    = 1'b0;
      bank_we[b]    = 1'b0;
      bank_addr[b]  = '0;
      bank_wdata[b] = '0;
      if (clearing_r) begin
        bank_ce[b]   = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = clear_idx_r;
      end else if (active_r == 1'(b)) begin
        bank_ce[b]   = i_tbl_rd || mirror_read;
        bank_addr[b] = i_tbl_rd ? i_tbl_addr[ADDR_W-1:0] : mirror_idx_r;
      end else if (i_apb_req) begin
        bank_ce[b]    = 1'b1;
        bank_we[b]    = i_apb_write;
        bank_addr[b]  = i_apb_addr[ADDR_W-1:0];
        bank_wdata[b] = i_apb_wdata;
      end else if (mirror_write_r) begin
        bank_ce[b]    = 1'b1;
        bank_we[b]    = 1'b1;
        bank_addr[b]  = mirror_write_idx_r;
        bank_wdata[b] = active_rdata;
      end
    end

    fw_ram_sp #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH(APB_DATA_W)
    ) u_ram (
      .i_clk  (i_clk),
      .i_ce   (bank_ce[b]),
      .i_we   (bank_we[b]),
      .i_addr (bank_addr[b]),
      .i_wdata(bank_wdata[b]),
      .o_rdata(bank_rdata[b])
    );

  end

  // ==========================================================================
  // Scheduler read data
  // ==========================================================================

  logic                  sched_out_of_range;
  logic                  sched_rd_r;
  logic                  sched_bank_r;
  logic                  sched_zero_r;
  logic [APB_DATA_W-1:0] tbl_rdata_r;

  if (ADDR_W < TABLE_IDX_W) begin : g_range
    assign sched_out_of_range = (i_tbl_addr[TABLE_IDX_W-1:ADDR_W] != '0);
  end else begin : g_full
    assign sched_out_of_range = 1'b0;
  end

  // Reads during the clear answer zero without touching the RAM, which the
  // clear engine holds, so a frame started right after reset sees a clean table.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sched_rd_r   <= 1'b0;
      sched_bank_r <= 1'b0;
      sched_zero_r <= 1'b0;
      tbl_rdata_r  <= '0;
    end else begin
      sched_rd_r <= i_tbl_rd;
      if (i_tbl_rd) begin
        sched_bank_r <= active_r;
        sched_zero_r <= clearing_r || sched_out_of_range;
      end
      if (sched_rd_r) begin
        tbl_rdata_r <= sched_zero_r ? '0 : bank_rdata[sched_bank_r];
      end
    end
  end

  assign o_tbl_rdata = tbl_rdata_r;

  // ==========================================================================
  // APB read data
  // ==========================================================================

  logic apb_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_bank_r <= 1'b1;
    end else if (i_apb_req) begin
      apb_bank_r <= !active_r;
    end
  end

  assign o_apb_rdata = bank_rdata[apb_bank_r];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Clock and reset of the checks
  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  initial begin
    if ((TABLE_DEPTH < 2) || (TABLE_DEPTH != (1 << ADDR_W)) || (TABLE_DEPTH > MAX_TABLE)) begin
      $error("fw_cfg_table: TABLE_DEPTH %0d must be a power of two up to %0d", TABLE_DEPTH,
             MAX_TABLE);
    end
  end

  int unsigned busy_cycles;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_busy) begin
      busy_cycles <= 0;
    end else begin
      busy_cycles <= busy_cycles + 1;
    end
  end

  a_active_read_only :
  assert property (!clearing_r |-> !(bank_ce[active_r] && bank_we[active_r]))
  else $error("fw_cfg_table: write reached the active bank");

  a_apb_when_idle :
  assert property (i_apb_req |-> !o_busy && (int'(i_apb_addr) < TABLE_DEPTH))
  else $error("fw_cfg_table: APB access while busy or out of range");

  a_swap_when_idle :
  assert property (i_swap |-> !o_busy)
  else $error("fw_cfg_table: swap while the table is busy");

  a_pointer_on_swap :
  assert property ($past(i_rst_n) && (active_r != $past(active_r)) |-> $past(i_swap))
  else $error("fw_cfg_table: bank pointer moved without a swap");

  a_clear_length :
  assert property ($past(i_rst_n) && $fell(clearing_r) |-> (busy_cycles == TABLE_DEPTH))
  else $error("fw_cfg_table: clear did not take TABLE_DEPTH cycles");

  a_busy_bound :
  assert property (busy_cycles <= 2 * TABLE_DEPTH + 2)
  else $error("fw_cfg_table: mirror starved by the scheduler");
`endif

endmodule
