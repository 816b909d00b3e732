// ============================================================================
// fw_rlc_regs.sv : calibration engine APB registers and interrupts
// ============================================================================

module fw_rlc_regs
  import fw_rlc_pkg::*;
#(
  parameter int NUM_PROFILES = 16
) (
  input logic i_clk,
  input logic i_rst_n,

  // APB4 slave
  input  logic                      i_psel,
  input  logic                      i_penable,
  input  logic                      i_pwrite,
  input  logic [RLC_APB_ADDR_W-1:0] i_paddr,
  input  logic [RLC_APB_DATA_W-1:0] i_pwdata,
  input  logic [               3:0] i_pstrb,
  input  logic [               2:0] i_pprot,
  output logic [RLC_APB_DATA_W-1:0] o_prdata,
  output logic                      o_pready,
  output logic                      o_pslverr,
  output logic                      o_irq,

  // Settings
  output rlc_shadow_t    o_shadow,
  output rlc_learn_cfg_t o_learn_cfg,

  // Unit status
  input rlc_mode_e                       i_active_mode,
  input logic      [RLC_IN_FLIGHT_W-1:0] i_in_flight,
  input logic                            i_clear_busy,

  // Node table
  output rlc_apb_table_req_t                  o_table,
  input  logic                                i_table_ack,
  input  logic               [RLC_NODE_W-1:0] i_table_rdata,
  output logic                                o_clear,

  // Events
  input rlc_play_events_t  i_play_events,
  input rlc_learn_events_t i_learn_events
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  localparam int SEL_W = 5;
  localparam int STATE_W = 3;

  typedef enum logic [SEL_W-1:0] {
    SEL_NONE        = SEL_W'(0),
    SEL_ID          = SEL_W'(1),
    SEL_BUILD       = SEL_W'(2),
    SEL_CTRL        = SEL_W'(3),
    SEL_CMD         = SEL_W'(4),
    SEL_STATUS      = SEL_W'(5),
    SEL_PROF_EN     = SEL_W'(6),
    SEL_MEAS_LAT    = SEL_W'(7),
    SEL_LEAD        = SEL_W'(8),
    SEL_GAIN_SHIFT  = SEL_W'(9),
    SEL_NODE_LIMIT  = SEL_W'(10),
    SEL_CONV_THRESH = SEL_W'(11),
    SEL_RESIDUAL    = SEL_W'(12),
    SEL_RESID_INFO  = SEL_W'(13),
    SEL_IRQ_STATUS  = SEL_W'(14),
    SEL_IRQ_EN      = SEL_W'(15),
    SEL_COUNTER     = SEL_W'(16),
    SEL_SEG_SHIFT   = SEL_W'(17),
    SEL_TABLE       = SEL_W'(18)
  } sel_e;

  typedef enum logic [STATE_W-1:0] {
    APB_IDLE   = STATE_W'(0),
    APB_ACCESS = STATE_W'(1),
    APB_DATA   = STATE_W'(2),
    APB_TABLE  = STATE_W'(3),
    APB_READY  = STATE_W'(4)
  } apb_state_e;

  // Counters in address order from LEARN_COUNT
  localparam int NUM_COUNTERS = 6;
  localparam int CNT_LEARN = 0;
  localparam int CNT_SKIP = 1;
  localparam int CNT_MISS = 2;
  localparam int CNT_NSAT = 3;
  localparam int CNT_FSAT = 4;
  localparam int CNT_TAG = 5;
  localparam int CNT_IDX_W = 3;

  localparam logic [RLC_APB_DATA_W-1:0] ID_WORD = {RLC_ID_MAGIC, RLC_ID_MAJOR, RLC_ID_MINOR};
  localparam logic [RLC_APB_DATA_W-1:0] BUILD_WORD = RLC_APB_DATA_W'(NUM_PROFILES);
  localparam logic [3:0] FULL_STROBE = 4'hF;
  localparam int WORD_W = RLC_TABLE_ADDR_W;
  localparam int ADDR_MSB = RLC_APB_ADDR_W - 1;
  localparam int SEG_LSB = RLC_APB_WORD_LSB + RLC_PROFILE_W;

  // ==========================================================================
  // Address decode (setup cycle)
  // ==========================================================================

  sel_e decode_sel;
  logic decode_read_only;
  logic decode_learning;
  logic decode_bad_value;
  logic decode_clear;

  always_comb begin
    decode_sel = SEL_NONE;
    if (i_paddr[RLC_APB_WORD_LSB-1:0] == '0) begin
      if (i_paddr >= RLC_REG_TABLE) begin
        decode_sel = SEL_TABLE;
      end else if (i_paddr[ADDR_MSB:SEG_LSB] == RLC_REG_SEG_SHIFT[ADDR_MSB:SEG_LSB]) begin
        decode_sel = SEL_SEG_SHIFT;
      end else begin
        case (i_paddr)
          RLC_REG_ID:          decode_sel = SEL_ID;
          RLC_REG_BUILD:       decode_sel = SEL_BUILD;
          RLC_REG_CTRL:        decode_sel = SEL_CTRL;
          RLC_REG_CMD:         decode_sel = SEL_CMD;
          RLC_REG_STATUS:      decode_sel = SEL_STATUS;
          RLC_REG_PROF_EN:     decode_sel = SEL_PROF_EN;
          RLC_REG_MEAS_LAT:    decode_sel = SEL_MEAS_LAT;
          RLC_REG_LEAD:        decode_sel = SEL_LEAD;
          RLC_REG_GAIN_SHIFT:  decode_sel = SEL_GAIN_SHIFT;
          RLC_REG_NODE_LIMIT:  decode_sel = SEL_NODE_LIMIT;
          RLC_REG_CONV_THRESH: decode_sel = SEL_CONV_THRESH;
          RLC_REG_RESIDUAL:    decode_sel = SEL_RESIDUAL;
          RLC_REG_RESID_INFO:  decode_sel = SEL_RESID_INFO;
          RLC_REG_IRQ_STATUS:  decode_sel = SEL_IRQ_STATUS;
          RLC_REG_IRQ_EN:      decode_sel = SEL_IRQ_EN;
          RLC_REG_LEARN_CNT, RLC_REG_SKIP_CNT, RLC_REG_MISS_CNT,
          RLC_REG_NSAT_CNT, RLC_REG_FSAT_CNT, RLC_REG_TAG_CNT: begin
            decode_sel = SEL_COUNTER;
          end
          default:             ;
        endcase
      end
    end
  end

  always_comb begin
    decode_read_only = 1'b0;
    decode_learning  = 1'b0;
    case (decode_sel)
      SEL_ID, SEL_BUILD, SEL_STATUS, SEL_RESIDUAL, SEL_RESID_INFO: begin
        decode_read_only = 1'b1;
      end
      SEL_MEAS_LAT, SEL_LEAD, SEL_GAIN_SHIFT, SEL_NODE_LIMIT, SEL_CONV_THRESH: begin
        decode_learning = 1'b1;
      end
      default: ;
    endcase
  end

  // Write data is held from the setup cycle, so its checks are decoded here
  always_comb begin
    decode_bad_value = 1'b0;
    if (decode_sel == SEL_CTRL) begin
      decode_bad_value = (i_pwdata[RLC_MODE_W-1:0] == RLC_MODE_RSVD);
    end else if (decode_sel == SEL_SEG_SHIFT) begin
      decode_bad_value = (i_pwdata[RLC_SHIFT_W-1:0] < RLC_SHIFT_W'(RLC_SHIFT_MIN))
                      || (i_pwdata[RLC_SHIFT_W-1:0] > RLC_SHIFT_W'(RLC_SHIFT_MAX));
    end
  end

  assign decode_clear = (decode_sel == SEL_CMD) && i_pwdata[RLC_CMD_CLEAR];

  // ==========================================================================
  // APB transfer control
  // ==========================================================================

  apb_state_e                      state_r;
  sel_e                            sel_r;
  logic       [        WORD_W-1:0] word_r;
  logic                            write_r;
  logic                            fixed_error_r;
  logic                            learn_guard_r;
  logic                            clear_guard_r;
  logic                            clear_cmd_r;
  logic                            error_r;
  logic                            table_req_r;
  logic       [    RLC_NODE_W-1:0] table_wdata_r;
  logic                            pready_r;
  logic                            pslverr_r;
  logic       [RLC_APB_DATA_W-1:0] prdata_r;
  logic       [RLC_APB_DATA_W-1:0] rdata_r;
  logic                            clear_r;

  rlc_mode_e                       mode_r;
  logic       [RLC_APB_DATA_W-1:0] read_word;
  logic                            setup;
  logic                            learn_busy;
  logic                            mode_busy;
  logic                            access_error;
  logic                            reg_write;
  logic       [RLC_APB_DATA_W-1:0] table_word;

  assign setup = (state_r == APB_IDLE) && i_psel && !i_penable;
  assign learn_busy = (i_active_mode == RLC_MODE_LEARN) || (i_in_flight != '0);
  assign mode_busy = (i_active_mode != RLC_MODE_BYPASS) || (mode_r != RLC_MODE_BYPASS);

  // Verdict of the first access cycle
  assign access_error = fixed_error_r
                     || (learn_guard_r && learn_busy)
                     || (clear_guard_r && i_clear_busy)
                     || (clear_cmd_r && mode_busy);

  assign reg_write = (state_r == APB_READY) && write_r && !error_r && (sel_r != SEL_TABLE);
  assign table_word = RLC_APB_DATA_W'($signed(i_table_rdata));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= APB_IDLE;
      sel_r         <= SEL_NONE;
      word_r        <= '0;
      write_r       <= 1'b0;
      fixed_error_r <= 1'b0;
      learn_guard_r <= 1'b0;
      clear_guard_r <= 1'b0;
      clear_cmd_r   <= 1'b0;
      error_r       <= 1'b0;
      table_req_r   <= 1'b0;
    end else begin
      case (state_r)
        APB_IDLE: begin
          if (setup) begin
            state_r <= APB_ACCESS;
            sel_r <= decode_sel;
            word_r <= i_paddr[RLC_APB_WORD_LSB+:WORD_W];
            write_r <= i_pwrite;
            fixed_error_r <= (decode_sel == SEL_NONE)
                          || (i_pwrite && (decode_read_only || decode_bad_value
                                           || (i_pstrb != FULL_STROBE)));
            learn_guard_r <= i_pwrite && (decode_learning || decode_clear
                                          || (decode_sel == SEL_TABLE));
            clear_guard_r <= (decode_sel == SEL_TABLE) || (i_pwrite && decode_clear);
            clear_cmd_r <= i_pwrite && decode_clear;
          end
        end
        APB_ACCESS: begin
          error_r <= access_error;
          if (!i_psel) begin
            state_r <= APB_IDLE;
          end else if ((sel_r == SEL_TABLE) && !access_error) begin
            state_r     <= APB_TABLE;
            table_req_r <= 1'b1;
          end else begin
            state_r <= APB_DATA;
          end
        end
        APB_DATA: begin
          state_r <= i_psel ? APB_READY : APB_IDLE;
        end
        APB_TABLE: begin
          if (i_table_ack) begin
            state_r     <= i_psel ? APB_READY : APB_IDLE;
            table_req_r <= 1'b0;
          end
        end
        APB_READY: begin
          state_r <= APB_IDLE;
        end
        default: state_r <= APB_IDLE;
      endcase
    end
  end

  // Read value and table write data of the first access cycle
  always_ff @(posedge i_clk) begin
    if (state_r == APB_ACCESS) begin
      rdata_r       <= read_word;
      table_wdata_r <= i_pwdata[RLC_NODE_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
      prdata_r  <= '0;
      clear_r   <= 1'b0;
    end else begin
      pready_r  <= i_psel && ((state_r == APB_DATA) || ((state_r == APB_TABLE) && i_table_ack));
      pslverr_r <= i_psel && (state_r == APB_DATA) && error_r;
      clear_r   <= i_psel && (state_r == APB_DATA) && clear_cmd_r && !error_r;
      if (i_psel && (state_r == APB_DATA) && !write_r && !error_r) begin
        prdata_r <= rdata_r;
      end else if (i_psel && (state_r == APB_TABLE) && i_table_ack && !write_r) begin
        prdata_r <= table_word;
      end else begin
        prdata_r <= '0;
      end
    end
  end

  // Reset is synchronous, so the output flops only clear at the first edge.
  // Gate them with the reset input to keep the APB outputs and the interrupt
  // low from the start of reset.
  assign o_pready      = pready_r && i_rst_n;
  assign o_pslverr     = pslverr_r && i_rst_n;
  assign o_prdata      = i_rst_n ? prdata_r : '0;
  assign o_clear       = clear_r;

  assign o_table.req   = table_req_r;
  assign o_table.write = write_r;
  assign o_table.addr  = word_r;
  assign o_table.wdata = table_wdata_r;

  // ==========================================================================
  // Settings
  // ==========================================================================

  logic [  NUM_PROFILES-1:0] prof_en_r;
  logic [   RLC_SHIFT_W-1:0] seg_shift_r   [RLC_MAX_PROFILES];
  logic [RLC_MEAS_LAT_W-1:0] meas_lat_r;
  logic [    RLC_LEAD_W-1:0] lead_r;
  logic [    RLC_GAIN_W-1:0] gain_shift_r;
  logic [   RLC_LIMIT_W-1:0] node_limit_r;
  logic [   RLC_COUNT_W-1:0] conv_thresh_r;
  logic [   RLC_NUM_IRQ-1:0] irq_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r        <= RLC_MODE_BYPASS;
      prof_en_r     <= '0;
      meas_lat_r    <= '0;
      lead_r        <= '0;
      gain_shift_r  <= '0;
      node_limit_r  <= '1;
      conv_thresh_r <= '0;
    end else if (reg_write) begin
      case (sel_r)
        SEL_CTRL:        mode_r <= rlc_mode_e'(i_pwdata[RLC_MODE_W-1:0]);
        SEL_PROF_EN:     prof_en_r <= i_pwdata[NUM_PROFILES-1:0];
        SEL_MEAS_LAT:    meas_lat_r <= i_pwdata[RLC_MEAS_LAT_W-1:0];
        SEL_LEAD:        lead_r <= i_pwdata[RLC_LEAD_W-1:0];
        SEL_GAIN_SHIFT:  gain_shift_r <= i_pwdata[RLC_GAIN_W-1:0];
        SEL_NODE_LIMIT:  node_limit_r <= i_pwdata[RLC_LIMIT_W-1:0];
        SEL_CONV_THRESH: conv_thresh_r <= i_pwdata[RLC_COUNT_W-1:0];
        default:         ;
      endcase
    end
  end

  // Profiles the build lacks hold constant zero
  for (genvar q = 0; q < RLC_MAX_PROFILES; q++) begin : g_profile
    if (q < NUM_PROFILES) begin : g_stored
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          seg_shift_r[q] <= RLC_SHIFT_W'(RLC_SHIFT_RESET);
        end else if (reg_write && (sel_r == SEL_SEG_SHIFT)
                     && (word_r[RLC_PROFILE_W-1:0] == RLC_PROFILE_W'(q))) begin
          seg_shift_r[q] <= i_pwdata[RLC_SHIFT_W-1:0];
        end
      end
    end else begin : g_absent
      assign seg_shift_r[q] = '0;
    end
  end

  always_comb begin
    o_shadow.mode    = mode_r;
    o_shadow.prof_en = RLC_MAX_PROFILES'(prof_en_r);
    for (int q = 0; q < RLC_MAX_PROFILES; q++) begin
      o_shadow.seg_shift[q] = seg_shift_r[q];
    end
  end

  assign o_learn_cfg.meas_lat   = meas_lat_r;
  assign o_learn_cfg.lead       = lead_r;
  assign o_learn_cfg.gain_shift = gain_shift_r;
  assign o_learn_cfg.node_limit = node_limit_r;

  // ==========================================================================
  // Residual
  // ==========================================================================

  logic [  RLC_COUNT_W-1:0] residual_r;
  logic [RLC_PROFILE_W-1:0] resid_profile_r;
  logic                     resid_written_r;
  logic                     resid_go;
  logic                     converged;

  assign resid_go  = i_learn_events.retired && i_learn_events.resid_valid;
  assign converged = resid_go && (i_learn_events.residual <= conv_thresh_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      residual_r      <= '0;
      resid_profile_r <= '0;
      resid_written_r <= 1'b0;
    end else if (resid_go) begin
      residual_r      <= i_learn_events.residual;
      resid_profile_r <= i_learn_events.resid_profile;
      resid_written_r <= 1'b1;
    end
  end

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  logic [RLC_NUM_IRQ-1:0] irq_events;
  logic [RLC_NUM_IRQ-1:0] irq_status_r;
  logic [RLC_NUM_IRQ-1:0] irq_status_nxt;
  logic [RLC_NUM_IRQ-1:0] irq_en_nxt;
  logic [RLC_NUM_IRQ-1:0] irq_clear;
  logic                   irq_r;

  always_comb begin
    irq_events                    = '0;
    irq_events[RLC_IRQ_CONVERGED] = converged;
    irq_events[RLC_IRQ_NODE_SAT]  = i_learn_events.node_sat;
    irq_events[RLC_IRQ_FCW_SAT]   = i_play_events.fcw_sat;
    irq_events[RLC_IRQ_MISSING]   = i_learn_events.missing;
    irq_events[RLC_IRQ_SKIPPED]   = i_play_events.skipped;
    irq_events[RLC_IRQ_TAG_ERROR] = i_play_events.tag_error;
  end

  // An event in the clear cycle sets its bit again
  assign irq_clear = (reg_write && (sel_r == SEL_IRQ_STATUS)) ? i_pwdata[RLC_NUM_IRQ-1:0] : '0;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_events;
  assign irq_en_nxt = (reg_write && (sel_r == SEL_IRQ_EN)) ? i_pwdata[RLC_NUM_IRQ-1:0] : irq_en_r;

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

  logic [NUM_COUNTERS-1:0] count_events;
  logic [ RLC_COUNT_W-1:0] count_r      [NUM_COUNTERS];

  always_comb begin
    count_events            = '0;
    count_events[CNT_LEARN] = i_learn_events.retired;
    count_events[CNT_SKIP]  = i_play_events.skipped;
    count_events[CNT_MISS]  = i_learn_events.missing;
    count_events[CNT_NSAT]  = i_learn_events.node_sat;
    count_events[CNT_FSAT]  = i_play_events.fcw_sat;
    count_events[CNT_TAG]   = i_play_events.tag_error;
  end

  // A clear keeps the event of its own cycle, and the count stops at all ones.
  // The increment is taken from the register alone and the clear selects
  // after it, to keep the APB decode off the carry chain.
  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_counter
    logic                   count_clear;
    logic [RLC_COUNT_W-1:0] count_inc;

    assign count_clear = reg_write && (sel_r == SEL_COUNTER)
                      && (word_r[CNT_IDX_W-1:0] == CNT_IDX_W'(c));
    assign count_inc = count_r[c] + 1'b1;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r[c] <= '0;
      end else if (count_clear) begin
        count_r[c] <= RLC_COUNT_W'(count_events[c]);
      end else if (count_events[c] && (count_r[c] != '1)) begin
        count_r[c] <= count_inc;
      end
    end
  end

  // ==========================================================================
  // Read views
  // ==========================================================================

  logic [RLC_APB_DATA_W-1:0] status_word;
  logic [RLC_APB_DATA_W-1:0] resid_info_word;
  logic [RLC_APB_DATA_W-1:0] count_word;

  always_comb begin
    status_word                                           = '0;
    status_word[RLC_STATUS_LEARN_BUSY]                    = learn_busy;
    status_word[RLC_STATUS_CLEAR_BUSY]                    = i_clear_busy;
    status_word[RLC_STATUS_MODE_LSB+:RLC_MODE_W]          = i_active_mode;
    status_word[RLC_STATUS_FLIGHT_LSB+:RLC_IN_FLIGHT_W]   = i_in_flight;

    resid_info_word                                       = '0;
    resid_info_word[RLC_RESID_PROFILE_LSB+:RLC_PROFILE_W] = resid_profile_r;
    resid_info_word[RLC_RESID_VALID]                      = resid_written_r;
  end

  always_comb begin
    count_word = '0;
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      if (word_r[CNT_IDX_W-1:0] == CNT_IDX_W'(c)) begin
        count_word = count_r[c];
      end
    end
  end

  always_comb begin
    case (sel_r)
      SEL_ID:          read_word = ID_WORD;
      SEL_BUILD:       read_word = BUILD_WORD;
      SEL_CTRL:        read_word = RLC_APB_DATA_W'(mode_r);
      SEL_STATUS:      read_word = status_word;
      SEL_PROF_EN:     read_word = RLC_APB_DATA_W'(prof_en_r);
      SEL_MEAS_LAT:    read_word = RLC_APB_DATA_W'(meas_lat_r);
      SEL_LEAD:        read_word = RLC_APB_DATA_W'(lead_r);
      SEL_GAIN_SHIFT:  read_word = RLC_APB_DATA_W'(gain_shift_r);
      SEL_NODE_LIMIT:  read_word = RLC_APB_DATA_W'(node_limit_r);
      SEL_CONV_THRESH: read_word = conv_thresh_r;
      SEL_RESIDUAL:    read_word = residual_r;
      SEL_RESID_INFO:  read_word = resid_info_word;
      SEL_IRQ_STATUS:  read_word = RLC_APB_DATA_W'(irq_status_r);
      SEL_IRQ_EN:      read_word = RLC_APB_DATA_W'(irq_en_r);
      SEL_COUNTER:     read_word = count_word;
      SEL_SEG_SHIFT:   read_word = RLC_APB_DATA_W'(seg_shift_r[word_r[RLC_PROFILE_W-1:0]]);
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

  a_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable)
  else $error("fw_rlc_regs: PREADY outside an access cycle");

  a_error_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready)
  else $error("fw_rlc_regs: PSLVERR without PREADY");

  a_data_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!o_pready || write_r || o_pslverr) |-> (o_prdata == '0))
  else $error("fw_rlc_regs: PRDATA not zero outside a read");

  a_register_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pready && ((sel_r != SEL_TABLE) || error_r) |-> (wait_states == RLC_REG_WAIT))
  else $error("fw_rlc_regs: register access without exactly two wait states");

  a_table_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pready |-> (wait_states >= RLC_REG_WAIT) && (wait_states <= RLC_APB_MAX_WAIT))
  else $error("fw_rlc_regs: table access outside 2 to 16 wait states");

  logic                                   waiting;
  logic                                   access;
  logic [RLC_APB_ADDR_W+RLC_APB_DATA_W:0] request;

  assign waiting = i_psel && i_penable && !o_pready;
  assign access  = i_psel && i_penable;
  assign request = {i_paddr, i_pwrite, i_pwdata};

  a_master_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waiting |=> access && $stable(request))
  else $error("fw_rlc_regs: APB master dropped or changed a transfer");

  // Table request of the cycle before
  rlc_apb_table_req_t table_last_q;

  always_ff @(posedge i_clk) begin
    table_last_q <= o_table;
  end

  a_table_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_table.req && !i_table_ack |=> o_table.req && (o_table == table_last_q))
  else $error("fw_rlc_regs: table request changed before its acknowledge");

  a_ack_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_table_ack |-> o_table.req)
  else $error("fw_rlc_regs: table acknowledge without a request");

  a_clear_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clear |-> !i_clear_busy ##1 !o_clear)
  else $error("fw_rlc_regs: CLEAR while a clear runs or longer than a cycle");

  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) irq_r == |(irq_status_r & irq_en_r))
  else $error("fw_rlc_regs: o_irq does not follow IRQ_STATUS and IRQ_EN");

  // Reset, shadow copy and register write of the cycle before
  logic        reset_last_q;
  rlc_shadow_t shadow_last_q;
  logic        write_last_q;

  always_ff @(posedge i_clk) begin
    reset_last_q  <= i_rst_n;
    shadow_last_q <= o_shadow;
    write_last_q  <= reg_write;
  end

  a_shadow_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reset_last_q && (o_shadow != shadow_last_q) |-> write_last_q)
  else $error("fw_rlc_regs: shadow copy changed outside a register write");

  a_residual_on_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_learn_events.resid_valid |-> i_learn_events.retired)
  else $error("fw_rlc_regs: residual outside a retire cycle");
`endif

endmodule
