/* ========================================================================== */
/* fw_model_pwr.c : power sequencing and deep idle reference model           */
/* ========================================================================== */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fw_model.h"
#include "fw_model_pwr.h"
#include "../../sw/fw_rcs_regs.h"

/* ========================================================================== */
/* Limits and types                                                           */
/* ========================================================================== */

#define NUM_DOMAINS    4
#define HISTORY        256
#define NONE           (-1LL)
#define QUIET_CYCLES   16
#define RISE_LEAD      4
#define IRQ_PWR_ERROR  8

static const char *const DOMAIN_NAME[NUM_DOMAINS] = {"PLL", "TX", "RX", "ADC"};

typedef struct {
  long long u;
  long long e;
} interval_t;

typedef struct {
  /* intervals of the current frame, absolute cycles */
  interval_t *iv;
  size_t      count;
  size_t      cap;
  size_t      next;
  size_t      reported;
  int         risen;
  long long   wake;

  /* acknowledge timeout */
  long long   timer;
  long long   error_from;
  int         error;
  int         unsure;
} domain_t;

/* Registers of the power sequencer. Between a passed commit and the swap the
   model does not know the exact swap cycle, so the active copy and the one to
   be swapped in are both carried and an outcome is only checked when both
   give it. */
typedef struct {
  unsigned idle;
  unsigned hold;
  unsigned force;
} pwr_regs_t;

/* Outputs gated by one domain: the window flag that marks a chirp's use,
   the flags cleared while the domain is not settled and the late cause */
typedef struct {
  unsigned int window;
  unsigned int outputs;
  unsigned int cause;
  int          domain;
} gate_group_t;

static const gate_group_t GROUP[3] = {
    {0xFu << FW_OUT_TX_SHIFT, 0xFu << FW_OUT_TX_SHIFT, FW_LATE_TX, 1},
    {FW_OUT_RX_EN, FW_OUT_RX_EN, FW_LATE_RX, 2},
    {FW_OUT_ADC_WIN, FW_OUT_ADC_WIN | FW_OUT_ADC_SAMPLE, FW_LATE_ADC, 3},
};

/* ========================================================================== */
/* State                                                                      */
/* ========================================================================== */

static struct {
  int       gate_on;
  int       timing_on;

  /* last sample, and the settled state of the cycle being stepped */
  long long cycle;
  unsigned  req;
  unsigned  sync;
  unsigned  settled;
  int       trigger;
  long long present_cycle;
  unsigned  present;

  /* active and staged copies used in the next cycle */
  pwr_regs_t used[2];

  long long frame_ft0;
  long long abort_cycle;
  domain_t  dom[NUM_DOMAINS];

  /* deep idle */
  int       quiet_low;
  int       quiet_high;
  int       deep_must;
  int       deep_may;
  int       deep_seen;

  /* gating */
  int       window[3];
  int       ok[3];
  char      gate_error[256];

  unsigned  hist_value[HISTORY];
  unsigned  hist_mask[HISTORY];
  long long hist_cycle[HISTORY];

  long long max_early;
  long long rises;
  long long late_rises;
  long long intervals;
  long long deep_cycles;
  long long deep_entries;
  long long timeouts;

  char      message[512];
} p = {.cycle = NONE, .present_cycle = NONE, .frame_ft0 = NONE, .max_early = NONE};

/* ========================================================================== */
/* Helpers                                                                    */
/* ========================================================================== */

static void report(const char *text) {
  if (p.message[0] == '\0') snprintf(p.message, sizeof p.message, "%s", text);
}

static unsigned bit(unsigned vector, int d) { return (vector >> d) & 1u; }

static void push_interval(domain_t *st, long long u, long long e) {
  if (st->count == st->cap) {
    st->cap = st->cap ? 2 * st->cap : 64;
    st->iv  = (interval_t *)realloc(st->iv, st->cap * sizeof *st->iv);
  }
  st->iv[st->count].u = u;
  st->iv[st->count].e = e;
  st->count++;
}

static void read_regs(void) {
  p.used[0].idle  = fw_model_active_reg(FW_REG_PWR_IDLE);
  p.used[0].hold  = fw_model_active_reg(FW_REG_PWR_HOLD);
  p.used[0].force = fw_model_active_reg(FW_REG_PWR_FORCE) & 0xFu;
  p.used[1].idle  = fw_model_staged_reg(FW_REG_PWR_IDLE);
  p.used[1].hold  = fw_model_staged_reg(FW_REG_PWR_HOLD);
  p.used[1].force = fw_model_staged_reg(FW_REG_PWR_FORCE) & 0xFu;
}

