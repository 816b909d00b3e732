// ============================================================================
// fw_cfg_props.sv : commit, swap and shadow write properties
// ============================================================================

module fw_cfg_props
  import fw_pkg::*;
(
  input logic                        i_clk,
  input logic                        i_rst_n,
  input logic                        i_frame_busy,
  input logic                        o_pready,
  input logic                        o_pslverr,
  input cfg_t                        o_cfg,
  input profile_t [MAX_PROFILES-1:0] o_profiles,
  input cfg_t                        cfg_shadow,
  input profile_t [MAX_PROFILES-1:0] profile_shadow,
  input logic                        swap,
  input logic                        commit_busy_r,
  input logic                        swap_pending_r,
  input logic                        check_active,
  input logic                        table_busy,
  input logic                        table_req,
  input logic                        write_r,
  input logic                        shadowed_r,
  input logic                        commit_r,
  input logic                        table_region
);

  // ==========================================================================
  // Reset
  // ==========================================================================

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end
`endif

  // ==========================================================================
  // Previous cycle
  // ==========================================================================

  logic                        past_valid_r;
  logic                        swap_r;
  logic                        commit_busy_past_r;
  cfg_t                        active_past_r;
  profile_t [MAX_PROFILES-1:0] profiles_past_r;
  cfg_t                        shadow_past_r;
  profile_t [MAX_PROFILES-1:0] profile_shadow_past_r;
  logic                        active_stable;
  logic                        shadow_stable;
  logic                        refused_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      past_valid_r       <= 1'b0;
      swap_r             <= 1'b0;
      commit_busy_past_r <= 1'b0;
    end else begin
      past_valid_r       <= 1'b1;
      swap_r             <= swap;
      commit_busy_past_r <= commit_busy_r;
    end
  end

  always_ff @(posedge i_clk) begin
    active_past_r         <= o_cfg;
    profiles_past_r       <= o_profiles;
    shadow_past_r         <= cfg_shadow;
    profile_shadow_past_r <= profile_shadow;
  end

  assign active_stable = (o_cfg == active_past_r) && (o_profiles == profiles_past_r);
  assign shadow_stable = (cfg_shadow == shadow_past_r) && (profile_shadow == profile_shadow_past_r);
  assign refused_write = o_pready && write_r && commit_busy_r
                      && (shadowed_r || commit_r || table_region);

  // ==========================================================================
  // Properties
  // ==========================================================================

  // verilog_format: off
`ifdef FORMAL
  f_active_at_swap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !past_valid_r || swap_r || active_stable);

  f_swap_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !swap || (!i_frame_busy && !table_busy && commit_busy_r));

  f_shadow_frozen : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(past_valid_r && commit_busy_past_r) || shadow_stable);

  f_table_write_refused : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(table_req && write_r && (commit_busy_r || swap)));

  f_write_error : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !refused_write || o_pslverr);

  f_pending_busy : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !swap_pending_r || commit_busy_r);

  f_check_in_commit : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !check_active || (commit_busy_r && !swap_pending_r));
`else
  a_active_at_swap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_valid_r && !swap_r |-> active_stable)
  else $error("fw_cfg_props: active copy changed without a swap");

  a_swap_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    swap |-> !i_frame_busy && !table_busy && commit_busy_r)
  else $error("fw_cfg_props: swap while a frame is pending or running");

  a_shadow_frozen : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit_busy_r |=> shadow_stable)
  else $error("fw_cfg_props: shadow copy changed while COMMIT_BUSY");

  a_table_write_refused : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    table_req && write_r |-> !commit_busy_r && !swap)
  else $error("fw_cfg_props: table write reached the bank while COMMIT_BUSY");

  a_write_error : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    refused_write |-> o_pslverr)
  else $error("fw_cfg_props: write while COMMIT_BUSY ended without PSLVERR");

  a_pending_busy : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    swap_pending_r |-> commit_busy_r)
  else $error("fw_cfg_props: swap pending outside a commit");

  a_check_in_commit : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_active |-> commit_busy_r && !swap_pending_r)
  else $error("fw_cfg_props: commit check running outside a commit");
`endif
  // verilog_format: on

endmodule

bind fw_cfg fw_cfg_props u_cfg_props (
  .i_clk(i_clk),
  .i_rst_n(i_rst_n),
  .i_frame_busy(i_frame_busy),
  .o_pready(o_pready),
  .o_pslverr(o_pslverr),
  .o_cfg(o_cfg),
  .o_profiles(o_profiles),
  .cfg_shadow(cfg_shadow),
  .profile_shadow(profile_shadow),
  .swap(swap),
  .commit_busy_r(commit_busy_r),
  .swap_pending_r(swap_pending_r),
  .check_active  (u_check.walk_r || u_check.s1_valid_r || u_check.s2_valid_r
                  || u_check.s3_valid_r || u_check.finish_r || u_check.o_done),
  .table_busy(table_busy),
  .table_req(table_req),
  .write_r(write_r),
  .shadowed_r(shadowed_r),
  .commit_r(commit_r),
  .table_region(region_r == REGION_TABLE)
);
