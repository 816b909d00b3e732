/* ========================================================================== */
/* fw_rlc_model.c : calibration engine reference model                        */
/* ========================================================================== */

#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fw_rlc_model.h"
#include "../../sw/fw_rlc_regs.h"

/* ========================================================================== */
/* Limits and types                                                           */
/* ========================================================================== */

#define MAX_PROFILES   ((int)FW_RLC_MAX_PROFILES)
#define NODES          ((int)FW_RLC_NODES)
#define LAST_NODE      (NODES - 1)
#define WORDS          (MAX_PROFILES * NODES)
#define MAX_CAND       4
#define MAX_FLIGHT     16
#define MAX_EVENTS     256
#define MAX_OUTPUTS    8
#define MSG_RING       256
#define MSG_LEN        320
#define POS_MAX        ((1 << 18) - 1)

#define TICK           4
#define OUT_LAT        4
#define EVENT_LAT      6
#define NODE_LAT       8
#define WINDOW_EV_LAT  9
#define REG_WAIT       ((int)FW_RLC_REG_WAIT)
#define TABLE_WAIT_MAX ((int)FW_RLC_TABLE_WAIT_MAX)

#define MODE_BYPASS    FW_RLC_MODE_BYPASS
#define MODE_APPLY     FW_RLC_MODE_APPLY
#define MODE_LEARN     FW_RLC_MODE_LEARN

#define REG_COUNT_BASE  FW_RLC_REG_LEARN_COUNT
#define REG_COUNT_LAST  FW_RLC_REG_TAG_COUNT
#define REG_SEG_BASE    FW_RLC_REG_SEG_SHIFT(0)
#define REG_SEG_LAST    FW_RLC_REG_SEG_SHIFT(FW_RLC_MAX_PROFILES - 1)
#define REG_TABLE_BASE  FW_RLC_REG_TABLE(0)
#define REG_TABLE_LAST  FW_RLC_REG_TABLE(FW_RLC_MAX_PROFILES * FW_RLC_NODES - 1)

#define ID_VALUE        ((FW_RLC_ID_MAGIC << 16) | (FW_RLC_ID_MAJOR << 8) | FW_RLC_ID_MINOR)
#define NODE_LIMIT_RST  FW_RLC_NODE_LIMIT_MAX
#define SEG_RESET       FW_RLC_SEG_SHIFT_RESET
#define SEG_MIN         FW_RLC_SEG_SHIFT_MIN
#define SEG_MAX         FW_RLC_SEG_SHIFT_MAX

enum { CNT_LEARN, CNT_SKIP, CNT_MISS, CNT_NSAT, CNT_FSAT, CNT_TAG, NUM_COUNTS };

enum {
  IRQ_CONVERGED = 0,
  IRQ_NODE_SAT  = 1,
  IRQ_FCW_SAT   = 2,
  IRQ_MISSING   = 3,
  IRQ_SKIPPED   = 4,
  IRQ_TAG_ERROR = 5,
  NUM_IRQ       = 6
};

enum { EV_IRQ, EV_RETIRE, EV_NODE };

typedef long long cyc_t;

/* Candidate values of one node, more than one where the order is free */
typedef struct {
  int     n;
  int32_t v[MAX_CAND];
} vset_t;

typedef struct ramp {
  struct ramp *next;
  cyc_t    s;
  cyc_t    last;
  int      n;
  int      ended;
  int      profile;
  int      applied;
  int      learned;
  int      shift;

  /* playback reads */
  cyc_t    read_cycle[NODES];
  int      next_read;
  vset_t   node[NODES];

  /* correction and saturation of every output word, learned ramps only */
  int32_t *corr;
  uint8_t *sat;
  int      words;
  int      cap;

  /* windows */
  int64_t  sum[NODES];
  int64_t  sum_alt[NODES];
  int      count[NODES];
  int      next_window;
  int      windows_done;
  int      any_sample;
  uint64_t max_abs;
  int      retired;
} ramp_t;

typedef struct {
  cyc_t    v;
  int      kind;
  int      bit;
  int      addr;
  vset_t   value;
  int32_t  alt;
  int      any_sample;
  uint64_t residual;
  int      profile;
} event_t;

typedef struct {
  long long outputs;
  long long samples;
  long long windows;
  long long node_writes;
  long long retired;
  long long learned;
  long long skipped;
  long long applied;
  long long fcw_sat;
  long long tag_errors;
  long long missing;
  long long node_sat;
  long long ambiguous;
  long long converged;
  int       table_wait_max;
  long long open_refused;
  long long open_accepted;
} figures_t;

typedef struct {
  cyc_t    x;
  ramp_t  *ramp;
  int      index;
  int      pos;
  uint32_t fcw;
} output_t;

typedef struct {
  int      active;
  cyc_t    a;
  int      write;
  uint32_t addr;
  uint32_t wdata;
  uint32_t strb;
  int      verdict;
  int      is_table;
  int      table_word;   /* word index, -1 for a profile the build lacks */
  uint32_t expected;
  vset_t   rset;
} xfer_t;

/* ========================================================================== */
/* State                                                                      */
/* ========================================================================== */

static struct {
  int      np;
  int      started;
  cyc_t    x;

  /* shadowed and active settings */
  uint32_t sh_mode;
  uint32_t sh_en;
  uint32_t sh_seg[MAX_PROFILES];
  uint32_t ac_mode;
  uint32_t ac_en;
  uint32_t ac_seg[MAX_PROFILES];

  /* learning settings and results */
  uint32_t meas_lat;
  uint32_t lead;
  uint32_t gain;
  uint32_t node_limit;
  uint32_t conv;
  uint32_t residual;
  uint32_t resid_info;
  uint32_t irq_status;
  uint32_t irq_en;
  uint32_t count[NUM_COUNTS];

  /* table */
  vset_t   table[WORDS];
  int32_t  alt[WORDS];
  int      alt_valid[WORDS];
  cyc_t    clear_start;
  cyc_t    clear_end;