static void reset_state(void) {
  p.req        = 0;
  p.sync       = 0;
  p.settled    = 0;
  p.trigger    = 0;
  p.frame_ft0  = NONE;
  p.abort_cycle = NONE;
  p.quiet_low  = 0;
  p.quiet_high = 0;
  p.deep_must  = 0;
  p.deep_may   = 0;
  p.deep_seen  = 0;
  read_regs();
  for (int g = 0; g < 3; g++) {
    p.window[g] = 0;
    p.ok[g]     = 1;
  }
  for (int d = 0; d < NUM_DOMAINS; d++) {
    domain_t *st   = &p.dom[d];
    st->count      = 0;
    st->next       = 0;
    st->reported   = (size_t)-1;
    st->risen      = 0;
    st->timer      = NONE;
    st->error_from = NONE;
    st->error      = 0;
    st->unsure     = 0;
  }
}

/* ========================================================================== */
/* Use intervals (8.5)                                                        */
/* ========================================================================== */

/* Joins the uses of the new frame into intervals with the K rule. The
   frame's configuration is the active copy, because no swap can take place
   while a frame is pending or running. */
static void load_frame(long long ft0) {
  unsigned hold = fw_model_active_reg(FW_REG_PWR_HOLD) & 0xFFFFu;
  long long k_gap[NUM_DOMAINS];
  long long window[8];

  for (int d = 0; d < NUM_DOMAINS; d++) {
    unsigned lat   = fw_model_active_reg(FW_REG_PWR_LAT(d));
    domain_t *st   = &p.dom[d];
    st->wake       = lat & 0xFFFFu;
    k_gap[d]       = (long long)(lat & 0xFFFFu) + (lat >> 16) + hold + 7;
    st->count      = 0;
    st->next       = 0;
    st->reported   = (size_t)-1;
    st->risen      = 0;
  }

  for (long long n = 0;; n++) {
    int used = fw_model_chirp_uses(n, window);
    if (used < 0) break;
    for (int d = 0; d < NUM_DOMAINS; d++) {
      domain_t *st;
      long long u;
      long long e;
      if (!bit((unsigned)used, d)) continue;
      st = &p.dom[d];
      u  = ft0 + window[2 * d];
      e  = ft0 + window[2 * d + 1];
      if (st->count > 0 && u < st->iv[st->count - 1].e + k_gap[d]) {
        if (e > st->iv[st->count - 1].e) st->iv[st->count - 1].e = e;
      } else {
        push_interval(st, u, e);
        p.intervals++;
      }
    }
  }
  p.frame_ft0 = ft0;
}

/* ========================================================================== */
/* Request timing (8.5 interval table)                                        */
/* ========================================================================== */

static void check_request(int d, long long c, unsigned req) {
  domain_t *st  = &p.dom[d];
  int       exp = 0;
  int       seen = (int)bit(req, d);
  char      text[256];

  while (st->next < st->count) {
    interval_t *iv      = &st->iv[st->next];
    long long   nominal = iv->u - st->wake - RISE_LEAD;
    if (st->risen) {
      if (c >= iv->e) {
        st->risen = 0;
        st->next++;
        continue;
      }
      exp = 1;
      break;
    }
    /* An interval that ends before the acknowledge of the last release has
       been seen low is dropped, and its outputs are reported late */
    if (c >= iv->e) {
      st->next++;
      continue;
    }
    if (c >= nominal && !bit(p.sync, d)) {
      st->risen = 1;
      exp       = 1;
      p.rises++;
      if (c > nominal) p.late_rises++;
    }
    break;
  }

  if (bit(p.used[0].force | p.used[1].force, d)) return;

  if (seen != exp && st->reported != st->next) {
    st->reported = st->next;
    if (st->next < st->count) {
      snprintf(text, sizeof text,
               "FT %lld: %s request %d, expected %d (interval [%lld, %lld), rise at FT %lld)",
               c - p.frame_ft0, DOMAIN_NAME[d], seen, exp, st->iv[st->next].u - p.frame_ft0,
               st->iv[st->next].e - p.frame_ft0,
               st->iv[st->next].u - st->wake - RISE_LEAD - p.frame_ft0);
    } else {
      snprintf(text, sizeof text, "FT %lld: %s request %d, expected %d (no use left in the frame)",
               c - p.frame_ft0, DOMAIN_NAME[d], seen, exp);
    }
    report(text);
  }

  if (seen && st->next < st->count && c < st->iv[st->next].u) {
    long long early = st->iv[st->next].u - c - (st->wake + RISE_LEAD);
    if (early > p.max_early) p.max_early = early;
  }
}

/* ========================================================================== */
/* Acknowledge timeout                                                        */
/* ========================================================================== */

