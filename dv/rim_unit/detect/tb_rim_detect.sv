// ============================================================================
// tb_rim_detect.sv : unit testbench of the input and detection units
// ============================================================================

module tb_rim_detect #(
    parameter int NUM_RX     = 4,
    parameter int NUM_CYCLES = 200000
);
  import fw_rim_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int HALF_PERIOD = 833;
  localparam int DATA_W      = NUM_RX * RIM_SMP_W;
  localparam int MAX_CYCLES  = 2 * NUM_CYCLES;
  localparam int MAX_ERRORS  = 20;
  localparam int NONE        = -1000000;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                                clk;
  logic                                rst_n;
  logic                                smp_valid;
  logic                                smp_first;
  logic                                smp_last;
  logic [DATA_W-1:0]                   smp_data;
  rim_settings_t                       shadow;
  logic                                pending;
  logic                                take;
  rim_settings_t [1:0]                 active;
  rim_vec_t                            in_vec;
  logic [DATA_W-1:0]                   in_data;
  rim_tag_events_t                     tag_events;
  logic                                open;
  rim_mode_e                           mode;
  rim_vec_t                            det_vec;
  logic [NUM_RX-1:0]                   det;
  logic [NUM_RX-1:0][RIM_LEVEL_W-1:0]  level;

  fw_rim_in #(
      .NUM_RX(NUM_RX)
  ) u_in (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_smp_valid (smp_valid),
      .i_smp_first (smp_first),
      .i_smp_last  (smp_last),
      .i_smp_data  (smp_data),
      .i_shadow    (shadow),
      .i_pending   (pending),
      .o_take      (take),
      .o_active    (active),
      .o_vec       (in_vec),
      .o_data      (in_data),
      .o_tag_events(tag_events),
      .o_open      (open),
      .o_mode      (mode)
  );

  fw_rim_detect #(
      .NUM_RX(NUM_RX)
  ) u_detect (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_active(active),
      .i_vec   (in_vec),
      .i_data  (in_data),
      .o_vec   (det_vec),
      .o_det   (det),
      .o_level (level)
  );

  // ==========================================================================
  // Reference: tags and settings copies
  // ==========================================================================

  typedef struct {
    rim_vec_t          vec;
    logic [NUM_RX-1:0] det;
  } expect_t;

  rim_settings_t   ref_copy       [2];
  logic            ref_sel;
  logic            ref_open;
  int              ref_accepted;
  int              ref_take_at;
  expect_t         det_queue      [$];

  // Detection state
  int              ref_level      [NUM_RX];
  longint          ref_sum        [NUM_RX];
  int              ref_count      [NUM_RX];
  logic            ref_pending    [NUM_RX];
  int              ref_pend_level [NUM_RX];
  int              ref_pend_at    [NUM_RX];
  int              ref_last_det   [NUM_RX];
  int              ref_starve     [NUM_RX];
  int              ref_prev1      [NUM_RX];
  int              ref_prev2      [NUM_RX];
  logic            ref_seen_any;
  int              ref_seen;
  int              ref_pos;

  int unsigned     settings_seed;
  logic            settings_seeded;
  int              cycle;
  int              vectors;
  int              seen_vectors;
  int              detections;
  int              level_changes;
  int              takes;
  int              carried_loads;
  int              starves;
  int              held_by_gap;

  `include "fw_rim_unit_result.svh"

  function automatic void ref_reset();
    ref_copy[0]  = rim_settings_reset(NUM_RX);
    ref_copy[1]  = rim_settings_reset(NUM_RX);
    ref_sel      = 1'b0;
    ref_open     = 1'b0;
    ref_accepted = 0;
    ref_take_at  = NONE;
    ref_seen_any = 1'b0;
    ref_seen     = 0;
    ref_pos      = 0;
    det_queue.delete();
    for (int c = 0; c < NUM_RX; c++) begin
      ref_level[c]   = int'(RIM_LEVEL_RESET);
      ref_sum[c]     = 0;
      ref_count[c]   = 0;
      ref_pending[c] = 1'b0;
      ref_last_det[c] = NONE;
      ref_starve[c]   = 0;
    end
  endfunction

  // Spec steps 1 to 5 for one accepted vector
  function automatic logic [NUM_RX-1:0] ref_detect(input rim_settings_t cfg, input logic first,
                                                   input logic [DATA_W-1:0] data);
    logic [NUM_RX-1:0] hit;
    logic [NUM_RX-1:0] result;
    int                h        [NUM_RX];
    int                x        [NUM_RX];
    int                order;
    int                votes;
    int                need;
    int                hold;
    logic              seen;

    order   = cfg.diff2 ? 2 : 1;
    ref_pos = first ? 0 : ref_pos + 1;
    for (int c = 0; c < NUM_RX; c++) begin
      x[c] = int'($signed(data[c*RIM_SMP_W+:RIM_SMP_W]));
      if (ref_pos < order) h[c] = 0;
      else if (order == 1) h[c] = x[c] - ref_prev1[c];
      else h[c] = x[c] - 2 * ref_prev1[c] + ref_prev2[c];
      if (h[c] < 0) h[c] = -h[c];
      ref_prev2[c] = ref_prev1[c];
      ref_prev1[c] = x[c];
    end

    seen   = (cfg.mode == RIM_MODE_DETECT) || (cfg.mode == RIM_MODE_SUPPRESS);
    result = '0;
    if (!seen) return result;
    seen_vectors++;

    // Step 1
    if (first) begin
      for (int c = 0; c < NUM_RX; c++) begin
        ref_sum[c]      = 0;
        ref_count[c]    = 0;
        ref_last_det[c] = NONE;
      end
      if (!cfg.level_carry || !ref_seen_any) begin
        for (int c = 0; c < NUM_RX; c++) begin
          ref_level[c]   = int'(cfg.level_init);
          ref_pending[c] = 1'b0;
          ref_starve[c]  = 0;
        end
      end else begin
        carried_loads++;
      end
      ref_seen_any = 1'b1;
    end

    // Step 2
    for (int c = 0; c < NUM_RX; c++) begin
      if (ref_pending[c] && (ref_seen - ref_pend_at[c] > RIM_LAG))
        fail($sformatf("reference: result of channel %0d overdue", c));
      if (ref_pending[c] && (ref_seen - ref_pend_at[c] == RIM_LAG)) begin
        if (ref_level[c] != ref_pend_level[c]) level_changes++;
        ref_level[c]   = ref_pend_level[c];
        ref_pending[c] = 1'b0;
      end
    end

    // Step 3
    votes = 0;
    for (int c = 0; c < NUM_RX; c++) begin
      longint thr;
      thr = (longint'(ref_level[c]) * longint'(cfg.thr_mult)) >>> 3;
      if (thr < longint'(cfg.thr_floor)) thr = longint'(cfg.thr_floor);
      hit[c] = cfg.ch_en[c] && ((longint'(h[c]) > thr) ||
               ((cfg.clip_level != 0) && ((x[c] < 0 ? -x[c] : x[c]) >= int'(cfg.clip_level))));
      votes += int'(hit[c]);
    end
    need = (cfg.votes == 0) ? 1 : int'(cfg.votes);
    if (!cfg.joint) result = hit;
    else if (votes >= need) result = cfg.ch_en[NUM_RX-1:0];

    // Steps 4 and 5, with the hold-off max(POST, GAP)
    hold = (cfg.gap > cfg.post) ? int'(cfg.gap) : int'(cfg.post);
    for (int c = 0; c < NUM_RX; c++) begin
      logic counted;
      counted = cfg.ch_en[c] && (ref_pos >= order);
      if (result[c]) ref_last_det[c] = ref_pos;
      if (counted && (ref_last_det[c] >= ref_pos - hold)
          && (ref_last_det[c] < ref_pos - int'(cfg.post))) begin
        held_by_gap++;
      end
      if (counted && (ref_last_det[c] < ref_pos - hold)) begin
        ref_starve[c] = 0;
        ref_sum[c] += h[c];
        ref_count[c]++;
        if (ref_count[c] == (1 << cfg.level_shift)) begin
          ref_pend_level[c] = int'(ref_sum[c] >> cfg.level_shift);
          ref_pend_at[c]    = ref_seen;
          ref_pending[c]    = 1'b1;
          ref_sum[c]        = 0;
          ref_count[c]      = 0;
        end
      end else if (counted) begin
        ref_starve[c]++;
        if (ref_starve[c] == RIM_STARVE) begin
          if (ref_pending[c]) fail($sformatf("reference: starve of channel %0d meets a result", c));
          ref_pend_level[c] = (1 << RIM_LEVEL_W) - 1;
          ref_pend_at[c]    = ref_seen;
          ref_pending[c]    = 1'b1;
          ref_sum[c]        = 0;
          ref_count[c]      = 0;
          ref_starve[c]     = 0;
          starves++;
        end
      end
    end
    ref_seen++;
    return result;
  endfunction

  // ==========================================================================
  // Stimulus: scene and settings
  // ==========================================================================

  int           chirp_left;
  logic         chirp_has_last;
  int           noise;
  int           burst_left;
  int           burst_amp;
  int           idle_left;
  int           loud_left;

  function automatic rim_settings_t random_settings();
    rim_settings_t s;
    int            pick;
    s = rim_settings_reset(NUM_RX);
    pick = $urandom_range(9);
    s.mode = (pick < 2) ? RIM_MODE_BYPASS : ((pick < 6) ? RIM_MODE_DETECT : RIM_MODE_SUPPRESS);
    s.ch_en = ($urandom_range(9) == 0) ? RIM_MAX_RX'($urandom) : '1;
    s.joint = 1'($urandom);
    s.votes = ($urandom_range(4) == 0) ? RIM_VOTES_W'($urandom) : RIM_VOTES_W'($urandom_range(2));
    s.diff2 = 1'($urandom);
    s.level_shift = ($urandom_range(3) == 0) ? RIM_SHIFT_W'($urandom_range(10, 3)) :
                                               RIM_SHIFT_W'($urandom_range(5, 3));
    s.level_carry = ($urandom_range(3) != 0);
    s.level_init = ($urandom_range(2) == 0) ? RIM_LEVEL_RESET : RIM_LEVEL_W'($urandom_range(3000));
    s.thr_mult = ($urandom_range(9) == 0) ? RIM_MULT_W'($urandom) : RIM_MULT_W'($urandom_range(40, 12));
    s.thr_floor = ($urandom_range(4) == 0) ? RIM_LEVEL_W'($urandom) : RIM_LEVEL_W'($urandom_range(40));
    s.clip_level = ($urandom_range(4) == 0) ? RIM_CLIP_W'($urandom_range(32768, 2000)) : '0;
    s.post = ($urandom_range(4) == 0) ? RIM_POST_W'($urandom) : RIM_POST_W'($urandom_range(6));
    s.gap = ($urandom_range(2) == 0) ? '0 : (($urandom_range(3) == 0) ? RIM_GAP_W'($urandom) :
                                                                        RIM_GAP_W'($urandom_range(12)));
    s.pre = RIM_PRE_W'($urandom);
    s.taper = RIM_TAPER_W'($urandom);
    s.heavy_limit = RIM_RPT_W'($urandom);
    return s;
  endfunction

  function automatic int sample_value();
    int v;
    v = 0;
    for (int k = 0; k < 4; k++) v += $urandom_range(2 * noise) - noise;
    if (burst_left > 0) v += $urandom_range(2 * burst_amp) - burst_amp;
    if ($urandom_range(999) == 0) v = ($urandom_range(1) == 0) ? 32767 : -32768;
    if (v > 32767) v = 32767;
    if (v < -32768) v = -32768;
    return v;
  endfunction

  task automatic drive_vector();
    smp_valid = 1'b0;
    smp_first = 1'b0;
    smp_last  = 1'b0;
    smp_data  = DATA_W'($urandom);
    if (idle_left > 0) begin
      idle_left--;
      return;
    end
    idle_left = ($urandom_range(3) == 0) ? $urandom_range(6) : 0;
    if (chirp_left == 0) begin
      // A stray vector now and then, otherwise a new chirp
      if ($urandom_range(29) == 0) begin
        smp_valid = 1'b1;
        smp_last  = 1'($urandom);
        return;
      end
      chirp_left     = ($urandom_range(9) == 0) ? $urandom_range(3000, 1) : $urandom_range(400, 1);
      chirp_has_last = ($urandom_range(7) != 0);
      noise          = ($urandom_range(3) == 0) ? $urandom_range(4000) : $urandom_range(300);
      // Now and then the noise steps up about 30 dB for a few long chirps,
      // which starves channels whose level was carried from a quiet chirp
      if (loud_left > 0) begin
        loud_left--;
        chirp_left = $urandom_range(1200, 500);
        noise      = $urandom_range(9000, 7000);
      end else if ($urandom_range(19) == 0) begin
        loud_left = $urandom_range(3, 2);
      end
      smp_first      = 1'b1;
    end
    if (burst_left > 0) burst_left--;
    else if ($urandom_range(150) == 0) begin
      burst_left = $urandom_range(100, 5);
      burst_amp  = $urandom_range(30000, 100);
    end
    smp_valid = 1'b1;
    chirp_left--;
    smp_last = (chirp_left == 0) && chirp_has_last;
    for (int c = 0; c < NUM_RX; c++) smp_data[c*RIM_SMP_W+:RIM_SMP_W] = RIM_SMP_W'(sample_value());
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================

  logic                              s_valid;
  logic                              s_first;
  logic                              s_last;
  logic [DATA_W-1:0]                 s_data;

  rim_vec_t                          vec_due;
  rim_tag_events_t                   events_due;
  logic                              open_due;
  rim_mode_e                         mode_due;
  int                                level_d1 [NUM_RX];
  int                                level_d2 [NUM_RX];

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == MAX_CYCLES) begin
      fail($sformatf("watchdog after %0d cycles", cycle));
      finish_test();
    end
  end

  always @(posedge clk) begin
    logic            accept;
    logic            take_now;
    rim_vec_t        vec_now;
    rim_tag_events_t events_now;
    expect_t         entry;

    if (!rst_n) begin
      ref_reset();
      s_valid    = 1'b0;
      vec_due    = '0;
      events_due = '0;
      open_due   = 1'b0;
      mode_due   = RIM_MODE_BYPASS;
      for (int c = 0; c < NUM_RX; c++) begin
        level_d1[c] = int'(RIM_LEVEL_RESET);
        level_d2[c] = int'(RIM_LEVEL_RESET);
      end
    end else begin
      // Outputs of the cycle that ends here
      if (in_vec !== vec_due) fail($sformatf("input vector %p, expected %p", in_vec, vec_due));
      if (tag_events !== events_due) fail("tag events differ");
      if (open !== open_due) fail($sformatf("o_open %b, expected %b", open, open_due));
      if (mode !== mode_due) fail($sformatf("o_mode %0d, expected %0d", mode, mode_due));
      for (int c = 0; c < NUM_RX; c++) begin
        if (level[c] !== RIM_LEVEL_W'(level_d2[c]))
          fail($sformatf("level %0d is %0d, expected %0d", c, level[c], level_d2[c]));
      end
      if (det_vec.valid) begin
        if (det_queue.size() == 0) fail("detection output without a vector");
        else begin
          entry = det_queue.pop_front();
          if (det_vec !== entry.vec) fail($sformatf("detection vector %p, expected %p", det_vec, entry.vec));
          if (det !== entry.det) begin
            fail($sformatf("vector %0d detection %b, expected %b", det_vec.idx, det, entry.det));
          end
          detections += int'(det != '0);
        end
      end else if (det !== '0) fail("detection without a vector");

      // Tag step of the vector registered at the edge before, with the
      // PENDING of this cycle
      level_d2   = level_d1;
      accept     = s_valid && (s_first || ref_open);
      take_now   = s_valid && s_first && pending && (ref_accepted - ref_take_at >= RIM_APPLY_GAP);
      vec_now    = '0;
      events_now = '0;
      events_now.stray       = s_valid && !s_first && !ref_open;
      events_now.early_first = s_valid && s_first && ref_open;
      if (take_now) begin
        ref_copy[!ref_sel] = shadow;
        ref_sel            = !ref_sel;
        ref_take_at        = ref_accepted;
        takes++;
      end
      if (accept) begin
        vec_now.valid     = 1'b1;
        vec_now.first     = s_first;
        vec_now.last      = s_last;
        vec_now.err_close = s_first && ref_open;
        vec_now.sel       = ref_sel;
        vec_now.idx       = RIM_IDX_W'(ref_accepted);
        ref_accepted++;
        ref_open    = !s_last;
        entry.vec   = vec_now;
        entry.det   = ref_detect(ref_copy[ref_sel], s_first, s_data);
        det_queue.push_back(entry);
        vectors++;
      end
      for (int c = 0; c < NUM_RX; c++) level_d1[c] = ref_level[c];
      vec_due    = vec_now;
      events_due = events_now;
      open_due   = ref_open;
      mode_due   = ref_copy[ref_sel].mode;
      s_valid    = smp_valid;
      s_first    = smp_first;
      s_last     = smp_last;
      s_data     = smp_data;
      // o_take is seen in the same cycle as the tag step
      if (take !== take_now) fail($sformatf("o_take %b, expected %b", take, take_now));
    end
  end

  // PENDING as the register unit keeps it. This process draws its settings
  // from its own generator, seeded once from the test's seed.
  always @(posedge clk) begin
    if (!settings_seeded) begin
      process::self().srandom(settings_seed);
      settings_seeded = 1'b1;
    end
    if (!rst_n) begin
      pending <= 1'b0;
      shadow  <= rim_settings_reset(NUM_RX);
    end else if (take) begin
      pending <= 1'b0;
    end else if (!pending && ($urandom_range(299) == 0)) begin
      pending <= 1'b1;
      shadow  <= random_settings();
    end
  end

  initial begin
    cycle         = 0;
    errors        = 0;
    vectors       = 0;
    seen_vectors  = 0;
    detections    = 0;
    level_changes = 0;
    takes         = 0;
    carried_loads = 0;
    starves       = 0;
    held_by_gap   = 0;
    chirp_left    = 0;
    burst_left    = 0;
    idle_left     = 0;
    loud_left     = 0;
    noise         = 100;
    burst_amp     = 0;
    rst_n         = 1'b0;
    smp_valid     = 1'b0;
    smp_first     = 1'b0;
    smp_last      = 1'b0;
    smp_data      = '0;
    start_test("detect");
    settings_seed   = $urandom;
    settings_seeded = 1'b0;
    $display("TEST %s seed=%0d NUM_RX=%0d", test_name, seed, NUM_RX);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < NUM_CYCLES; cycle++) begin
      @(negedge clk);
      drive_vector();
      // Two resets in the middle of traffic
      if ((cycle == NUM_CYCLES / 3) || (cycle == 2 * NUM_CYCLES / 3)) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n      = 1'b1;
        chirp_left = 0;
        loud_left  = 0;
        drive_vector();
      end
    end
    @(negedge clk);
    smp_valid = 1'b0;
    repeat (10) @(negedge clk);

    $display("vectors %0d, seen %0d, detections %0d, level changes %0d, takes %0d, carried %0d, starved %0d",
             vectors, seen_vectors, detections, level_changes, takes, carried_loads, starves);
    $display("vectors held off by GAP alone %0d", held_by_gap);
    if (det_queue.size() != 0) fail("vectors left without a detection output");
    if (detections < 100) fail("too few detections");
    if (level_changes < 100) fail("too few level changes");
    if (takes < 10) fail("too few settings changes");
    if (starves < 3) fail("too few starved channels");
    if (held_by_gap < 100) fail("too few vectors held off by GAP alone");
    finish_test();
  end

endmodule