  /* ramps */
  ramp_t  *ramps;
  ramp_t  *cur;
  ramp_t  *flight[MAX_FLIGHT];
  int      nflight;

  /* outputs */
  output_t out[MAX_OUTPUTS];
  int      nout;
  uint32_t held;

  /* scheduled events */
  event_t  ev[MAX_EVENTS];
  int      nev;

  /* APB */
  int      prev_psel;
  int      prev_penable;
  xfer_t   xf;
  int      last_verdict;
  int      last_refused;
  int      last_waits;
  long long transfers;

  /* figures, kept across resets */
  figures_t fig;

  /* errors and trace */
  int      trace;
  long long errors;
  char     msg[MSG_RING][MSG_LEN];
  int      msg_head;
  int      msg_count;
  char     msg_out[MSG_LEN];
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
  printf("model %lld: ", m.x);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
  fflush(stdout);
}

static int64_t floor_shift(int64_t value, int shift) {
  if (shift == 0) return value;
  if (value >= 0) return value >> shift;
  return -((-value + ((int64_t)1 << shift) - 1) >> shift);
}

static int32_t sext24(uint32_t value) {
  value &= 0xFFFFFFu;
  return (value & 0x800000u) ? (int32_t)(value | 0xFF000000u) : (int32_t)value;
}

static uint32_t sat_inc(uint32_t value) {
  return value == 0xFFFFFFFFu ? value : value + 1;
}

static void vset_one(vset_t *set, int32_t value) {
  set->n    = 1;
  set->v[0] = value;
}

static int vset_has(const vset_t *set, int32_t value) {
  for (int i = 0; i < set->n; i++)
    if (set->v[i] == value) return 1;
  return 0;
}

static void vset_add(vset_t *set, int32_t value) {
  if (vset_has(set, value) || set->n == MAX_CAND) return;
  set->v[set->n++] = value;
}

static void vset_union(vset_t *set, const vset_t *other) {
  for (int i = 0; i < other->n; i++) vset_add(set, other->v[i]);
}

static int clear_busy(void) {
  return m.x >= m.clear_start && m.x < m.clear_end;
}

static int learn_busy(void) {
  return m.ac_mode == MODE_LEARN || m.nflight > 0;
}

static int32_t correction(int k, int r, int shift, int32_t a, int32_t b) {
  int64_t length;
  int64_t total;

  if (k >= LAST_NODE) return a;
  length = (int64_t)1 << shift;
  total  = (int64_t)a * length + (int64_t)r * ((int64_t)b - a);
  return (int32_t)floor_shift(total + length / 2, shift);
}

static uint32_t out_word(uint32_t fcw, int32_t c, int *sat) {
  int64_t word = (int64_t)fcw + c;

  *sat = 0;
  if (word < 0) {
    *sat = 1;
    return 0;
  }
  if (word > 0xFFFFFFFFll) {
    *sat = 1;
    return 0xFFFFFFFFu;
  }
  return (uint32_t)word;
}

/* ========================================================================== */
/* Events                                                                     */
/* ========================================================================== */

static event_t *event_new(cyc_t v, int kind) {
  event_t *event;

  if (m.nev == MAX_EVENTS) {
    error("model event queue full");
    return NULL;
  }
  event = &m.ev[m.nev++];
  memset(event, 0, sizeof(*event));
  event->v    = v;
  event->kind = kind;
  return event;
}

static void event_irq(cyc_t v, int bit) {
  event_t *event = event_new(v, EV_IRQ);
  if (event) event->bit = bit;
}

static void raise_irq(int bit) {
  m.irq_status |= 1u << bit;
  switch (bit) {
    case IRQ_NODE_SAT:  m.count[CNT_NSAT] = sat_inc(m.count[CNT_NSAT]); break;
    case IRQ_FCW_SAT:   m.count[CNT_FSAT] = sat_inc(m.count[CNT_FSAT]); break;
    case IRQ_MISSING:   m.count[CNT_MISS] = sat_inc(m.count[CNT_MISS]); break;
    case IRQ_SKIPPED:   m.count[CNT_SKIP] = sat_inc(m.count[CNT_SKIP]); break;
    case IRQ_TAG_ERROR: m.count[CNT_TAG]  = sat_inc(m.count[CNT_TAG]);  break;
    default: break;
  }
}

/* Applies every event visible from cycle v, in the order of scheduling */
static void apply_events(cyc_t v) {
  int kept = 0;

  for (int i = 0; i < m.nev; i++) {
    event_t *event = &m.ev[i];
    if (event->v != v) {
      m.ev[kept++] = *event;
      continue;
    }
    switch (event->kind) {
      case EV_IRQ:
        raise_irq(event->bit);
        break;
      case EV_RETIRE:
        m.count[CNT_LEARN] = sat_inc(m.count[CNT_LEARN]);
        if (event->any_sample) {
          m.residual   = event->residual > 0xFFFFFFFFull ? 0xFFFFFFFFu
                                                         : (uint32_t)event->residual;
          m.resid_info = (uint32_t)event->profile | 0x80000000u;
          if (m.residual <= m.conv) {
            m.irq_status |= 1u << IRQ_CONVERGED;
            m.fig.converged++;
          }
        }
        break;
      case EV_NODE:
        m.table[event->addr]     = event->value;
        m.alt[event->addr]       = event->alt;
        m.alt_valid[event->addr] = 1;
        break;
      default:
        break;
    }
  }
  m.nev = kept;
}

/* ========================================================================== */
/* Ramps                                                                      */
/* ========================================================================== */

static ramp_t *ramp_new(cyc_t s, int profile) {
  ramp_t *ramp = (ramp_t *)calloc(1, sizeof(ramp_t));

  ramp->s       = s;
  ramp->last    = s;
  ramp->n       = 1;
  ramp->profile = profile;
  for (int j = 0; j < NODES; j++) ramp->read_cycle[j] = -1;
  ramp->next  = m.ramps;
  m.ramps     = ramp;
  return ramp;
}

