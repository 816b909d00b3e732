/* ========================================================================== */
/* fw_rim_model.c : interference block reference model                        */
/* ========================================================================== */

#include <math.h>
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fw_rim_model.h"
#include "../../sw/fw_rim_regs.h"

/* ========================================================================== */
/* Constants                                                                  */
/* ========================================================================== */

#define MAX_RX         ((int)FW_RIM_MAX_RX)
#define DELAY          ((int)FW_RIM_DELAY)
#define LAG            ((int)FW_RIM_LAG)
#define APPLY_GAP      ((long long)FW_RIM_APPLY_GAP)
#define QUIET          16
#define STARVE         1024
#define MAX_EVENTS     512
#define MSG_RING       256
#define MSG_LEN        320
#define FIELD_MAX      65535u
#define COUNT_MAX      0xFFFFFFFFu
#define LEVEL_MASK     0x3FFFFu
#define PI             3.14159265358979323846

#define ID_VALUE       0x52490101u

#define REG_ID           FW_RIM_REG_ID
#define REG_BUILD        FW_RIM_REG_BUILD
#define REG_MODE         FW_RIM_REG_MODE
#define REG_HEAVY_LIMIT  FW_RIM_REG_HEAVY_LIMIT
#define REG_APPLY        FW_RIM_REG_APPLY
#define REG_STATUS       FW_RIM_REG_STATUS
#define REG_IRQ_STATUS   FW_RIM_REG_IRQ_STATUS
#define REG_IRQ_EN       FW_RIM_REG_IRQ_EN
#define REG_CHIRP_COUNT  FW_RIM_REG_CHIRP_COUNT
#define REG_TAG_COUNT    FW_RIM_REG_TAG_COUNT
#define REG_RPT_MASKED   FW_RIM_REG_RPT_MASKED
#define REG_RPT_BURSTS   FW_RIM_REG_RPT_BURSTS
#define REG_RPT_FLAGS    FW_RIM_REG_RPT_FLAGS
#define REG_LEVEL        FW_RIM_REG_LEVEL(0)

#define NUM_SETTINGS   10
#define NUM_COUNTS     6

enum { MODE_BYPASS = 0, MODE_DETECT = 1, MODE_SUPPRESS = 2 };
enum { CNT_CHIRP, CNT_INTF, CNT_HEAVY, CNT_BURST, CNT_MASKED, CNT_TAG };
enum { IRQ_INTERFERED = 0, IRQ_HEAVY = 1, IRQ_TAG_ERROR = 2, IRQ_ALL = 7 };
enum { EV_WRITE, EV_REPORT, EV_TAG, EV_TAKE };
enum { PRIO_WRITE = 0, PRIO_EVENT = 1 };

/* Reset values of the settings registers, one row per build. A build
   without a row takes the first one, and CH_EN keeps only its channels. */
typedef struct {
  int      num_rx;
  uint32_t value[NUM_SETTINGS];
} reset_row_t;

static const reset_row_t reset_table[] = {
  /* NUM_RX   MODE  CH_EN  DETECT  LEVEL_CTRL  LEVEL_INIT  THR_MULT  THR_FLOOR  CLIP  MASK        HEAVY_LIMIT */
  { 4,      { 0,    0xF,   0x221,  0x108,      0x3FFFF,    30,       8,         0,    0x14080303, 64 } },
  { 2,      { 0,    0x3,   0x211,  0x108,      0x3FFFF,    44,       8,         0,    0x28080707, 64 } },
};

static const uint32_t setting_bits[NUM_SETTINGS] = {
  0x3, 0xF, 0x371, 0x10F, 0x3FFFF, 0xFF, 0x3FFFF, 0xFFFF, 0x3F3FFF3F, 0xFFFF
};

/* ========================================================================== */
/* Types                                                                      */
/* ========================================================================== */

typedef long long cyc_t;

typedef struct {
  int      mode;
  unsigned en;
  int      joint;
  int      votes;
  int      order;
  int      shift;
  int      carry;
  uint32_t init;
  uint32_t mult;
  uint32_t thr_floor;
  uint32_t clip;
  int      pre;
  int      post;
  int      taper;
  int      gap;
  int      hold;
  uint32_t heavy;
} cfg_t;

typedef int16_t sample_row_t[MAX_RX];
typedef int32_t count_row_t[MAX_RX];

typedef struct chirp {
  struct chirp *next;
  cfg_t     cfg;
  int       n;
  int       cap;
  sample_row_t *x;
  count_row_t  *cnt;
  count_row_t  *prev;
  int       closed;
  int       tag_error;
  int       next_out;
  uint32_t  masked;
  uint32_t  bursts;
  int       prev_masked;
} chirp_t;

