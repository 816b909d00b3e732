/* ========================================================================== */
/* fw_model_ts.c : time base and timestamp FIFO model                         */
/* ========================================================================== */

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "fw_model.h"
#include "fw_model_ts.h"
#include "../../sw/fw_rcs_regs.h"

/* ========================================================================== */
/* Limits and types                                                           */
/* ========================================================================== */

#define MAX_DEPTH    16
#define HISTORY      32
#define ALIGNMENTS   32
#define QUEUE        64

#define TS_FRAME_EN  (1u << 0)
#define TS_CHIRP_EN  (1u << 1)
#define TS_ALIGN     (1u << 2)
#define TYPE_FRAME   0u
#define TYPE_CHIRP   1u
#define IRQ_LEVEL    9
#define IRQ_OVERFLOW 10

typedef long long cyc_t;

typedef struct {
  uint64_t time;
  uint32_t info;
} entry_t;

typedef struct {
  entry_t entry[MAX_DEPTH];
  int     head;
  int     level;
  int     overflow;
} fifo_t;

typedef struct {
  cyc_t    cycle;
  uint64_t time;
  uint32_t info;
} push_t;

typedef struct {
  cyc_t cycle;
  int   bit;
} event_t;

/* ========================================================================== */
/* State                                                                      */
/* ========================================================================== */

static struct {
  int      depth;
  fifo_t   fifo;

  /* FIFO as seen by a read in cycle seen_cycle[i % HISTORY] */
  fifo_t   seen[HISTORY];
  cyc_t    seen_cycle[HISTORY];

  /* time = base_time + (cycle - base_cycle) from base_cycle on */
  cyc_t    base_cycle[ALIGNMENTS];
  uint64_t base_time[ALIGNMENTS];
  int      bases;

  push_t   push[QUEUE];
  int      push_count;
  cyc_t    pop[QUEUE];
  int      pop_count;
  event_t  event[QUEUE];
  int      event_count;

  /* Level and overflow events show one cycle after their push */
  uint32_t pending_bits;
  int      pending_overflow;

  uint32_t cfg;
  uint32_t frame;
  uint32_t latch_hi;
  uint32_t latch_frac;

  int       errors;
  long long pushes;
  long long drops;
  long long pops;
  cyc_t     last_push;
} t;

/* ========================================================================== */
/* Helpers                                                                    */
/* ========================================================================== */

static void ts_error(const char *what, cyc_t c) {
  fprintf(stderr, "fw_model_ts: cycle %lld: %s\n", c, what);
  t.errors++;
}

static uint64_t time_at(cyc_t c) {
  for (int i = t.bases - 1; i >= 0 && i >= t.bases - ALIGNMENTS; i--) {
    int k = i % ALIGNMENTS;
    if (t.base_cycle[k] <= c) return t.base_time[k] + (uint64_t)(c - t.base_cycle[k]);
  }
  return (uint64_t)c;
}

/* A single device and a master align with code 0, so the fraction is 0. */
static uint32_t frac_at(cyc_t c) {
  (void)c;
  return 0u;
}

static uint32_t info_word(uint32_t frac, uint32_t type, uint32_t frame, uint32_t chirp) {
  return (frac & 63u) | (type << 6) | ((frame & 255u) << 8) | ((chirp & 0xFFFFu) << 16);
}

static void queue_push(cyc_t c, uint64_t time, uint32_t info) {
  if (t.push_count == QUEUE) {
    ts_error("timestamp queue full", c);
    return;
  }
  t.push[t.push_count].cycle = c;
  t.push[t.push_count].time  = time;
  t.push[t.push_count].info  = info;
  t.push_count++;
}

static void keep_seen(cyc_t c) {
  t.seen[c % HISTORY]       = t.fifo;
  t.seen_cycle[c % HISTORY] = c;
}

/* ========================================================================== */
/* Hooks called by the chirp-path model                                       */
/* ========================================================================== */

static int ts_depth = MAX_DEPTH;

static void ts_reset(void) {
  int errors = t.errors;
  memset(&t, 0, sizeof t);
  t.errors        = errors;
  t.depth         = ts_depth;
  t.base_cycle[0] = 0;
  t.base_time[0]  = 0;
  t.bases         = 1;
  t.last_push     = -1;
  for (int i = 0; i < HISTORY; i++) t.seen_cycle[i] = -1;
  keep_seen(0);
}

static void ts_frame_start(long long cycle, unsigned int frame, unsigned int ts_cfg,
                           unsigned long long time_load) {
  t.cfg   = ts_cfg;
  t.frame = frame;
  if (ts_cfg & TS_ALIGN) {
    int k = t.bases % ALIGNMENTS;
    t.base_cycle[k] = cycle;
    t.base_time[k]  = time_load;
    t.bases++;
  }
  if (ts_cfg & TS_FRAME_EN) {
    queue_push(cycle, time_at(cycle), info_word(frac_at(cycle), TYPE_FRAME, frame, 0u));
  }
}

/* Chirp 0 shares its cycle with the frame start, so with both enables set
   its entry follows one cycle later with the time of the frame-start cycle. */
static void ts_chirp_start(long long cycle, unsigned int chirp) {
  if (!(t.cfg & TS_CHIRP_EN)) return;
  queue_push((chirp == 0u && (t.cfg & TS_FRAME_EN)) ? cycle + 1 : cycle, time_at(cycle),
             info_word(frac_at(cycle), TYPE_CHIRP, t.frame, chirp));
}