static void ramp_free_all(void) {
  while (m.ramps) {
    ramp_t *next = m.ramps->next;
    free(m.ramps->corr);
    free(m.ramps->sat);
    free(m.ramps);
    m.ramps = next;
  }
  m.cur     = NULL;
  m.nflight = 0;
}

/* A ramp is dropped once its outputs, reads and learning are all done */
static void ramp_sweep(void) {
  ramp_t **link = &m.ramps;

  while (*link) {
    ramp_t *ramp = *link;
    int     done = ramp != m.cur && ramp->ended && m.x > ramp->last + OUT_LAT &&
               (!ramp->learned || ramp->retired);
    for (int i = 0; i < m.nout; i++)
      if (m.out[i].ramp == ramp) done = 0;
    if (done) {
      *link = ramp->next;
      free(ramp->corr);
      free(ramp->sat);
      free(ramp);
    } else {
      link = &ramp->next;
    }
  }
}

static void ramp_store(ramp_t *ramp, int index, int32_t c, int sat) {
  if (index >= ramp->cap) {
    int cap = ramp->cap ? ramp->cap * 2 : 256;
    while (cap <= index) cap *= 2;
    ramp->corr = (int32_t *)realloc(ramp->corr, sizeof(int32_t) * (size_t)cap);
    ramp->sat  = (uint8_t *)realloc(ramp->sat, (size_t)cap);
    ramp->cap  = cap;
  }
  ramp->corr[index] = c;
  ramp->sat[index]  = (uint8_t)sat;
  if (index + 1 > ramp->words) ramp->words = index + 1;
}

static int word_index(int profile, int node) {
  return profile * NODES + node;
}

/* Playback read of one node; an APB write in its service window may land
   before or after it */
static void node_read(ramp_t *ramp, int j) {
  int addr = word_index(ramp->profile, j);

  ramp->node[j] = m.table[addr];
  if (m.xf.active && m.xf.write && m.xf.is_table && m.xf.table_word == addr &&
      m.xf.verdict != FW_RLC_RESP_ERROR && m.x >= m.xf.a + 1)
    vset_add(&ramp->node[j], sext24(m.xf.wdata));
  if (ramp->node[j].n > 1) m.fig.ambiguous++;
}

static void playback_reads(void) {
  for (ramp_t *ramp = m.ramps; ramp; ramp = ramp->next) {
    if (!ramp->applied) continue;
    while (ramp->next_read < NODES && ramp->read_cycle[ramp->next_read] == m.x) {
      node_read(ramp, ramp->next_read);
      ramp->next_read++;
    }
  }
}

/* ========================================================================== */
/* Output check                                                               */
/* ========================================================================== */

static void check_output(const output_t *out, uint32_t seen) {
  ramp_t  *ramp = out->ramp;
  int      k;
  int      r;
  int      uses_b;
  vset_t  *na;
  vset_t  *nb;
  vset_t   keep_a;
  vset_t   keep_b;
  uint32_t first_word = 0;
  int32_t  first_c    = 0;
  int      first_sat  = 0;
  int      found      = 0;
  int32_t  used_c     = 0;
  int      used_sat   = 0;
  vset_t   none;

  m.fig.outputs++;
  if (!ramp) {
    if (seen != out->fcw)
      error("o_fcw 0x%08x, expected 0x%08x passed unchanged", seen, out->fcw);
    m.held = out->fcw;
    return;
  }

  k      = out->pos >> ramp->shift;
  r      = out->pos & ((1 << ramp->shift) - 1);
  uses_b = k < LAST_NODE && r != 0;
  if (k > LAST_NODE) k = LAST_NODE;
  na = &ramp->node[k];
  nb = uses_b ? &ramp->node[k + 1] : NULL;
  none.n    = 1;
  none.v[0] = 0;
  if (na->n == 0) {
    error("model: node %d of the ramp from cycle %lld not read", k, ramp->s);
    na = &none;
  }
  if (uses_b && nb->n == 0) {
    error("model: node %d of the ramp from cycle %lld not read", k + 1, ramp->s);
    nb = &none;
  }
  keep_a.n = 0;
  keep_b.n = 0;
  for (int i = 0; i < na->n; i++) {
    for (int j = 0; j < (uses_b ? nb->n : 1); j++) {
      int32_t  b = uses_b ? nb->v[j] : 0;
      int32_t  c = correction(k, r, ramp->shift, na->v[i], b);
      int      sat;
      uint32_t word = out_word(out->fcw, c, &sat);
      if (i == 0 && j == 0) {
        first_word = word;
        first_c    = c;
        first_sat  = sat;
      }
      if (word == seen) {
        if (!found) {
          used_c   = c;
          used_sat = sat;
        }
        found = 1;
        vset_add(&keep_a, na->v[i]);
        if (uses_b) vset_add(&keep_b, b);
      }
    }
  }

  if (!found) {
    error("o_fcw 0x%08x, expected 0x%08x (ramp from cycle %lld, profile %d, position %d, "
          "c %d from n_%d %d and n_%d %d, input 0x%08x)",
          seen, first_word, ramp->s, ramp->profile, out->pos, first_c, k, na->v[0],
          k + 1, uses_b ? nb->v[0] : 0, out->fcw);
    used_c   = first_c;
    used_sat = first_sat;
    m.held   = first_word;
  } else {
    if (na != &none) *na = keep_a;
    if (uses_b && nb != &none) *nb = keep_b;
    m.held = seen;
  }

  if (used_sat) {
    event_irq(m.x + EVENT_LAT - OUT_LAT, IRQ_FCW_SAT);
    m.fig.fcw_sat++;
  }
  if (ramp->learned) ramp_store(ramp, out->index, used_c, used_sat);
}