static unsigned check_timeout(int d, long long c, unsigned req, unsigned sync, unsigned *care) {
  domain_t *st      = &p.dom[d];
  unsigned  timeout = p.used[0].hold >> 16;
  unsigned  r       = bit(req, d);
  unsigned  s       = bit(sync, d);
  unsigned  value;

  if (st->error_from == c) st->error = 1;
  if ((st->error || st->unsure) && (!r || s)) {
    st->error  = 0;
    st->unsure = 0;
    *care &= ~(1u << (12 + d));
  }
  if (st->unsure) *care &= ~(1u << (12 + d));
  value = (unsigned)st->error << (12 + d);

  if (!r || s) {
    st->timer = NONE;
  } else if (!bit(p.req, d) || bit(p.sync, d)) {
    st->timer = c;
  }
  if (st->timer != NONE && timeout != (p.used[1].hold >> 16)) {
    st->unsure = 1;
    st->timer  = NONE;
  }
  if (st->timer != NONE && timeout != 0 && c == st->timer + timeout) {
    st->error_from = c + 1;
    st->timer      = NONE;
    p.timeouts++;
    fw_model_raise_event(c, IRQ_PWR_ERROR);
  }
  return value;
}

/* ========================================================================== */
/* Deep idle (8.6)                                                            */
/* ========================================================================== */

static void check_deep_idle(long long c, unsigned req, unsigned sync, int psel, int trigger_sync,
                            int deep_idle) {
  long long next_pt = fw_model_info(FW_INFO_NEXT_PERIOD);
  int       busy    = fw_model_info(FW_INFO_FRAME_BUSY) != 0 ||
                      c == fw_model_info(FW_INFO_LAST_FE_CYCLE);
  int       event   = psel || (trigger_sync && !p.trigger) || busy;
  int       wake[2];
  int       quiet[2];
  int       leave[2];
  char      text[160];

  if (deep_idle && !p.deep_may) {
    snprintf(text, sizeof text, "o_deep_idle 1, expected 0");
    report(text);
  } else if (!deep_idle && p.deep_must) {
    snprintf(text, sizeof text, "o_deep_idle 0, expected 1");
    report(text);
  }
  if (deep_idle) p.deep_cycles++;
  if (deep_idle && !p.deep_seen) p.deep_entries++;
  p.deep_seen = deep_idle;

  for (int k = 0; k < 2; k++) {
    long long minimum = p.used[k].idle & 0xFFFFFFu;
    wake[k]  = event || !(p.used[k].idle >> 31) || p.used[k].force != 0;
    quiet[k] = !wake[k] && (req | sync) == 0 && (next_pt < 0 || next_pt - c > minimum + 1);
    leave[k] = next_pt >= 0 && c + 1 >= next_pt - minimum;
  }
  p.quiet_low  = (quiet[0] && quiet[1]) ? p.quiet_low + 1 : 0;
  p.quiet_high = (quiet[0] || quiet[1]) ? p.quiet_high + 1 : 0;
  if (p.quiet_low > QUIET_CYCLES) p.quiet_low = QUIET_CYCLES;
  if (p.quiet_high > QUIET_CYCLES) p.quiet_high = QUIET_CYCLES;

  int must = (p.quiet_low >= QUIET_CYCLES || deep_idle) && !wake[0] && !wake[1] && !leave[0] &&
             !leave[1];
  int may  = (p.quiet_high >= QUIET_CYCLES || deep_idle) && !(wake[0] && wake[1]) &&
             !(leave[0] && leave[1]);
  p.deep_must = must;
  p.deep_may  = may;
}

/* ========================================================================== */
/* Domain gating (8.3), called by the chirp model in every step               */
/* ========================================================================== */

/* An output rises only if its domain was settled in the cycle before, and it
   is low in every cycle in which the domain is not settled, from there to the
   end of the chirp's window. Only a rise after an unsettled cycle is late. */
static unsigned int gate(long long cycle, unsigned int *flags, int chirp_start) {
  unsigned settled;
  unsigned now;
  unsigned late = 0;

  if (p.present_cycle == cycle) {
    now = p.present;
  } else {
    if (p.gate_error[0] == '\0') {
      snprintf(p.gate_error, sizeof p.gate_error, "no settled state for cycle %lld", cycle);
    }
    now = 0xFu;
  }
  if (cycle == 0) {
    for (int g = 0; g < 3; g++) {
      p.window[g] = 0;
      p.ok[g]     = 1;
    }
    settled = 0;
  } else if (p.cycle == cycle - 1) {
    settled = p.settled;
  } else {
    if (p.gate_error[0] == '\0') {
      snprintf(p.gate_error, sizeof p.gate_error, "no settled state for cycle %lld", cycle - 1);
    }
    settled = 0xFu;
  }

  for (int g = 0; g < 3; g++) {
    int window = (*flags & GROUP[g].window) != 0;
    int before = (int)bit(settled, GROUP[g].domain);
    if (window && !p.window[g]) {
      p.ok[g] = before;
      if (!before) late |= GROUP[g].cause;
    }
    if (window) p.ok[g] = p.ok[g] && bit(now, GROUP[g].domain);
    p.window[g] = window;
    if (window && !p.ok[g]) *flags &= ~GROUP[g].outputs;
  }
  if (chirp_start && !bit(settled, 0)) late |= FW_LATE_PLL;
  return late;
}

