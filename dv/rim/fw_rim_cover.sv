// ============================================================================
// fw_rim_cover.sv : interference block test plan cover points
// ============================================================================

// The settings in effect are rebuilt from the APB transfers and the input
// stream by the rule of the settings section, so every point is taken at the
// top-level ports alone
module fw_rim_cover #(
    parameter int NUM_RX = 4
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_psel,
    input logic                 i_penable,
    input logic                 i_pwrite,
    input logic [         11:0] i_paddr,
    input logic [         31:0] i_pwdata,
    input logic [          3:0] i_pstrb,
    input logic                 i_pready,
    input logic                 i_pslverr,
    input logic                 i_irq,
    input logic                 i_smp_valid,
    input logic                 i_smp_first,
    input logic                 i_smp_last,
    input logic                 i_out_valid,
    input logic                 i_out_first,
    input logic                 i_out_last,
    input logic [   NUM_RX-1:0] i_out_mask,
    input logic                 i_rpt_valid,
    input logic [         15:0] i_rpt_masked,
    input logic [         15:0] i_rpt_bursts,
    input logic                 i_rpt_heavy,
    input logic                 i_rpt_tag_error
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int DELAY       = 112;
  localparam int OUT_LAT     = 14;
  localparam int APPLY_GAP   = 128;
  localparam int COUNT_W     = 20;
  localparam int IDLE_W      = 9;
  localparam int CHIRPS      = 128;
  localparam int CHIRP_IDX_W = $clog2(CHIRPS);

  localparam logic [11:0] REG_MODE       = 12'h008;
  localparam logic [11:0] REG_CH_EN      = 12'h00C;
  localparam logic [11:0] REG_DETECT     = 12'h010;
  localparam logic [11:0] REG_MASK       = 12'h028;
  localparam logic [11:0] REG_HEAVY      = 12'h02C;
  localparam logic [11:0] REG_APPLY      = 12'h030;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h038;
  localparam logic [11:0] REG_COUNT_LO   = 12'h040;
  localparam logic [11:0] REG_TAG_COUNT  = 12'h054;

  localparam logic [1:0] MODE_BYPASS   = 2'd0;
  localparam logic [1:0] MODE_DETECT   = 2'd1;
  localparam logic [1:0] MODE_SUPPRESS = 2'd2;

  typedef struct packed {
    logic [1:0]        mode;
    logic [NUM_RX-1:0] en;
    logic              joint;
    logic [2:0]        votes;
    logic [5:0]        pre;
    logic [7:0]        post;
    logic [5:0]        taper;
    logic [5:0]        gap;
  } cover_cfg_t;

  // Reset values of the fields above, one set per build
  localparam cover_cfg_t RESET_CFG = NUM_RX == 2
      ? '{mode: MODE_BYPASS, en: '1, joint: 1'b1, votes: 3'd1, pre: 6'd7, post: 8'd7,
          taper: 6'd8, gap: 6'd40}
      : '{mode: MODE_BYPASS, en: '1, joint: 1'b1, votes: 3'd2, pre: 6'd3, post: 8'd3,
          taper: 6'd8, gap: 6'd20};

  // ==========================================================================
  // Transfers
  // ==========================================================================

  logic xfer_done;
  logic xfer_ok;
  logic xfer_refused;
  logic settings_addr;

  assign xfer_done     = i_psel && i_penable && i_pready;
  assign xfer_ok       = xfer_done && !i_pslverr;
  assign xfer_refused  = xfer_done && i_pslverr;
  assign settings_addr = (i_paddr >= REG_MODE) && (i_paddr <= REG_HEAVY) && (i_paddr[1:0] == 2'b00);

  // ==========================================================================
  // Settings in effect
  // ==========================================================================

  cover_cfg_t               shadow_r;
  cover_cfg_t               committed_r;
  cover_cfg_t               active_r;
  logic                     due_r;
  logic                     changed_r;
  logic [COUNT_W-1:0]       accepted_r;
  logic [COUNT_W-1:0]       change_at_r;
  logic                     open_r;
  logic                     start;
  logic                     accepted;
  logic                     stray;
  logic                     take;
  logic                     gap_met;
  logic                     apply_write;

  assign start       = i_smp_valid && i_smp_first;
  assign accepted    = i_smp_valid && (i_smp_first || open_r);
  assign stray       = i_smp_valid && !i_smp_first && !open_r;
  assign gap_met     = !changed_r || (accepted_r >= change_at_r + COUNT_W'(APPLY_GAP));
  assign take        = start && due_r && gap_met;
  assign apply_write = xfer_ok && i_pwrite && (i_paddr == REG_APPLY) && i_pwdata[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r    <= RESET_CFG;
      committed_r <= RESET_CFG;
      active_r    <= RESET_CFG;
      due_r       <= 1'b0;
      changed_r   <= 1'b0;
      accepted_r  <= '0;
      change_at_r <= '0;
      open_r      <= 1'b0;
    end else begin
      if (xfer_ok && i_pwrite) begin
        case (i_paddr)
          REG_MODE:   shadow_r.mode <= i_pwdata[1:0];
          REG_CH_EN:  shadow_r.en <= i_pwdata[NUM_RX-1:0];
          REG_DETECT: begin
            shadow_r.joint <= i_pwdata[0];
            shadow_r.votes <= i_pwdata[6:4];
          end
          REG_MASK: begin
            shadow_r.pre   <= i_pwdata[5:0];
            shadow_r.post  <= i_pwdata[15:8];
            shadow_r.taper <= i_pwdata[21:16];
            shadow_r.gap   <= i_pwdata[29:24];
          end
          default: ;
        endcase
      end
      if (apply_write && !due_r) begin
        committed_r <= shadow_r;
        due_r       <= 1'b1;
      end
      if (take) begin
        active_r    <= committed_r;
        due_r       <= 1'b0;
        changed_r   <= 1'b1;
        change_at_r <= accepted_r;
      end
      if (accepted && (accepted_r != '1)) accepted_r <= accepted_r + 1'b1;
      if (i_smp_valid && (i_smp_first || open_r)) open_r <= !i_smp_last;
    end
  end

  // Settings of the chirp that a start opens
  cover_cfg_t start_cfg;
  assign start_cfg = take ? committed_r : active_r;

  // ==========================================================================
  // Chirps in flight
  // ==========================================================================

  // The output side learns the settings of each chirp from this queue
  cover_cfg_t               chirp_cfg   [CHIRPS];
  logic [CHIRP_IDX_W-1:0]   wr_idx_r;
  logic [CHIRP_IDX_W-1:0]   rd_idx_r;
  cover_cfg_t               out_cfg_r;
  logic [COUNT_W-1:0]       length_r;
  logic [COUNT_W-1:0]       closed_length_r;
  logic                     after_long_r;
  logic [IDLE_W-1:0]        idle_r;
  logic [IDLE_W-1:0]        since_close_r;
  logic                     last_prev_r;
  logic                     out_prev_r;
  logic                     rst_prev_r;
  logic                     out_last_masked_r;
  cover_cfg_t               open_cfg_r;
  logic [2:0]               tag_error_r;
  logic                     tag_error;
  logic [COUNT_W-1:0]       length_now;
  logic                     after_long;
  cover_cfg_t               out_cfg;

  assign tag_error = stray || (start && open_r);
  assign out_cfg   = i_out_first ? chirp_cfg[rd_idx_r] : out_cfg_r;

  // A chirp that starts right after one of more than DELAY vectors
  assign length_now = start ? COUNT_W'(1) : length_r + 1'b1;
  assign after_long = start ? ((open_r && (length_r > COUNT_W'(DELAY)))
                               || (last_prev_r && (closed_length_r > COUNT_W'(DELAY))))
                            : after_long_r;

  always_ff @(posedge i_clk) begin
    if (start) chirp_cfg[wr_idx_r] <= start_cfg;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_idx_r      <= '0;
      rd_idx_r      <= '0;
      out_cfg_r     <= '0;
      length_r        <= '0;
      closed_length_r <= '0;
      after_long_r    <= 1'b0;
      idle_r        <= '0;
      since_close_r <= '1;
      last_prev_r   <= 1'b0;
      out_prev_r    <= 1'b0;
      out_last_masked_r <= 1'b0;
      open_cfg_r    <= RESET_CFG;
      tag_error_r   <= '0;
    end else begin
      if (start) wr_idx_r <= wr_idx_r + 1'b1;
      if (i_out_valid && i_out_first) begin
        rd_idx_r  <= rd_idx_r + 1'b1;
        out_cfg_r <= chirp_cfg[rd_idx_r];
      end
      if (accepted && (length_now != '0)) length_r <= length_now;
      if (start && open_r) closed_length_r <= length_r;
      else if (accepted && i_smp_last) closed_length_r <= length_now;
      if (start) after_long_r <= after_long;
      if (i_smp_valid) idle_r <= '0;
      else if (idle_r != '1) idle_r <= idle_r + 1'b1;
      if ((accepted && i_smp_last) || (start && open_r)) since_close_r <= '0;
      else if (since_close_r != '1) since_close_r <= since_close_r + 1'b1;
      last_prev_r <= accepted && i_smp_last;
      out_prev_r  <= i_out_valid;
      if (i_out_valid) out_last_masked_r <= i_out_last && (i_out_mask != '0);
      if (start) open_cfg_r <= start_cfg;
      tag_error_r <= {tag_error_r[1:0], tag_error};
    end
  end

  always_ff @(posedge i_clk) rst_prev_r <= i_rst_n;

  // ==========================================================================
  // Cover points
  // ==========================================================================

  logic       edge_window;
  logic       count_clear;
  logic       tag_clear;
  logic       irq_clear;
  cover_cfg_t close_cfg;
  logic       start_gated;
  logic       start_bridges;
  logic       out_bridges;
  logic       change_gap;

  // A bridge changes the mask only when GAP exceeds PRE + POST + 1
  function automatic logic bridges(input cover_cfg_t cfg);
    return (cfg.mode != MODE_BYPASS) && (32'(cfg.gap) > 32'(cfg.pre) + 32'(cfg.post) + 1);
  endfunction

  assign close_cfg     = start ? start_cfg : open_cfg_r;
  assign start_gated   = start && (start_cfg.mode != MODE_BYPASS) && (start_cfg.en != '0);
  assign start_bridges = start && bridges(start_cfg);
  assign out_bridges   = i_out_valid && bridges(out_cfg);
  assign change_gap    = take && (committed_r.gap != active_r.gap);

  assign edge_window = (out_cfg.mode == MODE_SUPPRESS) && (out_cfg.pre == 6'd63)
                       && (out_cfg.taper == 6'd32);
  assign count_clear = xfer_ok && i_pwrite && (i_paddr >= REG_COUNT_LO) && (i_paddr <= REG_TAG_COUNT)
                       && (i_paddr[1:0] == 2'b00);
  assign tag_clear   = xfer_ok && i_pwrite && (i_paddr == REG_TAG_COUNT);
  assign irq_clear   = xfer_ok && i_pwrite && (i_paddr == REG_IRQ_STATUS);

  // verilog_format: off
  // Modes and settings
  cp_chirp_bypass:         cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start && (start_cfg.mode == MODE_BYPASS));
  cp_chirp_detect:         cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start && (start_cfg.mode == MODE_DETECT));
  cp_chirp_suppress:       cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start && (start_cfg.mode == MODE_SUPPRESS));
  cp_detect_masked:        cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_valid && (out_cfg.mode == MODE_DETECT) && (i_out_mask != '0));
  cp_suppress_masked:      cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_valid && (out_cfg.mode == MODE_SUPPRESS) && (i_out_mask != '0));
  cp_all_channels_masked:  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_valid && (i_out_mask == '1));
  cp_votes_zero:           cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start && (start_cfg.mode != MODE_BYPASS) && start_cfg.joint && (start_cfg.votes == '0));
  cp_votes_over_enabled:   cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start && (start_cfg.mode != MODE_BYPASS) && start_cfg.joint
      && (32'(start_cfg.votes) > $countones(start_cfg.en)));
  cp_no_channel_enabled:   cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start && (start_cfg.mode != MODE_BYPASS) && (start_cfg.en == '0));

  // Short chirps, edge bursts and drain
  cp_burst_at_first:       cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_valid && i_out_first && edge_window && (i_out_mask != '0));
  cp_burst_at_last:        cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_valid && i_out_last && edge_window && (i_out_mask != '0));
  cp_short_after_long:     cover property (@(posedge i_clk) disable iff (!i_rst_n)
      accepted && i_smp_last && (length_now <= COUNT_W'(40)) && after_long);
  cp_chirp_of_one:         cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start && i_smp_last);
  cp_chirps_b2b:           cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start && last_prev_r);
  cp_drain_after_close:    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_valid && !open_r && (idle_r > IDLE_W'(OUT_LAT + 2)));
  cp_drain_bound:          cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_valid && i_out_last && (since_close_r == IDLE_W'(DELAY + OUT_LAT - 1)));

  // Tags
  cp_tag_missing_last:     cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start && open_r);
  cp_tag_close_at_once:    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start && open_r && (idle_r == '0));
  cp_tag_close_late:       cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start && open_r && (idle_r >= IDLE_W'(150)));
  cp_tag_stray:            cover property (@(posedge i_clk) disable iff (!i_rst_n)
      stray);
  cp_tag_stray_last:       cover property (@(posedge i_clk) disable iff (!i_rst_n)
      stray && i_smp_last);
  cp_report_tag_error:     cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rpt_valid && i_rpt_tag_error);

  // Settings changes
  cp_apply_at_start:       cover property (@(posedge i_clk) disable iff (!i_rst_n)
      apply_write && start);
  cp_apply_gap_wait:       cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start && due_r && !gap_met);
  cp_apply_while_pending:  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      apply_write && due_r);
  cp_write_refused_pending: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      xfer_refused && i_pwrite && settings_addr && (i_pstrb == 4'hF) && due_r);

  // Reports, counters and interrupts
  cp_report_heavy:         cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rpt_valid && i_rpt_heavy);
  cp_report_saturated:     cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rpt_valid && (i_rpt_masked == '1) && (i_rpt_bursts == '1));
  cp_count_clear_report:   cover property (@(posedge i_clk) disable iff (!i_rst_n)
      count_clear && i_rpt_valid);
  cp_tag_clear_event:      cover property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_clear && tag_error_r[1]);
  cp_irq_clear_event:      cover property (@(posedge i_clk) disable iff (!i_rst_n)
      irq_clear && i_rpt_valid && (i_rpt_bursts != '0) && i_pwdata[0]);
  cp_irq_raised:           cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_irq);

  // GAP bridge and level hold-off
  cp_gap_zero:             cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start_gated && (start_cfg.gap == '0));
  cp_gap_max:              cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start_gated && (start_cfg.gap == 6'd63));
  cp_gap_within_window:    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start_gated && (start_cfg.gap != '0) && !bridges(start_cfg));
  cp_gap_bridging:         cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start_bridges && (start_cfg.en != '0));
  cp_gap_over_post:        cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start_gated && (8'(start_cfg.gap) > start_cfg.post));
  cp_gap_pre_post_max:     cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start_gated && (start_cfg.pre == 6'd63) && (start_cfg.post == 8'd255)
      && (start_cfg.gap == 6'd63));
  cp_gap_joint_votes_one:  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start_bridges && start_cfg.joint && (start_cfg.votes == 3'd1));
  cp_gap_joint_votes_all:  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start_bridges && start_cfg.joint && (32'(start_cfg.votes) == NUM_RX)
      && (start_cfg.en == '1));
  cp_gap_change:           cover property (@(posedge i_clk) disable iff (!i_rst_n)
      change_gap);
  cp_gap_change_b2b:       cover property (@(posedge i_clk) disable iff (!i_rst_n)
      change_gap && last_prev_r);
  cp_gap_short_chirp:      cover property (@(posedge i_clk) disable iff (!i_rst_n)
      accepted && i_smp_last && bridges(close_cfg) && (length_now < COUNT_W'(close_cfg.gap)));
  cp_gap_masked:           cover property (@(posedge i_clk) disable iff (!i_rst_n)
      out_bridges && (out_cfg.mode == MODE_SUPPRESS) && (i_out_mask != '0));
  cp_gap_masked_at_last:   cover property (@(posedge i_clk) disable iff (!i_rst_n)
      out_bridges && i_out_last && (i_out_mask != '0));
  cp_gap_masks_meet:       cover property (@(posedge i_clk) disable iff (!i_rst_n)
      out_bridges && i_out_first && (i_out_mask != '0) && out_last_masked_r);

  // Reset
  cp_reset_in_traffic:     cover property (@(posedge i_clk)
      !i_rst_n && rst_prev_r && open_r);
  cp_reset_in_drain:       cover property (@(posedge i_clk)
      !i_rst_n && rst_prev_r && !open_r && out_prev_r);
  cp_access_after_reset:   cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && !i_penable && !rst_prev_r);
  cp_vector_after_reset:   cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_smp_valid && !rst_prev_r);
  // verilog_format: on

endmodule

// ============================================================================
// Bind
// ============================================================================

bind fw_rim_top fw_rim_cover #(
    .NUM_RX(NUM_RX)
) u_rim_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_psel         (i_psel),
    .i_penable      (i_penable),
    .i_pwrite       (i_pwrite),
    .i_paddr        (i_paddr),
    .i_pwdata       (i_pwdata),
    .i_pstrb        (i_pstrb),
    .i_pready       (o_pready),
    .i_pslverr      (o_pslverr),
    .i_irq          (o_irq),
    .i_smp_valid    (i_smp_valid),
    .i_smp_first    (i_smp_first),
    .i_smp_last     (i_smp_last),
    .i_out_valid    (o_smp_valid),
    .i_out_first    (o_smp_first),
    .i_out_last     (o_smp_last),
    .i_out_mask     (o_smp_mask),
    .i_rpt_valid    (o_rpt_valid),
    .i_rpt_masked   (o_rpt_masked),
    .i_rpt_bursts   (o_rpt_bursts),
    .i_rpt_heavy    (o_rpt_heavy),
    .i_rpt_tag_error(o_rpt_tag_error)
);