static unsigned int ts_step(long long cycle) {
  uint32_t bits   = 0;
  int      popped = 0;
  uint32_t level  = (t.cfg >> 8) & 31u;

  for (int i = 0; i < t.pop_count; i++) {
    if (t.pop[i] == cycle) {
      popped = 1;
      t.pop[i--] = t.pop[--t.pop_count];
    }
  }

  /* Level and overflow events of the last cycle's pushes */
  bits |= t.pending_bits;
  if (t.pending_overflow) t.fifo.overflow = 1;
  t.pending_bits     = 0;
  t.pending_overflow = 0;

  /* a pop in the cycle of a push frees the slot for it */
  if (popped && t.fifo.level > 0) {
    t.fifo.head = (t.fifo.head + 1) % MAX_DEPTH;
    t.fifo.level--;
    t.pops++;
  }

  for (int i = 0; i < t.push_count; i++) {
    if (t.push[i].cycle != cycle) continue;
    if (t.fifo.level == t.depth) {
      t.pending_overflow = 1;
      t.drops++;
      t.pending_bits |= 1u << IRQ_OVERFLOW;
    } else {
      t.fifo.entry[(t.fifo.head + t.fifo.level) % MAX_DEPTH].time = t.push[i].time;
      t.fifo.entry[(t.fifo.head + t.fifo.level) % MAX_DEPTH].info = t.push[i].info;
      t.fifo.level++;
      t.pushes++;
      t.last_push = cycle;
      if (!popped && level != 0u && (uint32_t)t.fifo.level == level) {
        t.pending_bits |= 1u << IRQ_LEVEL;
      }
    }
    t.push[i--] = t.push[--t.push_count];
  }

  for (int i = 0; i < t.event_count; i++) {
    if (t.event[i].cycle <= cycle) {
      bits |= 1u << t.event[i].bit;
      t.event[i--] = t.event[--t.event_count];
    }
  }

  keep_seen(cycle + 1);
  return bits;
}

static void ts_pop(long long cycle) {
  if (t.pop_count == QUEUE) {
    ts_error("pop queue full", cycle);
    return;
  }
  t.pop[t.pop_count++] = cycle;
}

static void ts_clear_overflow(long long cycle) {
  (void)cycle;
  t.fifo.overflow = 0;
}

static int ts_read(long long cycle, unsigned int addr, unsigned int *value, unsigned int *care) {
  const fifo_t *f = &t.seen[cycle % HISTORY];
  uint64_t      now;
  int           has_head;

  *care = 0xFFFFFFFFu;
  switch (addr) {
    case FW_REG_TIME_LO:
      now          = time_at(cycle);
      t.latch_hi   = (uint32_t)(now >> 32);
      t.latch_frac = frac_at(cycle);
      *value       = (uint32_t)now;
      return 1;
    case FW_REG_TIME_HI:
      *value = t.latch_hi;
      return 1;
    case FW_REG_TIME_FRAC:
      *value = t.latch_frac;
      return 1;
    case FW_REG_TS_STATUS:
    case FW_REG_TS_TIME_LO:
    case FW_REG_TS_TIME_HI:
    case FW_REG_TS_INFO:
      break;
    default:
      return 0;
  }

  if (t.seen_cycle[cycle % HISTORY] != cycle) {
    ts_error("read of a cycle outside the history", cycle);
    *care  = 0;
    *value = 0;
    return 1;
  }
  has_head = f->level > 0;
  switch (addr) {
    case FW_REG_TS_STATUS:
      *value = (uint32_t)f->level | ((uint32_t)f->overflow << 8);
      break;
    case FW_REG_TS_TIME_LO:
      *value = has_head ? (uint32_t)f->entry[f->head].time : 0u;
      break;
    case FW_REG_TS_TIME_HI:
      *value = has_head ? (uint32_t)(f->entry[f->head].time >> 32) : 0u;
      break;
    default:
      *value = has_head ? f->entry[f->head].info : 0u;
      break;
  }
  return 1;
}

static const fw_model_ts_hooks_t hooks = {
    ts_reset, ts_frame_start, ts_chirp_start, ts_step, ts_pop, ts_clear_overflow, ts_read};

/* ========================================================================== */
/* DPI-C entry points                                                         */
/* ========================================================================== */

void fw_ts_enable(int depth) {
  ts_depth = (depth > MAX_DEPTH || depth < 1) ? MAX_DEPTH : depth;
  ts_reset();
  fw_model_set_ts(&hooks);
}

void fw_model_event(long long cycle, int bit) {
  if (t.event_count == QUEUE) {
    ts_error("event queue full", cycle);
    return;
  }
  t.event[t.event_count].cycle = cycle;
  t.event[t.event_count].bit   = bit;
  t.event_count++;
}

long long fw_ts_info(int what) {
  switch (what) {
    case FW_TS_INFO_LEVEL:     return t.fifo.level;
    case FW_TS_INFO_OVERFLOW:  return t.fifo.overflow;
    case FW_TS_INFO_PUSHES:    return t.pushes;
    case FW_TS_INFO_DROPS:     return t.drops;
    case FW_TS_INFO_POPS:      return t.pops;
    case FW_TS_INFO_LAST_PUSH: return t.last_push;
    case FW_TS_INFO_ERRORS:    return t.errors;
    default:                   return -1;
  }
}

long long fw_ts_time(long long cycle) { return (long long)time_at(cycle); }
