// ============================================================================
// fw_rim_tb_tests_gap.svh : interference block GAP bridge tests
// ============================================================================

`ifdef FW_TB_GROUP_GAP

// ============================================================================
// Placed detections
// ============================================================================

// Detections land on chosen vectors in one of two ways. PLACE_CLIP puts
// full-scale spikes on quiet samples with THR_FLOOR above every high-passed
// magnitude, so that the clip test alone hits. PLACE_STEP uses DIFF_ORDER 1
// without the clip test and toggles a channel between two levels far above
// THR_FLOOR, so that only the toggles hit.
typedef enum int {
  PLACE_CLIP,
  PLACE_STEP
} place_e;

localparam int PLACE_QUIET = 200;
localparam int SPIKE_LOW = 24000;
localparam int STEP_LEVEL = 12000;
localparam int STEP_FLOOR = 4000;

// Bridged samples that the placed chirps give, counted by the test itself
longint bridged_expected;
longint bridged_before;

function automatic settings_s placed_settings(input place_e place, input int unsigned mode);
  settings_s s;
  s       = random_settings(mode, 20);
  s.joint = 0;
  if (s.ch_en == 0) s.ch_en = CH_ALL;
  if (place == PLACE_CLIP) begin
    s.thr_floor = 32'h3FFFF;
    s.clip      = rnd_range(2000, 20000);
  end else begin
    s.order     = 1;
    s.clip      = 0;
    s.thr_floor = STEP_FLOOR;
    s.mult      = rnd_range(0, 64);
    s.carry     = 0;
    s.init      = rnd_range(0, 200);
  end
  return s;
endfunction

// Channels on which a placed hit becomes a detection
function automatic int unsigned placed_detections(input settings_s s, input int unsigned hits);
  int unsigned enabled;
  int          votes;
  if (s.mode == MODE_BYPASS) return 0;
  enabled = s.ch_en & CH_ALL;
  if (!s.joint) return hits & enabled;
  votes = s.votes == 0 ? 1 : int'(s.votes);
  return $countones(hits & enabled) >= votes ? enabled : 0;
endfunction

// A detection of channel c in [i - POST, i + PRE] of the chirp
function automatic bit placed_window(input settings_s s, input int unsigned dets[$], input int c,
                                     input int i);
  for (int j = i - int'(s.post); j <= i + int'(s.pre); j++)
    if (j >= 0 && j < dets.size() && dets[j][c]) return 1'b1;
  return 1'b0;
endfunction

// Samples that the bridge alone masks: those between two consecutive
// detections at most GAP apart that no PRE or POST window covers
function automatic longint placed_bridged(input settings_s s, input int unsigned dets[$]);
  longint count;
  int     previous;
  count = 0;
  for (int c = 0; c < NUM_RX; c++) begin
    previous = -1;
    for (int i = 0; i < dets.size(); i++) begin
      if (!dets[i][c]) continue;
      if (previous >= 0 && i - previous <= int'(s.gap))
        for (int k = previous + 1; k < i; k++) if (!placed_window(s, dets, c, k)) count++;
      previous = i;
    end
  end
  return count;
endfunction

// Bridged samples of a chirp with hits on the channels hits[i] of vector i
function automatic longint placed_count(input settings_s s, input int unsigned hits[$]);
  int unsigned dets[$];
  foreach (hits[i]) dets.push_back(placed_detections(s, hits[i]));
  return placed_bridged(s, dets);
endfunction

// One chirp with hits on the channels hits[i] of vector i. A step cannot
// hit on the first vector, whose high-passed magnitude is zero, so PLACE_STEP
// drops any hit there.
function automatic longint add_placed_chirp(input place_e place, input settings_s s,
                                            input int unsigned hits[$], input int unsigned gap,
                                            input bit tag_last = 1'b1);
  int     sample [MAX_RX];
  int     level  [MAX_RX];
  longint bridged;
  if (place == PLACE_STEP && hits.size() != 0) hits[0] = 0;
  bridged = placed_count(s, hits);
  bridged_expected += bridged;

  for (int c = 0; c < MAX_RX; c++) level[c] = rnd_chance(50) ? STEP_LEVEL : -STEP_LEVEL;
  for (int i = 0; i < hits.size(); i++) begin
    for (int c = 0; c < MAX_RX; c++) begin
      if (place == PLACE_CLIP) begin
        sample[c] = rnd_signed(PLACE_QUIET);
        if (hits[i][c])
          sample[c] = rnd_chance(50) ? int'(rnd_range(SPIKE_LOW, 32767))
                                     : -int'(rnd_range(SPIKE_LOW, 32768));
      end else begin
        if (hits[i][c]) level[c] = -level[c];
        sample[c] = level[c] + rnd_signed(PLACE_QUIET);
      end
    end
    push_vector(i == 0 ? gap : vector_gap(), i == 0, tag_last && i == hits.size() - 1, sample);
  end
  return bridged;
endfunction

function automatic int unsigned random_channels();
  int unsigned channels;
  channels = rnd() & CH_ALL;
  return channels == 0 ? CH_ALL : channels;
endfunction

// A pair of hits at the given distance on the vectors that follow
function automatic void plan_pair(ref int unsigned hits[$], input int distance,
                                  input int unsigned channels);
  hits.push_back(channels);
  repeat (distance - 1) hits.push_back(0);
  hits.push_back(rnd_chance(70) ? channels : random_channels());
endfunction

function automatic void plan_quiet(ref int unsigned hits[$], input int length);
  repeat (length) hits.push_back(0);
endfunction

// Pairs at each distance in turn, in random order, spaced so that neither a
// window nor a bridge joins two of them. The order is drawn from the bench's
// own source, since shuffle() differs between simulators.
function automatic void plan_pairs(input settings_s s, input int distances[$],
                                   ref int unsigned hits[$]);
  int spacing;
  for (int k = distances.size() - 1; k > 0; k--) begin
    int other;
    int swap;
    other            = int'(rnd() % (k + 1));
    swap             = distances[k];
    distances[k]     = distances[other];
    distances[other] = swap;
  end
  plan_quiet(hits, int'(rnd_range(0, s.pre + 4)));
  foreach (distances[k]) begin
    if (distances[k] < 1) continue;
    plan_pair(hits, distances[k], random_channels());
    spacing = int'(s.pre + s.post + s.gap) + 2 + int'(rnd_range(0, 20));
    plan_quiet(hits, spacing);
  end
endfunction

// Settings in effect, every earlier chirp out, and the bridge count restarted
task automatic start_placed(input settings_s s);
  settle_settings(s);
  wait_drained();
  bridged_before   = info(INFO_BRIDGED);
  bridged_expected = 0;
endtask

task automatic check_bridged(input string what);
  longint seen;
  wait_drained();
  seen = info(INFO_BRIDGED) - bridged_before;
  note($sformatf("%s: %0d bridged samples", what, seen));
  if (seen != bridged_expected)
    fail($sformatf("%s: the model bridged %0d samples, the placed detections give %0d", what,
                   seen, bridged_expected));
endtask

// PRE and POST that leave room for a bridge within GAP
function automatic settings_s narrow_windows(input settings_s s);
  int unsigned room;
  room   = s.gap >= 2 ? s.gap - 2 : 0;
  s.pre  = rnd_range(0, room / 2);
  s.post = rnd_range(0, room - s.pre);
  return s;
endfunction

// ============================================================================
// GAP values and distances
// ============================================================================

// GAP 0, 1, PRE + POST + 1, PRE + POST + 2 and 63 with pairs at the
// distances around each of them. Up to PRE + POST + 1 the bridge leaves the
// mask as it is.
task automatic test_gap_values();
  settings_s   s;
  int          distances [$];
  int unsigned hits      [$];
  int          span;
  for (int r = 0; r < 10; r++) begin
    place_e place;
    place  = r % 2 == 0 ? PLACE_CLIP : PLACE_STEP;
    s      = placed_settings(place, r % 3 == 2 ? MODE_DETECT : MODE_SUPPRESS);
    s.pre  = rnd_range(0, 12);
    s.post = rnd_range(0, 12);
    span   = int'(s.pre + s.post) + 1;
    case (r / 2)
      0:       s.gap = 0;
      1:       s.gap = 1;
      2:       s.gap = span;
      3:       s.gap = span + 1;
      default: s.gap = 63;
    endcase
    start_placed(s);
    spacing = r % 4 < 2 ? SPACE_DENSE : SPACE_RANDOM;
    for (int k = 0; k < 3; k++) begin
      distances = '{1, 2, 3, span - 1, span, span + 1, span + 2, s.gap - 1, s.gap, s.gap + 1,
                    s.gap + 2, int'(rnd_range(1, 70))};
      hits.delete();
      plan_pairs(s, distances, hits);
      void'(add_placed_chirp(place, s, hits, random_chirp_gap(50)));
    end
    check_bridged($sformatf("GAP %0d, PRE %0d, POST %0d", s.gap, s.pre, s.post));
    if (int'(s.gap) <= span && bridged_expected != 0)
      fail($sformatf("GAP %0d within PRE + POST + 1 = %0d changed the mask", s.gap, span));
    if (int'(s.gap) > span && bridged_expected == 0)
      fail($sformatf("GAP %0d above PRE + POST + 1 = %0d bridged nothing", s.gap, span));
  end
  check_regs();
  check_quiet();
endtask

// Detections exactly GAP apart, which are joined, and GAP + 1 apart, which
// are not
task automatic test_gap_exact();
  settings_s   s;
  int          distances [$];
  int unsigned hits      [$];
  for (int r = 0; r < 6; r++) begin
    place_e place;
    place = r % 3 == 2 ? PLACE_STEP : PLACE_CLIP;
    s     = placed_settings(place, r % 2 == 0 ? MODE_SUPPRESS : MODE_DETECT);
    s.gap = r == 0 ? 63 : (r == 1 ? 2 : rnd_range(2, 63));
    s     = narrow_windows(s);
    start_placed(s);
    spacing = r % 2 == 0 ? SPACE_DENSE : SPACE_RANDOM;
    for (int k = 0; k < 4; k++) begin
      distances.delete();
      repeat (4) begin
        distances.push_back(s.gap);
        distances.push_back(s.gap + 1);
      end
      hits.delete();
      plan_pairs(s, distances, hits);
      void'(add_placed_chirp(place, s, hits, random_chirp_gap(50)));
    end
    check_bridged($sformatf("pairs GAP %0d and GAP + 1 apart", s.gap));
    if (s.gap >= s.pre + s.post + 2 && bridged_expected == 0)
      fail("no pair GAP apart was bridged");
  end
  check_regs();
endtask

// ============================================================================
// Chirp boundaries
// ============================================================================

// A bridge that ends on a chirp's last vector, a pair GAP + 1 apart that
// ends there, and a detection near a chirp's end with the next one on the
// following chirp's first vector, which must not bridge. The next chirp
// starts in the cycle after the last vector, or closes the open chirp by
// its first vector.
task automatic test_gap_chirp_end();
  settings_s   s;
  int unsigned hits [$];
  for (int r = 0; r < 6; r++) begin
    s     = placed_settings(PLACE_CLIP, r % 2 == 0 ? MODE_SUPPRESS : MODE_DETECT);
    s.gap = r < 2 ? 63 : rnd_range(2, 63);
    s     = narrow_windows(s);
    if (r == 5) s.taper = 32;
    start_placed(s);
    spacing = r % 3 == 1 ? SPACE_RANDOM : SPACE_DENSE;
    for (int k = 0; k < 12; k++) begin
      int  lead;
      int  distance;
      bit  open_end;
      lead     = k % 3 == 0 ? int'(rnd_range(0, 20)) : int'(rnd_range(DELAY - 40, DELAY + 80));
      open_end = rnd_chance(40);
      case (k % 4)
        0:       distance = s.gap;
        1:       distance = s.gap + 1;
        2:       distance = int'(rnd_range(1, s.gap));
        default: distance = s.gap > 1 ? s.gap - 1 : 1;
      endcase

      // a pair whose second detection is the last vector
      hits.delete();
      plan_quiet(hits, lead);
      plan_pair(hits, distance, random_channels());
      void'(add_placed_chirp(PLACE_CLIP, s, hits, k == 0 ? 30 : 1, !open_end));

      // a detection short of the end, and the next chirp's first vector
      hits.delete();
      plan_quiet(hits, lead);
      hits.push_back(random_channels());
      plan_quiet(hits, int'(rnd_range(0, s.gap > 2 ? s.gap - 2 : 0)));
      void'(add_placed_chirp(PLACE_CLIP, s, hits, 1, rnd_chance(60)));
      hits.delete();
      hits.push_back(random_channels());
      plan_quiet(hits, int'(rnd_range(0, 2 * s.gap)));
      if (rnd_chance(50)) hits.push_back(random_channels());
      plan_quiet(hits, int'(rnd_range(0, 30)));
      void'(add_placed_chirp(PLACE_CLIP, s, hits, 1, !open_end));
    end
    hits.delete();
    plan_quiet(hits, 20);
    void'(add_placed_chirp(PLACE_CLIP, s, hits, 1));
    check_bridged($sformatf("chirp ends, GAP %0d", s.gap));
  end
  check_regs();
endtask

// Chirps shorter than GAP, with detections on their first and last vectors,
// on one of them, or inside, back to back and after a long chirp
task automatic test_gap_short_chirp();
  settings_s   s;
  int unsigned hits [$];
  for (int r = 0; r < 4; r++) begin
    s     = placed_settings(PLACE_CLIP, r == 3 ? MODE_DETECT : MODE_SUPPRESS);
    s.gap = r < 2 ? 63 : rnd_range(3, 62);
    s.pre = rnd_range(0, 3);
    s.post = rnd_range(0, 3);
    if (r == 1) s.taper = 32;
    start_placed(s);
    spacing = r % 2 == 0 ? SPACE_DENSE : SPACE_RANDOM;
    for (int n = 1; n < int'(s.gap); n++) begin
      if (n % 8 == 1) begin
        hits.delete();
        plan_quiet(hits, int'(rnd_range(DELAY + 1, 300)));
        void'(add_placed_chirp(PLACE_CLIP, s, hits, random_chirp_gap(60)));
      end
      hits.delete();
      plan_quiet(hits, n);
      case (rnd() % 4)
        0: begin
          hits[0]     = random_channels();
          hits[n - 1] = random_channels();
        end
        1:       hits[0] = random_channels();
        2:       hits[n - 1] = random_channels();
        default: begin
          hits[rnd() % n] = random_channels();
          hits[rnd() % n] = random_channels();
        end
      endcase
      void'(add_placed_chirp(PLACE_CLIP, s, hits, rnd_chance(70) ? 1 : random_chirp_gap(0)));
    end
    check_bridged($sformatf("chirps shorter than GAP %0d", s.gap));
  end
  check_regs();
endtask

// ============================================================================
// Windows of the largest PRE and POST
// ============================================================================

// Bridges beside PRE 63 and POST 255 runs, together and alone, at the chirp
// start, at its end and in the middle, with one channel bridged next to
// another's runs
task automatic test_gap_pre_post_max();
  settings_s   s;
  int          distances [$];
  int unsigned hits      [$];
  int unsigned windows   [5][2];
  windows = '{'{63, 255}, '{63, 0}, '{0, 255}, '{63, 255}, '{0, 0}};
  for (int r = 0; r < 5; r++) begin
    s       = placed_settings(PLACE_CLIP, r == 2 ? MODE_DETECT : MODE_SUPPRESS);
    s.pre   = windows[r][0];
    s.post  = windows[r][1];
    s.gap   = r == 3 ? rnd_range(1, 62) : 63;
    s.taper = r % 2 == 0 ? 32 : random_taper();
    start_placed(s);
    spacing = r % 2 == 0 ? SPACE_DENSE : SPACE_RANDOM;
    for (int k = 0; k < 3; k++) begin
      hits.delete();
      plan_pair(hits, int'(rnd_range(1, s.gap + 1)), random_channels());
      distances = '{1, s.gap, s.gap + 1, int'(rnd_range(2, 63)), int'(rnd_range(2, 63))};
      plan_pairs(s, distances, hits);
      plan_quiet(hits, int'(rnd_range(0, 40)));
      plan_pair(hits, int'(rnd_range(1, s.gap + 1)), random_channels());
      void'(add_placed_chirp(PLACE_CLIP, s, hits, random_chirp_gap(50)));
    end
    check_bridged($sformatf("PRE %0d POST %0d GAP %0d", s.pre, s.post, s.gap));
  end
  check_regs();
  check_quiet();
endtask

// ============================================================================
// Level hold-off
// ============================================================================

// Vectors of a ramp that falls by rate[c] a vector
function automatic void push_ramp(input int length, ref int value[MAX_RX], input int rate[MAX_RX]);
  int sample[MAX_RX];
  for (int i = 0; i < length; i++) begin
    for (int c = 0; c < MAX_RX; c++) begin
      value[c] -= rate[c];
      sample[c] = value[c];
    end
    push_vector(vector_gap(), 1'b0, 1'b0, sample);
  end
endfunction

function automatic void push_level(input int length, ref int value[MAX_RX], input int level,
                                   input bit first = 1'b0, input bit last = 1'b0);
  int sample[MAX_RX];
  for (int i = 0; i < length; i++) begin
    for (int c = 0; c < MAX_RX; c++) begin
      value[c]  = level;
      sample[c] = level;
    end
    push_vector(i == 0 && first ? 20 : vector_gap(), first && i == 0, last && i == length - 1,
                sample);
  end
endfunction

// A jump away from the ramp, large enough to hit whatever the ramp reached
function automatic void push_jump(ref int value[MAX_RX]);
  int sample[MAX_RX];
  for (int c = 0; c < MAX_RX; c++) begin
    value[c]  = value[c] >= 0 ? -20000 : 20000;
    sample[c] = value[c];
  end
  push_vector(vector_gap(), 1'b0, 1'b0, sample);
endfunction

// Every channel must read the given level, with the input idle
task automatic expect_levels(input int level[MAX_RX], input string where);
  int unsigned value;
  wait_stream();
  idle_cycles(QUIET + 2);
  for (int c = 0; c < NUM_RX; c++) begin
    rd(REG_LEVEL + 4 * c, value);
    if (value != level[c])
      fail($sformatf("%s: LEVEL[%0d] reads %0d, expected %0d", where, c, value, level[c]));
  end
endtask

// A burst whose hole falls below the threshold, with GAP above POST. The
// hole is a ramp of first differences below THR_FLOOR, so the level would
// take them up if the hole were clean. The level is read in the hole, before
// the detection that closes the bridge has been presented, and must still
// be zero, since the hold-off is GAP. Then a hole longer than GAP, whose
// vectors past the hold-off are clean, sets the level to the ramp's rate.
// Last, the edge of the hold-off: blocks start at a detection, the H vectors
// after it carry one rate and the rest another, so the first block takes
// effect exactly 16 vectors after the hold-off with the second rate alone.
// The final round has POST above GAP, where POST is the hold-off.
task automatic test_gap_clean();
  settings_s s;
  int        value  [MAX_RX];
  int        rate   [MAX_RX];
  int        second [MAX_RX];
  int        zero   [MAX_RX];
  int        hold;
  int        hole;
  int        pause;
  longint    held_before;
  for (int r = 0; r < 6; r++) begin
    s           = default_settings(r % 2 == 0 ? MODE_DETECT : MODE_SUPPRESS);
    s.ch_en     = CH_ALL;
    s.joint     = r >= 3;
    s.votes     = r == 3 ? 1 : NUM_RX;
    s.order     = 1;
    s.shift     = 3;
    s.carry     = 0;
    s.init      = 0;
    s.mult      = 8;
    s.thr_floor = 1000;
    s.clip      = 0;
    s.pre       = rnd_range(0, 8);
    s.post      = rnd_range(0, 20);
    s.gap       = r == 0 ? 63 : rnd_range(s.post + 26, 63);
    if (r == 5) begin
      s.post = rnd_range(30, 60);
      s.gap  = rnd_range(2, s.post - 1);
    end
    s.taper = random_taper();
    hold    = s.gap > s.post ? s.gap : s.post;
    settle_settings(s);
    wait_drained();
    held_before = info(INFO_HELD_OFF);
    spacing     = r % 3 == 2 ? SPACE_RANDOM : SPACE_DENSE;
    for (int c = 0; c < MAX_RX; c++) begin
      rate[c]   = int'(rnd_range(200, 500));
      second[c] = rate[c] > 350 ? rate[c] - int'(rnd_range(50, 150)) : rate[c] + int'(rnd_range(50, 150));
      zero[c]   = 0;
    end

    if (s.gap > s.post) begin
      // a hole within GAP, read before the bridge closes
      hole = int'(rnd_range(s.post + 25, s.gap - 1));
      push_level(40, value, 0, 1'b1);
      push_level(1, value, 20000);
      push_ramp(hole, value, rate);
      expect_levels(zero, $sformatf("hole of %0d within GAP %0d", hole, s.gap));
      push_jump(value);
      push_level(1, value, 0);
      push_level(s.gap + 40, value, 0);

      // a hole longer than GAP, read once a block of the ramp has taken effect
      pause = int'(s.gap) + 1 + 2 * (1 << s.shift) + LAG + 2;
      push_level(1, value, 20000);
      push_ramp(pause, value, rate);
      expect_levels(rate, $sformatf("hole longer than GAP %0d", s.gap));
      push_ramp(10, value, rate);
      push_jump(value);
      push_level(30, value, 0, 1'b0, 1'b1);
    end

    // the edge of the hold-off, with 32 clean vectors, four whole blocks,
    // ahead of the detection
    push_level(33, value, 0, 1'b1);
    push_level(1, value, 20000);
    push_ramp(hold, value, rate);
    push_ramp(2 * (1 << s.shift) - 1, value, second);
    expect_levels(zero, $sformatf("hold-off %0d, one vector before the first block takes effect",
                                  hold));
    push_ramp(1, value, second);
    expect_levels(second, $sformatf("hold-off %0d, as the first block takes effect", hold));
    push_ramp(8, value, second);
    push_jump(value);
    push_level(20, value, 0, 1'b0, 1'b1);
    wait_drained();
    check_quiet();
    if (s.gap > s.post && info(INFO_HELD_OFF) == held_before)
      fail("no vector was held off by GAP alone");
  end
  check_regs();
endtask

// ============================================================================
// Joint detections
// ============================================================================

// Bridges of joint detections with VOTES 1, VOTES 0 taken as one, and VOTES
// equal to NUM_RX, where a hit missing on one channel is no detection
task automatic test_gap_joint();
  settings_s   s;
  int          distances [$];
  int unsigned hits      [$];
  for (int r = 0; r < 6; r++) begin
    s       = placed_settings(PLACE_CLIP, r % 2 == 0 ? MODE_SUPPRESS : MODE_DETECT);
    s.joint = 1;
    case (r)
      0, 1:    s.votes = 1;
      2:       s.votes = 0;
      default: s.votes = NUM_RX;
    endcase
    s.ch_en = r == 5 ? rnd_range(1, CH_ALL - 1) : CH_ALL;
    s.gap   = r == 0 ? 63 : rnd_range(4, 63);
    s       = narrow_windows(s);
    start_placed(s);
    spacing = r % 2 == 0 ? SPACE_DENSE : SPACE_RANDOM;
    for (int k = 0; k < 4; k++) begin
      distances = '{s.gap, s.gap + 1, int'(rnd_range(1, s.gap)), int'(rnd_range(1, s.gap)),
                    int'(rnd_range(1, s.gap))};
      hits.delete();
      plan_pairs(s, distances, hits);
      foreach (hits[i]) if (hits[i] != 0 && rnd_chance(40)) hits[i] = CH_ALL;
      void'(add_placed_chirp(PLACE_CLIP, s, hits, random_chirp_gap(50)));
    end
    check_bridged($sformatf("JOINT with VOTES %0d, CH_EN 0x%0x, GAP %0d", s.votes, s.ch_en,
                            s.gap));
  end
  check_regs();
endtask

// ============================================================================
// Settings changes
// ============================================================================

// GAP changed between two chirps, to a bridging value and back, with the
// chirps back to back. A MASK write while the change is pending is refused.
task automatic test_gap_apply();
  settings_s   s[2];
  int unsigned hits  [$];
  longint      count [2][$];
  int          base;
  bit          err;
  int unsigned mask_word;
  s[0]     = placed_settings(PLACE_CLIP, MODE_SUPPRESS);
  s[0].gap = rnd_range(0, 1);
  s[0].pre = rnd_range(0, 6);
  s[0].post = rnd_range(0, 6);
  s[1]     = s[0];
  s[1].gap = rnd_chance(50) ? 63 : rnd_range(s[0].pre + s[0].post + 2, 63);
  start_placed(s[0]);
  for (int r = 0; r < 4; r++) begin
    int from;
    int to;
    from    = r % 2;
    to      = 1 - from;
    spacing = r < 2 ? SPACE_DENSE : SPACE_RANDOM;
    wait_drained();
    bridged_before   = info(INFO_BRIDGED);
    bridged_expected = 0;
    count[0].delete();
    count[1].delete();
    base = chirp_id + 1;

    // each chirp counted under both settings, the sum taken once the
    // chirp that took the change is known
    for (int k = 0; k < 8; k++) begin
      int distances[$];
      distances = '{s[to].gap, s[to].gap + 1, s[from].gap + 1, int'(rnd_range(2, 63))};
      hits.delete();
      plan_pairs(s[to], distances, hits);
      count[to].push_back(placed_count(s[to], hits));
      count[from].push_back(add_placed_chirp(PLACE_CLIP, s[from], hits, 1));
    end
    while (chirp_id < base + 2) idle_cycles(1);
    mask_word = s[to].pre | (s[to].post << 8) | (s[to].taper << 16) | (s[to].gap << 24);
    wr(REG_MASK, mask_word);
    wr(REG_APPLY, 1);
    wr_err(REG_MASK, mask_word ^ 32'h0100_0000, err);
    if (!err) fail("MASK write accepted while the GAP change was pending");
    check_reg(REG_MASK);
    wait_drained();
    if (change_chirp < base + 3 || change_chirp >= base + 8) begin
      fail($sformatf("the GAP change landed on chirp %0d, outside chirps %0d to %0d",
                     change_chirp, base + 3, base + 7));
    end else begin
      bridged_expected = 0;
      for (int k = 0; k < 8; k++)
        bridged_expected += base + k >= change_chirp ? count[to][k] : count[from][k];
    end
    check_bridged($sformatf("GAP %0d to %0d at chirp %0d", s[from].gap, s[to].gap,
                            change_chirp - base));
    if (info(INFO_GAP) != s[to].gap) fail($sformatf("GAP %0d in effect, expected %0d",
                                                   info(INFO_GAP), s[to].gap));
  end
  check_regs();
endtask

// ============================================================================
// Random
// ============================================================================

// Random settings with GAP, narrow windows more often than not, placed and
// swept bursts, changes during traffic and resets. The draws of concurrent
// processes may come in another order in another simulator, so the first
// round, drawn before any of them, always opens with a chirp that bridges.
task automatic test_gap_random();
  settings_s   s;
  int unsigned hits [$];
  longint      bridged_start;
  bridged_start = info(INFO_BRIDGED);
  for (int r = 0; r < 8; r++) begin
    s = random_settings(rnd_chance(15) ? MODE_BYPASS : rnd_range(MODE_DETECT, MODE_SUPPRESS), 30);
    if (rnd_chance(70)) s.votes = rnd_range(0, NUM_RX);
    if (rnd_chance(70)) begin
      s.pre  = rnd_range(0, 8);
      s.post = rnd_range(0, 8);
      s.gap  = rnd_chance(70) ? rnd_range(s.pre + s.post + 2, 63) : random_gap(s, 30);
    end
    if (rnd_chance(70)) begin
      s.thr_floor = rnd_chance(50) ? 32'h3FFFF : rnd_range(500, 5000);
      s.clip      = rnd_range(2000, 20000);
    end
    if (r == 0) begin
      s     = placed_settings(PLACE_CLIP, rnd_range(MODE_DETECT, MODE_SUPPRESS));
      s.gap = rnd_range(2, 63);
      s     = narrow_windows(s);
    end
    settle_settings(s);
    case (rnd() % 3)
      0:       spacing = SPACE_DENSE;
      1:       spacing = SPACE_RANDOM;
      default: spacing = SPACE_SPARSE;
    endcase
    for (int k = 0; k < 6; k++) begin
      if (r == 0 && k == 0) begin
        int distances[$];
        distances = '{s.gap, s.gap, s.gap};
        hits.delete();
        plan_pairs(s, distances, hits);
        void'(add_placed_chirp(PLACE_CLIP, s, hits, 1));
      end else if (rnd_chance(60)) begin
        int distances[$];
        distances = '{s.gap, s.gap + 1, int'(rnd_range(1, 64)), int'(rnd_range(1, 64))};
        hits.delete();
        plan_pairs(s, distances, hits);
        void'(add_placed_chirp(PLACE_CLIP, s, hits, random_chirp_gap(50), rnd_chance(85)));
      end else begin
        add_chirp(int'(rnd_range(1, 500)), random_chirp_gap(50), random_bursts(), rnd_chance(85));
      end
    end
    fork
      run_traffic(1);
      begin
        if (rnd_chance(40)) begin
          idle_cycles(int'(rnd_range(1, 400)));
          if (rnd_chance(50)) wr(REG_MASK, rnd());
          else write_settings(random_settings(rnd() % 3, 30));
          wr(REG_APPLY, 1);
        end
      end
    join
    add_chirp(int'(rnd_range(1, 50)), 1, BURST_NONE);
    wait_drained();
    if (rnd_chance(15)) do_reset(int'(rnd_range(1, 4)));
  end
  add_chirp(30, 1, BURST_NONE);
  wait_drained();
  if (info(INFO_BRIDGED) == bridged_start) fail("no sample was bridged in the whole test");
  check_regs();
  check_quiet();
endtask

// ============================================================================
// Dispatch
// ============================================================================

task automatic run_test_gap(input string name, output bit found);
  found = 1'b1;
  case (name)
    "gap_values":       test_gap_values();
    "gap_exact":        test_gap_exact();
    "gap_chirp_end":    test_gap_chirp_end();
    "gap_short_chirp":  test_gap_short_chirp();
    "gap_pre_post_max": test_gap_pre_post_max();
    "gap_clean":        test_gap_clean();
    "gap_joint":        test_gap_joint();
    "gap_apply":        test_gap_apply();
    "gap_random":       test_gap_random();
    default:            found = 1'b0;
  endcase
endtask

`endif