typedef struct {
  cyc_t    cycle;
  int      prio;
  long long order;
  int      kind;
  uint32_t addr;
  uint32_t data;
  int      accept;
  uint32_t masked;
  uint32_t bursts;
  int      heavy;
  int      tag_error;
} event_t;

/* ========================================================================== */
/* State                                                                      */
/* ========================================================================== */

static struct {
  int       nrx;
  unsigned  all_en;

  /* settings: shadow, committed change and the copy for new chirps */
  uint32_t  shadow[NUM_SETTINGS];
  uint32_t  committed[NUM_SETTINGS];
  int       apply_due;
  cfg_t     active;
  int       any_change;
  long long s_prev;

  /* register view */
  int       pending;
  int       mode_shown;
  uint32_t  irq_status;
  uint32_t  irq_en;
  uint32_t  count[NUM_COUNTS];
  uint32_t  rpt_masked;
  uint32_t  rpt_bursts;
  uint32_t  rpt_flags;

  /* detector */
  uint32_t  level[MAX_RX];
  int64_t   block_sum[MAX_RX];
  int       block_count[MAX_RX];
  int       result_valid[MAX_RX];
  uint32_t  result[MAX_RX];
  long long result_at[MAX_RX];
  int       last_det[MAX_RX];
  int       starve[MAX_RX];
  long long seen;
  int       seen_any;

  /* stream */
  chirp_t  *head;
  chirp_t  *tail;
  chirp_t  *open;
  long long accepted;
  long long popped;
  cyc_t     last_presented;

  /* register events, kept in apply order */
  event_t   ev[MAX_EVENTS];
  int       nev;
  long long ev_order;

  /* figures, kept across resets */
  long long outputs;
  long long chirps;
  long long masked_vectors;
  long long bursts;
  long long detections;
  long long changes;
  long long refused;
  long long applies_ignored;
  long long tag_errors;
  long long strays;
  long long tapered;
  long long level_loads;
  long long saturated;
  long long heavy;
  long long clips;
  long long starves;
  long long bridged;
  long long held_off;

  int       weight[33][33];

  cyc_t     now;
  int       trace;
  long long errors;
  char      msg[MSG_RING][MSG_LEN];
  int       msg_head;
  int       msg_count;
  char      msg_out[MSG_LEN];
} m;

/* ========================================================================== */
/* Helpers                                                                    */
/* ========================================================================== */

static void error(const char *format, ...) {
  va_list args;
  int     slot;
  char    text[MSG_LEN - 32];

  va_start(args, format);
  vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  m.errors++;
  if (m.msg_count == MSG_RING) return;
  slot = (m.msg_head + m.msg_count) % MSG_RING;
  snprintf(m.msg[slot], MSG_LEN, "%s", text);
  m.msg_count++;
}

static void trace(const char *format, ...) {
  va_list args;

  if (!m.trace) return;
  printf("model %lld: ", m.now);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
  fflush(stdout);
}

static uint32_t sat_add(uint32_t value, uint32_t add, uint32_t limit) {
  uint64_t sum = (uint64_t)value + add;
  return sum > limit ? limit : (uint32_t)sum;
}

static int64_t floor_shift(int64_t value, int shift) {
  if (value >= 0) return value >> shift;
  return -((-value + ((int64_t)1 << shift) - 1) >> shift);
}

static int setting_index(uint32_t addr) {
  if (addr < REG_MODE || addr > REG_HEAVY_LIMIT) return -1;
  return (int)((addr - REG_MODE) >> 2);
}

static cfg_t decode(const uint32_t *s) {
  cfg_t cfg;

  cfg.mode      = (int)(s[0] & 3);
  cfg.en        = s[1] & m.all_en;
  cfg.joint     = (int)(s[2] & 1);
  cfg.votes     = (int)((s[2] >> 4) & 7);
  cfg.order     = (int)((s[2] >> 8) & 3);
  cfg.shift     = (int)(s[3] & 0xF);
  cfg.carry     = (int)((s[3] >> 8) & 1);
  cfg.init      = s[4] & LEVEL_MASK;
  cfg.mult      = s[5] & 0xFF;
  cfg.thr_floor = s[6] & LEVEL_MASK;
  cfg.clip      = s[7] & 0xFFFF;
  cfg.pre       = (int)(s[8] & 0x3F);
  cfg.post      = (int)((s[8] >> 8) & 0xFF);
  cfg.taper     = (int)((s[8] >> 16) & 0x3F);
  cfg.gap       = (int)((s[8] >> 24) & 0x3F);
  cfg.hold      = cfg.post > cfg.gap ? cfg.post : cfg.gap;
  cfg.heavy     = s[9] & 0xFFFF;
  return cfg;
}