static void outputs(uint32_t seen, int valid) {
  int due = -1;

  for (int i = 0; i < m.nout; i++)
    if (m.out[i].x == m.x) due = i;

  if (due < 0) {
    if (valid) error("o_fcw_valid high with no update due");
    else if (seen != m.held)
      error("o_fcw 0x%08x without o_fcw_valid, held 0x%08x", seen, m.held);
    return;
  }

  if (!valid) error("o_fcw_valid low, an output update is due");
  check_output(&m.out[due], seen);
  m.out[due] = m.out[--m.nout];
}

/* ========================================================================== */
/* Input stream                                                               */
/* ========================================================================== */

static void ramp_end(ramp_t *ramp) {
  trace("ramp from %lld ends with %d updates", ramp->s, ramp->n);
  ramp->ended = 1;
  if (m.cur == ramp) m.cur = NULL;
}

static void ramp_start(uint32_t profile) {
  ramp_t  *ramp = ramp_new(m.x, (int)profile);
  int      learn_ok;
  uint32_t mode = m.sh_mode;

  m.cur = ramp;
  if ((int)profile >= m.np) {
    event_irq(m.x + EVENT_LAT, IRQ_TAG_ERROR);
    m.fig.tag_errors++;
    return;
  }

  ramp->shift   = (int)m.sh_seg[profile];
  ramp->applied = (mode == MODE_APPLY || mode == MODE_LEARN) &&
                  ((m.sh_en >> profile) & 1u) && !clear_busy();
  if (!ramp->applied) return;

  m.fig.applied++;
  ramp->read_cycle[0] = m.x + 1;
  ramp->read_cycle[1] = m.x + 2;
  learn_ok            = mode == MODE_LEARN;
  if (learn_ok && m.nflight >= MAX_FLIGHT) {
    event_irq(m.x + EVENT_LAT, IRQ_SKIPPED);
    m.fig.skipped++;
  } else if (learn_ok) {
    ramp->learned = 1;
    m.fig.learned++;
  }
  trace("start profile %d shift %d %s, %d in flight", ramp->profile, ramp->shift,
        ramp->learned ? "learned" : (learn_ok ? "skipped" : "applied"), m.nflight);
}

static void schedule_output(ramp_t *ramp, int index, int pos, uint32_t fcw) {
  output_t *out;

  if (m.nout == MAX_OUTPUTS) {
    error("model output queue full");
    return;
  }
  out        = &m.out[m.nout++];
  out->x     = m.x + OUT_LAT;
  out->ramp  = ramp;
  out->index = index;
  out->pos   = pos;
  out->fcw   = fcw;
}

/* Returns whether a ramp is open in this cycle */
static int stream(uint32_t fcw, int valid, int start, int ramp_tag, uint32_t profile) {
  ramp_t *cur          = m.cur;
  int     continuation = valid && !start && ramp_tag && cur && m.x == cur->last + TICK;

  if (cur && m.x >= cur->last + TICK && !continuation) {
    ramp_end(cur);
    cur = NULL;
  }

  if (valid) {
    if (start) {
      if (cur) ramp_end(cur);
      ramp_start(profile);
      schedule_output(m.cur->applied ? m.cur : NULL, 0, 0, fcw);
    } else if (continuation) {
      int pos = cur->n > POS_MAX ? POS_MAX : cur->n;
      int length = 1 << cur->shift;
      int index  = cur->n;
      cur->n++;
      cur->last = m.x;
      if (cur->applied && pos >= 1 && ((pos - 1) & (length - 1)) == 0) {
        int j = (pos - 1) / length + 2;
        if (j <= LAST_NODE) cur->read_cycle[j] = m.x + 1;
      }
      schedule_output(cur->applied ? cur : NULL, index, pos, fcw);
    } else {
      if (ramp_tag) {
        event_irq(m.x + EVENT_LAT, IRQ_TAG_ERROR);
        m.fig.tag_errors++;
      } else if (cur) {
        ramp_end(cur);
      }
      schedule_output(NULL, 0, 0, fcw);
    }
  }

  return m.cur != NULL;
}

/* ========================================================================== */
/* Learning                                                                   */
/* ========================================================================== */

static ramp_t *ramp_at(cyc_t instant) {
  for (int i = 0; i < m.nflight; i++) {
    ramp_t *ramp = m.flight[i];
    if (instant >= ramp->s + OUT_LAT && instant <= ramp->s + TICK * ramp->n + OUT_LAT - 1)
      return ramp;
  }
  return NULL;
}

static void sample(int32_t err) {
  cyc_t   tau = m.x - (cyc_t)m.meas_lat;
  cyc_t   w   = tau - (cyc_t)m.lead;
  ramp_t *at_tau;
  ramp_t *at_w;
  int     index;
  int     q;
  int     k;
  int     length;
  int     half;
  int64_t e;
  int64_t e_alt;

  at_tau = ramp_at(tau);
  if (!at_tau) return;
  index = (int)((tau - at_tau->s - OUT_LAT) >> 2);
  if (index >= at_tau->words) {
    error("model: no output word stored at position %d of the ramp from cycle %lld", index,
          at_tau->s);
    return;
  }
  if (at_tau->sat[index]) return;

  at_w = ramp_at(w);
  if (!at_w) return;
  q      = (int)((w - at_w->s - OUT_LAT) >> 2);
  length = 1 << at_w->shift;
  half   = length / 2;
  k      = q < half ? 0 : (q + half) >> at_w->shift;
  if (k > LAST_NODE) return;

  e     = (int64_t)err + at_tau->corr[index];
  e_alt = (int64_t)err + (q < at_w->words ? at_w->corr[q] : 0);
  at_w->sum[k] += e;
  at_w->sum_alt[k] += e_alt;
  at_w->count[k]++;
  m.fig.samples++;
}

