// ============================================================================
// fw_tb_apb.sv : APB4 master for the calibration benches
// ============================================================================

module fw_tb_apb #(
    parameter int TIMEOUT = 64
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        o_psel,
    output logic        o_penable,
    output logic        o_pwrite,
    output logic [12:0] o_paddr,
    output logic [31:0] o_pwdata,
    output logic [ 3:0] o_pstrb,
    output logic [ 2:0] o_pprot,
    input  logic [31:0] i_prdata,
    input  logic        i_pready,
    input  logic        i_pslverr
);

  int transfers;
  int errors;
  int timeouts;

  initial begin
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
    o_pprot   = '0;
    transfers = 0;
    errors    = 0;
    timeouts  = 0;
  end

  // ==========================================================================
  // One transfer
  // ==========================================================================

  // Setup and access phases start 1 unit after the edge, like every other
  // bench driver, and the transfer ends after the ready edge
  task automatic access (input bit write, input int unsigned addr, input int unsigned wdata,
                         output int unsigned rdata, output bit err);
    int waited;
    rdata = 0;
    err   = 1'b1;
    @(posedge i_clk);
    #1;
    if (!i_rst_n) return;
    o_psel    = 1'b1;
    o_penable = 1'b0;
    o_pwrite  = write;
    o_paddr   = 13'(addr);
    o_pwdata  = write ? wdata : 32'h0;
    o_pstrb   = write ? 4'hF : 4'h0;
    @(posedge i_clk);
    #1;
    o_penable = 1'b1;
    waited    = 0;
    while (!i_pready && waited < TIMEOUT) begin
      @(posedge i_clk);
      #1;
      waited++;
    end
    if (i_pready) begin
      rdata = i_prdata;
      err   = i_pslverr;
      transfers++;
      if (err) errors++;
    end else begin
      timeouts++;
    end
    @(posedge i_clk);
    #1;
    o_psel    = 1'b0;
    o_penable = 1'b0;
  endtask

endmodule