/* ========================================================================== */
/* Register events                                                            */
/* ========================================================================== */

static event_t *event_new(cyc_t cycle, int prio, int kind) {
  event_t  key;
  int      at;

  if (m.nev == MAX_EVENTS) {
    error("model event queue full");
    return NULL;
  }
  memset(&key, 0, sizeof(key));
  key.cycle = cycle;
  key.prio  = prio;
  key.order = m.ev_order++;
  key.kind  = kind;
  at = m.nev;
  while (at > 0 && (m.ev[at - 1].cycle > cycle ||
                    (m.ev[at - 1].cycle == cycle && m.ev[at - 1].prio > prio))) {
    m.ev[at] = m.ev[at - 1];
    at--;
  }
  m.ev[at] = key;
  m.nev++;
  return &m.ev[at];
}

static void take_write(const event_t *event) {
  int index = setting_index(event->addr);

  if (index >= 0) {
    m.shadow[index] = event->data & setting_bits[index];
    if (index == 1) m.shadow[index] &= m.all_en;
    return;
  }
  switch (event->addr) {
    case REG_APPLY:
      if (!event->accept) return;
      if (m.pending) {
        m.applies_ignored++;
        trace("APPLY in %lld ignored, a change is pending", event->cycle);
        return;
      }
      memcpy(m.committed, m.shadow, sizeof(m.committed));
      m.apply_due = 1;
      m.pending   = 1;
      trace("APPLY committed in %lld, mode %u", event->cycle, m.committed[0]);
      return;
    case REG_IRQ_STATUS:
      m.irq_status &= ~(event->data & IRQ_ALL);
      return;
    case REG_IRQ_EN:
      m.irq_en = event->data & IRQ_ALL;
      return;
    default:
      if (event->addr >= REG_CHIRP_COUNT && event->addr <= REG_TAG_COUNT)
        m.count[(event->addr - REG_CHIRP_COUNT) >> 2] = 0;
      return;
  }
}

static void take_report(const event_t *event) {
  int interfered = event->bursts != 0;

  m.count[CNT_CHIRP]  = sat_add(m.count[CNT_CHIRP], 1, COUNT_MAX);
  m.count[CNT_BURST]  = sat_add(m.count[CNT_BURST], event->bursts, COUNT_MAX);
  m.count[CNT_MASKED] = sat_add(m.count[CNT_MASKED], event->masked, COUNT_MAX);
  if (interfered) {
    m.count[CNT_INTF] = sat_add(m.count[CNT_INTF], 1, COUNT_MAX);
    m.irq_status |= 1u << IRQ_INTERFERED;
  }
  if (event->heavy) {
    m.count[CNT_HEAVY] = sat_add(m.count[CNT_HEAVY], 1, COUNT_MAX);
    m.irq_status |= 1u << IRQ_HEAVY;
  }
  m.rpt_masked = event->masked;
  m.rpt_bursts = event->bursts;
  m.rpt_flags  = (uint32_t)event->heavy | ((uint32_t)event->tag_error << 1) |
                 ((uint32_t)interfered << 2) | 0x80000000u;
}

/* Applies every event up to cycle through, and with writes_next also the
   writes of the cycle after it, which a vector of that cycle must see */
static void apply_events(cyc_t through, int writes_next) {
  int done = 0;

  while (done < m.nev) {
    event_t *event = &m.ev[done];
    if (event->cycle > through &&
        !(writes_next && event->cycle == through + 1 && event->prio == PRIO_WRITE))
      break;
    switch (event->kind) {
      case EV_WRITE:
        take_write(event);
        break;
      case EV_REPORT:
        take_report(event);
        break;
      case EV_TAG:
        m.count[CNT_TAG] = sat_add(m.count[CNT_TAG], 1, COUNT_MAX);
        m.irq_status |= 1u << IRQ_TAG_ERROR;
        break;
      case EV_TAKE:
        m.pending    = 0;
        m.mode_shown = (int)event->data;
        break;
      default:
        break;
    }
    done++;
  }
  if (done == 0) return;
  memmove(m.ev, m.ev + done, (size_t)(m.nev - done) * sizeof(event_t));
  m.nev -= done;
}

/* ========================================================================== */
/* Chirps                                                                     */
/* ========================================================================== */

static void chirp_free(chirp_t *chirp) {
  free(chirp->x);
  free(chirp->cnt);
  free(chirp->prev);
  free(chirp);
}

