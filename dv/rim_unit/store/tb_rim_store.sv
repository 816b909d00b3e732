// ============================================================================
// tb_rim_store.sv : unit testbench of the store and mask units
// ============================================================================

`timescale 1ns / 1ps

module tb_rim_store;
  import fw_rim_pkg::*;

  // ==========================================================================
  // Parameters
  // ==========================================================================

  parameter int NUM_RX = 4;
  parameter int DEPTH  = RIM_DEPTH;
  parameter int DELAY  = RIM_DELAY;
  parameter int CHIRPS = 300;

  localparam int LOOK       = (DELAY < RIM_LOOK) ? DELAY : RIM_LOOK;
  localparam int MAX_VEC    = 100000;
  localparam int MAX_CYC    = 1000000;
  localparam int MAX_ERRORS = 20;
  localparam int FLAG_LAT   = RIM_DET_LAT;
  localparam int WIDTH      = NUM_RX * RIM_SMP_W;

  // ==========================================================================
  // Vector plan
  // ==========================================================================

  int                      num_vec;
  int                      vec_cycle   [MAX_VEC];
  logic                    vec_first   [MAX_VEC];
  logic                    vec_last    [MAX_VEC];
  logic                    vec_err     [MAX_VEC];
  logic                    vec_sel     [MAX_VEC];
  logic [NUM_RX-1:0]       vec_det     [MAX_VEC];
  logic [WIDTH-1:0]        vec_data    [MAX_VEC];
  int                      vec_chirp   [MAX_VEC];
  int                      vec_pos     [MAX_VEC];
  int                      chirp_start [CHIRPS];
  int                      chirp_len   [CHIRPS];
  logic                    chirp_tag   [CHIRPS];
  int                      cycle_vec   [MAX_CYC];
  rim_settings_t [1:0]     active;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                                clk;
  logic                                rst_n;
  rim_vec_t                            in_vec;
  logic [WIDTH-1:0]                    in_data;
  rim_vec_t                            flag_vec;
  logic [NUM_RX-1:0]                   det;
  logic [DEPTH-1:0][NUM_RX-1:0]        flags;
  rim_launch_t                         launch;
  logic [WIDTH-1:0]                    rd_data;
  logic                                busy;
  rim_mask_info_t                      info;
  logic [NUM_RX-1:0]                   mask;
  logic [NUM_RX-1:0][RIM_DIST_W-1:0]   taper_dist;

  fw_rim_store #(
    .NUM_RX(NUM_RX),
    .DEPTH (DEPTH),
    .DELAY (DELAY)
  ) u_store (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_vec     (in_vec),
    .i_data    (in_data),
    .i_flag_vec(flag_vec),
    .i_det     (det),
    .o_flags   (flags),
    .o_launch  (launch),
    .o_rd_data (rd_data),
    .o_busy    (busy)
  );

  fw_rim_mask #(
    .NUM_RX(NUM_RX),
    .DEPTH (DEPTH),
    .DELAY (DELAY)
  ) u_mask (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_active(active),
    .i_launch(launch),
    .i_flags (flags),
    .o_info  (info),
    .o_mask  (mask),
    .o_dist  (taper_dist)
  );

  // ==========================================================================
  // Plan generation
  // ==========================================================================

  function automatic rim_settings_t random_settings(input rim_mode_e mode);
    rim_settings_t s;
    int            tapers[5] = '{0, 4, 8, 16, 32};
    s             = rim_settings_reset(NUM_RX);
    s.mode        = mode;
    s.pre         = RIM_PRE_W'($urandom_range(0, 3) == 0 ? $urandom_range(0, 63) :
                                                           $urandom_range(0, 6));
    s.post        = RIM_POST_W'($urandom_range(0, 3) == 0 ? $urandom_range(0, 255) :
                                                            $urandom_range(0, 6));
    s.taper       = RIM_TAPER_W'(tapers[$urandom_range(0, 4)]);
    s.gap         = RIM_GAP_W'($urandom_range(0, 3) == 0 ? 0 :
                               ($urandom_range(0, 2) == 0 ? $urandom_range(0, 63) :
                                                            $urandom_range(1, 16)));
    s.heavy_limit = RIM_RPT_W'($urandom_range(0, 40));
    // A shrunk build looks only LOOK vectors ahead
    if (LOOK < RIM_LOOK && int'(s.pre) + int'(s.taper) > LOOK) begin
      s.pre   = RIM_PRE_W'(int'(s.pre) % (LOOK / 2 + 1));
      s.taper = (LOOK - int'(s.pre) >= 4) ? RIM_TAPER_W'(4) : '0;
    end
    if (LOOK < RIM_GAP_MAX && int'(s.gap) > LOOK + 1) begin
      s.gap = RIM_GAP_W'(int'(s.gap) % (LOOK + 2));
    end
    return s;
  endfunction

  task automatic make_plan();
    int t;
    int burst;
    t       = 20;
    num_vec = 0;
    burst   = 0;
    for (int c = 0; c < CHIRPS; c++) begin
      int len;
      int kind;
      kind = $urandom_range(0, 9);
      if (kind < 4) begin
        len = $urandom_range(1, 6);
      end else if (kind < 8) begin
        len = $urandom_range(7, 160);
      end else begin
        len = $urandom_range(161, 400);
      end
      chirp_start[c] = num_vec;
      chirp_len[c]   = len;
      chirp_tag[c]   = (c != CHIRPS - 1) && ($urandom_range(0, 4) == 0);
      for (int n = 0; n < len; n++) begin
        int v;
        v = num_vec;
        vec_cycle[v] = t;
        vec_first[v] = (n == 0);
        vec_last[v]  = (n == len - 1) && !chirp_tag[c];
        vec_err[v]   = (n == 0) && (c != 0) && chirp_tag[c-1];
        vec_sel[v]   = c[0];
        vec_chirp[v] = c;
        vec_pos[v]   = n;
        for (int k = 0; k < WIDTH; k += 32) begin
          vec_data[v][k+:32] = $urandom();
        end
        if (burst == 0 && $urandom_range(0, 99) < 3) begin
          burst = $urandom_range(1, 12);
        end
        vec_det[v] = '0;
        for (int ch = 0; ch < NUM_RX; ch++) begin
          vec_det[v][ch] = (burst != 0) ? ($urandom_range(0, 2) != 0) : ($urandom_range(0, 199) == 0);
        end
        if (burst != 0) begin
          burst--;
        end
        num_vec++;
        case ($urandom_range(0, 19))
          0:       t += 1 + $urandom_range(1, 20);
          1:       t += 1 + $urandom_range(100, 300);
          default: t += 1;
        endcase
      end
      if ($urandom_range(0, 3) == 0) begin
        t += $urandom_range(0, 150);
      end
    end
    if (t + 400 > MAX_CYC || num_vec > MAX_VEC) begin
      fail("plan too long");
      finish_test();
    end
    for (int k = 0; k < MAX_CYC; k++) begin
      cycle_vec[k] = -1;
    end
    for (int v = 0; v < num_vec; v++) begin
      cycle_vec[vec_cycle[v]] = v;
    end
  endtask

  // ==========================================================================
  // Reference
  // ==========================================================================

  function automatic int ready_cycle(input int v);
    int c;
    int close_cycle;
    c = vec_chirp[v];
    if (chirp_tag[c]) begin
      close_cycle = vec_cycle[chirp_start[c] + chirp_len[c]];
    end else begin
      close_cycle = vec_cycle[chirp_start[c] + chirp_len[c] - 1];
    end
    if (vec_pos[v] + DELAY < chirp_len[c] && vec_cycle[v+DELAY] < close_cycle) begin
      close_cycle = vec_cycle[v+DELAY];
    end
    return close_cycle + FLAG_LAT + 1;
  endfunction

  // Detection of channel ch at position k of chirp c, none outside it
  function automatic logic det_at(input int c, input int k, input int ch);
    return (k >= 0) && (k < chirp_len[c]) && vec_det[chirp_start[c] + k][ch];
  endfunction

  // Nearest detections before and after position n, and whether they
  // bridge it
  function automatic logic ref_bridge(input int c, input int n, input int ch, input int gap,
                                      output int span);
    int prior;
    int later;
    prior = -1;
    later = -1;
    span  = 0;
    for (int k = n - 1; k >= 0; k--) begin
      if (det_at(c, k, ch)) begin
        prior = k;
        break;
      end
    end
    for (int k = n + 1; k < chirp_len[c]; k++) begin
      if (det_at(c, k, ch)) begin
        later = k;
        break;
      end
    end
    if (prior < 0 || later < 0) begin
      return 1'b0;
    end
    span = later - prior;
    return span <= gap;
  endfunction

  function automatic logic ref_near(input int v, input int ch);
    int            c;
    int            n;
    rim_settings_t s;
    c = vec_chirp[v];
    n = vec_pos[v];
    s = active[vec_sel[v]];
    for (int k = n - int'(s.post); k <= n + int'(s.pre); k++) begin
      if (det_at(c, k, ch)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic ref_mask(input int v, input int ch);
    int            span;
    rim_settings_t s;
    s = active[vec_sel[v]];
    if (s.mode != RIM_MODE_DETECT && s.mode != RIM_MODE_SUPPRESS) begin
      return 1'b0;
    end
    return ref_near(v, ch) || ref_bridge(vec_chirp[v], vec_pos[v], ch, int'(s.gap), span);
  endfunction

  // Bridge cases that the run must reach: a sample masked by the bridge
  // alone, one whose detections are exactly GAP apart, and an unmasked one
  // whose chirp ends less than GAP after the detection before it
  int bridge_alone;
  int bridge_exact;
  int bridge_cut;

  function automatic void count_bridge(input int v, input int ch);
    int            c;
    int            n;
    int            span;
    int            last_det;
    rim_settings_t s;
    c = vec_chirp[v];
    n = vec_pos[v];
    s = active[vec_sel[v]];
    if (s.mode != RIM_MODE_DETECT && s.mode != RIM_MODE_SUPPRESS) begin
      return;
    end
    if (ref_bridge(c, n, ch, int'(s.gap), span)) begin
      bridge_alone += int'(!ref_near(v, ch));
      bridge_exact += int'(span == int'(s.gap));
    end else if (!ref_near(v, ch)) begin
      last_det = -1;
      for (int k = n - 1; k >= 0; k--) begin
        if (det_at(c, k, ch)) begin
          last_det = k;
          break;
        end
      end
      bridge_cut += int'(last_det >= 0 && chirp_len[c] - 1 - last_det < int'(s.gap));
    end
  endfunction

  function automatic int ref_dist(input int v, input int ch);
    int            c;
    int            n;
    int            best;
    rim_settings_t s;
    c    = vec_chirp[v];
    n    = vec_pos[v];
    s    = active[vec_sel[v]];
    best = 0;
    if (ref_mask(v, ch) || (s.mode != RIM_MODE_DETECT && s.mode != RIM_MODE_SUPPRESS)) begin
      return 0;
    end
    for (int d = 1; d <= int'(s.taper); d++) begin
      if ((n - d >= 0 && ref_mask(v - d, ch)) || (n + d < chirp_len[c] && ref_mask(v + d, ch))) begin
        best = d;
        break;
      end
    end
    return best;
  endfunction

  // ==========================================================================
  // Clock, drive and capture
  // ==========================================================================

  int               cyc;
  int               launches;
  int               results;
  int               expect_launch;
  int               want_ready;
  int               vec_launch [MAX_VEC];
  logic [NUM_RX-1:0] vec_masked [MAX_VEC];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    int v;
    int f;
    cyc <= cyc + 1;
    v = (cyc + 1 < MAX_CYC) ? cycle_vec[cyc+1] : -1;
    f = (cyc + 1 - FLAG_LAT >= 0 && cyc + 1 < MAX_CYC) ? cycle_vec[cyc+1-FLAG_LAT] : -1;
    in_vec   <= '0;
    in_data  <= 'x;
    flag_vec <= '0;
    det      <= 'x;
    if (v >= 0) begin
      in_vec.valid     <= 1'b1;
      in_vec.first     <= vec_first[v];
      in_vec.last      <= vec_last[v];
      in_vec.err_close <= vec_err[v];
      in_vec.sel       <= vec_sel[v];
      in_vec.idx       <= RIM_IDX_W'(v);
      in_data          <= vec_data[v];
    end
    if (f >= 0) begin
      flag_vec.valid     <= 1'b1;
      flag_vec.first     <= vec_first[f];
      flag_vec.last      <= vec_last[f];
      flag_vec.err_close <= vec_err[f];
      flag_vec.sel       <= vec_sel[f];
      flag_vec.idx       <= RIM_IDX_W'(f);
      det                <= vec_det[f];
    end
  end

  `include "fw_rim_unit_result.svh"

  task automatic fail_vector(input string what, input int v);
    fail($sformatf("cycle %0d vector %0d (chirp %0d pos %0d len %0d): %s", cyc, v,
                   vec_chirp[v], vec_pos[v], chirp_len[vec_chirp[v]], what));
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cyc == MAX_CYC) begin
      fail($sformatf("watchdog after %0d cycles", cyc));
      finish_test();
    end
  end

  always @(negedge clk) begin
    if (rst_n && launch.valid) begin
      int v;
      int c;
      v = launches;
      c = vec_chirp[v];
      want_ready = ready_cycle(v);
      expect_launch = (v == 0 || want_ready > vec_launch[v-1] + 1) ? want_ready : vec_launch[v-1] + 1;
      vec_launch[v] = cyc;
      if (cyc != expect_launch) begin
        fail_vector($sformatf("launch in cycle %0d, expected %0d", cyc, expect_launch), v);
      end
      if (launch.idx != RIM_IDX_W'(v % DEPTH)) begin
        fail_vector($sformatf("launch slot %0d", launch.idx), v);
      end
      if (launch.first != vec_first[v] || launch.sel != vec_sel[v]) begin
        fail_vector("launch first or sel", v);
      end
      if (launch.last != (vec_pos[v] == chirp_len[c] - 1) ||
          launch.tag_error != (launch.last && chirp_tag[c])) begin
        fail_vector("launch last or tag error", v);
      end
      if (int'(launch.ahead) != ((chirp_len[c] - 1 - vec_pos[v] < LOOK) ?
                                 chirp_len[c] - 1 - vec_pos[v] : LOOK)) begin
        fail_vector($sformatf("ahead %0d", launch.ahead), v);
      end
      launches++;
    end
    if (rst_n && info.valid) begin
      int v;
      int c;
      v = results;
      c = vec_chirp[v];
      if (cyc != vec_launch[v] + RIM_MASK_LAT) begin
        fail_vector("mask latency", v);
      end
      if (rd_data !== vec_data[v]) begin
        fail_vector("read data", v);
      end
      if (info.first != vec_first[v] || info.last != (vec_pos[v] == chirp_len[c] - 1) ||
          info.sel != vec_sel[v]) begin
        fail_vector("info tags", v);
      end
      for (int ch = 0; ch < NUM_RX; ch++) begin
        count_bridge(v, ch);
        vec_masked[v][ch] = ref_mask(v, ch);
        if (mask[ch] != vec_masked[v][ch]) begin
          fail_vector($sformatf("mask of channel %0d is %0b", ch, mask[ch]), v);
        end
        if (int'(taper_dist[ch]) != ref_dist(v, ch)) begin
          fail_vector($sformatf("distance of channel %0d is %0d, expected %0d", ch, taper_dist[ch],
                                ref_dist(v, ch)), v);
        end
      end
      if (info.last) begin
        int masked_vec;
        int bursts;
        masked_vec = 0;
        bursts     = 0;
        for (int n = 0; n < chirp_len[c]; n++) begin
          int u;
          u = chirp_start[c] + n;
          if (|vec_masked[u]) begin
            masked_vec++;
            if (n == 0 || !(|vec_masked[u-1])) begin
              bursts++;
            end
          end
        end
        if (int'(info.rpt_masked) != masked_vec || int'(info.rpt_bursts) != bursts ||
            info.rpt_heavy != (masked_vec > int'(active[vec_sel[v]].heavy_limit)) ||
            info.tag_error != chirp_tag[c]) begin
          fail_vector($sformatf("report %0d %0d %0b, expected %0d %0d", info.rpt_masked,
                                info.rpt_bursts, info.rpt_heavy, masked_vec, bursts), v);
        end
      end else if (info.rpt_masked != '0 || info.rpt_bursts != '0 || info.rpt_heavy) begin
        fail_vector("report off the last vector", v);
      end
      results++;
    end
  end

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    errors = 0;
    start_test("store");
    $display("TEST %s seed=%0d NUM_RX=%0d DEPTH=%0d DELAY=%0d", test_name, seed, NUM_RX, DEPTH,
             DELAY);
    active[0] = random_settings(RIM_MODE_SUPPRESS);
    active[1] = random_settings(($urandom_range(0, 2) == 0) ? RIM_MODE_BYPASS : RIM_MODE_DETECT);
    $display("tb_rim_store: copy 0 pre %0d post %0d taper %0d gap %0d, copy 1 mode %0d pre %0d post %0d taper %0d gap %0d",
             active[0].pre, active[0].post, active[0].taper, active[0].gap, active[1].mode,
             active[1].pre, active[1].post, active[1].taper, active[1].gap);
    make_plan();
    cyc          = 0;
    bridge_alone = 0;
    bridge_exact = 0;
    bridge_cut   = 0;
    launches     = 0;
    results      = 0;
    rst_n        = 1'b0;
    in_vec       = '0;
    flag_vec     = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (cyc >= vec_cycle[num_vec-1] + 200);
    if (results != num_vec || launches != num_vec) begin
      fail($sformatf("%0d vectors, %0d launched, %0d results", num_vec, launches, results));
    end
    if (busy) begin
      fail("busy after the drain");
    end
    $display("tb_rim_store: %0d vectors in %0d chirps", num_vec, CHIRPS);
    $display("tb_rim_store: bridged alone %0d, at exactly GAP %0d, cut by the chirp's end %0d",
             bridge_alone, bridge_exact, bridge_cut);
    finish_test();
  end

endmodule
