// ============================================================================
// fw_cfg.sv : APB register file, profile store and commit control
// ============================================================================

module fw_cfg
  import fw_pkg::*;
#(
  parameter int NUM_TX       = 4,
  parameter int MAX_DEV      = 8,
  parameter int NUM_PROFILES = 16,
  parameter int TABLE_DEPTH  = 512,
  parameter int TS_DEPTH     = 16,
  parameter int CSYNC_ERR_W  = 3
) (
  input logic i_clk,
  input logic i_rst_n,

  // APB4 slave
  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [APB_ADDR_W-1:0] i_paddr,
  input  logic [APB_DATA_W-1:0] i_pwdata,
  input  logic [           3:0] i_pstrb,
  input  logic [           2:0] i_pprot,
  output logic [APB_DATA_W-1:0] o_prdata,
  output logic                  o_pready,
  output logic                  o_pslverr,
  output logic                  o_irq,

  // Active configuration
  output cfg_t                        o_cfg,
  output cfg_t                        o_cfg_next,
  output profile_t [MAX_PROFILES-1:0] o_profiles,

  // Chirp table read port
  input  logic                   i_tbl_rd,
  input  logic [TABLE_IDX_W-1:0] i_tbl_addr,
  output logic [ APB_DATA_W-1:0] o_tbl_rdata,

  // Frame state and commands
  input  logic i_frame_busy,
  output logic o_cmd_start,
  output logic o_cmd_stop,
  output logic o_cmd_abort,
  output logic o_cmd_round,
  output logic o_time_latch,
  output logic o_ts_pop,

  // Events and unit status
  input logic          [    NUM_IRQ-1:0] i_irq_events,
  input logic          [   NUM_LATE-1:0] i_late,
  input logic                            i_overrun,
  input logic          [CSYNC_ERR_W-1:0] i_csync_errors,
  input sched_status_t                   i_sched_status,
  input csync_status_t                   i_csync_status,
  input pwr_status_t                     i_pwr_status,
  input tbase_status_t                   i_tbase_status
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================

  localparam int REGION_W = 3;
  localparam int APB_STATE_W = 2;

  typedef enum logic [REGION_W-1:0] {
    REGION_NONE     = REGION_W'(0),
    REGION_GLOBAL   = REGION_W'(1),
    REGION_SUBFRAME = REGION_W'(2),
    REGION_PROFILE  = REGION_W'(3),
    REGION_TABLE    = REGION_W'(4)
  } region_e;

  typedef enum logic [APB_STATE_W-1:0] {
    APB_IDLE   = APB_STATE_W'(0),
    APB_ACCESS = APB_STATE_W'(1),
    APB_DATA   = APB_STATE_W'(2),
    APB_READY  = APB_STATE_W'(3)
  } apb_state_e;

  localparam logic [31:0] ID_WORD = {ID_MAGIC, ID_MAJOR, ID_MINOR};
  localparam logic [31:0] BUILD_WORD = {
    BUILD_TABLE_W'(TABLE_DEPTH),
    BUILD_PROFILES_W'(NUM_PROFILES),
    BUILD_DEVICES_W'(MAX_DEV),
    BUILD_TX_W'(NUM_TX)
  };
  localparam int ADDR_MSB = APB_ADDR_W - 1;
  localparam int GLOBAL_LSB = $clog2(REG_SF_BASE);
  localparam int SF_LSB = SF_ADDR_W + SUBFRAME_W;
  localparam int PROFILE_LSB = PRF_ADDR_W + PROFILE_IDX_W;
  localparam int TABLE_LSB = APB_WORD_LSB + TABLE_IDX_W;
  localparam logic [SF_ADDR_W-1:0] SF_UNUSED = 4'hC;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) begin
      mask[8*b+:8] = {8{strobe[b]}};
    end
    return mask;
  endfunction

  // ==========================================================================
  // Address decode (setup cycle)
  // ==========================================================================

  region_e decode_region;
  logic    decode_read_only;
  logic    decode_shadowed;
  logic    decode_commit;
  logic    decode_entry;

  always_comb begin
    decode_region    = REGION_NONE;
    decode_read_only = 1'b0;
    decode_shadowed  = 1'b0;
    decode_commit    = 1'b0;
    decode_entry     = (int'(i_paddr[APB_WORD_LSB+:TABLE_IDX_W]) < TABLE_DEPTH);

    if (i_paddr[APB_WORD_LSB-1:0] == '0) begin
      if (i_paddr[ADDR_MSB:TABLE_LSB] == REG_TABLE_BASE[ADDR_MSB:TABLE_LSB]) begin
        decode_region = REGION_TABLE;
      end else if (i_paddr[ADDR_MSB:GLOBAL_LSB] == '0) begin
        case (i_paddr)
          REG_ID, REG_BUILD, REG_STATUS, REG_CFG_ERR, REG_IRQ_RAW, REG_FRAME_STATUS,
          REG_CSYNC_STATUS, REG_CSYNC_PHI, REG_CSYNC_DELAY, REG_PWR_STATUS,
          REG_TIME_LO, REG_TIME_HI, REG_TIME_FRAC,
          REG_TS_STATUS, REG_TS_TIME_LO, REG_TS_TIME_HI, REG_TS_INFO: begin
            decode_region    = REGION_GLOBAL;
            decode_read_only = 1'b1;
          end
          REG_CTRL, REG_IRQ_EN, REG_IRQ_STATUS, REG_LATE_COUNT, REG_LATE_CAUSE,
          REG_OVERRUN_COUNT, REG_CSYNC_ERR_CNT, REG_TS_POP,
          REG_DEEP_IDLE_FLAG, REG_DEEP_IDLE_CNT: begin
            decode_region = REGION_GLOBAL;
          end
          REG_COMMIT: begin
            decode_region = REGION_GLOBAL;
            decode_commit = 1'b1;
          end
          REG_FRAME_CFG, REG_FRAME_COUNT, REG_FRAME_PERIOD,
          REG_TX_TIMING, REG_RX_TIMING, REG_ADC_CFG, REG_CSYNC_CFG, REG_FS_LATENCY,
          REG_PWR_LAT_PLL, REG_PWR_LAT_TX, REG_PWR_LAT_RX, REG_PWR_LAT_ADC,
          REG_PWR_HOLD, REG_PWR_IDLE, REG_PWR_FORCE,
          REG_TIME_LOAD_LO, REG_TIME_LOAD_HI, REG_TS_CFG: begin
            decode_region   = REGION_GLOBAL;
            decode_shadowed = 1'b1;
          end
          default: ;
        endcase
      end else if ((i_paddr[ADDR_MSB:SF_LSB] == REG_SF_BASE[ADDR_MSB:SF_LSB])
                   && (i_paddr[SF_ADDR_W-1:0] != SF_UNUSED)) begin
        decode_region   = REGION_SUBFRAME;
        decode_shadowed = 1'b1;
      end else if (i_paddr[ADDR_MSB:PROFILE_LSB] == REG_PROFILE_BASE[ADDR_MSB:PROFILE_LSB]) begin
        decode_region   = REGION_PROFILE;
        decode_shadowed = 1'b1;
      end
    end
  end

  // ==========================================================================
  // APB transfer control
  // ==========================================================================

  apb_state_e                  state_r;
  region_e                     region_r;
  logic                        read_only_r;
  logic                        shadowed_r;
  logic                        commit_r;
  logic                        entry_r;
  logic                        write_r;
  logic       [APB_ADDR_W-1:0] addr_r;
  logic                        error_r;
  logic                        pready_r;
  logic                        pslverr_r;
  logic       [APB_DATA_W-1:0] prdata_r;
  logic                        time_latch_r;

  logic                        setup;
  logic                        access_error;
  logic                        table_access;
  logic                        table_wait;
  logic                        table_req;
  logic                        write_go;
  logic                        commit_busy_r;
  logic                        table_busy;
  logic       [APB_DATA_W-1:0] table_rdata;
  logic       [APB_DATA_W-1:0] read_data;
  logic       [APB_DATA_W-1:0] global_rdata_r;
  logic       [APB_DATA_W-1:0] subframe_rdata_r;
  logic       [APB_DATA_W-1:0] profile_rdata_r;

  assign setup = (state_r == APB_IDLE) && i_psel && !i_penable;

  // The commit flag cannot rise during a transfer, so the verdict taken in the
  // first access cycle holds until the ready cycle.
  assign access_error = (region_r == REGION_NONE)
                     || (write_r && read_only_r)
                     || (write_r && (shadowed_r || commit_r) && commit_busy_r)
                     || (write_r && (region_r == REGION_TABLE)
                         && (commit_busy_r || (i_pstrb != 4'hF)));

  assign table_access = (state_r == APB_ACCESS) && (region_r == REGION_TABLE)
                     && entry_r && !access_error;
  assign table_wait = table_access && table_busy;
  assign table_req = table_access && !table_busy && i_psel;

  assign write_go = pready_r && write_r && !pslverr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= APB_IDLE;
      region_r     <= REGION_NONE;
      read_only_r  <= 1'b0;
      shadowed_r   <= 1'b0;
      commit_r     <= 1'b0;
      entry_r      <= 1'b0;
      write_r      <= 1'b0;
      addr_r       <= '0;
      error_r      <= 1'b0;
      time_latch_r <= 1'b0;
    end else begin
      time_latch_r <= setup && !i_pwrite && (i_paddr == REG_TIME_LO);
      case (state_r)
        APB_IDLE: begin
          if (setup) begin
            state_r     <= APB_ACCESS;
            region_r    <= decode_region;
            read_only_r <= decode_read_only;
            shadowed_r  <= decode_shadowed;
            commit_r    <= decode_commit;
            entry_r     <= decode_entry;
            write_r     <= i_pwrite;
            addr_r      <= i_paddr;
          end
        end
        APB_ACCESS: begin
          error_r <= access_error;
          if (!i_psel) begin
            state_r <= APB_IDLE;
          end else if (!table_wait) begin
            state_r <= APB_DATA;
          end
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

  // Second read level, table data arrives here
  always_comb begin
    case (region_r)
      REGION_GLOBAL:   read_data = global_rdata_r;
      REGION_SUBFRAME: read_data = subframe_rdata_r;
      REGION_PROFILE:  read_data = profile_rdata_r;
      REGION_TABLE:    read_data = entry_r ? table_rdata : '0;
      default:         read_data = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
      prdata_r  <= '0;
    end else begin
      pready_r  <= (state_r == APB_DATA) && i_psel;
      pslverr_r <= (state_r == APB_DATA) && i_psel && error_r;
      prdata_r  <= ((state_r == APB_DATA) && !write_r && !error_r) ? read_data : '0;
    end
  end

  // Reset is synchronous, so the ready flop only clears at the first edge.
  // Gate it with the reset input to keep PREADY low from the start of reset.
  assign o_pready     = pready_r && i_rst_n;
  assign o_pslverr    = pslverr_r;
  assign o_prdata     = prdata_r;
  assign o_time_latch = time_latch_r;

  // ==========================================================================
  // Shadow and active configuration
  // ==========================================================================

  cfg_t                        cfg_shadow;
  profile_t [MAX_PROFILES-1:0] profile_shadow;
  logic                        swap;
  logic                        global_write;
  logic     [  APB_DATA_W-1:0] shadow_global_word;
  logic     [  APB_DATA_W-1:0] subframe_word;
  logic     [  APB_DATA_W-1:0] profile_word;

  assign global_write = write_go && (region_r == REGION_GLOBAL);

  fw_cfg_regs #(
    .NUM_TX      (NUM_TX),
    .NUM_PROFILES(NUM_PROFILES)
  ) u_regs (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_global_write   (global_write && shadowed_r),
    .i_subframe_write (write_go && (region_r == REGION_SUBFRAME)),
    .i_profile_write  (write_go && (region_r == REGION_PROFILE)),
    .i_addr           (addr_r),
    .i_wdata          (i_pwdata),
    .i_strobe         (i_pstrb),
    .i_swap           (swap),
    .o_shadow         (cfg_shadow),
    .o_shadow_profiles(profile_shadow),
    .o_active         (o_cfg),
    .o_active_profiles(o_profiles),
    .o_global_word    (shadow_global_word),
    .o_subframe_word  (subframe_word),
    .o_profile_word   (profile_word)
  );

  // The active copy of the next cycle, for values captured in a swap cycle
  assign o_cfg_next = swap ? cfg_shadow : o_cfg;

  // ==========================================================================
  // Commit and swap
  // ==========================================================================

  logic                    commit_go;
  logic                    check_done;
  logic                    check_pass;
  rule_e                   check_rule;
  logic  [ERR_INDEX_W-1:0] check_index;
  logic                    check_fail;
  logic                    swap_pending_r;
  logic                    err_failed_r;
  rule_e                   err_rule_r;
  logic  [ERR_INDEX_W-1:0] err_index_r;

  assign commit_go  = global_write && commit_r && i_pstrb[0] && i_pwdata[0];
  assign check_fail = check_done && !check_pass;
  assign swap       = swap_pending_r && !i_frame_busy && !table_busy;

  fw_cfg_check #(
    .MAX_DEV     (MAX_DEV),
    .NUM_PROFILES(NUM_PROFILES),
    .TABLE_DEPTH (TABLE_DEPTH)
  ) u_check (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_start   (commit_go),
    .i_cfg     (cfg_shadow),
    .i_profiles(profile_shadow),
    .o_done    (check_done),
    .o_pass    (check_pass),
    .o_rule    (check_rule),
    .o_index   (check_index)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_busy_r  <= 1'b0;
      swap_pending_r <= 1'b0;
      err_failed_r   <= 1'b0;
      err_rule_r     <= RULE_NONE;
      err_index_r    <= '0;
    end else begin
      if (commit_go) begin
        commit_busy_r <= 1'b1;
      end else if (check_fail || swap) begin
        commit_busy_r <= 1'b0;
      end

      if (check_done && check_pass) begin
        swap_pending_r <= 1'b1;
      end else if (swap) begin
        swap_pending_r <= 1'b0;
      end

      if (check_done) begin
        err_failed_r <= !check_pass;
        err_rule_r   <= check_pass ? RULE_NONE : check_rule;
        err_index_r  <= check_pass ? '0 : check_index;
      end
    end
  end

  // ==========================================================================
  // Chirp table
  // ==========================================================================

  fw_cfg_table #(
    .TABLE_DEPTH(TABLE_DEPTH)
  ) u_table (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_swap     (swap),
    .o_busy     (table_busy),
    .i_tbl_rd   (i_tbl_rd),
    .i_tbl_addr (i_tbl_addr),
    .o_tbl_rdata(o_tbl_rdata),
    .i_apb_req  (table_req),
    .i_apb_write(write_r),
    .i_apb_addr (addr_r[APB_WORD_LSB+:TABLE_IDX_W]),
    .i_apb_wdata(i_pwdata),
    .o_apb_rdata(table_rdata)
  );

  // ==========================================================================
  // Interrupts and counters
  // ==========================================================================

  logic [ NUM_IRQ-1:0] irq_events;
  logic [ NUM_IRQ-1:0] irq_raw;
  logic [ NUM_IRQ-1:0] irq_enable;
  logic [ NUM_IRQ-1:0] write_bits;
  logic [ COUNT_W-1:0] late_count;
  logic [NUM_LATE-1:0] late_cause;
  logic [ COUNT_W-1:0] overrun_count;
  logic [ COUNT_W-1:0] csync_err_count;
  logic [ NUM_IRQ-1:0] enable_bits;
  logic [ NUM_IRQ-1:0] raw_clear;
  logic [NUM_LATE-1:0] late_cause_clear;

  always_comb begin
    irq_events                  = i_irq_events;
    irq_events[IRQ_CFG_APPLIED] = swap;
    irq_events[IRQ_CFG_ERROR]   = check_fail;
  end

  assign write_bits = NUM_IRQ'(i_pwdata & strobe_mask(i_pstrb));
  assign enable_bits = NUM_IRQ'((32'(irq_enable) & ~strobe_mask(i_pstrb)) | write_bits);

  assign raw_clear = (global_write && (addr_r == REG_IRQ_STATUS)) ? write_bits : '0;
  assign late_cause_clear = (global_write && (addr_r == REG_LATE_CAUSE))
                          ? write_bits[NUM_LATE-1:0] : '0;

  fw_cfg_irq #(
    .CSYNC_ERR_W(CSYNC_ERR_W)
  ) u_irq (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_events          (irq_events),
    .i_late            (i_late),
    .i_overrun         (i_overrun),
    .i_csync_errors    (i_csync_errors),
    .i_raw_clear       (raw_clear),
    .i_enable_write    (global_write && (addr_r == REG_IRQ_EN)),
    .i_enable_wdata    (enable_bits),
    .i_late_count_clear(global_write && (addr_r == REG_LATE_COUNT)),
    .i_late_cause_clear(late_cause_clear),
    .i_overrun_clear   (global_write && (addr_r == REG_OVERRUN_COUNT)),
    .i_csync_err_clear (global_write && (addr_r == REG_CSYNC_ERR_CNT)),
    .o_raw             (irq_raw),
    .o_enable          (irq_enable),
    .o_late_count      (late_count),
    .o_late_cause      (late_cause),
    .o_overrun_count   (overrun_count),
    .o_csync_err_count (csync_err_count),
    .o_irq             (o_irq)
  );

  // ==========================================================================
  // Deep-idle flag and entry count
  // ==========================================================================

  logic               idle_flag_r;
  logic               idle_flag_clear;
  logic [COUNT_W-1:0] idle_count_r;
  logic [COUNT_W-1:0] idle_count_kept;
  logic               idle_entry;

  assign idle_entry      = i_pwr_status.deep_idle_entry;
  assign idle_flag_clear = global_write && (addr_r == REG_DEEP_IDLE_FLAG) && write_bits[0];
  assign idle_count_kept = (global_write && (addr_r == REG_DEEP_IDLE_CNT)) ? '0 : idle_count_r;

  // A clear keeps the entry of its own cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_flag_r  <= 1'b0;
      idle_count_r <= '0;
    end else begin
      idle_flag_r <= (idle_flag_r && !idle_flag_clear) || idle_entry;
      if (idle_entry && (idle_count_kept != '1)) begin
        idle_count_r <= idle_count_kept + COUNT_W'(1);
      end else begin
        idle_count_r <= idle_count_kept;
      end
    end
  end

  // ==========================================================================
  // Commands
  // ==========================================================================

  logic ctrl_write;
  logic cmd_start_r;
  logic cmd_stop_r;
  logic cmd_abort_r;
  logic cmd_round_r;
  logic ts_pop_r;

  assign ctrl_write = global_write && (addr_r == REG_CTRL) && i_pstrb[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_start_r <= 1'b0;
      cmd_stop_r  <= 1'b0;
      cmd_abort_r <= 1'b0;
      cmd_round_r <= 1'b0;
      ts_pop_r    <= 1'b0;
    end else begin
      cmd_start_r <= ctrl_write && i_pwdata[CTRL_START];
      cmd_stop_r  <= ctrl_write && i_pwdata[CTRL_STOP];
      cmd_abort_r <= ctrl_write && i_pwdata[CTRL_ABORT];
      cmd_round_r <= ctrl_write && i_pwdata[CTRL_ROUND];
      ts_pop_r    <= global_write && (addr_r == REG_TS_POP);
    end
  end

  assign o_cmd_start = cmd_start_r;
  assign o_cmd_stop  = cmd_stop_r;
  assign o_cmd_abort = cmd_abort_r;
  assign o_cmd_round = cmd_round_r;
  assign o_ts_pop    = ts_pop_r;

  // ==========================================================================
  // First read level
  // ==========================================================================

  logic [31:0] status_word;
  logic [31:0] global_word;

  always_comb begin
    status_word    = '0;
    status_word[0] = i_sched_status.run_active;
    status_word[1] = i_sched_status.frame_pending;
    status_word[2] = i_sched_status.frame_active;
    status_word[3] = i_sched_status.stop_pending;
    status_word[4] = commit_busy_r;
    status_word[5] = swap_pending_r;
    status_word[6] = table_busy;
    status_word[8] = i_csync_status.round_busy;
  end

  always_comb begin
    case (addr_r)
      REG_ID:            global_word = ID_WORD;
      REG_BUILD:         global_word = BUILD_WORD;
      REG_STATUS:        global_word = status_word;
      REG_CFG_ERR: begin
        global_word = {
          err_failed_r,
          (APB_DATA_W - 1 - CFG_ERR_INDEX_LSB)'(err_index_r),
          CFG_ERR_INDEX_LSB'(err_rule_r)
        };
      end
      REG_IRQ_RAW:       global_word = 32'(irq_raw);
      REG_IRQ_EN:        global_word = 32'(irq_enable);
      REG_IRQ_STATUS:    global_word = 32'(irq_raw & irq_enable);
      REG_LATE_COUNT:    global_word = late_count;
      REG_LATE_CAUSE:    global_word = 32'(late_cause);
      REG_OVERRUN_COUNT: global_word = overrun_count;
      REG_FRAME_STATUS:  global_word = i_sched_status.frames_done;
      REG_CSYNC_STATUS: begin
        global_word = 32'({
          i_csync_status.err_dn,
          i_csync_status.err_up,
          i_csync_status.round_busy,
          i_csync_status.delay_valid,
          i_csync_status.phi_valid
        });
      end
      REG_CSYNC_PHI:     global_word = 32'(i_csync_status.phi);
      REG_CSYNC_DELAY:   global_word = 32'(i_csync_status.delay);
      REG_CSYNC_ERR_CNT: global_word = csync_err_count;
      REG_PWR_STATUS: begin
        global_word = 32'({
          i_pwr_status.error,  // [15:12]
          i_pwr_status.settled,  // [11:8]
          i_pwr_status.ack,  // [7:4]
          i_pwr_status.req  // [3:0]
        });
      end
      REG_TIME_LO:       global_word = i_tbase_status.time_lo;
      REG_TIME_HI:       global_word = i_tbase_status.time_hi;
      REG_TIME_FRAC:     global_word = 32'(i_tbase_status.time_frac);
      REG_TS_STATUS: begin
        global_word = 32'({irq_raw[IRQ_TS_OVERFLOW], TS_STATUS_OVERFLOW'(i_tbase_status.ts_level)});
      end
      REG_TS_TIME_LO:    global_word = i_tbase_status.ts_time_lo;
      REG_TS_TIME_HI:    global_word = i_tbase_status.ts_time_hi;
      REG_TS_INFO:       global_word = i_tbase_status.ts_info;
      REG_DEEP_IDLE_CNT: global_word = idle_count_r;
      REG_DEEP_IDLE_FLAG: begin
        global_word = 32'(idle_flag_r);
      end
      default:           global_word = shadow_global_word;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (state_r == APB_ACCESS) begin
      global_rdata_r   <= global_word;
      subframe_rdata_r <= subframe_word;
      profile_rdata_r  <= profile_word;
    end
  end

  // ==========================================================================
  // Unused inputs
  // ==========================================================================

  // PPROT is ignored, and the overflow flag is read from IRQ_RAW instead
  logic unused_ok;
  assign unused_ok = ^{i_pprot, i_tbase_status.ts_overflow};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Clock and reset of the checks
  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  int unsigned access_cycles;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_psel || o_pready) begin
      access_cycles <= 0;
    end else if (i_penable) begin
      access_cycles <= access_cycles + 1;
    end
  end

  // Property terms
  logic waiting;

  assign waiting = i_psel && i_penable && !o_pready;

  a_ready_in_access :
  assert property (o_pready |-> i_psel && i_penable)
  else $error("fw_cfg: PREADY outside an access cycle");

  a_error_with_ready :
  assert property (o_pslverr |-> o_pready)
  else $error("fw_cfg: PSLVERR without PREADY");

  a_write_data_zero :
  assert property (o_pready && write_r |-> (o_prdata == '0))
  else $error("fw_cfg: PRDATA not zero on a write");

  a_register_waits :
  assert property (setup && (decode_region != REGION_TABLE) |=>
    !o_pready ##1 !o_pready ##1 o_pready)
  else $error("fw_cfg: register access without exactly two wait states");

  a_table_wait_bound :
  assert property (access_cycles <= 2 * TABLE_DEPTH + 8)
  else $error("fw_cfg: table access waited too long");

  a_master_holds :
  assert property (waiting |=> i_psel && i_penable && $stable(i_paddr) && $stable(i_pwrite))
  else $error("fw_cfg: APB master dropped a transfer");

  a_swap_idle :
  assert property (swap |-> !i_frame_busy && !table_busy && commit_busy_r)
  else $error("fw_cfg: swap while a frame is pending or running");

  a_shadow_frozen :
  assert property (commit_busy_r |=> $stable(cfg_shadow) && $stable(profile_shadow))
  else $error("fw_cfg: shadow copy changed while a commit is busy");

  a_commit_once :
  assert property (commit_go |-> !commit_busy_r)
  else $error("fw_cfg: commit started while busy");

  a_check_when_busy :
  assert property (check_done |-> commit_busy_r && !swap_pending_r)
  else $error("fw_cfg: verdict outside a commit");

  a_commands_pulse :
  assert property (o_cmd_start || o_cmd_stop || o_cmd_abort || o_cmd_round |=>
    !(o_cmd_start || o_cmd_stop || o_cmd_abort || o_cmd_round))
  else $error("fw_cfg: command longer than one cycle");

  a_idle_entry_flag :
  assert property (idle_entry |=> idle_flag_r && (idle_count_r != '0))
  else $error("fw_cfg: deep-idle entry not recorded");

  a_ts_level_range :
  assert property (int'(i_tbase_status.ts_level) <= TS_DEPTH)
  else $error("fw_cfg: timestamp level above TS_DEPTH");
`endif

endmodule
