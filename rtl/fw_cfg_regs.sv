// ============================================================================
// fw_cfg_regs.sv : shadow and active configuration store
// ============================================================================

module fw_cfg_regs
  import fw_pkg::*;
#(
  parameter int NUM_TX       = 4,
  parameter int NUM_PROFILES = 16
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  logic                        i_global_write,
  input  logic                        i_subframe_write,
  input  logic                        i_profile_write,
  input  logic     [  APB_ADDR_W-1:0] i_addr,
  input  logic     [  APB_DATA_W-1:0] i_wdata,
  input  logic     [             3:0] i_strobe,
  input  logic                        i_swap,
  output cfg_t                        o_shadow,
  output profile_t [MAX_PROFILES-1:0] o_shadow_profiles,
  output cfg_t                        o_active,
  output profile_t [MAX_PROFILES-1:0] o_active_profiles,
  output logic     [  APB_DATA_W-1:0] o_global_word,
  output logic     [  APB_DATA_W-1:0] o_subframe_word,
  output logic     [  APB_DATA_W-1:0] o_profile_word
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam logic [MAX_TX-1:0] TX_KEEP = MAX_TX'((1 << NUM_TX) - 1);

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [31:0] merge_bytes(input logic [31:0] old, input logic [31:0] data,
                                              input logic [3:0] strobe);
    logic [31:0] value;
    for (int b = 0; b < 4; b++) begin
      value[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return value;
  endfunction

  function automatic cfg_t cfg_reset();
    cfg_t value;
    value                   = '0;
    value.frame.src_sw      = 1'b1;
    value.frame.frame_count = COUNT_W'(1);
    for (int s = 0; s < MAX_SUBFRAMES; s++) begin
      value.sf[s].len    = SF_COUNT_W'(1);
      value.sf[s].loops  = SF_COUNT_W'(1);
      value.sf[s].bursts = SF_COUNT_W'(1);
    end
    value.txrx.adc_div      = ADC_DIV_W'(1);
    value.csync.role        = ROLE_SINGLE;
    value.csync.last        = 1'b1;
    value.csync.rounds      = ROUNDS_W'(1);
    value.csync.fs_latency  = CYC16_W'(128);
    value.pwr.ack_timeout   = '1;
    value.pwr.deep_idle_min = IDLE_MIN_W'(256);
    return value;
  endfunction

  function automatic profile_t profile_reset();
    profile_t value;
    value       = '0;
    value.idle  = TICKS_W'(16);
    value.steps = TICKS_W'(16);
    return value;
  endfunction

  function automatic logic [31:0] profile_word(input profile_t prf,
                                               input logic [PRF_ADDR_W-1:0] offset);
    logic [31:0] value;
    value = '0;
    case (offset)
      PRF_START:     value = prf.start;
      PRF_SLOPE:     value = prf.slope;
      PRF_TIMING:    value = {prf.steps, prf.idle};
      PRF_ADC:       value = {prf.adc_count, prf.adc_start};
      PRF_RET_SLOPE: value = prf.ret_slope;
      PRF_TX:        value = 32'(prf.tx_mask);
      PRF_PH_INIT: begin
        for (int t = 0; t < MAX_TX; t++) begin
          value[8*t+:PHASE_W] = prf.ph_init[t];
        end
      end
      PRF_PH_INC: begin
        for (int t = 0; t < MAX_TX; t++) begin
          value[8*t+:PHASE_W] = prf.ph_inc[t];
        end
      end
      default:       value = '0;
    endcase
    return value;
  endfunction

  // Fields beyond NUM_TX are dropped here, so the store never holds them
  function automatic profile_t profile_store(input profile_t prf,
                                             input logic [PRF_ADDR_W-1:0] offset,
                                             input logic [31:0] data, input logic [3:0] strobe);
    profile_t        next;
    logic     [31:0] value;
    next  = prf;
    value = merge_bytes(profile_word(prf, offset), data, strobe);
    case (offset)
      PRF_START:     next.start = value;
      PRF_SLOPE:     next.slope = value;
      PRF_TIMING: begin
        next.idle  = value[TICKS_W-1:0];
        next.steps = value[HALF_WORD_W+:TICKS_W];
      end
      PRF_ADC: begin
        next.adc_start = value[CYC16_W-1:0];
        next.adc_count = value[HALF_WORD_W+:CYC16_W];
      end
      PRF_RET_SLOPE: next.ret_slope = value;
      PRF_TX:        next.tx_mask = value[MAX_TX-1:0] & TX_KEEP;
      PRF_PH_INIT: begin
        for (int t = 0; t < MAX_TX; t++) begin
          next.ph_init[t] = (t < NUM_TX) ? value[8*t+:PHASE_W] : '0;
        end
      end
      PRF_PH_INC: begin
        for (int t = 0; t < MAX_TX; t++) begin
          next.ph_inc[t] = (t < NUM_TX) ? value[8*t+:PHASE_W] : '0;
        end
      end
      default:       ;
    endcase
    return next;
  endfunction

  function automatic logic [31:0] subframe_word(input subframe_t sf,
                                                input logic [SF_ADDR_W-1:0] offset);
    logic [31:0] value;
    case (offset)
      SF_RANGE:      value = {sf.len, sf.start};
      SF_REPEAT:     value = {sf.bursts, sf.loops};
      SF_BURST_IDLE: value = sf.burst_idle;
      default:       value = '0;
    endcase
    return value;
  endfunction

  function automatic subframe_t subframe_store(input subframe_t sf,
                                               input logic [SF_ADDR_W-1:0] offset,
                                               input logic [31:0] data, input logic [3:0] strobe);
    subframe_t        next;
    logic      [31:0] value;
    next  = sf;
    value = merge_bytes(subframe_word(sf, offset), data, strobe);
    case (offset)
      SF_RANGE: begin
        next.start = value[SF_START_W-1:0];
        next.len   = value[HALF_WORD_W+:SF_COUNT_W];
      end
      SF_REPEAT: begin
        next.loops  = value[SF_COUNT_W-1:0];
        next.bursts = value[HALF_WORD_W+:SF_COUNT_W];
      end
      SF_BURST_IDLE: next.burst_idle = value;
      default:       ;
    endcase
    return next;
  endfunction

  // ==========================================================================
  // Shadow and active configuration
  // ==========================================================================

  cfg_t            cfg_shadow_r;
  cfg_t            cfg_shadow_nxt;
  cfg_t            cfg_active_r;
  profile_t        profile_shadow_r[MAX_PROFILES];
  profile_t        profile_active_r[MAX_PROFILES];
  logic     [31:0] merged;

  // Register views of the packed fields
  logic     [31:0] word_frame_cfg;
  logic     [31:0] word_tx_timing;
  logic     [31:0] word_rx_timing;
  logic     [31:0] word_adc_cfg;
  logic     [31:0] word_csync_cfg;
  logic     [31:0] word_fs_latency;
  logic     [31:0] word_pwr_lat    [ NUM_DOMAINS];
  logic     [31:0] word_pwr_hold;
  logic     [31:0] word_pwr_idle;
  logic     [31:0] word_pwr_force;
  logic     [31:0] word_ts_cfg;

  // Casts zero-extend each field up to the field above it
  assign word_frame_cfg = 32'({
    cfg_shadow_r.frame.last_subframe,
    FRAME_LAST_SF_LSB'({cfg_shadow_r.frame.src_trig, cfg_shadow_r.frame.src_sw})
  });
  assign word_tx_timing = {
    HALF_WORD_W'(cfg_shadow_r.txrx.tx_lag),  // [27:16]
    HALF_WORD_W'(cfg_shadow_r.txrx.tx_lead)  // [11:0]
  };
  assign word_rx_timing = {
    HALF_WORD_W'(cfg_shadow_r.txrx.rx_lag),  // [27:16]
    HALF_WORD_W'(cfg_shadow_r.txrx.rx_lead)  // [11:0]
  };
  assign word_adc_cfg = 32'(cfg_shadow_r.txrx.adc_div);
  assign word_csync_cfg = 32'({
    cfg_shadow_r.csync.rounds,
    (CSYNC_ROUNDS_LSB - CSYNC_LAST)'({cfg_shadow_r.csync.auto_round, cfg_shadow_r.csync.last}),
    (CSYNC_LAST - CSYNC_POSITION_LSB)'(cfg_shadow_r.csync.position),
    CSYNC_POSITION_LSB'(cfg_shadow_r.csync.role)
  });
  assign word_fs_latency = 32'(cfg_shadow_r.csync.fs_latency);
  assign word_pwr_hold = {cfg_shadow_r.pwr.ack_timeout, cfg_shadow_r.pwr.hold_min};
  assign word_pwr_idle = {
    cfg_shadow_r.pwr.deep_idle_en,  // [31]
    (APB_DATA_W - 1)'(cfg_shadow_r.pwr.deep_idle_min)  // [23:0]
  };
  assign word_pwr_force = 32'(cfg_shadow_r.pwr.force_on);
  assign word_ts_cfg = 32'({
    cfg_shadow_r.tbase.ts_level,  // [12:8]
    TS_LEVEL_LSB'({
      cfg_shadow_r.tbase.time_align,  // [2]
      cfg_shadow_r.tbase.ts_chirp_en,  // [1]
      cfg_shadow_r.tbase.ts_frame_en  // [0]
    })
  });

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      word_pwr_lat[d] = {cfg_shadow_r.pwr.off_lat[d], cfg_shadow_r.pwr.wake_lat[d]};
    end
  end

  // Global and sub-frame writes
  always_comb begin
    cfg_shadow_nxt = cfg_shadow_r;
    merged         = '0;

    if (i_global_write) begin
      case (i_addr)
        REG_FRAME_CFG: begin
          merged                             = merge_bytes(word_frame_cfg, i_wdata, i_strobe);
          cfg_shadow_nxt.frame.src_sw        = merged[0];
          cfg_shadow_nxt.frame.src_trig      = merged[1];
          cfg_shadow_nxt.frame.last_subframe = merged[FRAME_LAST_SF_LSB+:SUBFRAME_W];
        end
        REG_FRAME_COUNT: begin
          cfg_shadow_nxt.frame.frame_count =
              merge_bytes(cfg_shadow_r.frame.frame_count, i_wdata, i_strobe);
        end
        REG_FRAME_PERIOD: begin
          cfg_shadow_nxt.frame.frame_period =
              merge_bytes(cfg_shadow_r.frame.frame_period, i_wdata, i_strobe);
        end
        REG_TX_TIMING: begin
          merged                      = merge_bytes(word_tx_timing, i_wdata, i_strobe);
          cfg_shadow_nxt.txrx.tx_lead = merged[LEAD_W-1:0];
          cfg_shadow_nxt.txrx.tx_lag  = merged[HALF_WORD_W+:LEAD_W];
        end
        REG_RX_TIMING: begin
          merged                      = merge_bytes(word_rx_timing, i_wdata, i_strobe);
          cfg_shadow_nxt.txrx.rx_lead = merged[LEAD_W-1:0];
          cfg_shadow_nxt.txrx.rx_lag  = merged[HALF_WORD_W+:LEAD_W];
        end
        REG_ADC_CFG: begin
          merged                      = merge_bytes(word_adc_cfg, i_wdata, i_strobe);
          cfg_shadow_nxt.txrx.adc_div = merged[ADC_DIV_W-1:0];
        end
        REG_CSYNC_CFG: begin
          merged                          = merge_bytes(word_csync_cfg, i_wdata, i_strobe);
          cfg_shadow_nxt.csync.role       = role_e'(merged[ROLE_W-1:0]);
          cfg_shadow_nxt.csync.position   = merged[CSYNC_POSITION_LSB+:POSITION_W];
          cfg_shadow_nxt.csync.last       = merged[CSYNC_LAST];
          cfg_shadow_nxt.csync.auto_round = merged[CSYNC_AUTO_ROUND];
          cfg_shadow_nxt.csync.rounds     = merged[CSYNC_ROUNDS_LSB+:ROUNDS_W];
        end
        REG_FS_LATENCY: begin
          merged                          = merge_bytes(word_fs_latency, i_wdata, i_strobe);
          cfg_shadow_nxt.csync.fs_latency = merged[CYC16_W-1:0];
        end
        REG_PWR_LAT_PLL, REG_PWR_LAT_TX, REG_PWR_LAT_RX, REG_PWR_LAT_ADC: begin
          merged = merge_bytes(word_pwr_lat[i_addr[APB_WORD_LSB+:DOMAIN_W]], i_wdata, i_strobe);
          cfg_shadow_nxt.pwr.wake_lat[i_addr[APB_WORD_LSB+:DOMAIN_W]] = merged[LAT_W-1:0];
          cfg_shadow_nxt.pwr.off_lat[i_addr[APB_WORD_LSB+:DOMAIN_W]] = merged[HALF_WORD_W+:LAT_W];
        end
        REG_PWR_HOLD: begin
          merged                         = merge_bytes(word_pwr_hold, i_wdata, i_strobe);
          cfg_shadow_nxt.pwr.hold_min    = merged[LAT_W-1:0];
          cfg_shadow_nxt.pwr.ack_timeout = merged[HALF_WORD_W+:LAT_W];
        end
        REG_PWR_IDLE: begin
          merged                           = merge_bytes(word_pwr_idle, i_wdata, i_strobe);
          cfg_shadow_nxt.pwr.deep_idle_min = merged[IDLE_MIN_W-1:0];
          cfg_shadow_nxt.pwr.deep_idle_en  = merged[31];
        end
        REG_PWR_FORCE: begin
          merged                      = merge_bytes(word_pwr_force, i_wdata, i_strobe);
          cfg_shadow_nxt.pwr.force_on = merged[NUM_DOMAINS-1:0];
        end
        REG_TIME_LOAD_LO: begin
          cfg_shadow_nxt.tbase.time_load[APB_DATA_W-1:0] =
              merge_bytes(cfg_shadow_r.tbase.time_load[APB_DATA_W-1:0], i_wdata, i_strobe);
        end
        REG_TIME_LOAD_HI: begin
          cfg_shadow_nxt.tbase.time_load[TIME_W-1:APB_DATA_W] =
              merge_bytes(cfg_shadow_r.tbase.time_load[TIME_W-1:APB_DATA_W], i_wdata, i_strobe);
        end
        REG_TS_CFG: begin
          merged                           = merge_bytes(word_ts_cfg, i_wdata, i_strobe);
          cfg_shadow_nxt.tbase.ts_frame_en = merged[0];
          cfg_shadow_nxt.tbase.ts_chirp_en = merged[1];
          cfg_shadow_nxt.tbase.time_align  = merged[2];
          cfg_shadow_nxt.tbase.ts_level    = merged[TS_LEVEL_LSB+:TS_LEVEL_W];
        end
        default: ;
      endcase
    end

    if (i_subframe_write) begin
      cfg_shadow_nxt.sf[i_addr[SF_ADDR_W+:SUBFRAME_W]] = subframe_store(
          cfg_shadow_r.sf[i_addr[SF_ADDR_W+:SUBFRAME_W]], i_addr[SF_ADDR_W-1:0], i_wdata, i_strobe);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_shadow_r <= cfg_reset();
      cfg_active_r <= cfg_reset();
    end else begin
      cfg_shadow_r <= cfg_shadow_nxt;
      if (i_swap) begin
        cfg_active_r <= cfg_shadow_r;
      end
    end
  end

  // Profiles the build lacks hold constant zero
  for (genvar p = 0; p < MAX_PROFILES; p++) begin : g_profile
    if (p < NUM_PROFILES) begin : g_stored
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          profile_shadow_r[p] <= profile_reset();
          profile_active_r[p] <= profile_reset();
        end else begin
          if (i_profile_write && (i_addr[PRF_ADDR_W+:PROFILE_IDX_W] == PROFILE_IDX_W'(p))) begin
            profile_shadow_r[p] <=
                profile_store(profile_shadow_r[p], i_addr[PRF_ADDR_W-1:0], i_wdata, i_strobe);
          end
          if (i_swap) begin
            profile_active_r[p] <= profile_shadow_r[p];
          end
        end
      end
    end else begin : g_absent
      assign profile_shadow_r[p] = '0;
      assign profile_active_r[p] = '0;
    end
  end

  always_comb begin
    for (int p = 0; p < MAX_PROFILES; p++) begin
      o_shadow_profiles[p] = profile_shadow_r[p];
      o_active_profiles[p] = profile_active_r[p];
    end
  end

  assign o_shadow = cfg_shadow_r;
  assign o_active = cfg_active_r;

  // ==========================================================================
  // Read views
  // ==========================================================================

  always_comb begin
    case (i_addr)
      REG_FRAME_CFG:    o_global_word = word_frame_cfg;
      REG_FRAME_COUNT:  o_global_word = cfg_shadow_r.frame.frame_count;
      REG_FRAME_PERIOD: o_global_word = cfg_shadow_r.frame.frame_period;
      REG_TX_TIMING:    o_global_word = word_tx_timing;
      REG_RX_TIMING:    o_global_word = word_rx_timing;
      REG_ADC_CFG:      o_global_word = word_adc_cfg;
      REG_CSYNC_CFG:    o_global_word = word_csync_cfg;
      REG_FS_LATENCY:   o_global_word = word_fs_latency;
      REG_PWR_LAT_PLL:  o_global_word = word_pwr_lat[DOM_PLL];
      REG_PWR_LAT_TX:   o_global_word = word_pwr_lat[DOM_TX];
      REG_PWR_LAT_RX:   o_global_word = word_pwr_lat[DOM_RX];
      REG_PWR_LAT_ADC:  o_global_word = word_pwr_lat[DOM_ADC];
      REG_PWR_HOLD:     o_global_word = word_pwr_hold;
      REG_PWR_IDLE:     o_global_word = word_pwr_idle;
      REG_PWR_FORCE:    o_global_word = word_pwr_force;
      REG_TIME_LOAD_LO: o_global_word = cfg_shadow_r.tbase.time_load[APB_DATA_W-1:0];
      REG_TIME_LOAD_HI: o_global_word = cfg_shadow_r.tbase.time_load[TIME_W-1:APB_DATA_W];
      REG_TS_CFG:       o_global_word = word_ts_cfg;
      default:          o_global_word = '0;
    endcase
  end

  assign o_subframe_word = subframe_word(
      cfg_shadow_r.sf[i_addr[SF_ADDR_W+:SUBFRAME_W]], i_addr[SF_ADDR_W-1:0]
  );
  assign o_profile_word = profile_word(
      o_shadow_profiles[i_addr[PRF_ADDR_W+:PROFILE_IDX_W]], i_addr[PRF_ADDR_W-1:0]
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Clock and reset of the checks
  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  // Property terms
  localparam int ACTIVE_W = $bits(cfg_active_r) + $bits(o_active_profiles);

  logic [ACTIVE_W-1:0] active_copy;

  assign active_copy = {cfg_active_r, o_active_profiles};

  a_active_on_swap :
  assert property ($past(i_rst_n) && !$stable(active_copy) |-> $past(i_swap))
  else $error("fw_cfg_regs: active copy changed outside a swap");

  a_single_region :
  assert property ($onehot0({i_global_write, i_subframe_write, i_profile_write}))
  else $error("fw_cfg_regs: write to more than one region");
`endif

endmodule
