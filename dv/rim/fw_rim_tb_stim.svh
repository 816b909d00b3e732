// ============================================================================
// fw_rim_tb_stim.svh : interference block stimulus and settings
// ============================================================================

// ============================================================================
// Chirp scenes
// ============================================================================

real       PI = 3.141592653589793;

spacing_e  spacing = SPACE_DENSE;
int        sigma_low = 8;
int        sigma_high = 2000;
int        clip_percent = 5;

function automatic int unsigned vector_gap();
  case (spacing)
    SPACE_DENSE:  return 1;
    SPACE_HALF:   return 2;
    SPACE_RANDOM: return rnd_chance(60) ? 1 : rnd_range(2, 5);
    default:      return rnd_range(1, 24);
  endcase
endfunction

// The noise floor of each channel holds over a scene, as the level expects
int        scene_sigma[MAX_RX] = '{100, 100, 100, 100};

function automatic void new_scene();
  int exponent;
  for (int c = 0; c < MAX_RX; c++) begin
    exponent       = int'(rnd_range(0, 8));
    scene_sigma[c] = int'(rnd_range(sigma_low, sigma_high)) >> (exponent > 5 ? exponent - 5 : 0);
  end
endfunction

function automatic int random_sigma(input int c);
  return scene_sigma[c] + rnd_signed(scene_sigma[c] / 8);
endfunction

function automatic void push_vector(input int unsigned gap, input bit first, input bit last,
                                    input int sample[MAX_RX]);
  vector_s v;
  v.gap   = gap == 0 ? 1 : gap;
  v.first = first;
  v.last  = last;
  v.data  = '0;
  for (int c = 0; c < MAX_RX; c++) v.data[SMP_W*c+:SMP_W] = 16'(clamp16(sample[c]));
  stream_q.push_back(v);
endfunction