static int32_t node_update(int32_t p, int64_t sum, int *clamped) {
  int64_t r;
  int64_t value;
  int64_t limit = (int64_t)m.node_limit;

  r = m.gain == 0 ? sum : floor_shift(sum + ((int64_t)1 << (m.gain - 1)), (int)m.gain);
  value    = (int64_t)p - r;
  *clamped = 0;
  if (value > limit) {
    value    = limit;
    *clamped = 1;
  } else if (value < -limit) {
    value    = -limit;
    *clamped = 1;
  }
  return (int32_t)value;
}

static void window_close(ramp_t *ramp, int k) {
  event_t *event;
  vset_t   value;
  int      clamped;
  int      any_clamped = 0;
  int32_t  alt;

  m.fig.windows++;
  trace("window %d of the ramp from %lld closes, %d samples, sum %lld", k, ramp->s,
        ramp->count[k], (long long)ramp->sum[k]);
  if (ramp->count[k] == 0) {
    event_irq(m.x + WINDOW_EV_LAT, IRQ_MISSING);
    m.fig.missing++;
    return;
  }

  if (ramp->node[k].n == 0) error("model: window %d closes on a node never read", k);
  value.n = 0;
  for (int i = 0; i < ramp->node[k].n; i++) {
    vset_add(&value, node_update(ramp->node[k].v[i], ramp->sum[k], &clamped));
    if (i == 0) any_clamped = clamped;
  }
  alt = node_update(ramp->node[k].n ? ramp->node[k].v[0] : 0, ramp->sum_alt[k], &clamped);

  {
    uint64_t magnitude = (uint64_t)(ramp->sum[k] < 0 ? -ramp->sum[k] : ramp->sum[k]);
    if (!ramp->any_sample || magnitude > ramp->max_abs) ramp->max_abs = magnitude;
    ramp->any_sample = 1;
  }

  event = event_new(m.x + NODE_LAT, EV_NODE);
  if (event) {
    event->addr  = word_index(ramp->profile, k);
    event->value = value;
    event->alt   = alt;
  }
  m.fig.node_writes++;
  if (any_clamped) {
    event_irq(m.x + WINDOW_EV_LAT, IRQ_NODE_SAT);
    m.fig.node_sat++;
  }
}

static void windows(void) {
  cyc_t w = m.x - (cyc_t)m.meas_lat - (cyc_t)m.lead;

  for (int i = 0; i < m.nflight; i++) {
    ramp_t *ramp   = m.flight[i];
    int     length = 1 << ramp->shift;
    int     half   = length / 2;

    while (!ramp->windows_done && ramp->next_window <= LAST_NODE) {
      int   k         = ramp->next_window;
      cyc_t past_pos  = (cyc_t)k * length + half;
      int   past_win  = w >= ramp->s + OUT_LAT + TICK * past_pos;
      int   past_span = ramp->ended && w >= ramp->s + OUT_LAT + TICK * (cyc_t)ramp->n;
      if (!past_win && !past_span) break;
      window_close(ramp, k);
      ramp->next_window++;
      if (past_span) ramp->windows_done = 1;
    }
    if (ramp->next_window > LAST_NODE) ramp->windows_done = 1;
  }
}

/* A retiring ramp leaves the flight at the end of its retire cycle */
static void retire(void) {
  cyc_t delay = (cyc_t)m.meas_lat + (cyc_t)m.lead;

  for (int i = 0; i < m.nflight; i++) {
    ramp_t *ramp = m.flight[i];
    if (!ramp->ended || m.x < ramp->s + OUT_LAT + TICK * (cyc_t)ramp->n + delay + NODE_LAT)
      continue;
    if (!ramp->windows_done) error("model: ramp from cycle %lld retires with open windows", ramp->s);
    {
      event_t *event = event_new(m.x + 1, EV_RETIRE);
      if (event) {
        event->any_sample = ramp->any_sample;
        event->residual   = ramp->max_abs;
        event->profile    = ramp->profile;
      }
    }
    ramp->retired = 1;
    m.fig.retired++;
    trace("ramp from %lld retires, residual %llu", ramp->s, (unsigned long long)ramp->max_abs);
  }
}

static void flight_update(void) {
  int kept = 0;

  for (int i = 0; i < m.nflight; i++)
    if (!m.flight[i]->retired) m.flight[kept++] = m.flight[i];
  m.nflight = kept;
}

/* ========================================================================== */
/* Registers                                                                  */
/* ========================================================================== */

static int is_table_addr(uint32_t addr) {
  return addr >= REG_TABLE_BASE && addr <= REG_TABLE_LAST + 3;
}

static int is_mapped(uint32_t addr) {
  if (addr & 3u) return 0;
  if (addr <= FW_RLC_REG_IRQ_EN) return 1;
  if (addr >= REG_COUNT_BASE && addr <= REG_COUNT_LAST) return 1;
  if (addr >= REG_SEG_BASE && addr <= REG_SEG_LAST) return 1;
  if (addr >= REG_TABLE_BASE && addr <= REG_TABLE_LAST) return 1;
  return 0;
}

static uint32_t reg_value(uint32_t addr) {
  if (addr >= REG_COUNT_BASE && addr <= REG_COUNT_LAST)
    return m.count[(addr - REG_COUNT_BASE) >> 2];
  if (addr >= REG_SEG_BASE && addr <= REG_SEG_LAST) {
    uint32_t q = (addr - REG_SEG_BASE) >> 2;
    return (int)q < m.np ? m.sh_seg[q] : 0;
  }
  switch (addr) {
    case FW_RLC_REG_ID:          return ID_VALUE;
    case FW_RLC_REG_BUILD:       return (uint32_t)m.np;
    case FW_RLC_REG_CTRL:        return m.sh_mode;
    case FW_RLC_REG_STATUS:
      return (uint32_t)learn_busy() | ((uint32_t)clear_busy() << 1) | (m.ac_mode << 4) |
             ((uint32_t)m.nflight << 8);
    case FW_RLC_REG_PROF_EN:     return m.sh_en;
    case FW_RLC_REG_MEAS_LAT:    return m.meas_lat;
    case FW_RLC_REG_LEAD:        return m.lead;
    case FW_RLC_REG_GAIN_SHIFT:  return m.gain;
    case FW_RLC_REG_NODE_LIMIT:  return m.node_limit;
    case FW_RLC_REG_CONV_THRESH: return m.conv;
    case FW_RLC_REG_RESIDUAL:    return m.residual;
    case FW_RLC_REG_RESID_INFO:  return m.resid_info;
    case FW_RLC_REG_IRQ_STATUS:  return m.irq_status;
    case FW_RLC_REG_IRQ_EN:      return m.irq_en;
    default:              return 0;
  }
}

