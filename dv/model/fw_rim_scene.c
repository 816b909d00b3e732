/* ========================================================================== */
/* fw_rim_scene.c : receive scene and range spectrum figures                  */
/* ========================================================================== */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fw_rim_scene.h"

/* ========================================================================== */
/* Constants                                                                  */
/* ========================================================================== */

#define PI              3.14159265358979323846
#define MAX_RX          FW_RIM_SCENE_MAX_RX
#define MAX_LEN         FW_RIM_SCENE_MAX_LEN
#define SLOTS           FW_RIM_SCENE_SLOTS
#define MAX_TONES       FW_RIM_SCENE_MAX_TONES
#define MAX_BURSTS      FW_RIM_SCENE_MAX_BURSTS
#define ORDER           2

/* Scene ranges */
#define SIGMA_MIN       60.0
#define SIGMA_MAX       80.0
#define TONE_DB_MAX     20.0
#define LEAK_DB_MIN     20.0
#define LEAK_DB_MAX     40.0
#define LEAK_F_MIN      (1.0 / 1024.0)
#define LEAK_F_MAX      (3.5 / 1024.0)
#define TONE_F_MIN      0.02
#define TONE_F_MAX      0.48
#define TONE_SPACING    (24.0 / 1024.0)
#define BURST_LEN_MIN   20
#define BURST_LEN_MAX   100
#define BURST_GAP       8
#define SWEEP_EDGE_MIN  0.35
#define GAIN_MIN        0.7
#define GAIN_MAX        1.0

/* Bursts set against the clean high-passed rms */
#define FULL_SCALE      30000.0
#define RELATIVE_DB_MAX 40.0
#define SWEEP_PEAK_MIN  1.0
#define RMS_MARGIN      1.2

/* Figure definitions */
#define PEAK_DB         15.0
#define STRONG_RMS      3.0
#define FLOOR_DB        30
#define FLOOR_COVER     100
#define LOSS_COVER      50
#define FLOOR_GUARD     8
#define TONE_HALF       2
#define FLOOR_LIMIT_DB  3.0
#define TONE_LIMIT_DB   0.5

/* ========================================================================== */
/* Types                                                                      */
/* ========================================================================== */

typedef struct {
  int    start;
  int    length;
  double db;
  double db_noise;
  double f0;
  double f1;
} burst_t;

typedef struct {
  double freq;
  double amplitude;
} tone_t;

typedef struct {
  int     id;
  int     length;
  int     tones;
  int     bursts;
  int     covered;
  burst_t burst[MAX_BURSTS];
  double  phase[MAX_TONES + 1][MAX_RX];
  int16_t x[MAX_LEN][MAX_RX];
  int16_t clean[MAX_LEN][MAX_RX];
  float   interference[MAX_LEN][MAX_RX];
  int16_t y[MAX_LEN][MAX_RX];
  uint8_t mask[MAX_LEN];
  int     outputs;
} chirp_t;

typedef struct {
  double strong;
  double caught;
  double bursts;
  double quiet;
  double falsely;
} tally_t;

/* ========================================================================== */
/* State                                                                      */
/* ========================================================================== */

static struct {
  int      nrx;
  int      taper;
  uint64_t rng;
  int      spare_valid;
  double   spare;
  int      next_id;
  int      trace;
  int      relative;

  /* segment */
  double   sigma;
  int      tones;
  tone_t   tone[MAX_TONES];
  tone_t   leak;

  /* figures */
  tally_t  tally[2];
  double   worst_burst;
  double   floor_runs;
  double   floor_worst;
  double   floor_sum;
  double   tone_worst;
  double   tone_count;
  double   loss_worst;
  double   loss_sum;
  double   loss_count;
  double   alone_worst;
  double   alone_sum;
  double   alone_count;
  double   control_raw;
  double   control_ref;
  double   control_min;
  double   floor_over;
  double   tone_over;
  double   mean_worst;
  double   mean_raw;
  double   mean_ref;
  double   clipped;
  double   mismatch;
  double   peak;
  double   intf_masked;
  double   intf_vectors;
  double   hp_rms_sum;
  double   hp_rms_count;
  double   chirps;
  double   sigma_min;
  double   sigma_max;
  double   noise_db_min;
  double   noise_db_max;
  double   spread_ref;
  double   spread_plain;
  double   spread_count;

  /* masked runs of bursts, and burst pairs */
  double   run_bursts;
  double   run_length;
  double   run_masked;
  double   run_all;
  double   run_holed;
  double   pairs;
  double   pairs_joined;
  double   pair_masked;
} s;

static chirp_t slot[SLOTS];
static int     weight[33][33];

/* ========================================================================== */
/* Random source                                                              */
/* ========================================================================== */