static chirp_t *chirp_new(void) {
  chirp_t *chirp = (chirp_t *)calloc(1, sizeof(chirp_t));

  chirp->cfg = m.active;
  chirp->cap = 256;
  chirp->x   = (sample_row_t *)calloc((size_t)chirp->cap, sizeof(sample_row_t));
  chirp->cnt = (count_row_t *)calloc((size_t)chirp->cap + 1, sizeof(count_row_t));
  chirp->prev = (count_row_t *)calloc((size_t)chirp->cap, sizeof(count_row_t));
  if (m.tail) m.tail->next = chirp;
  else m.head = chirp;
  m.tail = chirp;
  return chirp;
}

static void chirp_grow(chirp_t *chirp) {
  int cap = chirp->cap * 2;

  chirp->x   = (sample_row_t *)realloc(chirp->x, (size_t)cap * sizeof(sample_row_t));
  chirp->cnt = (count_row_t *)realloc(chirp->cnt, ((size_t)cap + 1) * sizeof(count_row_t));
  chirp->prev = (count_row_t *)realloc(chirp->prev, (size_t)cap * sizeof(count_row_t));
  chirp->cap = cap;
}

static int popcount(unsigned value) {
  int n = 0;
  for (; value; value &= value - 1) n++;
  return n;
}

/* Steps 1 to 5 of the level section for vector n of a seen chirp */
static unsigned detect(chirp_t *chirp, int n) {
  const cfg_t *cfg = &chirp->cfg;
  long long    k;
  unsigned     hits = 0;
  unsigned     dets;
  uint32_t     h[MAX_RX];

  if (n == 0) {
    for (int c = 0; c < MAX_RX; c++) {
      m.block_sum[c]   = 0;
      m.block_count[c] = 0;
      m.last_det[c]    = -1000000;
    }
    if (!cfg->carry || !m.seen_any) {
      for (int c = 0; c < MAX_RX; c++) {
        m.level[c]        = cfg->init;
        m.result_valid[c] = 0;
        m.starve[c]       = 0;
      }
      m.level_loads++;
    }
    m.seen_any = 1;
  }
  k = m.seen++;

  for (int c = 0; c < m.nrx; c++) {
    if (m.result_valid[c] && k - m.result_at[c] == LAG) {
      m.level[c]        = m.result[c];
      m.result_valid[c] = 0;
    }
  }

  for (int c = 0; c < m.nrx; c++) {
    int      x = chirp->x[n][c];
    int      diff;
    uint32_t t;
    uint32_t scaled;
    int      clip;

    if (cfg->order == 1) diff = n >= 1 ? x - chirp->x[n - 1][c] : 0;
    else diff = n >= 2 ? x - 2 * chirp->x[n - 1][c] + chirp->x[n - 2][c] : 0;
    h[c]   = (uint32_t)(diff < 0 ? -diff : diff);
    scaled = (uint32_t)(((uint64_t)m.level[c] * cfg->mult) >> 3);
    t      = scaled > cfg->thr_floor ? scaled : cfg->thr_floor;
    clip   = cfg->clip != 0 && (uint32_t)(x < 0 ? -x : x) >= cfg->clip;
    if (((cfg->en >> c) & 1) && (h[c] > t || clip)) {
      hits |= 1u << c;
      if (clip && !(h[c] > t)) m.clips++;
    }
  }

  if (cfg->joint) {
    int votes = cfg->votes == 0 ? 1 : cfg->votes;
    dets = popcount(hits) >= votes ? cfg->en : 0;
  } else {
    dets = hits;
  }

  /* steps 4 and 5: clean vectors fill the block, and a channel starved of
     them for STARVE counted vectors takes the largest level. The hold-off
     is max(POST, GAP), since the level cannot see a bridge ahead of it. */
  for (int c = 0; c < m.nrx; c++) {
    int enabled = (cfg->en >> c) & 1;
    if ((dets >> c) & 1) {
      m.last_det[c] = n;
      m.detections++;
    }
    if (!enabled || n < cfg->order) continue;
    if (m.last_det[c] < n - cfg->post && m.last_det[c] >= n - cfg->hold) m.held_off++;
    if (m.last_det[c] < n - cfg->hold) {
      m.starve[c] = 0;
      m.block_sum[c] += h[c];
      m.block_count[c]++;
      if (m.block_count[c] == (1 << cfg->shift)) {
        m.result[c]       = (uint32_t)(m.block_sum[c] >> cfg->shift);
        m.result_valid[c] = 1;
        m.result_at[c]    = k;
        m.block_sum[c]    = 0;
        m.block_count[c]  = 0;
      }
    } else if (++m.starve[c] == STARVE) {
      m.result[c]       = LEVEL_MASK;
      m.result_valid[c] = 1;
      m.result_at[c]    = k;
      m.block_sum[c]    = 0;
      m.block_count[c]  = 0;
      m.starve[c]       = 0;
      m.starves++;
      trace("channel %d starved at vector %d", c, n);
    }
  }
  return dets;
}