static int is_read_only(uint32_t addr) {
  return addr == FW_RLC_REG_ID || addr == FW_RLC_REG_BUILD || addr == FW_RLC_REG_STATUS || addr == FW_RLC_REG_RESIDUAL ||
         addr == FW_RLC_REG_RESID_INFO;
}

static int is_learning_setting(uint32_t addr) {
  return addr == FW_RLC_REG_MEAS_LAT || addr == FW_RLC_REG_LEAD || addr == FW_RLC_REG_GAIN_SHIFT ||
         addr == FW_RLC_REG_NODE_LIMIT || addr == FW_RLC_REG_CONV_THRESH;
}

/* Verdict of the first access cycle. Where two sentences of the specification
   give different verdicts for one transfer the answer is EITHER. */
static int verdict(int write, uint32_t addr, uint32_t wdata, uint32_t strb) {
  int table_missing;

  if (!is_mapped(addr)) return FW_RLC_RESP_ERROR;
  if (write && strb != 0xFu) return FW_RLC_RESP_ERROR;

  if (addr >= REG_TABLE_BASE) {
    table_missing = (int)((addr - REG_TABLE_BASE) >> 8) >= m.np;
    if (clear_busy() || (write && learn_busy()))
      return table_missing ? FW_RLC_RESP_EITHER : FW_RLC_RESP_ERROR;
    return FW_RLC_RESP_OKAY;
  }
  if (!write) return FW_RLC_RESP_OKAY;

  if (is_read_only(addr)) return FW_RLC_RESP_ERROR;
  if (addr == FW_RLC_REG_CTRL && (wdata & 3u) == 3u) return FW_RLC_RESP_ERROR;
  if (addr >= REG_SEG_BASE && addr <= REG_SEG_LAST) {
    uint32_t shift = wdata & 0xFu;
    if (shift < SEG_MIN || shift > SEG_MAX)
      return (int)((addr - REG_SEG_BASE) >> 2) >= m.np ? FW_RLC_RESP_EITHER : FW_RLC_RESP_ERROR;
  }
  if (is_learning_setting(addr) && learn_busy()) return FW_RLC_RESP_ERROR;
  if (addr == FW_RLC_REG_CMD) {
    int refused = learn_busy() || clear_busy() || m.ac_mode != MODE_BYPASS ||
                  m.sh_mode != MODE_BYPASS;
    if (wdata & 1u) return refused ? FW_RLC_RESP_ERROR : FW_RLC_RESP_OKAY;
    return refused ? FW_RLC_RESP_EITHER : FW_RLC_RESP_OKAY;
  }
  return FW_RLC_RESP_OKAY;
}

/* Effect of an accepted write at the end of its PREADY cycle */
static void write_effect(uint32_t addr, uint32_t wdata) {
  if (addr >= REG_TABLE_BASE) {
    uint32_t word = (addr - REG_TABLE_BASE) >> 2;
    if ((int)(word / NODES) < m.np) {
      vset_one(&m.table[word], sext24(wdata));
      m.alt_valid[word] = 0;
    }
    return;
  }
  if (addr >= REG_COUNT_BASE && addr <= REG_COUNT_LAST) {
    m.count[(addr - REG_COUNT_BASE) >> 2] = 0;
    return;
  }
  if (addr >= REG_SEG_BASE && addr <= REG_SEG_LAST) {
    uint32_t q = (addr - REG_SEG_BASE) >> 2;
    if ((int)q < m.np) m.sh_seg[q] = wdata & 0xFu;
    return;
  }
  switch (addr) {
    case FW_RLC_REG_CTRL:        m.sh_mode = wdata & 3u; break;
    case FW_RLC_REG_PROF_EN:     m.sh_en = wdata & ((1u << m.np) - 1u); break;
    case FW_RLC_REG_MEAS_LAT:    m.meas_lat = wdata & 0xFFu; break;
    case FW_RLC_REG_LEAD:        m.lead = wdata & 0x1FFu; break;
    case FW_RLC_REG_GAIN_SHIFT:  m.gain = wdata & 0x1Fu; break;
    case FW_RLC_REG_NODE_LIMIT:  m.node_limit = wdata & 0x7FFFFFu; break;
    case FW_RLC_REG_CONV_THRESH: m.conv = wdata; break;
    case FW_RLC_REG_IRQ_STATUS:  m.irq_status &= ~wdata; break;
    case FW_RLC_REG_IRQ_EN:      m.irq_en = wdata & ((1u << NUM_IRQ) - 1u); break;
    case FW_RLC_REG_CMD:
      if (wdata & 1u) {
        m.clear_start = m.x + 1;
        m.clear_end   = m.x + 1 + (cyc_t)m.np * NODES;
      }
      break;
    default: break;
  }
}

/* ========================================================================== */
/* APB monitor                                                                */
/* ========================================================================== */

static void xfer_begin(int write, uint32_t addr, uint32_t wdata, uint32_t strb) {
  xfer_t *xf = &m.xf;

  memset(xf, 0, sizeof(*xf));
  xf->active     = 1;
  xf->a          = m.x;
  xf->write      = write;
  xf->addr       = addr;
  xf->wdata      = wdata;
  xf->strb       = strb;
  xf->is_table   = is_table_addr(addr);
  xf->verdict    = verdict(write, addr, wdata, strb);
  xf->table_word = -1;
  if (xf->is_table && !(addr & 3u)) {
    int word = (int)((addr - REG_TABLE_BASE) >> 2);
    if (word / NODES < m.np) xf->table_word = word;
  }
  if (!write && !xf->is_table) xf->expected = reg_value(addr);
  m.transfers++;
}