static uint64_t next64(void) {
  uint64_t z = (s.rng += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static double uniform(void) {
  return (double)(next64() >> 11) * (1.0 / 9007199254740992.0);
}

static double between(double low, double high) {
  return low + (high - low) * uniform();
}

static int pick(int low, int high) {
  if (high <= low) return low;
  return low + (int)(next64() % (uint64_t)(high - low + 1));
}

/* Box-Muller, one value kept for the next call */
static double gauss(void) {
  double u;
  double v;
  double r;
  if (s.spare_valid) {
    s.spare_valid = 0;
    return s.spare;
  }
  do {
    u = uniform();
  } while (u <= 0.0);
  v             = uniform();
  r             = sqrt(-2.0 * log(u));
  s.spare       = r * sin(2.0 * PI * v);
  s.spare_valid = 1;
  return r * cos(2.0 * PI * v);
}

/* ========================================================================== */
/* Range FFT                                                                  */
/* ========================================================================== */

static int power_of_two(int n) {
  return n >= 2 && (n & (n - 1)) == 0;
}

static void fft(double *re, double *im, int n) {
  for (int i = 1, j = 0; i < n; i++) {
    int bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) {
      double t = re[i];
      re[i]    = re[j];
      re[j]    = t;
      t        = im[i];
      im[i]    = im[j];
      im[j]    = t;
    }
  }
  for (int len = 2; len <= n; len <<= 1) {
    double angle = -2.0 * PI / len;
    for (int k = 0; k < len / 2; k++) {
      double wr = cos(angle * k);
      double wi = sin(angle * k);
      for (int i = k; i < n; i += len) {
        int    j  = i + len / 2;
        double xr = re[j] * wr - im[j] * wi;
        double xi = re[j] * wi + im[j] * wr;
        re[j]     = re[i] - xr;
        im[j]     = im[i] - xi;
        re[i]    += xr;
        im[i]    += xi;
      }
    }
  }
}

/* Power of bins 0 to n/2 after a periodic Hann window */
static void spectrum(const double *x, int n, double *power) {
  static double re[MAX_LEN];
  static double im[MAX_LEN];
  for (int i = 0; i < n; i++) {
    re[i] = x[i] * 0.5 * (1.0 - cos(2.0 * PI * i / n));
    im[i] = 0.0;
  }
  fft(re, im, n);
  for (int k = 0; k <= n / 2; k++) power[k] = re[k] * re[k] + im[k] * im[k];
}

/* ========================================================================== */
/* Mask and taper                                                             */
/* ========================================================================== */

/* Distance of every sample of one channel to its nearest masked sample, or
   -1 when the channel has none */
static void distances(const chirp_t *chirp, int c, int *dist) {
  int n    = chirp->length;
  int last = -1;
  for (int i = 0; i < n; i++) {
    if (chirp->mask[i] >> c & 1) last = i;
    dist[i] = last < 0 ? -1 : i - last;
  }
  last = -1;
  for (int i = n - 1; i >= 0; i--) {
    if (chirp->mask[i] >> c & 1) last = i;
    if (last >= 0 && (dist[i] < 0 || last - i < dist[i])) dist[i] = last - i;
  }
}

static int suppress(int x, int d, int taper) {
  if (d == 0) return 0;
  if (d > 0 && d <= taper) {
    int64_t product = (int64_t)x * weight[taper][d] + 16384;
    return (int)(product >= 0 ? product >> 15 : -((-product + 32767) >> 15));
  }
  return x;
}

/* ========================================================================== */
/* Scene                                                                      */
/* ========================================================================== */

void fw_rim_scene_init(int num_rx, int seed, int taper) {
  memset(&s, 0, sizeof(s));
  s.nrx         = num_rx < 1 ? 1 : (num_rx > MAX_RX ? MAX_RX : num_rx);
  s.taper       = taper;
  s.rng         = 0x5EED5CE4E0000000ull ^ (uint64_t)(uint32_t)seed;
  s.worst_burst  = 1.0;
  s.control_min  = 1e9;
  s.sigma_min    = 1e9;
  s.noise_db_min = 1e9;
  for (int i = 0; i < SLOTS; i++) slot[i].id = -1;
  for (int t = 4; t <= 32; t *= 2) {
    for (int d = 1; d <= t; d++) {
      double w     = sin(PI * d / (2.0 * (t + 1)));
      weight[t][d] = (int)floor(32768.0 * w * w + 0.5);
    }
  }
  fw_rim_scene_segment(0, 0);
}

/* Largest sample of the segment, in units of sigma, with the loudest burst
   allowed against the clean high-passed rms */
static double relative_peak(void) {
  double power = 6.0;
  double peak  = 4.0 + s.leak.amplitude / s.sigma;
  for (int t = 0; t <= s.tones; t++) {
    const tone_t *tone = t < s.tones ? &s.tone[t] : &s.leak;
    double        gain = 4.0 * pow(sin(PI * tone->freq), 2.0);
    double        a    = tone->amplitude / s.sigma;
    power += 0.5 * a * a * gain * gain;
    if (t < s.tones) peak += a;
  }
  return peak + pow(10.0, RELATIVE_DB_MAX / 20.0) * RMS_MARGIN * sqrt(power) / SWEEP_PEAK_MIN;
}

/* Strong high tones raise the high-passed rms by up to 40 dB, so the segment
   is scaled down until a burst 40 dB above that rms stays within 16 bits.
   Every level of the scene is set against sigma, so only the LSB size moves. */
static void fit_full_scale(void) {
  double limit = FULL_SCALE / relative_peak();
  if (limit < s.sigma) {
    double scale = limit / s.sigma;
    s.sigma          = limit;
    s.leak.amplitude *= scale;
    for (int t = 0; t < s.tones; t++) s.tone[t].amplitude *= scale;
  }
  if (s.sigma < s.sigma_min) s.sigma_min = s.sigma;
  if (s.sigma > s.sigma_max) s.sigma_max = s.sigma;
}

/* Noise, leakage and tones hold for a segment, so the levels carried from
   chirp to chirp stay valid; only the tone phases change per chirp */
void fw_rim_scene_segment(int tones_min, int tones_max) {
  s.sigma          = between(SIGMA_MIN, SIGMA_MAX);
  s.leak.freq      = between(LEAK_F_MIN, LEAK_F_MAX);
  s.leak.amplitude = s.sigma * sqrt(2.0) * pow(10.0, between(LEAK_DB_MIN, LEAK_DB_MAX) / 20.0);
  if (tones_max > MAX_TONES) tones_max = MAX_TONES;
  s.tones = pick(tones_min, tones_max);
  for (int t = 0; t < s.tones; t++) {
    int tries = 0;
    int clear;
    do {
      s.tone[t].freq = between(TONE_F_MIN, TONE_F_MAX);
      clear          = 1;
      for (int u = 0; u < t; u++)
        if (fabs(s.tone[u].freq - s.tone[t].freq) < TONE_SPACING) clear = 0;
    } while (!clear && ++tries < 1000);
    s.tone[t].amplitude = s.sigma * sqrt(2.0) * pow(10.0, between(0.0, TONE_DB_MAX) / 20.0);
  }
  if (s.relative) fit_full_scale();
}

static int place_bursts(chirp_t *chirp, int count, int cover) {
  int lengths[MAX_BURSTS];
  int total;
  int tries = 0;

  if (cover < BURST_LEN_MIN) return 0;
  while (count > 0) {
    total = 0;
    for (int k = 0; k < count; k++) {
      lengths[k] = pick(BURST_LEN_MIN, BURST_LEN_MAX);
      total     += lengths[k];
    }
    if (total <= cover && total + count * BURST_GAP < chirp->length) break;
    if (++tries > 200) {
      count--;
      tries = 0;
    }
  }
  for (int k = 0; k < count; k++) {
    int placed = 0;
    for (tries = 0; tries < 1000 && !placed; tries++) {
      int start = pick(0, chirp->length - lengths[k]);
      placed    = 1;
      for (int j = 0; j < k; j++) {
        const burst_t *other = &chirp->burst[j];
        if (start < other->start + other->length + BURST_GAP &&
            other->start < start + lengths[k] + BURST_GAP)
          placed = 0;
      }
      if (placed) {
        chirp->burst[k].start  = start;
        chirp->burst[k].length = lengths[k];
      }
    }
    if (!placed) return k;
  }
  return count;
}

static double envelope(int t, int length) {
  double edge = length / 4.0;
  double pos  = t + 0.5;
  if (pos < edge) return 0.5 * (1.0 - cos(PI * pos / edge));
  if (pos > length - edge) return 0.5 * (1.0 - cos(PI * (length - pos) / edge));
  return 1.0;
}

static double clean_rms(const chirp_t *chirp, int c);
static double burst_peak(const chirp_t *chirp, int k, int c);

static int16_t quantize(double value) {
  double r = floor(value + 0.5);
  if (fabs(r) > s.peak) s.peak = fabs(r);
  if (r > 32767.0) {
    s.clipped++;
    return 32767;
  }
  if (r < -32768.0) {
    s.clipped++;
    return -32768;
  }
  return (int16_t)r;
}

/* Rescales burst k on every channel so that its high-passed peak lies at a
   level of its own between db_min and db_max above the channel's clean
   high-passed rms */
static void set_relative(chirp_t *chirp, int k, int db_min, int db_max) {
  burst_t *b = &chirp->burst[k];
  b->db      = 1e9;
  for (int c = 0; c < s.nrx; c++) {
    double db    = between(db_min, db_max);
    double peak  = burst_peak(chirp, k, c);
    double scale = peak > 0.0 ? pow(10.0, db / 20.0) * clean_rms(chirp, c) / peak : 0.0;
    double top   = 0.0;
    for (int t = 0; t < b->length; t++) {
      float *v = &chirp->interference[b->start + t][c];
      *v      *= (float)scale;
      if (fabs(*v) > top) top = fabs(*v);
    }
    if (db < b->db) b->db = db;
    db = 20.0 * log10(top / sqrt(2.0) / s.sigma);
    if (db < s.noise_db_min) s.noise_db_min = db;
    if (db > s.noise_db_max) s.noise_db_max = db;
  }
}

/* Sweep of burst k from near one band edge through zero to near the other,
   as when another radar's chirp crosses the receive band */
static void add_burst(chirp_t *chirp, int k, int db_min, int db_max) {
  burst_t *b  = &chirp->burst[k];
  double   f0 = between(SWEEP_EDGE_MIN, 0.5);
  double   f1 = -between(SWEEP_EDGE_MIN, 0.5);
  double   gain[MAX_RX];
  double   offset[MAX_RX];
  double   amplitude;

  if (uniform() < 0.5) {
    f0 = -f0;
    f1 = -f1;
  }
  b->db     = between(db_min, db_max);
  b->f0     = f0;
  b->f1     = f1;
  amplitude = s.sigma * sqrt(2.0) * pow(10.0, b->db / 20.0);
  for (int c = 0; c < s.nrx; c++) {
    gain[c]   = between(GAIN_MIN, GAIN_MAX);
    offset[c] = between(0.0, 2.0 * PI);
  }
  for (int t = 0; t < b->length; t++) {
    double sweep = 2.0 * PI * (f0 * t + 0.5 * (f1 - f0) * t * t / (b->length - 1));
    double level = amplitude * envelope(t, b->length);
    for (int c = 0; c < s.nrx; c++)
      chirp->interference[b->start + t][c] = (float)(level * gain[c] * cos(sweep + offset[c]));
  }
  if (s.relative) set_relative(chirp, k, db_min, db_max);
  chirp->covered += b->length;
}

/* Noise, leakage and tones of a new chirp, without bursts */
static chirp_t *new_chirp(int length, double (*base)[MAX_RX]) {
  chirp_t *chirp;
  int      id = s.next_id++;
  double (*phase)[MAX_RX];

  if (length > MAX_LEN) length = MAX_LEN;
  if (length < 1) length = 1;
  chirp = &slot[id % SLOTS];
  memset(chirp->interference, 0, sizeof(chirp->interference));
  memset(chirp->mask, 0, sizeof(chirp->mask));
  chirp->id      = id;
  chirp->length  = length;
  chirp->tones   = s.tones;
  chirp->outputs = 0;
  chirp->covered = 0;
  phase          = chirp->phase;

  /* noise, leakage and tones */
  for (int t = 0; t <= s.tones; t++)
    for (int c = 0; c < s.nrx; c++) phase[t][c] = between(0.0, 2.0 * PI);
  for (int n = 0; n < length; n++) {
    for (int c = 0; c < s.nrx; c++) {
      double v = s.sigma * gauss();
      v += s.leak.amplitude * cos(2.0 * PI * s.leak.freq * n + phase[s.tones][c]);
      for (int t = 0; t < s.tones; t++)
        v += s.tone[t].amplitude * cos(2.0 * PI * s.tone[t].freq * n + phase[t][c]);
      base[n][c] = v;
    }
  }

  for (int n = 0; n < length; n++)
    for (int c = 0; c < MAX_RX; c++) chirp->clean[n][c] = c < s.nrx ? quantize(base[n][c]) : 0;
  chirp->bursts = 0;
  return chirp;
}

static void finish_chirp(chirp_t *chirp, double (*base)[MAX_RX]) {
  for (int n = 0; n < chirp->length; n++) {
    for (int c = 0; c < MAX_RX; c++) {
      chirp->x[n][c] = c < s.nrx ? quantize(base[n][c] + chirp->interference[n][c]) : 0;
      chirp->y[n][c] = 0;
    }
  }
}

int fw_rim_scene_chirp(int length, int bursts_min, int bursts_max, int db_min, int db_max,
                       int cover_permille) {
  static double base[MAX_LEN][MAX_RX];
  chirp_t *chirp = new_chirp(length, base);

  if (bursts_max > MAX_BURSTS) bursts_max = MAX_BURSTS;
  chirp->bursts = place_bursts(chirp, pick(bursts_min, bursts_max),
                               (int)((long long)cover_permille * length / 1000));
  for (int k = 0; k < chirp->bursts; k++) add_burst(chirp, k, db_min, db_max);
  finish_chirp(chirp, base);
  return chirp->id;
}

/* Two bursts near the chirp centre with a given number of clean vectors
   between them, for the bridge tests */
int fw_rim_scene_pair(int length, int first_length, int second_length, int spacing, int db) {
  static double base[MAX_LEN][MAX_RX];
  chirp_t *chirp = new_chirp(length, base);
  int      span  = first_length + spacing + second_length;
  int      start = (chirp->length - span) / 2;

  if (start < 0 || first_length < 2 || second_length < 2 || spacing < 0) {
    finish_chirp(chirp, base);
    return chirp->id;
  }
  chirp->bursts          = 2;
  chirp->burst[0].start  = start;
  chirp->burst[0].length = first_length;
  chirp->burst[1].start  = start + first_length + spacing;
  chirp->burst[1].length = second_length;
  for (int k = 0; k < 2; k++) add_burst(chirp, k, db, db);
  finish_chirp(chirp, base);
  return chirp->id;
}

static chirp_t *find(int id) {
  chirp_t *chirp = &slot[id % SLOTS];
  if (id < 0 || chirp->id != id) return NULL;
  return chirp;
}

int fw_rim_scene_sample(int id, int n, int c) {
  chirp_t *chirp = find(id);
  if (!chirp || n < 0 || n >= chirp->length || c < 0 || c >= MAX_RX) return 0;
  return chirp->x[n][c];
}

void fw_rim_scene_output(int id, int n, int mask, int y0, int y1, int y2, int y3) {
  chirp_t *chirp = find(id);
  int      y[MAX_RX] = {y0, y1, y2, y3};
  if (!chirp || n < 0 || n >= chirp->length) return;
  chirp->mask[n] = (uint8_t)mask;
  for (int c = 0; c < MAX_RX; c++) chirp->y[n][c] = (int16_t)y[c];
  chirp->outputs++;
}

/* ========================================================================== */
/* Figures                                                                    */
/* ========================================================================== */

static double high_pass(const int16_t (*v)[MAX_RX], int n, int c) {
  return (double)v[n][c] - 2.0 * v[n - 1][c] + v[n - 2][c];
}

static double clean_rms(const chirp_t *chirp, int c) {
  double sum = 0.0;
  int    n;
  for (n = ORDER; n < chirp->length; n++) {
    double h = high_pass((const int16_t (*)[MAX_RX])chirp->clean, n, c);
    sum += h * h;
  }
  return n > ORDER ? sqrt(sum / (chirp->length - ORDER)) : 0.0;
}

/* Largest second-order difference of burst k alone on channel c */
static double burst_peak(const chirp_t *chirp, int k, int c) {
  const burst_t *b     = &chirp->burst[k];
  int            first = b->start < ORDER ? ORDER : b->start;
  int            end   = b->start + b->length + ORDER;
  double         peak  = 0.0;
  if (end > chirp->length) end = chirp->length;
  for (int n = first; n < end; n++) {
    double h = fabs((double)chirp->interference[n][c] - 2.0 * chirp->interference[n - 1][c] +
                    chirp->interference[n - 2][c]);
    if (h > peak) peak = h;
  }
  return peak;
}

static void score_detection(const chirp_t *chirp) {
  tally_t *tally = &s.tally[chirp->tones > 0];
  double   rms[MAX_RX];

  for (int c = 0; c < s.nrx; c++) rms[c] = clean_rms(chirp, c);
  for (int k = 0; k < chirp->bursts; k++) {
    const burst_t *b        = &chirp->burst[k];
    int            counted  = 0;
    int            first    = b->start < ORDER ? ORDER : b->start;
    int            end      = b->start + b->length + ORDER;
    if (end > chirp->length) end = chirp->length;
    for (int c = 0; c < s.nrx; c++) {
      int strong = 0;
      int caught = 0;
      if (burst_peak(chirp, k, c) < pow(10.0, PEAK_DB / 20.0) * rms[c]) continue;
      for (int n = first; n < end; n++) {
        double h = fabs((double)chirp->interference[n][c] - 2.0 * chirp->interference[n - 1][c] +
                        chirp->interference[n - 2][c]);
        if (h > STRONG_RMS * rms[c]) {
          strong++;
          if (chirp->mask[n] >> c & 1) caught++;
        }
      }
      counted = 1;
      tally->strong += strong;
      tally->caught += caught;
      if (strong > 0 && (double)caught / strong < s.worst_burst)
        s.worst_burst = (double)caught / strong;
    }
    tally->bursts += counted;
  }
}

static int compare_power(const void *a, const void *b) {
  double x = *(const double *)a;
  double y = *(const double *)b;
  return (x > y) - (x < y);
}

static int masked_vectors(const chirp_t *chirp) {
  int count = 0;
  for (int n = 0; n < chirp->length; n++) count += chirp->mask[n] != 0;
  return count;
}

static int masked_in(const chirp_t *chirp, int first, int last) {
  int count = 0;
  for (int n = first; n <= last; n++) count += chirp->mask[n] != 0;
  return count;
}

/* Mean, or median when median is set, of the bins at least FLOOR_GUARD from
   every tone and leakage line and from their images. The figures take the
   median: with the leakage line zeroed in the masked runs, its spread over
   the nearest kept bins sets the mean of the reference floor. */
static double floor_power(const double *power, int n, const chirp_t *chirp, int median) {
  static double kept[MAX_LEN / 2 + 1];
  double        sum   = 0.0;
  int           count = 0;
  for (int k = 0; k <= n / 2; k++) {
    int keep = 1;
    for (int t = 0; t <= chirp->tones && keep; t++) {
      double f       = (t < chirp->tones ? s.tone[t].freq : s.leak.freq) * n;
      double gaps[3] = {k - f, k + f, n - f - k};
      for (int g = 0; g < 3; g++)
        if (fabs(gaps[g]) < FLOOR_GUARD) keep = 0;
    }
    if (keep) {
      kept[count++] = power[k];
      sum += power[k];
    }
  }
  if (count == 0) return 0.0;
  if (!median) return sum / count;
  qsort(kept, (size_t)count, sizeof(kept[0]), compare_power);
  return count % 2 ? kept[count / 2] : 0.5 * (kept[count / 2 - 1] + kept[count / 2]);
}

static double tone_power(const double *power, int n, double freq) {
  int    centre = (int)floor(freq * n + 0.5);
  double sum    = 0.0;
  for (int k = centre - TONE_HALF; k <= centre + TONE_HALF; k++)
    if (k >= 0 && k <= n / 2) sum += power[k];
  return sum;
}

static double ratio_db(double a, double b) {
  if (a <= 0.0 || b <= 0.0) return 999.0;
  return 10.0 * log10(a / b);
}

/* Loss of tone t alone through the mask and taper of channel c, without the
   spread of the other lines */
static double alone_loss(const chirp_t *chirp, int t, int c, const int *dist) {
  static double plain[MAX_LEN];
  static double gated[MAX_LEN];
  static double p_plain[MAX_LEN / 2 + 1];
  static double p_gated[MAX_LEN / 2 + 1];
  int           n = chirp->length;
  for (int i = 0; i < n; i++) {
    double v = s.tone[t].amplitude * cos(2.0 * PI * s.tone[t].freq * i + chirp->phase[t][c]);
    plain[i] = v;
    if (dist[i] == 0) v = 0.0;
    else if (dist[i] > 0 && dist[i] <= s.taper) v *= weight[s.taper][dist[i]] / 32768.0;
    gated[i] = v;
  }
  spectrum(plain, n, p_plain);
  spectrum(gated, n, p_gated);
  return ratio_db(tone_power(p_plain, n, s.tone[t].freq), tone_power(p_gated, n, s.tone[t].freq));
}

static void score_suppression(const chirp_t *chirp) {
  static double out[MAX_LEN];
  static double ref[MAX_LEN];
  static double raw[MAX_LEN];
  static double plain[MAX_LEN];
  static double p_out[MAX_LEN / 2 + 1];
  static double p_ref[MAX_LEN / 2 + 1];
  static double p_raw[MAX_LEN / 2 + 1];
  static double p_plain[MAX_LEN / 2 + 1];
  static int    dist[MAX_LEN];
  int           n = chirp->length;

  if (!power_of_two(n) || chirp->bursts == 0 || chirp->tones == 0) return;
  if (chirp->covered * 1000 > FLOOR_COVER * n) return;
  for (int c = 0; c < s.nrx; c++) {
    double rms = clean_rms(chirp, c);
    for (int k = 0; k < chirp->bursts; k++)
      if (burst_peak(chirp, k, c) < pow(10.0, FLOOR_DB / 20.0) * rms) return;
  }

  for (int c = 0; c < s.nrx; c++) {
    double floor_out;
    double floor_ref;
    double floor_raw;
    double mean;
    double dev;
    distances(chirp, c, dist);
    for (int i = 0; i < n; i++) {
      out[i]   = chirp->y[i][c];
      ref[i]   = suppress(chirp->clean[i][c], dist[i], s.taper);
      raw[i]   = chirp->x[i][c];
      plain[i] = chirp->clean[i][c];
    }
    spectrum(out, n, p_out);
    spectrum(ref, n, p_ref);
    spectrum(raw, n, p_raw);
    spectrum(plain, n, p_plain);

    floor_out = floor_power(p_out, n, chirp, 1);
    floor_ref = floor_power(p_ref, n, chirp, 1);
    floor_raw = floor_power(p_raw, n, chirp, 1);
    mean      = ratio_db(floor_power(p_out, n, chirp, 0), floor_power(p_ref, n, chirp, 0));
    if (fabs(mean) > s.mean_worst) s.mean_worst = fabs(mean);
    s.mean_raw += floor_power(p_raw, n, chirp, 0);
    s.mean_ref += floor_power(p_ref, n, chirp, 0);

    /* mean over median, 1.6 dB for Gaussian noise alone */
    s.spread_ref   += ratio_db(floor_power(p_ref, n, chirp, 0), floor_ref);
    s.spread_plain += ratio_db(floor_power(p_plain, n, chirp, 0), floor_power(p_plain, n, chirp, 1));
    s.spread_count++;
    dev = ratio_db(floor_out, floor_ref);
    s.floor_runs++;
    if (s.trace && fabs(dev) > 1.0) {
      printf("scene: chirp %d channel %d floor %+.2f dB, control %+.2f dB, masked %d\n", chirp->id,
             c, dev, ratio_db(floor_raw, floor_ref), masked_vectors(chirp));
      for (int k = 0; k < chirp->bursts; k++)
        printf("scene:   burst at %d length %d, %.1f dB, %.3f to %.3f\n", chirp->burst[k].start,
               chirp->burst[k].length, chirp->burst[k].db, chirp->burst[k].f0, chirp->burst[k].f1);
    }
    s.floor_sum += dev;
    if (fabs(dev) > s.floor_worst) s.floor_worst = fabs(dev);
    if (fabs(dev) > FLOOR_LIMIT_DB) s.floor_over++;
    s.control_raw += floor_raw;
    s.control_ref += floor_ref;
    if (ratio_db(floor_raw, floor_ref) < s.control_min)
      s.control_min = ratio_db(floor_raw, floor_ref);

    for (int t = 0; t < chirp->tones; t++) {
      double tone_out = tone_power(p_out, n, s.tone[t].freq);
      dev             = ratio_db(tone_out, tone_power(p_ref, n, s.tone[t].freq));
      s.tone_count++;
      if (fabs(dev) > s.tone_worst) s.tone_worst = fabs(dev);
      if (fabs(dev) > TONE_LIMIT_DB) s.tone_over++;
      if (chirp->covered * 1000 <= LOSS_COVER * n) {
        double loss = ratio_db(tone_power(p_plain, n, s.tone[t].freq), tone_out);
        if (s.trace && loss > 1.5)
          printf("scene: chirp %d channel %d tone %d (%.1f bins) loses %.2f dB, deviates %+.2f dB, "
                 "masked %d\n",
                 chirp->id, c, t, s.tone[t].freq * n, loss, dev, masked_vectors(chirp));
        s.loss_count++;
        s.loss_sum += loss;
        if (loss > s.loss_worst) s.loss_worst = loss;
        loss = alone_loss(chirp, t, c, dist);
        s.alone_sum += loss;
        s.alone_count++;
        if (loss > s.alone_worst) s.alone_worst = loss;
      }
    }
  }
}

/* Every burst's masked run: the masked vectors of the runs that touch it,
   counted for bursts of chirps covered at most LOSS_COVER, and a hole, an
   unmasked vector between its first and last masked vector, counted for all */
static void score_bursts(const chirp_t *chirp) {
  int n     = chirp->length;
  int small = chirp->covered * 1000 <= LOSS_COVER * n;

  for (int k = 0; k < chirp->bursts; k++) {
    const burst_t *b     = &chirp->burst[k];
    int            end   = b->start + b->length;
    int            first = -1;
    int            last  = -1;
    int            holed = 0;
    for (int i = b->start; i < end; i++) {
      if (!chirp->mask[i]) continue;
      if (first < 0) first = i;
      last = i;
    }
    for (int i = first; first >= 0 && i <= last; i++) holed |= !chirp->mask[i];
    s.run_all++;
    s.run_holed += holed;
    if (!small) continue;
    s.run_bursts++;
    s.run_length += b->length;
    if (first < 0) continue;
    while (first > 0 && chirp->mask[first - 1]) first--;
    while (last < n - 1 && chirp->mask[last + 1]) last++;
    s.run_masked += holed ? masked_in(chirp, first, last) : last - first + 1;
  }
}

/* A pair is joined when every vector between its two bursts is masked on
   every channel */
static void score_pair(const chirp_t *chirp) {
  int all    = (1 << s.nrx) - 1;
  int joined = 1;
  if (chirp->bursts != 2) return;
  for (int i = chirp->burst[0].start + chirp->burst[0].length; i < chirp->burst[1].start; i++)
    if ((chirp->mask[i] & all) != all) joined = 0;
  s.pairs++;
  s.pairs_joined += joined;
  s.pair_masked  += masked_vectors(chirp);
}

static int score_output(const chirp_t *chirp) {
  static int dist[MAX_LEN];
  int        wrong = 0;
  for (int c = 0; c < s.nrx; c++) {
    distances(chirp, c, dist);
    for (int i = 0; i < chirp->length; i++)
      if (chirp->y[i][c] != suppress(chirp->x[i][c], dist[i], s.taper)) wrong++;
  }
  s.mismatch += wrong;
  return wrong;
}

/* Scores a chirp once all its outputs are in; returns the outputs that break
   the SUPPRESS rule for the chirp's own masks, or -1 if outputs are missing */
int fw_rim_scene_score(int id, int flags) {
  chirp_t *chirp = find(id);
  int      wrong = 0;

  if (!chirp || chirp->outputs != chirp->length) return -1;
  s.chirps++;
  if (flags & (FW_RIM_SCORE_DETECT | FW_RIM_SCORE_FALSE)) {
    for (int c = 0; c < s.nrx; c++) {
      s.hp_rms_sum += clean_rms(chirp, c);
      s.hp_rms_count++;
    }
  }
  if (flags & FW_RIM_SCORE_DETECT) score_detection(chirp);
  if (flags & FW_RIM_SCORE_FALSE) {
    if (chirp->bursts == 0) {
      s.tally[chirp->tones > 0].quiet   += chirp->length;
      s.tally[chirp->tones > 0].falsely += masked_vectors(chirp);
    } else {
      s.intf_vectors += chirp->length;
      s.intf_masked  += masked_vectors(chirp);
    }
  }
  if (flags & FW_RIM_SCORE_SUPPRESS) score_suppression(chirp);
  if (flags & FW_RIM_SCORE_BURSTS) score_bursts(chirp);
  if (flags & FW_RIM_SCORE_PAIR) score_pair(chirp);
  if (flags & FW_RIM_SCORE_OUTPUT) wrong = score_output(chirp);
  return wrong;
}

void fw_rim_scene_trace(int on) {
  s.trace = on;
}

void fw_rim_scene_relative(int on) {
  s.relative = on;
}

double fw_rim_scene_figure(int what) {
  switch (what) {
    case FW_RIM_FIG_BURSTS_PLAIN:  return s.tally[0].bursts;
    case FW_RIM_FIG_BURSTS_TONES:  return s.tally[1].bursts;
    case FW_RIM_FIG_STRONG_PLAIN:  return s.tally[0].strong;
    case FW_RIM_FIG_CAUGHT_PLAIN:  return s.tally[0].caught;
    case FW_RIM_FIG_STRONG_TONES:  return s.tally[1].strong;
    case FW_RIM_FIG_CAUGHT_TONES:  return s.tally[1].caught;
    case FW_RIM_FIG_WORST_BURST:   return s.worst_burst;
    case FW_RIM_FIG_QUIET_PLAIN:   return s.tally[0].quiet;
    case FW_RIM_FIG_FALSE_PLAIN:   return s.tally[0].falsely;
    case FW_RIM_FIG_QUIET_TONES:   return s.tally[1].quiet;
    case FW_RIM_FIG_FALSE_TONES:   return s.tally[1].falsely;
    case FW_RIM_FIG_FLOOR_RUNS:    return s.floor_runs;
    case FW_RIM_FIG_FLOOR_WORST:   return s.floor_worst;
    case FW_RIM_FIG_FLOOR_MEAN:    return s.floor_runs > 0 ? s.floor_sum / s.floor_runs : 0.0;
    case FW_RIM_FIG_TONE_WORST:    return s.tone_worst;
    case FW_RIM_FIG_TONES:         return s.tone_count;
    case FW_RIM_FIG_LOSS_WORST:    return s.loss_worst;
    case FW_RIM_FIG_LOSS_TONES:    return s.loss_count;
    case FW_RIM_FIG_CONTROL:       return ratio_db(s.control_raw, s.control_ref);
    case FW_RIM_FIG_CONTROL_MIN:   return s.control_min;
    case FW_RIM_FIG_CLIPPED:       return s.clipped;
    case FW_RIM_FIG_MISMATCH:      return s.mismatch;
    case FW_RIM_FIG_PEAK:          return s.peak;
    case FW_RIM_FIG_INTF_MASKED:   return s.intf_masked;
    case FW_RIM_FIG_INTF_VECTORS:  return s.intf_vectors;
    case FW_RIM_FIG_LOSS_MEAN:     return s.loss_count > 0 ? s.loss_sum / s.loss_count : 0.0;
    case FW_RIM_FIG_SIGMA:         return s.sigma;
    case FW_RIM_FIG_HP_RMS:
      return s.hp_rms_count > 0 ? s.hp_rms_sum / s.hp_rms_count : 0.0;
    case FW_RIM_FIG_FLOOR_OVER:    return s.floor_over;
    case FW_RIM_FIG_TONE_OVER:     return s.tone_over;
    case FW_RIM_FIG_MEAN_WORST:    return s.mean_worst;
    case FW_RIM_FIG_MEAN_CONTROL:  return ratio_db(s.mean_raw, s.mean_ref);
    case FW_RIM_FIG_SPREAD_REF:
      return s.spread_count > 0 ? s.spread_ref / s.spread_count : 0.0;
    case FW_RIM_FIG_SPREAD_PLAIN:
      return s.spread_count > 0 ? s.spread_plain / s.spread_count : 0.0;
    case FW_RIM_FIG_LOSS_ALONE:    return s.alone_worst;
    case FW_RIM_FIG_ALONE_MEAN:
      return s.alone_count > 0 ? s.alone_sum / s.alone_count : 0.0;
    case FW_RIM_FIG_RUN_BURSTS:    return s.run_bursts;
    case FW_RIM_FIG_RUN_LENGTH:    return s.run_length;
    case FW_RIM_FIG_RUN_MASKED:    return s.run_masked;
    case FW_RIM_FIG_RUN_ALL:       return s.run_all;
    case FW_RIM_FIG_RUN_HOLED:     return s.run_holed;
    case FW_RIM_FIG_PAIRS:         return s.pairs;
    case FW_RIM_FIG_PAIRS_JOINED:  return s.pairs_joined;
    case FW_RIM_FIG_PAIR_MASKED:   return s.pair_masked;
    case FW_RIM_FIG_SIGMA_MIN:     return s.sigma_min;
    case FW_RIM_FIG_SIGMA_MAX:     return s.sigma_max;
    case FW_RIM_FIG_NOISE_DB_MIN:  return s.noise_db_min;
    case FW_RIM_FIG_NOISE_DB_MAX:  return s.noise_db_max;
    case FW_RIM_FIG_CHIRPS:        return s.chirps;
    default:                       return -1.0;
  }
}