static void chirp_push(chirp_t *chirp, const int *data) {
  int      n = chirp->n;
  unsigned dets;

  if (n == chirp->cap) chirp_grow(chirp);
  for (int c = 0; c < MAX_RX; c++) chirp->x[n][c] = (int16_t)(c < m.nrx ? data[c] : 0);
  chirp->n++;
  dets = chirp->cfg.mode == MODE_BYPASS ? 0 : detect(chirp, n);
  for (int c = 0; c < MAX_RX; c++) {
    int det = (dets >> c) & 1;
    chirp->cnt[n + 1][c] = chirp->cnt[n][c] + det;
    chirp->prev[n][c]    = det ? n : (n > 0 ? chirp->prev[n - 1][c] : -1);
  }
}

static void chirp_close(chirp_t *chirp, int tag_error) {
  chirp->closed    = 1;
  chirp->tag_error = tag_error;
  m.chirps++;
  trace("chirp of %d vectors closed%s", chirp->n, tag_error ? " by a tag error" : "");
}

/* A detection of channel c in [i - POST, i + PRE] of the chirp */
static int window_at(const chirp_t *chirp, int c, int i) {
  int low  = i - chirp->cfg.post;
  int high = i + chirp->cfg.pre;

  if (low < 0) low = 0;
  if (high > chirp->n - 1) high = chirp->n - 1;
  return chirp->cnt[high + 1][c] - chirp->cnt[low][c] > 0;
}

/* Detections of channel c at j1 < i < j2 of the chirp with j2 - j1 <= GAP.
   The nearest detection before i is the best j1, and any detection in
   (i, j1 + GAP] is a j2 for it. */
static int bridged_at(const chirp_t *chirp, int c, int i) {
  int gap = chirp->cfg.gap;
  int j1;
  int j2;
  int end;

  if (gap < 2 || i < 1 || i >= chirp->n - 1) return 0;
  j1 = chirp->prev[i - 1][c];
  if (j1 < 0 || i - j1 >= gap) return 0;
  end = j1 + gap;
  if (end >= chirp->n) {
    if (!chirp->closed) error("bridge of vector %d needs vectors not yet presented", i);
    end = chirp->n - 1;
  }
  if (chirp->cnt[end + 1][c] == chirp->cnt[i + 1][c]) return 0;

  /* self-check: both ends are masked samples of the same chirp */
  for (j2 = i + 1; chirp->cnt[j2 + 1][c] == chirp->cnt[j2][c]; j2++) {}
  if (j2 - j1 > gap || !window_at(chirp, c, j1) || !window_at(chirp, c, j2))
    error("bridged vector %d of channel %d lies between %d and %d, not two masked samples "
          "within GAP %d", i, c, j1, j2, gap);
  return 1;
}

static int masked_at(const chirp_t *chirp, int c, int i) {
  return window_at(chirp, c, i) || bridged_at(chirp, c, i);
}

static int distance(const chirp_t *chirp, int c, int i, int limit) {
  for (int d = 1; d <= limit; d++) {
    if (i - d >= 0 && masked_at(chirp, c, i - d)) return d;
    if (i + d < chirp->n && masked_at(chirp, c, i + d)) return d;
  }
  return 0;
}

/* ========================================================================== */
/* Entry points                                                               */
/* ========================================================================== */

static void clear_stream(void) {
  while (m.head) {
    chirp_t *next = m.head->next;
    chirp_free(m.head);
    m.head = next;
  }
  m.tail = NULL;
  m.open = NULL;
}

static const uint32_t *reset_values(void) {
  for (size_t row = 0; row < sizeof(reset_table) / sizeof(reset_table[0]); row++)
    if (reset_table[row].num_rx == m.nrx) return reset_table[row].value;
  return reset_table[0].value;
}