/* Table reads return the value of the cycle in which the table serves them */
static void xfer_track(void) {
  xfer_t *xf = &m.xf;

  if (!xf->active || xf->write || !xf->is_table) return;
  if (xf->table_word < 0) vset_add(&xf->rset, 0);
  else vset_union(&xf->rset, &m.table[xf->table_word]);
}

/* Returns whether the transfer has an effect at the end of this cycle */
static int xfer_end(uint32_t prdata, int pslverr) {
  xfer_t *xf    = &m.xf;
  int     waits = (int)(m.x - xf->a);
  int     refused;

  xf->active     = 0;
  m.last_waits   = waits;
  m.last_verdict = xf->verdict;
  m.last_refused = pslverr;

  if (!xf->is_table && waits != REG_WAIT)
    error("0x%03x: %d wait states, expected %d", xf->addr, waits, REG_WAIT);
  if (xf->is_table && waits > m.fig.table_wait_max) m.fig.table_wait_max = waits;
  if (xf->is_table && (waits < REG_WAIT || waits > TABLE_WAIT_MAX))
    error("table 0x%04x: %d wait states, outside [%d, %d]", xf->addr, waits, REG_WAIT,
          TABLE_WAIT_MAX);

  if (xf->verdict != FW_RLC_RESP_EITHER && pslverr != xf->verdict)
    error("%s 0x%04x data 0x%08x strobes 0x%x: PSLVERR %d, expected %d",
          xf->write ? "write" : "read", xf->addr, xf->wdata, xf->strb, pslverr, xf->verdict);
  refused = xf->verdict == FW_RLC_RESP_EITHER ? pslverr : xf->verdict;
  if (xf->verdict == FW_RLC_RESP_EITHER) {
    trace("open verdict for %s 0x%04x: %s", xf->write ? "write" : "read", xf->addr,
          pslverr ? "refused" : "accepted");
    if (pslverr) m.fig.open_refused++;
    else m.fig.open_accepted++;
  }

  if (xf->write || refused) {
    if (prdata != 0)
      error("%s 0x%04x: o_prdata 0x%08x, expected zero", xf->write ? "write" : "refused read",
            xf->addr, prdata);
  } else if (xf->is_table) {
    int32_t value = (int32_t)prdata;
    if (xf->rset.n > 1) m.fig.ambiguous++;
    if (!vset_has(&xf->rset, value)) {
      const char *note = "";
      if (xf->table_word >= 0 && m.alt_valid[xf->table_word] &&
          m.alt[xf->table_word] == value)
        note = ", which is the update from the sum of c at the window instants";
      error("table read 0x%04x (profile %d node %d): 0x%08x, expected 0x%08x%s%s", xf->addr,
            (int)((xf->addr - REG_TABLE_BASE) >> 8), (int)((xf->addr >> 2) & 63u), prdata,
            (uint32_t)xf->rset.v[0], xf->rset.n > 1 ? " or another candidate" : "", note);
    }
  } else if (prdata != xf->expected) {
    error("read 0x%03x: 0x%08x, expected 0x%08x", xf->addr, prdata, xf->expected);
  }
  return xf->write && !refused;
}

/* ========================================================================== */
/* Entry points                                                               */
/* ========================================================================== */

void fw_rlc_model_init(int num_profiles) {
  ramp_free_all();
  memset(&m, 0, sizeof(m));
  m.np = num_profiles;
}

void fw_rlc_model_trace(int on) {
  m.trace = on;
}

void fw_rlc_model_reset(void) {
  int      np        = m.np;
  int      trace_on  = m.trace;
  figures_t fig      = m.fig;
  long long errors   = m.errors;
  int      head      = m.msg_head;
  int      msg_count = m.msg_count;
  char     (*saved)[MSG_LEN] = (char (*)[MSG_LEN])malloc(sizeof(m.msg));

  memcpy(saved, m.msg, sizeof(m.msg));
  ramp_free_all();
  memset(&m, 0, sizeof(m));
  memcpy(m.msg, saved, sizeof(m.msg));
  free(saved);
  m.np        = np;
  m.trace     = trace_on;
  m.fig       = fig;
  m.errors    = errors;
  m.msg_head  = head;
  m.msg_count = msg_count;
  m.started   = 1;
  m.x         = 0;
  for (int q = 0; q < MAX_PROFILES; q++) {
    m.sh_seg[q] = SEG_RESET;
    m.ac_seg[q] = SEG_RESET;
  }
  m.node_limit  = NODE_LIMIT_RST;
  m.clear_start = 0;
  m.clear_end   = (cyc_t)np * NODES;
  for (int i = 0; i < WORDS; i++) vset_one(&m.table[i], 0);
}