// Burst positions of a chirp of length n as a list of start, length pairs
function automatic void place_bursts(input int n, input burst_e where, ref int starts[$],
                                     ref int lengths[$]);
  int count;
  starts.delete();
  lengths.delete();
  case (where)
    BURST_NONE: return;
    BURST_FIRST: begin
      starts.push_back(0);
      lengths.push_back(int'(rnd_range(1, n < 8 ? n : 8)));
    end
    BURST_LAST: begin
      lengths.push_back(int'(rnd_range(1, n < 8 ? n : 8)));
      starts.push_back(n - lengths[0]);
    end
    BURST_EDGES: begin
      starts.push_back(0);
      lengths.push_back(int'(rnd_range(1, n < 4 ? n : 4)));
      lengths.push_back(int'(rnd_range(1, n < 4 ? n : 4)));
      starts.push_back(n - lengths[1]);
    end
    default: begin
      count = where == BURST_MANY ? int'(rnd_range(2, 6)) : int'(rnd_range(1, 3));
      for (int i = 0; i < count; i++) begin
        lengths.push_back(int'(rnd_range(1, 100)));
        starts.push_back(int'(rnd_range(0, n > 1 ? n - 1 : 0)));
      end
    end
  endcase
endfunction

// Noise, a tone and a leakage tone on every channel, with bursts of a
// swept tone under a smooth envelope, and now and then a clipped sample
function automatic void add_chirp(input int n, input int unsigned gap, input burst_e where,
                                  input bit tag_last = 1'b1, input bit tag_first = 1'b1);
  int  sigma   [MAX_RX];
  real tone    [MAX_RX];
  real gain    [MAX_RX];
  real freq;
  real leak_freq;
  real leak    [MAX_RX];
  int  starts  [$];
  int  lengths [$];
  real burst_amp;
  int  sample  [MAX_RX];

  freq      = 0.02 + 0.4 * real'(rnd() % 1000) / 1000.0;
  leak_freq = 0.002 * real'(rnd_range(1, 5));
  for (int c = 0; c < MAX_RX; c++) begin
    sigma[c] = random_sigma(c);
    tone[c]  = rnd_chance(50) ? real'(sigma[c]) * real'(rnd_range(1, 5)) : 0.0;
    leak[c]  = rnd_chance(50) ? real'(sigma[c]) * real'(rnd_range(1, 30)) : 0.0;
    gain[c]  = 0.3 + real'(rnd() % 100) / 100.0;
  end
  place_bursts(n, where, starts, lengths);
  burst_amp = real'(rnd_range(200, 30000));

  for (int i = 0; i < n; i++) begin
    for (int c = 0; c < MAX_RX; c++) begin
      real value;
      value = real'(rnd_noise(sigma[c])) + tone[c] * $sin(2.0 * PI * freq * i + c)
              + leak[c] * $cos(2.0 * PI * leak_freq * i);
      foreach (starts[b]) begin
        if (i >= starts[b] && i < starts[b] + lengths[b]) begin
          int  k;
          real envelope;
          k        = i - starts[b];
          envelope = $sin(PI * (k + 0.5) / lengths[b]);
          value += gain[c] * burst_amp * envelope * $sin(0.3 * k + 0.01 * k * k + c);
        end
      end
      sample[c] = int'(value);
      if (rnd_chance(clip_percent) && rnd_chance(10)) begin
        case (rnd() % 3)
          0:       sample[c] = -32768;
          1:       sample[c] = 32767;
          default: sample[c] = rnd_signed(32767);
        endcase
      end
    end
    push_vector(i == 0 ? gap : vector_gap(), tag_first && i == 0, tag_last && i == n - 1,
                sample);
  end
endfunction

// Vectors outside any chirp, dropped by the block
function automatic void add_strays(input int count, input int unsigned gap,
                                   input bit tag_last = 1'b0);
  int sample[MAX_RX];
  for (int i = 0; i < count; i++) begin
    for (int c = 0; c < MAX_RX; c++) sample[c] = rnd_signed(32767);
    push_vector(i == 0 ? gap : vector_gap(), 1'b0, tag_last && rnd_chance(50), sample);
  end
endfunction

// Full-scale white samples, the stress case of the multiplier and the clip test
function automatic void add_white_chirp(input int n, input int unsigned gap, input int magnitude);
  int sample[MAX_RX];
  for (int i = 0; i < n; i++) begin
    for (int c = 0; c < MAX_RX; c++) sample[c] = rnd_signed(magnitude);
    if (rnd_chance(3)) sample[rnd() % MAX_RX] = -32768;
    push_vector(i == 0 ? gap : vector_gap(), i == 0, i == n - 1, sample);
  end
endfunction

function automatic burst_e random_bursts();
  case (rnd() % 8)
    0:       return BURST_NONE;
    1:       return BURST_FIRST;
    2:       return BURST_LAST;
    3:       return BURST_EDGES;
    4:       return BURST_MANY;
    default: return BURST_MID;
  endcase
endfunction

function automatic int unsigned random_chirp_gap(input int b2b_percent);
  if (rnd_chance(b2b_percent)) return 1;
  if (rnd_chance(50)) return rnd_range(2, 20);
  return rnd_range(21, 300);
endfunction

function automatic void random_chirps(input int count, input int min_len, input int max_len,
                                      input int b2b_percent);
  for (int i = 0; i < count; i++)
    add_chirp(int'(rnd_range(min_len, max_len)), random_chirp_gap(b2b_percent), random_bursts());
endfunction

// ============================================================================
// Settings
// ============================================================================

function automatic settings_s default_settings(input int unsigned mode = MODE_SUPPRESS);
  settings_s s;
  s.mode      = mode;
  s.ch_en     = CH_ALL;
  s.joint     = 1;
  s.votes     = 2;
  s.order     = 2;
  s.shift     = 8;
  s.carry     = 1;
  s.init      = 32'h3FFFF;
  s.mult      = 29;
  s.thr_floor = 8;
  s.clip      = 0;
  s.pre       = 3;
  s.post      = 3;
  s.taper     = 8;
  s.gap       = 0;
  s.heavy     = 64;
  return s;
endfunction

function automatic int unsigned random_taper();
  case (rnd() % 5)
    0:       return 0;
    1:       return 4;
    2:       return 8;
    3:       return 16;
    default: return 32;
  endcase
endfunction

function automatic int unsigned pick(input int unsigned low, input int unsigned high,
                                     input int edge_percent);
  if (rnd_chance(edge_percent)) return rnd_chance(50) ? low : high;
  return rnd_range(low, high);
endfunction

// GAP at 0, at either side of PRE + POST + 1 where the bridge starts to
// change the mask, at one of its limits or anywhere
function automatic int unsigned random_gap(input settings_s s, input int edge_percent);
  int unsigned span;
  span = s.pre + s.post + 1;
  case (rnd() % 6)
    0:       return 0;
    1:       return span > 63 ? 63 : span;
    2:       return span + 1 > 63 ? 63 : span + 1;
    3:       return pick(0, 63, edge_percent);
    default: return rnd_range(0, 63);
  endcase
endfunction

// Every field drawn, at one of its limits with the given share
function automatic settings_s random_settings(input int unsigned mode, input int edge_percent);
  settings_s s;
  s           = default_settings(mode);
  s.ch_en     = rnd_chance(70) ? CH_ALL : rnd() & CH_ALL;
  if (s.ch_en == 0 && rnd_chance(80)) s.ch_en = CH_ALL;
  s.joint     = rnd() & 1;
  s.votes     = rnd_range(0, 7) > 4 ? rnd_range(0, 2) : rnd_range(0, 7);
  s.order     = rnd_range(1, 2);
  s.shift     = rnd_chance(50) ? rnd_range(3, 5) : pick(3, 10, edge_percent);
  s.carry     = rnd_chance(70);
  case (rnd() % 6)
    0:       s.init = rnd_range(0, 64);
    1:       s.init = rnd_range(0, 32'h3FFFF) >> rnd_range(0, 10);
    default: s.init = 32'h3FFFF;
  endcase
  if (rnd_chance(edge_percent / 2)) s.mult = rnd_chance(50) ? 0 : 255;
  else s.mult = rnd_range(16, 48);
  s.thr_floor = rnd_chance(20) ? rnd_range(0, 32'h3FFFF) >> rnd_range(0, 17) : rnd_range(0, 64);
  s.clip      = rnd_chance(35) ? (rnd_chance(25) ? rnd_range(1, 32768) : rnd_range(16000, 32768)) : 0;
  s.pre       = pick(0, 63, edge_percent);
  s.post      = pick(0, 255, edge_percent);
  if (rnd_chance(60)) s.post = s.post > 40 ? rnd_range(0, 40) : s.post;
  s.taper     = random_taper();
  s.gap       = random_gap(s, edge_percent);
  s.heavy     = rnd_chance(30) ? rnd_range(0, 20) : rnd_range(0, 400);
  return s;
endfunction

// Unlisted bits set now and then, which the block must ignore
function automatic int unsigned noise_bits(input int unsigned keep);
  return rnd_chance(30) ? (rnd() & ~keep) : 0;
endfunction

task automatic write_settings(input settings_s s);
  wr(REG_MODE, s.mode | noise_bits(32'h3));
  wr(REG_CH_EN, s.ch_en | noise_bits(CH_ALL));
  wr(REG_DETECT, s.joint | (s.votes << 4) | (s.order << 8) | noise_bits(32'h371));
  wr(REG_LEVEL_CTRL, s.shift | (s.carry << 8) | noise_bits(32'h10F));
  wr(REG_LEVEL_INIT, s.init | noise_bits(32'h3FFFF));
  wr(REG_THR_MULT, s.mult | noise_bits(32'hFF));
  wr(REG_THR_FLOOR, s.thr_floor | noise_bits(32'h3FFFF));
  wr(REG_CLIP_LEVEL, (s.clip & 32'hFFFF) | noise_bits(32'hFFFF));
  wr(REG_MASK, s.pre | (s.post << 8) | (s.taper << 16) | (s.gap << 24) | noise_bits(32'h3F3F_FF3F));
  wr(REG_HEAVY_LIMIT, s.heavy | noise_bits(32'hFFFF));
endtask

// Waits until no change is pending. A change lands on a chirp start at least
// APPLY_GAP vectors after the last one, so short opener chirps are sent to
// carry it.
task automatic wait_not_pending(input longint limit = 200_000);
  longint start;
  start = cyc;
  while (info(INFO_PENDING) != 0 || info(INFO_APPLY_DUE) != 0) begin
    if (stream_q.size() == 0)
      add_chirp(int'(rnd_range(1, 140)), random_chirp_gap(30), BURST_NONE);
    idle_cycles(1);
    if (cyc - start > limit) begin
      fail("the change stayed pending");
      finish_test();
    end
  end
endtask

task automatic apply_settings(input settings_s s);
  wait_not_pending();
  write_settings(s);
  wr(REG_APPLY, 1 | noise_bits(1));
endtask

function automatic string describe(input settings_s s);
  return $sformatf("mode %0d en 0x%0x joint %0d votes %0d order %0d shift %0d carry %0d init %0d mult %0d floor %0d clip %0d pre %0d post %0d taper %0d gap %0d heavy %0d",
                   s.mode, s.ch_en, s.joint, s.votes, s.order, s.shift, s.carry, s.init, s.mult,
                   s.thr_floor, s.clip, s.pre, s.post, s.taper, s.gap, s.heavy);
endfunction

task automatic settle_settings(input settings_s s);
  note(describe(s));
  new_scene();
  apply_settings(s);
  wait_not_pending();
endtask

// ============================================================================
// Background register traffic
// ============================================================================

task automatic traffic_op(input int kind);
  case (rnd() % (kind == 0 ? 5 : 8))
    0:       check_reg(REG_STATUS);
    1:       check_reg(REG_CHIRP_COUNT + 4 * (rnd() % 6));
    2:       check_reg(REG_RPT_MASKED + 4 * (rnd() % 3));
    3:       check_reg(REG_IRQ_STATUS);
    4:       check_reg(REG_LEVEL + 4 * (rnd() % MAX_RX));
    5:       wr(REG_IRQ_STATUS, rnd() & IRQ_ALL);
    6:       wr(REG_CHIRP_COUNT + 4 * (rnd() % 6), rnd());
    default: wr(REG_IRQ_EN, rnd() & IRQ_ALL);
  endcase
  if (rnd_chance(30)) idle_cycles(int'(rnd_range(1, 30)));
endtask

task automatic run_traffic(input int kind);
  traffic_stop = 1'b0;
  fork
    begin
      while (stream_q.size() != 0) idle_cycles(1);
      traffic_stop = 1'b1;
    end
    begin
      while (!traffic_stop) traffic_op(kind);
    end
  join
endtask