void fw_rim_model_reset(void) {
  clear_stream();
  for (int i = 0; i < NUM_SETTINGS; i++) m.shadow[i] = reset_values()[i] & setting_bits[i];
  m.shadow[1] &= m.all_en;
  memcpy(m.committed, m.shadow, sizeof(m.committed));
  m.active     = decode(m.shadow);
  m.apply_due  = 0;
  m.any_change = 0;
  m.s_prev     = 0;
  m.pending    = 0;
  m.mode_shown = 0;
  m.irq_status = 0;
  m.irq_en     = 0;
  memset(m.count, 0, sizeof(m.count));
  m.rpt_masked = 0;
  m.rpt_bursts = 0;
  m.rpt_flags  = 0;
  for (int c = 0; c < MAX_RX; c++) {
    m.level[c]        = LEVEL_MASK;
    m.block_sum[c]    = 0;
    m.block_count[c]  = 0;
    m.result_valid[c] = 0;
    m.last_det[c]     = -1000000;
    m.starve[c]       = 0;
  }
  m.seen           = 0;
  m.seen_any       = 0;
  m.accepted       = 0;
  m.popped         = 0;
  m.last_presented = -1000;
  m.nev            = 0;
  trace("reset");
}

void fw_rim_model_init(int num_rx) {
  clear_stream();
  memset(&m, 0, sizeof(m));
  m.nrx    = num_rx < 1 ? 1 : (num_rx > MAX_RX ? MAX_RX : num_rx);
  m.all_en = (1u << m.nrx) - 1;
  for (int taper = 4; taper <= 32; taper *= 2) {
    for (int d = 1; d <= taper; d++) {
      double s = sin(PI * d / (2.0 * (taper + 1)));
      m.weight[taper][d] = (int)lround(32768.0 * s * s);
    }
  }
  fw_rim_model_reset();
}

void fw_rim_model_trace(int on) {
  m.trace = on;
}

void fw_rim_model_tick(long long cycle) {
  m.now = cycle;
  apply_events(cycle - 1, 0);
}

int fw_rim_model_weight(int taper, int d) {
  if (taper < 0 || taper > 32 || d < 0 || d > 32) return 0;
  return m.weight[taper][d];
}

static int mapped(uint32_t addr) {
  if (addr <= REG_TAG_COUNT) return 1;
  if (addr >= REG_RPT_MASKED && addr <= REG_RPT_FLAGS) return 1;
  return addr >= REG_LEVEL && addr <= REG_LEVEL + 12;
}

static int read_only(uint32_t addr) {
  return addr == REG_ID || addr == REG_BUILD || addr == REG_STATUS || addr >= REG_RPT_MASKED;
}

static int bad_setting(int index, uint32_t data) {
  switch (index) {
    case 0: return (data & 3) == 3;
    case 2: return ((data >> 8) & 3) == 0 || ((data >> 8) & 3) == 3;
    case 3: return (data & 0xF) < 3 || (data & 0xF) > 10;
    case 8: {
      uint32_t taper = (data >> 16) & 0x3F;
      return !(taper == 0 || taper == 4 || taper == 8 || taper == 16 || taper == 32);
    }
    default: return 0;
  }
}

unsigned int fw_rim_model_reg(unsigned int addr) {
  int index = setting_index(addr);

  if (index >= 0) return m.shadow[index];
  if (addr >= REG_CHIRP_COUNT && addr <= REG_TAG_COUNT)
    return m.count[(addr - REG_CHIRP_COUNT) >> 2];
  if (addr >= REG_LEVEL && addr <= REG_LEVEL + 12) {
    int c = (int)((addr - REG_LEVEL) >> 2);
    return c < m.nrx ? m.level[c] : 0;
  }
  switch (addr) {
    case REG_ID:          return ID_VALUE;
    case REG_BUILD:       return (uint32_t)m.nrx;
    case REG_STATUS:
      return (uint32_t)m.pending | ((uint32_t)(m.open != NULL) << 1) |
             ((uint32_t)(m.accepted > m.popped) << 2) | ((uint32_t)m.mode_shown << 4);
    case REG_IRQ_STATUS:  return m.irq_status;
    case REG_IRQ_EN:      return m.irq_en;
    case REG_RPT_MASKED:  return m.rpt_masked;
    case REG_RPT_BURSTS:  return m.rpt_bursts;
    case REG_RPT_FLAGS:   return m.rpt_flags;
    default:              return 0;
  }
}

/* The verdict and read value of a transfer whose first access cycle is
   cycle. A write takes effect two cycles later, and an APPLY write is
   ignored if PENDING is set in that cycle, since that is no refusal. */