int fw_rlc_model_cycle(long long cycle, unsigned int fcw, int fcw_valid, int fcw_start,
                       int fcw_ramp, int fcw_profile, int err, int err_valid, int psel,
                       int penable, int pwrite, unsigned int paddr, unsigned int pwdata,
                       int pstrb, unsigned int out_fcw, int out_fcw_valid, int irq,
                       unsigned int prdata, int pready, int pslverr) {
  int      open;
  int      effect = 0;
  uint32_t effect_addr  = 0;
  uint32_t effect_wdata = 0;
  int      irq_expected;

  if (!m.started) {
    error("model stepped before reset");
    return (int)m.errors;
  }
  if (cycle != m.x) {
    error("model stepped at cycle %lld, expected %lld", cycle, m.x);
    m.x = cycle;
  }

  /* outputs of this cycle */
  outputs(out_fcw, out_fcw_valid);
  irq_expected = (m.irq_status & m.irq_en) != 0;
  if (irq != irq_expected)
    error("o_irq %d, expected %d (IRQ_STATUS 0x%02x, IRQ_EN 0x%02x)", irq, irq_expected,
          m.irq_status, m.irq_en);

  /* Playback reads come first, so that a table write in its PREADY cycle is
     still in service for them */
  playback_reads();

  /* APB */
  if (m.xf.active) {
    xfer_track();
    if (pready) {
      effect_addr  = m.xf.addr;
      effect_wdata = m.xf.wdata;
      effect       = xfer_end(prdata, pslverr);
    } else if (m.x - m.xf.a > TABLE_WAIT_MAX) {
      error("0x%04x: no PREADY after %d wait states", m.xf.addr, TABLE_WAIT_MAX);
      m.xf.active = 0;
    }
  } else if (psel && penable && m.prev_psel && !m.prev_penable) {
    xfer_begin(pwrite, paddr, pwdata, (uint32_t)pstrb);
    xfer_track();
    if (pready) {
      effect_addr  = m.xf.addr;
      effect_wdata = m.xf.wdata;
      effect       = xfer_end(prdata, pslverr);
    }
  }
  m.prev_psel    = psel;
  m.prev_penable = penable;

  /* stream, samples, windows and retirement */
  open = stream(fcw, fcw_valid, fcw_start, fcw_ramp, (uint32_t)fcw_profile & 0xFu);
  if (err_valid) sample((int16_t)err);
  windows();
  retire();

  /* end of the cycle */
  if ((fcw_valid && fcw_start) || !open) {
    m.ac_mode = m.sh_mode;
    m.ac_en   = m.sh_en;
    memcpy(m.ac_seg, m.sh_seg, sizeof(m.ac_seg));
  }
  if (m.cur && m.cur->learned && m.cur->s == m.x) {
    if (m.nflight < MAX_FLIGHT) m.flight[m.nflight++] = m.cur;
    else error("model: flight full");
  }
  flight_update();
  if (effect) write_effect(effect_addr, effect_wdata);
  if (m.x >= m.clear_start && m.x < m.clear_end) {
    int word = (int)(m.x - m.clear_start);
    vset_one(&m.table[word], 0);
    m.alt_valid[word] = 0;
  }
  ramp_sweep();

  m.x++;
  apply_events(m.x);
  return (int)m.errors;
}

const char *fw_rlc_model_message(void) {
  if (m.msg_count == 0) return "";
  strcpy(m.msg_out, m.msg[m.msg_head]);
  m.msg_head = (m.msg_head + 1) % MSG_RING;
  m.msg_count--;
  return m.msg_out;
}

long long fw_rlc_model_info(int what) {
  switch (what) {
    case FW_RLC_INFO_ERRORS:      return m.errors;
    case FW_RLC_INFO_LEARN_BUSY:  return learn_busy();
    case FW_RLC_INFO_CLEAR_BUSY:  return clear_busy();
    case FW_RLC_INFO_IN_FLIGHT:   return m.nflight;
    case FW_RLC_INFO_ACTIVE_MODE: return m.ac_mode;
    case FW_RLC_INFO_SHADOW_MODE: return m.sh_mode;
    case FW_RLC_INFO_VERDICT:     return m.last_verdict;
    case FW_RLC_INFO_REFUSED:     return m.last_refused;
    case FW_RLC_INFO_TRANSFERS:   return m.transfers;
    case FW_RLC_INFO_OUTPUTS:     return m.fig.outputs;
    case FW_RLC_INFO_SAMPLES:     return m.fig.samples;
    case FW_RLC_INFO_WINDOWS:     return m.fig.windows;
    case FW_RLC_INFO_NODE_WRITES: return m.fig.node_writes;
    case FW_RLC_INFO_RETIRED:     return m.fig.retired;
    case FW_RLC_INFO_RESIDUAL:    return m.residual;
    case FW_RLC_INFO_IRQ_STATUS:  return m.irq_status;
    case FW_RLC_INFO_LEARNED:     return m.fig.learned;
    case FW_RLC_INFO_SKIPPED:     return m.fig.skipped;
    case FW_RLC_INFO_APPLIED:     return m.fig.applied;
    case FW_RLC_INFO_FCW_SAT:     return m.fig.fcw_sat;
    case FW_RLC_INFO_TAG_ERRORS:  return m.fig.tag_errors;
    case FW_RLC_INFO_MISSING:     return m.fig.missing;
    case FW_RLC_INFO_SETTLED:
      return m.nflight == 0 && m.nev == 0 && m.nout == 0 && !clear_busy() && !m.xf.active &&
             m.cur == NULL;
    case FW_RLC_INFO_NODE_SAT:    return m.fig.node_sat;
    case FW_RLC_INFO_AMBIGUOUS:   return m.fig.ambiguous;
    case FW_RLC_INFO_CONVERGED:   return m.fig.converged;
    case FW_RLC_INFO_RAMP_OPEN:   return m.cur != NULL;
    case FW_RLC_INFO_WAIT_STATES: return m.last_waits;
    case FW_RLC_INFO_CYCLE:       return m.x;
    case FW_RLC_INFO_TABLE_WAIT_MAX: return m.fig.table_wait_max;
    case FW_RLC_INFO_OPEN_REFUSED:   return m.fig.open_refused;
    case FW_RLC_INFO_OPEN_ACCEPTED:  return m.fig.open_accepted;
    default:                      return 0;
  }
}

unsigned int fw_rlc_model_reg(unsigned int addr) {
  if (addr >= REG_TABLE_BASE) {
    int word = (int)((addr - REG_TABLE_BASE) >> 2);
    if (word / NODES >= m.np) return 0;
    return (unsigned int)m.table[word].v[0];
  }
  return reg_value(addr);
}

int fw_rlc_model_node(int profile, int node, int *candidates) {
  int word = word_index(profile & 15, node & 63);

  *candidates = m.table[word].n;
  return m.table[word].v[0];
}