/* ========================================================================== */
/* DPI-C entry points                                                         */
/* ========================================================================== */

void fw_model_pwr_enable(int gate_on, int timing_on) {
  p.gate_on   = gate_on;
  p.timing_on = timing_on;
  fw_model_set_gate(gate_on ? gate : NULL);
}

const char *fw_model_pwr_sample(long long cycle, int req, int sync_ack, int psel, int trigger_sync,
                                int deep_idle) {
  long long c    = cycle;
  unsigned  r    = (unsigned)req & 0xFu;
  unsigned  s    = (unsigned)sync_ack & 0xFu;
  unsigned  care = 0xFFFFFFFFu;
  unsigned  settled;
  unsigned  value;
  int       slot;

  p.message[0] = '\0';
  if (c == 0) {
    reset_state();
  } else if (c != p.cycle + 1) {
    snprintf(p.message, sizeof p.message, "power sample of cycle %lld after %lld", c, p.cycle);
  }
  if (p.gate_error[0] != '\0') {
    report(p.gate_error);
    p.gate_error[0] = '\0';
  }

  /* timing of the requests */
  if (p.timing_on) {
    long long ft0 = fw_model_info(FW_INFO_FRAME_FT0);
    if (fw_model_info(FW_INFO_FRAME_BUSY) && ft0 >= 0 && ft0 != p.frame_ft0) load_frame(ft0);
    /* ABORT drops every interval, and the requests are low from the
       second cycle after the command cycle */
    if (p.abort_cycle != NONE && c >= p.abort_cycle + 2) {
      for (int d = 0; d < NUM_DOMAINS; d++) {
        p.dom[d].next  = p.dom[d].count;
        p.dom[d].risen = 0;
      }
      p.abort_cycle = NONE;
    }
    if (p.abort_cycle == NONE || c != p.abort_cycle + 1) {
      for (int d = 0; d < NUM_DOMAINS; d++) check_request(d, c, r);
    }
  }

  /* acknowledge timeout, deep idle and PWR_STATUS */
  settled = r & p.sync;
  value   = r | (s << 4) | (settled << 8);
  for (int d = 0; d < NUM_DOMAINS; d++) value |= check_timeout(d, c, r, s, &care);
  check_deep_idle(c, r, s, psel, trigger_sync, deep_idle);

  slot               = (int)(c % HISTORY);
  p.hist_cycle[slot] = c;
  p.hist_value[slot] = value & care;
  p.hist_mask[slot]  = care;

  /* state for the next cycle */
  p.cycle      = c;
  p.req        = r;
  p.sync       = s;
  p.settled    = settled;
  p.trigger    = trigger_sync;
  read_regs();
  return p.message;
}

void fw_model_pwr_present(long long cycle, int settled) {
  p.present_cycle = cycle;
  p.present       = (unsigned)settled & 0xFu;
}

void fw_model_pwr_abort(long long command_cycle) { p.abort_cycle = command_cycle; }

int fw_model_pwr_status(long long cycle, unsigned int *expected, unsigned int *mask) {
  int slot = (int)(cycle % HISTORY);
  if (cycle < 0 || p.hist_cycle[slot] != cycle) {
    *expected = 0;
    *mask     = 0;
    return -1;
  }
  *expected = p.hist_value[slot];
  *mask     = p.hist_mask[slot];
  return 0;
}

long long fw_model_pwr_info(int what) {
  switch (what) {
    case FW_PWR_INFO_MAX_EARLY:    return p.max_early;
    case FW_PWR_INFO_RISES:        return p.rises;
    case FW_PWR_INFO_INTERVALS:    return p.intervals;
    case FW_PWR_INFO_DEEP_CYCLES:  return p.deep_cycles;
    case FW_PWR_INFO_DEEP_ENTRIES: return p.deep_entries;
    case FW_PWR_INFO_TIMEOUTS:     return p.timeouts;
    case FW_PWR_INFO_LATE_RISES:   return p.late_rises;
    default:                       return -1;
  }
}