int fw_rim_model_apb(long long cycle, int write, unsigned int addr, unsigned int wdata,
                     int strb, unsigned int *rdata) {
  int      index;
  int      refused;
  event_t *event;

  m.now = cycle;
  apply_events(cycle - 1, 0);
  addr &= 0xFFF;
  *rdata  = 0;
  index   = setting_index(addr);
  refused = (addr & 3) != 0 || !mapped(addr);
  if (write && !refused) {
    refused = read_only(addr) || (strb & 0xF) != 0xF ||
              (index >= 0 && (m.pending || bad_setting(index, wdata)));
  }
  if (refused) {
    m.refused++;
    trace("%s 0x%03x refused", write ? "write" : "read", addr);
    return 1;
  }
  if (!write) {
    *rdata = fw_rim_model_reg(addr);
    trace("read 0x%03x: 0x%08x", addr, *rdata);
    return 0;
  }
  trace("write 0x%03x: 0x%08x", addr, wdata);
  event = event_new(cycle + 2, PRIO_WRITE, EV_WRITE);
  if (!event) return 0;
  event->addr   = addr;
  event->data   = wdata;
  event->accept = addr == REG_APPLY && (wdata & 1);
  return 0;
}

static unsigned care_bits(long long cycle, unsigned int addr) {
  int quiet = cycle - m.last_presented > QUIET;
  if (addr == REG_STATUS) return quiet ? 0x37u : 0x31u;
  if (addr >= REG_LEVEL && addr <= REG_LEVEL + 12) return quiet ? 0xFFFFFFFFu : 0;
  return 0xFFFFFFFFu;
}

int fw_rim_model_vector(long long cycle, int first, int last, int d0, int d1, int d2, int d3) {
  int      data[MAX_RX] = {d0, d1, d2, d3};
  int      flags        = 0;
  event_t *event;

  m.now = cycle;
  apply_events(cycle - 1, 1);
  m.last_presented = cycle;

  if (!first && !m.open) {
    m.strays++;
    m.tag_errors++;
    event_new(cycle + 2, PRIO_EVENT, EV_TAG);
    trace("stray vector");
    return FW_RIM_VEC_TAG_ERROR;
  }

  if (first) {
    if (m.open) {
      chirp_close(m.open, 1);
      m.open = NULL;
      m.tag_errors++;
      event_new(cycle + 2, PRIO_EVENT, EV_TAG);
      flags |= FW_RIM_VEC_TAG_ERROR | FW_RIM_VEC_CLOSES_OPEN;
    }
    if (m.apply_due && (!m.any_change || m.accepted >= m.s_prev + APPLY_GAP)) {
      m.active     = decode(m.committed);
      m.apply_due  = 0;
      m.any_change = 1;
      m.s_prev     = m.accepted;
      m.changes++;
      event = event_new(cycle + 1, PRIO_EVENT, EV_TAKE);
      if (event) event->data = (uint32_t)m.active.mode;
      flags |= FW_RIM_VEC_TOOK_CHANGE;
      trace("change taken at vector %lld, mode %d", m.accepted, m.active.mode);
    }
    m.open = chirp_new();
    flags |= FW_RIM_VEC_STARTS;
    trace("chirp start at vector %lld", m.accepted);
  }

  chirp_push(m.open, data);
  m.accepted++;
  flags |= FW_RIM_VEC_ACCEPTED;
  if (last) {
    chirp_close(m.open, 0);
    m.open = NULL;
    flags |= FW_RIM_VEC_CLOSES_SELF;
  }
  return flags;
}

/* The next output vector, taken as leaving in cycle; 0 when none can leave */
int fw_rim_model_pop(long long cycle, int *first, int *last, int *mask, int *d0, int *d1,
                     int *d2, int *d3, int *masked, int *bursts, int *heavy, int *tag_error) {
  chirp_t     *chirp;
  const cfg_t *cfg;
  int          i;
  int          y[MAX_RX] = {0, 0, 0, 0};
  unsigned     bits      = 0;
  event_t     *event;

  while (m.head && m.head->closed && m.head->next_out == m.head->n) {
    chirp_t *next = m.head->next;
    chirp_free(m.head);
    m.head = next;
    if (!m.head) m.tail = NULL;
  }
  chirp = m.head;
  if (!chirp) return 0;
  i = chirp->next_out;
  if (chirp->closed ? i >= chirp->n : i + DELAY >= chirp->n) return 0;
  cfg = &chirp->cfg;

  for (int c = 0; c < m.nrx; c++) {
    int x = chirp->x[i][c];
    y[c]  = x;
    if (cfg->mode == MODE_BYPASS) continue;
    if (masked_at(chirp, c, i)) {
      bits |= 1u << c;
      if (!window_at(chirp, c, i)) m.bridged++;
      if (cfg->mode == MODE_SUPPRESS) y[c] = 0;
    } else if (cfg->mode == MODE_SUPPRESS && cfg->taper > 0) {
      int d = distance(chirp, c, i, cfg->taper);
      if (d > 0) {
        y[c] = (int)floor_shift((int64_t)x * m.weight[cfg->taper][d] + 16384, 15);
        m.tapered++;
      }
    }
  }

  if (bits) {
    if (!chirp->prev_masked) {
      chirp->bursts = sat_add(chirp->bursts, 1, FIELD_MAX);
      m.bursts++;
    }
    chirp->masked = sat_add(chirp->masked, 1, FIELD_MAX);
    m.masked_vectors++;
  }
  chirp->prev_masked = bits != 0;
  chirp->next_out++;

  *first = i == 0;
  *last  = chirp->closed && i == chirp->n - 1;
  *mask  = (int)bits;
  *d0    = y[0];
  *d1    = y[1];
  *d2    = y[2];
  *d3    = y[3];
  *masked    = 0;
  *bursts    = 0;
  *heavy     = 0;
  *tag_error = 0;
  if (*last) {
    *masked    = (int)chirp->masked;
    *bursts    = (int)chirp->bursts;
    *heavy     = chirp->masked > cfg->heavy;
    *tag_error = chirp->tag_error;
    if (chirp->masked == FIELD_MAX || chirp->bursts == FIELD_MAX) m.saturated++;
    if (*heavy) m.heavy++;
    event = event_new(cycle, PRIO_EVENT, EV_REPORT);
    if (event) {
      event->masked    = chirp->masked;
      event->bursts    = chirp->bursts;
      event->heavy     = *heavy;
      event->tag_error = chirp->tag_error;
    }
    trace("report at %lld: masked %u bursts %u heavy %d tag %d", cycle, chirp->masked,
          chirp->bursts, *heavy, chirp->tag_error);
  }
  m.popped++;
  m.outputs++;
  return 1;
}

