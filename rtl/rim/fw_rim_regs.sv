// ============================================================================
// fw_rim_regs.sv : interference block APB registers and interrupts
// ============================================================================

module fw_rim_regs
  import fw_rim_pkg::*;
#(
  parameter int NUM_RX = RIM_MAX_RX
) (
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  // APB4 slave
  input  logic                      i_psel,
  input  logic                      i_penable,
  input  logic                      i_pwrite,
  input  logic [RIM_APB_ADDR_W-1:0] i_paddr,
  input  logic [RIM_APB_DATA_W-1:0] i_pwdata,
  input  logic [               3:0] i_pstrb,
  input  logic [               2:0] i_pprot,
  output logic [RIM_APB_DATA_W-1:0] o_prdata,
  output logic                      o_pready,
  output logic                      o_pslverr,
  output logic                      o_irq,

  // Settings
  output rim_settings_t o_shadow,
  output logic          o_pending,
  input  logic          i_take,

  // Events
  input rim_tag_events_t                 i_tag_events,
  input logic                            i_rpt_valid,
  input logic            [RIM_RPT_W-1:0] i_rpt_masked,
  input logic            [RIM_RPT_W-1:0] i_rpt_bursts,
  input logic                            i_rpt_heavy,
  input logic                            i_rpt_tag_error,

  // Block status
  input logic                                    i_open,
  input logic                                    i_busy,
  input rim_mode_e                               i_mode,
  input logic      [NUM_RX-1:0][RIM_LEVEL_W-1:0] i_level
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  localparam int SEL_W = 5;
  localparam int STATE_W = 2;

  typedef enum logic [SEL_W-1:0] {
    SEL_NONE        = SEL_W'(0),
    SEL_ID          = SEL_W'(1),
    SEL_BUILD       = SEL_W'(2),
    SEL_MODE        = SEL_W'(3),
    SEL_CH_EN       = SEL_W'(4),
    SEL_DETECT      = SEL_W'(5),
    SEL_LEVEL_CTRL  = SEL_W'(6),
    SEL_LEVEL_INIT  = SEL_W'(7),
    SEL_THR_MULT    = SEL_W'(8),
    SEL_THR_FLOOR   = SEL_W'(9),
    SEL_CLIP_LEVEL  = SEL_W'(10),
    SEL_MASK        = SEL_W'(11),
    SEL_HEAVY_LIMIT = SEL_W'(12),
    SEL_APPLY       = SEL_W'(13),
    SEL_STATUS      = SEL_W'(14),
    SEL_IRQ_STATUS  = SEL_W'(15),
    SEL_IRQ_EN      = SEL_W'(16),
    SEL_COUNTER     = SEL_W'(17),
    SEL_RPT_MASKED  = SEL_W'(18),
    SEL_RPT_BURSTS  = SEL_W'(19),
    SEL_RPT_FLAGS   = SEL_W'(20),
    SEL_LEVEL       = SEL_W'(21)
  } sel_e;

  typedef enum logic [STATE_W-1:0] {
    APB_IDLE   = STATE_W'(0),
    APB_ACCESS = STATE_W'(1),
    APB_DATA   = STATE_W'(2),
    APB_READY  = STATE_W'(3)
  } apb_state_e;

  // Counters in address order from CHIRP_COUNT
  localparam int NUM_COUNTERS = 6;
  localparam int CNT_CHIRP = 0;
  localparam int CNT_INTF = 1;
  localparam int CNT_HEAVY = 2;
  localparam int CNT_BURST = 3;
  localparam int CNT_MASKED = 4;
  localparam int CNT_TAG = 5;
  localparam int HIGH_W = RIM_COUNT_W - RIM_RPT_W;

  localparam int WORD_W = 3;
  localparam int LEVEL_IDX_W = $clog2(RIM_MAX_RX);
  localparam int DIFF_ORDER_W = RIM_DETECT_ORDER_W;
  localparam int REG_WAIT = 2;
  localparam int LEVEL_BYTES = 4 * RIM_MAX_RX;
  localparam logic [RIM_APB_DATA_W-1:0] ID_WORD = {RIM_ID_MAGIC, RIM_ID_MAJOR, RIM_ID_MINOR};
  localparam logic [RIM_APB_DATA_W-1:0] BUILD_WORD = RIM_APB_DATA_W'(NUM_RX);
  localparam logic [3:0] FULL_STROBE = 4'hF;
  localparam logic [RIM_APB_ADDR_W-1:0] LEVEL_END = RIM_REG_LEVEL + RIM_APB_ADDR_W'(LEVEL_BYTES);

  // ==========================================================================
  // Address decode (setup cycle)
  // ==========================================================================

  sel_e                    decode_sel;
  logic                    decode_read_only;
  logic                    decode_settings;
  logic                    decode_bad_value;
  logic                    decode_refused;
  logic [DIFF_ORDER_W-1:0] decode_order;
  logic [ RIM_SHIFT_W-1:0] decode_shift;
  logic [ RIM_TAPER_W-1:0] decode_taper;

  always_comb begin
    decode_sel = SEL_NONE;
    if (i_paddr[RIM_APB_WORD_LSB-1:0] == '0) begin
      if ((i_paddr >= RIM_REG_LEVEL) && (i_paddr < LEVEL_END)) begin
        decode_sel = SEL_LEVEL;
      end else begin
        case (i_paddr)
          RIM_REG_ID:          decode_sel = SEL_ID;
          RIM_REG_BUILD:       decode_sel = SEL_BUILD;
          RIM_REG_MODE:        decode_sel = SEL_MODE;
          RIM_REG_CH_EN:       decode_sel = SEL_CH_EN;
          RIM_REG_DETECT:      decode_sel = SEL_DETECT;
          RIM_REG_LEVEL_CTRL:  decode_sel = SEL_LEVEL_CTRL;
          RIM_REG_LEVEL_INIT:  decode_sel = SEL_LEVEL_INIT;
          RIM_REG_THR_MULT:    decode_sel = SEL_THR_MULT;
          RIM_REG_THR_FLOOR:   decode_sel = SEL_THR_FLOOR;
          RIM_REG_CLIP_LEVEL:  decode_sel = SEL_CLIP_LEVEL;
          RIM_REG_MASK:        decode_sel = SEL_MASK;
          RIM_REG_HEAVY_LIMIT: decode_sel = SEL_HEAVY_LIMIT;
          RIM_REG_APPLY:       decode_sel = SEL_APPLY;
          RIM_REG_STATUS:      decode_sel = SEL_STATUS;
          RIM_REG_IRQ_STATUS:  decode_sel = SEL_IRQ_STATUS;
          RIM_REG_IRQ_EN:      decode_sel = SEL_IRQ_EN;
          RIM_REG_CHIRP_CNT, RIM_REG_INTF_CNT, RIM_REG_HEAVY_CNT,
          RIM_REG_BURST_CNT, RIM_REG_MASKED_CNT, RIM_REG_TAG_CNT: begin
            decode_sel = SEL_COUNTER;
          end
          RIM_REG_RPT_MASKED:  decode_sel = SEL_RPT_MASKED;
          RIM_REG_RPT_BURSTS:  decode_sel = SEL_RPT_BURSTS;
          RIM_REG_RPT_FLAGS:   decode_sel = SEL_RPT_FLAGS;
          default:             ;
        endcase
      end
    end
  end

  always_comb begin
    decode_read_only = 1'b0;
    decode_settings  = 1'b0;
    case (decode_sel)
      SEL_ID, SEL_BUILD, SEL_STATUS, SEL_RPT_MASKED, SEL_RPT_BURSTS, SEL_RPT_FLAGS, SEL_LEVEL: begin
        decode_read_only = 1'b1;
      end
      SEL_MODE, SEL_CH_EN, SEL_DETECT, SEL_LEVEL_CTRL, SEL_LEVEL_INIT, SEL_THR_MULT,
      SEL_THR_FLOOR, SEL_CLIP_LEVEL, SEL_MASK, SEL_HEAVY_LIMIT: begin
        decode_settings = 1'b1;
      end
      default: ;
    endcase
  end

  // Write data is held from the setup cycle, so its checks are decoded here
  assign decode_order = i_pwdata[RIM_DETECT_ORDER_LSB+:DIFF_ORDER_W];
  assign decode_shift = i_pwdata[RIM_LEVEL_SHIFT_LSB+:RIM_SHIFT_W];
  assign decode_taper = i_pwdata[RIM_MASK_TAPER_LSB+:RIM_TAPER_W];

  always_comb begin
    case (decode_sel)
      SEL_MODE: begin
        decode_bad_value = (i_pwdata[RIM_MODE_W-1:0] == RIM_MODE_RSVD);
      end
      SEL_DETECT: begin
        decode_bad_value = (decode_order != DIFF_ORDER_W'(1)) && (decode_order != DIFF_ORDER_W'(2));
      end
      SEL_LEVEL_CTRL: begin
        decode_bad_value = (decode_shift < RIM_SHIFT_W'(RIM_SHIFT_MIN))
                        || (decode_shift > RIM_SHIFT_W'(RIM_SHIFT_MAX));
      end
      SEL_MASK: begin
        decode_bad_value = (decode_taper != RIM_TAPER_W'(0))
                        && (decode_taper != RIM_TAPER_W'(4))
                        && (decode_taper != RIM_TAPER_W'(8))
                        && (decode_taper != RIM_TAPER_W'(16))
                        && (decode_taper != RIM_TAPER_W'(32));
      end
      default: decode_bad_value = 1'b0;
    endcase
  end

  // A write there is refused: read-only register, bad value or partial strobe
  assign decode_refused = decode_read_only || decode_bad_value || (i_pstrb != FULL_STROBE);

  // ==========================================================================
  // APB transfer control
  // ==========================================================================

  apb_state_e                      state_r;
  sel_e                            sel_r;
  logic       [        WORD_W-1:0] word_r;
  logic                            write_r;
  logic                            fixed_error_r;
  logic                            settings_guard_r;
  logic                            error_r;
  logic                            pready_r;
  logic                            pslverr_r;
  logic       [RIM_APB_DATA_W-1:0] prdata_r;
  logic       [RIM_APB_DATA_W-1:0] rdata_r;
  logic                            pending_r;

  logic       [RIM_APB_DATA_W-1:0] read_word;
  logic                            setup;
  logic                            access_error;
  logic                            reg_write;

  assign setup        = (state_r == APB_IDLE) && i_psel && !i_penable;
  assign access_error = fixed_error_r || (settings_guard_r && pending_r);
  assign reg_write    = (state_r == APB_READY) && write_r && !error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= APB_IDLE;
      sel_r            <= SEL_NONE;
      word_r           <= '0;
      write_r          <= 1'b0;
      fixed_error_r    <= 1'b0;
      settings_guard_r <= 1'b0;
      error_r          <= 1'b0;
    end else begin
      case (state_r)
        APB_IDLE: begin
          if (setup) begin
            state_r          <= APB_ACCESS;
            sel_r            <= decode_sel;
            word_r           <= i_paddr[RIM_APB_WORD_LSB+:WORD_W];
            write_r          <= i_pwrite;
            fixed_error_r    <= (decode_sel == SEL_NONE) || (i_pwrite && decode_refused);
            settings_guard_r <= i_pwrite && decode_settings;
          end
        end
        APB_ACCESS: begin
          error_r <= access_error;
          state_r <= i_psel ? APB_DATA : APB_IDLE;
        end
        APB_DATA: begin
          state_r <= i_psel ? APB_READY : APB_IDLE;
        end
        APB_READY: begin
          state_r <= APB_IDLE;
        end
        default: state_r <= APB_IDLE;
      endcase
    end
  end

  // Read value of the first access cycle
  always_ff @(posedge i_clk) begin
    if (state_r == APB_ACCESS) begin
      rdata_r <= read_word;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
      prdata_r  <= '0;
    end else begin
      pready_r  <= i_psel && (state_r == APB_DATA);
      pslverr_r <= i_psel && (state_r == APB_DATA) && error_r;
      if (i_psel && (state_r == APB_DATA) && !write_r && !error_r) begin
        prdata_r <= rdata_r;
      end else begin
        prdata_r <= '0;
      end
    end
  end

  // Reset is synchronous, so the output flops only clear at the first edge.
  // Gate them with the reset input to keep the APB outputs and the interrupt
  // low from the start of reset.
  assign o_pready  = pready_r && i_rst_n;
  assign o_pslverr = pslverr_r && i_rst_n;
  assign o_prdata  = i_rst_n ? prdata_r : '0;

  // ==========================================================================
  // Shadow settings and APPLY
  // ==========================================================================

  rim_settings_t shadow_r;
  rim_settings_t shadow_reset;
  logic          apply;

  always_comb begin
    shadow_reset       = rim_settings_reset(NUM_RX);
    shadow_reset.ch_en = RIM_MAX_RX'({NUM_RX{1'b1}});
  end

  // Channels the build lacks hold constant zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= shadow_reset;
    end else if (reg_write) begin
      case (sel_r)
        SEL_MODE: begin
          shadow_r.mode <= rim_mode_e'(i_pwdata[RIM_MODE_W-1:0]);
        end
        SEL_CH_EN: begin
          shadow_r.ch_en <= RIM_MAX_RX'(i_pwdata[NUM_RX-1:0]);
        end
        SEL_DETECT: begin
          shadow_r.joint <= i_pwdata[RIM_DETECT_JOINT];
          shadow_r.votes <= i_pwdata[RIM_DETECT_VOTES_LSB+:RIM_VOTES_W];
          shadow_r.diff2 <= (i_pwdata[RIM_DETECT_ORDER_LSB+:DIFF_ORDER_W] == DIFF_ORDER_W'(2));
        end
        SEL_LEVEL_CTRL: begin
          shadow_r.level_shift <= i_pwdata[RIM_LEVEL_SHIFT_LSB+:RIM_SHIFT_W];
          shadow_r.level_carry <= i_pwdata[RIM_LEVEL_CARRY];
        end
        SEL_LEVEL_INIT:  shadow_r.level_init <= i_pwdata[RIM_LEVEL_W-1:0];
        SEL_THR_MULT:    shadow_r.thr_mult <= i_pwdata[RIM_MULT_W-1:0];
        SEL_THR_FLOOR:   shadow_r.thr_floor <= i_pwdata[RIM_LEVEL_W-1:0];
        SEL_CLIP_LEVEL:  shadow_r.clip_level <= i_pwdata[RIM_CLIP_W-1:0];
        SEL_MASK: begin
          shadow_r.pre   <= i_pwdata[RIM_MASK_PRE_LSB+:RIM_PRE_W];
          shadow_r.post  <= i_pwdata[RIM_MASK_POST_LSB+:RIM_POST_W];
          shadow_r.taper <= i_pwdata[RIM_MASK_TAPER_LSB+:RIM_TAPER_W];
          shadow_r.gap   <= i_pwdata[RIM_MASK_GAP_LSB+:RIM_GAP_W];
        end
        SEL_HEAVY_LIMIT: shadow_r.heavy_limit <= i_pwdata[RIM_RPT_W-1:0];
        default:         ;
      endcase
    end
  end

  // An APPLY while a change is pending is dropped, also when the take clears
  // PENDING in the same cycle
  assign apply = reg_write && (sel_r == SEL_APPLY) && i_pwdata[RIM_APPLY_BIT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else if (i_take) begin
      pending_r <= 1'b0;
    end else if (apply) begin
      pending_r <= 1'b1;
    end
  end

  assign o_shadow  = shadow_r;
  assign o_pending = pending_r;

  // ==========================================================================
  // Chirp report
  // ==========================================================================

  logic                 rpt_interfered;
  logic [RIM_RPT_W-1:0] rpt_masked_r;
  logic [RIM_RPT_W-1:0] rpt_bursts_r;
  logic                 rpt_heavy_r;
  logic                 rpt_tag_error_r;
  logic                 rpt_interfered_r;
  logic                 rpt_seen_r;

  assign rpt_interfered = (i_rpt_bursts != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rpt_masked_r     <= '0;
      rpt_bursts_r     <= '0;
      rpt_heavy_r      <= 1'b0;
      rpt_tag_error_r  <= 1'b0;
      rpt_interfered_r <= 1'b0;
      rpt_seen_r       <= 1'b0;
    end else if (i_rpt_valid) begin
      rpt_masked_r     <= i_rpt_masked;
      rpt_bursts_r     <= i_rpt_bursts;
      rpt_heavy_r      <= i_rpt_heavy;
      rpt_tag_error_r  <= i_rpt_tag_error;
      rpt_interfered_r <= rpt_interfered;
      rpt_seen_r       <= 1'b1;
    end
  end

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  logic [RIM_NUM_IRQ-1:0] irq_events;
  logic [RIM_NUM_IRQ-1:0] irq_status_r;
  logic [RIM_NUM_IRQ-1:0] irq_status_nxt;
  logic [RIM_NUM_IRQ-1:0] irq_en_r;
  logic [RIM_NUM_IRQ-1:0] irq_en_nxt;
  logic [RIM_NUM_IRQ-1:0] irq_clear;
  logic                   irq_status_write;
  logic                   irq_en_write;
  logic                   irq_r;

  always_comb begin
    irq_events                     = '0;
    irq_events[RIM_IRQ_INTERFERED] = i_rpt_valid && rpt_interfered;
    irq_events[RIM_IRQ_HEAVY]      = i_rpt_valid && i_rpt_heavy;
    irq_events[RIM_IRQ_TAG_ERROR]  = i_tag_events.stray || i_tag_events.early_first;
  end

  // An event in the clear cycle sets its bit again
  assign irq_status_write = reg_write && (sel_r == SEL_IRQ_STATUS);
  assign irq_en_write     = reg_write && (sel_r == SEL_IRQ_EN);
  assign irq_clear        = irq_status_write ? i_pwdata[RIM_NUM_IRQ-1:0] : '0;
  assign irq_status_nxt   = (irq_status_r & ~irq_clear) | irq_events;
  assign irq_en_nxt       = irq_en_write ? i_pwdata[RIM_NUM_IRQ-1:0] : irq_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_en_r     <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_en_r     <= irq_en_nxt;
      irq_r        <= |(irq_status_nxt & irq_en_nxt);
    end
  end

  assign o_irq = irq_r && i_rst_n;

  // ==========================================================================
  // Event counters
  // ==========================================================================

  logic [  RIM_RPT_W-1:0] count_add[NUM_COUNTERS];
  logic [RIM_COUNT_W-1:0] count_r  [NUM_COUNTERS];

  // The report fields are zero without their strobe, so the two sums take
  // them ungated to keep the strobe's fanout off the adders. A stray vector
  // and an early first never come from one vector.
  always_comb begin
    count_add[CNT_CHIRP]  = RIM_RPT_W'(i_rpt_valid);
    count_add[CNT_INTF]   = RIM_RPT_W'(i_rpt_valid && rpt_interfered);
    count_add[CNT_HEAVY]  = RIM_RPT_W'(i_rpt_valid && i_rpt_heavy);
    count_add[CNT_BURST]  = i_rpt_bursts;
    count_add[CNT_MASKED] = i_rpt_masked;
    count_add[CNT_TAG]    = RIM_RPT_W'(i_tag_events.stray || i_tag_events.early_first);
  end

  // A clear keeps the contribution of its own cycle, and the count stops at
  // all ones. Every increment is taken from the register alone, so the event
  // and the clear only select after it. The two report sums add their value
  // into the low half, and the high half takes its increment on the carry.
  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_counter
    logic                   count_clear;
    logic [RIM_COUNT_W-1:0] count_nxt;

    assign count_clear = reg_write && (sel_r == SEL_COUNTER) && (word_r == WORD_W'(c));

    if ((c == CNT_BURST) || (c == CNT_MASKED)) begin : g_sum
      logic [RIM_RPT_W:0] low_sum;
      logic [ HIGH_W-1:0] high_inc;
      logic               high_full;

      assign low_sum   = {1'b0, count_r[c][RIM_RPT_W-1:0]} + {1'b0, count_add[c]};
      assign high_inc  = count_r[c][RIM_COUNT_W-1:RIM_RPT_W] + 1'b1;
      assign high_full = &count_r[c][RIM_COUNT_W-1:RIM_RPT_W];

      always_comb begin
        if (low_sum[RIM_RPT_W] && high_full) begin
          count_nxt = '1;
        end else if (low_sum[RIM_RPT_W]) begin
          count_nxt = {high_inc, low_sum[RIM_RPT_W-1:0]};
        end else begin
          count_nxt = {count_r[c][RIM_COUNT_W-1:RIM_RPT_W], low_sum[RIM_RPT_W-1:0]};
        end
      end
    end else begin : g_event
      logic [RIM_COUNT_W-1:0] count_inc;

      assign count_inc = count_r[c] + 1'b1;
      assign count_nxt = (count_add[c][0] && (count_r[c] != '1)) ? count_inc : count_r[c];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r[c] <= '0;
      end else if (count_clear) begin
        count_r[c] <= RIM_COUNT_W'(count_add[c]);
      end else begin
        count_r[c] <= count_nxt;
      end
    end
  end

  // ==========================================================================
  // Read views
  // ==========================================================================

  logic [RIM_APB_DATA_W-1:0] status_word;
  logic [RIM_APB_DATA_W-1:0] detect_word;
  logic [RIM_APB_DATA_W-1:0] level_ctrl_word;
  logic [RIM_APB_DATA_W-1:0] mask_word;
  logic [RIM_APB_DATA_W-1:0] rpt_flags_word;
  logic [RIM_APB_DATA_W-1:0] count_word;
  logic [RIM_APB_DATA_W-1:0] level_word;
  logic [  DIFF_ORDER_W-1:0] shadow_order;

  assign shadow_order = shadow_r.diff2 ? DIFF_ORDER_W'(2) : DIFF_ORDER_W'(1);

  always_comb begin
    status_word                                       = '0;
    status_word[RIM_STATUS_PENDING]                   = pending_r;
    status_word[RIM_STATUS_OPEN]                      = i_open;
    status_word[RIM_STATUS_BUSY]                      = i_busy;
    status_word[RIM_STATUS_MODE_LSB+:RIM_MODE_W]      = i_mode;

    detect_word                                       = '0;
    detect_word[RIM_DETECT_JOINT]                     = shadow_r.joint;
    detect_word[RIM_DETECT_VOTES_LSB+:RIM_VOTES_W]    = shadow_r.votes;
    detect_word[RIM_DETECT_ORDER_LSB+:DIFF_ORDER_W]   = shadow_order;

    level_ctrl_word                                   = '0;
    level_ctrl_word[RIM_LEVEL_SHIFT_LSB+:RIM_SHIFT_W] = shadow_r.level_shift;
    level_ctrl_word[RIM_LEVEL_CARRY]                  = shadow_r.level_carry;

    mask_word                                         = '0;
    mask_word[RIM_MASK_PRE_LSB+:RIM_PRE_W]            = shadow_r.pre;
    mask_word[RIM_MASK_POST_LSB+:RIM_POST_W]          = shadow_r.post;
    mask_word[RIM_MASK_TAPER_LSB+:RIM_TAPER_W]        = shadow_r.taper;
    mask_word[RIM_MASK_GAP_LSB+:RIM_GAP_W]            = shadow_r.gap;

    rpt_flags_word                                    = '0;
    rpt_flags_word[RIM_FLAGS_HEAVY]                   = rpt_heavy_r;
    rpt_flags_word[RIM_FLAGS_TAG_ERROR]               = rpt_tag_error_r;
    rpt_flags_word[RIM_FLAGS_INTERFERED]              = rpt_interfered_r;
    rpt_flags_word[RIM_FLAGS_VALID]                   = rpt_seen_r;

    count_word                                        = '0;
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      if (word_r == WORD_W'(c)) begin
        count_word = count_r[c];
      end
    end

    // Channels the build lacks read as zero
    level_word = '0;
    for (int c = 0; c < NUM_RX; c++) begin
      if (word_r[LEVEL_IDX_W-1:0] == LEVEL_IDX_W'(c)) begin
        level_word = RIM_APB_DATA_W'(i_level[c]);
      end
    end
  end

  always_comb begin
    case (sel_r)
      SEL_ID:          read_word = ID_WORD;
      SEL_BUILD:       read_word = BUILD_WORD;
      SEL_MODE:        read_word = RIM_APB_DATA_W'(shadow_r.mode);
      SEL_CH_EN:       read_word = RIM_APB_DATA_W'(shadow_r.ch_en);
      SEL_DETECT:      read_word = detect_word;
      SEL_LEVEL_CTRL:  read_word = level_ctrl_word;
      SEL_LEVEL_INIT:  read_word = RIM_APB_DATA_W'(shadow_r.level_init);
      SEL_THR_MULT:    read_word = RIM_APB_DATA_W'(shadow_r.thr_mult);
      SEL_THR_FLOOR:   read_word = RIM_APB_DATA_W'(shadow_r.thr_floor);
      SEL_CLIP_LEVEL:  read_word = RIM_APB_DATA_W'(shadow_r.clip_level);
      SEL_MASK:        read_word = mask_word;
      SEL_HEAVY_LIMIT: read_word = RIM_APB_DATA_W'(shadow_r.heavy_limit);
      SEL_STATUS:      read_word = status_word;
      SEL_IRQ_STATUS:  read_word = RIM_APB_DATA_W'(irq_status_r);
      SEL_IRQ_EN:      read_word = RIM_APB_DATA_W'(irq_en_r);
      SEL_COUNTER:     read_word = count_word;
      SEL_RPT_MASKED:  read_word = RIM_APB_DATA_W'(rpt_masked_r);
      SEL_RPT_BURSTS:  read_word = RIM_APB_DATA_W'(rpt_bursts_r);
      SEL_RPT_FLAGS:   read_word = rpt_flags_word;
      SEL_LEVEL:       read_word = level_word;
      default:         read_word = '0;
    endcase
  end

  // ==========================================================================
  // Unused inputs
  // ==========================================================================

  // PPROT is ignored
  logic unused_ok;
  assign unused_ok = ^i_pprot;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  int unsigned wait_states;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_psel || o_pready) begin
      wait_states <= 0;
    end else if (i_penable) begin
      wait_states <= wait_states + 1;
    end
  end

  // Access phase, and one that waits for PREADY
  logic apb_access;
  logic apb_wait;

  assign apb_access = i_psel && i_penable;
  assign apb_wait   = apb_access && !o_pready;

  // Clock and reset of the checks
  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_ready_in_access :
  assert property (o_pready |-> i_psel && i_penable)
  else $error("fw_rim_regs: PREADY outside an access cycle");

  a_error_with_ready :
  assert property (o_pslverr |-> o_pready)
  else $error("fw_rim_regs: PSLVERR without PREADY");

  a_data_zero :
  assert property ((!o_pready || write_r || o_pslverr) |-> (o_prdata == '0))
  else $error("fw_rim_regs: PRDATA not zero outside a read");

  a_register_waits :
  assert property (o_pready |-> (wait_states == REG_WAIT))
  else $error("fw_rim_regs: access without exactly two wait states");

  a_master_holds :
  assert property (apb_wait |=> apb_access && $stable({i_paddr, i_pwrite, i_pwdata}))
  else $error("fw_rim_regs: APB master dropped or changed a transfer");

  a_irq_level :
  assert property (irq_r == |(irq_status_r & irq_en_r))
  else $error("fw_rim_regs: o_irq does not follow IRQ_STATUS and IRQ_EN");

  a_shadow_on_write :
  assert property ($past(i_rst_n) && !$stable(o_shadow) |-> $past(reg_write) && !$past(pending_r))
  else $error("fw_rim_regs: shadow copy changed outside an allowed write");

  a_take_pending :
  assert property (i_take |-> pending_r)
  else $error("fw_rim_regs: settings change taken with nothing pending");

  a_take_pulse :
  assert property (i_take |=> !i_take)
  else $error("fw_rim_regs: settings take longer than one cycle");

  a_shadow_valid :
  assert property (
    (o_shadow.mode != RIM_MODE_RSVD)
    && (o_shadow.level_shift >= RIM_SHIFT_W'(RIM_SHIFT_MIN))
    && (o_shadow.level_shift <= RIM_SHIFT_W'(RIM_SHIFT_MAX)))
  else $error("fw_rim_regs: shadow holds a refused value");

  a_report_fields_idle :
  assert property (
    !i_rpt_valid |-> (i_rpt_masked == '0) && (i_rpt_bursts == '0) && !i_rpt_heavy
                     && !i_rpt_tag_error)
  else $error("fw_rim_regs: report fields set without the report strobe");

  a_tag_events_single :
  assert property (!(i_tag_events.stray && i_tag_events.early_first))
  else $error("fw_rim_regs: two tag errors from one vector");
`endif

endmodule