int fw_rim_model_irq(void) {
  return (m.irq_status & m.irq_en) != 0;
}

long long fw_rim_model_info(int what) {
  switch (what) {
    case FW_RIM_INFO_ERRORS:      return m.errors;
    case FW_RIM_INFO_PENDING:     return m.pending;
    case FW_RIM_INFO_MODE:        return m.active.mode;
    case FW_RIM_INFO_OPEN:        return m.open != NULL;
    case FW_RIM_INFO_HELD:        return m.accepted - m.popped;
    case FW_RIM_INFO_ACCEPTED:    return m.accepted;
    case FW_RIM_INFO_OUTPUTS:     return m.outputs;
    case FW_RIM_INFO_CHIRPS:      return m.chirps;
    case FW_RIM_INFO_MASKED:      return m.masked_vectors;
    case FW_RIM_INFO_BURSTS:      return m.bursts;
    case FW_RIM_INFO_DETECTIONS:  return m.detections;
    case FW_RIM_INFO_SEEN:        return m.seen;
    case FW_RIM_INFO_CHANGES:     return m.changes;
    case FW_RIM_INFO_APPLY_IDLE:  return !m.pending && !m.apply_due;
    case FW_RIM_INFO_REFUSED:     return m.refused;
    case FW_RIM_INFO_TAG_ERRORS:  return m.tag_errors;
    case FW_RIM_INFO_STRAYS:      return m.strays;
    case FW_RIM_INFO_TAPERED:     return m.tapered;
    case FW_RIM_INFO_LEVEL_LOADS: return m.level_loads;
    case FW_RIM_INFO_SATURATED:   return m.saturated;
    case FW_RIM_INFO_HEAVY:       return m.heavy;
    case FW_RIM_INFO_CLIPS:       return m.clips;
    case FW_RIM_INFO_SHADOW_MODE: return m.shadow[0];
    case FW_RIM_INFO_OPEN_LENGTH: return m.open ? m.open->n : 0;
    case FW_RIM_INFO_APPLY_DUE:   return m.apply_due;
    case FW_RIM_INFO_APPLY_IGNORED: return m.applies_ignored;
    case FW_RIM_INFO_STARVES:     return m.starves;
    case FW_RIM_INFO_BRIDGED:     return m.bridged;
    case FW_RIM_INFO_HELD_OFF:    return m.held_off;
    case FW_RIM_INFO_GAP:         return m.active.gap;
    default:                      return -1;
  }
}

/* Bits of a read in cycle that the specification fixes, since STATUS.OPEN,
   STATUS.BUSY and LEVEL may lag the stream by up to 16 cycles */
unsigned int fw_rim_model_care(long long cycle, unsigned int addr) {
  return care_bits(cycle, addr & 0xFFF);
}

const char *fw_rim_model_message(void) {
  if (m.msg_count == 0) return "";
  snprintf(m.msg_out, sizeof(m.msg_out), "%s", m.msg[m.msg_head]);
  m.msg_head = (m.msg_head + 1) % MSG_RING;
  m.msg_count--;
  return m.msg_out;
}
