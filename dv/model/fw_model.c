/* ========================================================================== */
/* fw_model.c : chirp-path reference model of Flatworm-RCS                    */
/* ========================================================================== */

#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fw_model.h"
#include "../../sw/fw_rcs_regs.h"

/* ========================================================================== */
/* Limits and types                                                           */
/* ========================================================================== */

#define MAX_TX         4
#define MAX_PROFILES   16
#define MAX_TABLE      512
#define MAX_SUBFRAMES  4
#define MAX_CHIRPS     (1u << 21)
#define ACC_MASK       ((1ull << 48) - 1u)
#define SETTLE         3
#define NEVER          (-1000000000LL)

#define GLOBAL_WORDS   64
#define PRF_WORDS      8
#define SF_WORDS       3

typedef long long cyc_t;

typedef struct {
  uint32_t global[GLOBAL_WORDS];  /* shadowed globals by offset / 4 */
  uint32_t sf[MAX_SUBFRAMES][SF_WORDS];
  uint32_t prf[MAX_PROFILES][PRF_WORDS];
  uint32_t table[MAX_TABLE];
} cfg_t;

typedef struct {
  uint64_t s;
  uint64_t r;
  uint64_t e;
  uint64_t a_on;
  uint64_t a_off;
  uint32_t start;
  uint32_t slope;
  uint32_t ret_slope;
  uint32_t steps;
  uint32_t tx_mask;
  uint32_t phase;
  uint32_t profile;
  int      adc_used;
} chirp_t;

typedef struct {
  int      live;
  cyc_t    ft0;
  uint64_t fe;
  chirp_t *chirp;
  size_t   count;
  size_t   cur;
  uint64_t acc;
  uint32_t tx_lead;
  uint32_t tx_lag;
  uint32_t rx_lead;
  uint32_t rx_lag;
  uint32_t adc_div;
  int      runless;
} frame_t;

enum {
  ITEM_STATUS = 0,
  ITEM_IRQ    = 16,
  ITEM_CFG_ERR = 32,
  ITEM_LATE_COUNT,
  ITEM_LATE_CAUSE,
  ITEM_OVERRUN,
  ITEM_FRAME_STATUS,
  ITEM_IRQ_PIN,
  NUM_ITEMS
};

enum { COMMIT_IDLE, COMMIT_FAIL, COMMIT_SWAP };

/* ========================================================================== */
/* State                                                                      */
/* ========================================================================== */

static struct {
  int num_tx;
  int max_dev;
  int num_prf;
  int depth;
  int ts_depth;

  cfg_t shadow;
  cfg_t active;
  cfg_t staged;

  cyc_t cycle;
  int   errors;
  char  message[512];

  /* commit and table engine */
  int   commit;
  cyc_t commit_start;
  cyc_t check_max;
  cyc_t swap_earliest;
  int   swap_exact;
  cyc_t swap_time;
  cyc_t swap_open;
  cyc_t commit_end;
  uint32_t staged_err;
  cyc_t table_free_min;
  cyc_t table_free_max;
  int   swaps;

  /* scheduling */
  int      run_active;
  int      stop_pending;
  uint32_t frames_done;
  uint32_t frames_started;
  int      pending;
  frame_t  frame[2];
  int      running;
  int      pend_slot;
  int      run_slot;
  cyc_t    pt_base;
  int      pt_valid;
  cyc_t    cmd_cycle;
  uint32_t cmd_bits;
  cyc_t    trig[16];
  int      trig_count;
  cyc_t    last_fs;
  cyc_t    last_fe;
  cyc_t    run_end_due;

  /* abort handling */
  cyc_t    abort_cycle;
  cyc_t    flush_cycle;
  int      abort_alt;
  uint32_t alt_fcw;
  uint32_t alt_phase;
  uint32_t alt_tag;

  /* outputs held between ticks and frames */
  uint32_t fcw;
  uint32_t phase;
  uint32_t tag;

  /* register file */
  uint32_t irq_raw;
  uint32_t irq_en;
  uint32_t late_count;
  uint32_t late_cause;
  uint32_t overrun_count;
  uint32_t cfg_err;
  uint32_t status_prev;
  cyc_t    unsure[NUM_ITEMS];

  /* power model */
  cyc_t    deep_idle_en_seen;

  /* deep-idle record (8.6) */
  int      deep_idle_prev;
  uint32_t deep_idle_flag;
  uint32_t deep_idle_count;
  long long deep_idle_entries;
} m;

static fw_model_gate_fn gate_hook;
static const fw_model_ts_hooks_t *ts_hooks;

/* A dropped request of cycle r counts in cycle r + 1 (9.4) */
static cyc_t overrun_due[4];
static int   overrun_queued;

/* ========================================================================== */
/* Helpers                                                                    */
/* ========================================================================== */

static void model_error(const char *fmt, ...) {
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(m.message, sizeof m.message, fmt, ap);
  va_end(ap);
  m.errors++;
  fprintf(stderr, "fw_model: cycle %lld: %s\n", m.cycle, m.message);
}

static void touch(int item, cyc_t until) {
  if (until > m.unsure[item]) m.unsure[item] = until;
}

static int is_unsure(int item, cyc_t c) { return c <= m.unsure[item]; }

static void raise_irq(int bit, cyc_t c) {
  m.irq_raw |= 1u << bit;
  touch(ITEM_IRQ + bit, c + SETTLE);
}

static void count_late(uint32_t cause, cyc_t c) {
  if (m.late_count != 0xFFFFFFFFu) m.late_count++;
  m.late_cause |= cause;
  touch(ITEM_LATE_COUNT, c + SETTLE);
  touch(ITEM_LATE_CAUSE, c + SETTLE);
  raise_irq(4, c);
}

static uint32_t g(const cfg_t *cfg, uint32_t addr) { return cfg->global[addr >> 2]; }

static uint32_t tx_bits(void) { return (1u << m.num_tx) - 1u; }

static uint32_t phase_bits(void) {
  uint32_t mask = 0;
  for (int t = 0; t < m.num_tx; t++) mask |= 0x3Fu << (8 * t);
  return mask;
}

static uint32_t packed_phase_bits(void) {
  return (m.num_tx >= 4) ? 0xFFFFFFu : ((1u << (6 * m.num_tx)) - 1u);
}

/* ========================================================================== */
/* Register map                                                               */
/* ========================================================================== */

typedef enum { K_NONE, K_RO, K_WO, K_RW, K_W1C, K_WC, K_SHADOW, K_SF, K_PRF, K_TABLE } kind_t;

static kind_t addr_kind(uint32_t addr, uint32_t *field_mask, int *skip_check) {
  *field_mask = 0xFFFFFFFFu;
  *skip_check = 0;
  if (addr & 3u) return K_NONE;
  if (addr >= FW_REG_TABLE(0) && addr < FW_REG_TABLE(MAX_TABLE)) return K_TABLE;
  if (addr >= FW_REG_PROFILE(0) && addr < FW_REG_PROFILE(MAX_PROFILES)) {
    uint32_t word = (addr & 31u) >> 2;
    if (word == (FW_PRF_TX >> 2)) *field_mask = tx_bits();
    if (word == (FW_PRF_PH_INIT >> 2) || word == (FW_PRF_PH_INC >> 2)) *field_mask = phase_bits();
    return K_PRF;
  }
  if (addr >= FW_REG_SF_RANGE(0) && addr < FW_REG_SF_RANGE(MAX_SUBFRAMES)) {
    return ((addr & 15u) == 12u) ? K_NONE : K_SF;
  }
  switch (addr) {
    case FW_REG_ID:
    case FW_REG_BUILD:
    case FW_REG_STATUS:
    case FW_REG_CFG_ERR:
    case FW_REG_IRQ_RAW:
    case FW_REG_FRAME_STATUS:
      return K_RO;
    case FW_REG_CSYNC_STATUS:
    case FW_REG_CSYNC_PHI:
    case FW_REG_CSYNC_DELAY:
    case FW_REG_PWR_STATUS:
    case FW_REG_TIME_LO:
    case FW_REG_TIME_HI:
    case FW_REG_TIME_FRAC:
    case FW_REG_TS_STATUS:
    case FW_REG_TS_TIME_LO:
    case FW_REG_TS_TIME_HI:
    case FW_REG_TS_INFO:
      *skip_check = 1;
      return K_RO;
    case FW_REG_CTRL:
    case FW_REG_COMMIT:
    case FW_REG_TS_POP:
      return K_WO;
    case FW_REG_IRQ_EN:
      *field_mask = 0xFFFu;
      return K_RW;
    case FW_REG_IRQ_STATUS:
    case FW_REG_LATE_CAUSE:
      return K_W1C;
    case FW_REG_DEEP_IDLE_FLAG:
      *field_mask = FW_DEEP_IDLE_ENTERED;
      return K_W1C;
    case FW_REG_LATE_COUNT:
    case FW_REG_OVERRUN_COUNT:
    case FW_REG_DEEP_IDLE_CNT:
      return K_WC;
    case FW_REG_CSYNC_ERR_CNT:
      *skip_check = 1;
      return K_WC;
    case FW_REG_FRAME_CFG:     *field_mask = 0x33u;       return K_SHADOW;
    case FW_REG_FRAME_COUNT:                              return K_SHADOW;
    case FW_REG_FRAME_PERIOD:                             return K_SHADOW;
    case FW_REG_TX_TIMING:     *field_mask = 0x0FFF0FFFu; return K_SHADOW;
    case FW_REG_RX_TIMING:     *field_mask = 0x0FFF0FFFu; return K_SHADOW;
    case FW_REG_ADC_CFG:       *field_mask = 0xFFu;       return K_SHADOW;
    case FW_REG_CSYNC_CFG:     *field_mask = 0xF373u;     return K_SHADOW;
    case FW_REG_FS_LATENCY:    *field_mask = 0xFFFFu;     return K_SHADOW;
    case FW_REG_PWR_LAT(0):
    case FW_REG_PWR_LAT(1):
    case FW_REG_PWR_LAT(2):
    case FW_REG_PWR_LAT(3):
    case FW_REG_PWR_HOLD:
    case FW_REG_TIME_LOAD_LO:
    case FW_REG_TIME_LOAD_HI:
      return K_SHADOW;
    case FW_REG_PWR_IDLE:      *field_mask = 0x80FFFFFFu; return K_SHADOW;
    case FW_REG_PWR_FORCE:     *field_mask = 0xFu;        return K_SHADOW;
    case FW_REG_TS_CFG:        *field_mask = 0x1F07u;     return K_SHADOW;
    default:
      return K_NONE;
  }
}

static uint32_t *shadow_word(uint32_t addr, int *exists) {
  *exists = 1;
  if (addr >= FW_REG_TABLE(0)) {
    uint32_t i = (addr - FW_REG_TABLE(0)) >> 2;
    *exists = (int)i < m.depth;
    return &m.shadow.table[i];
  }
  if (addr >= FW_REG_PROFILE(0)) {
    uint32_t p = (addr - FW_REG_PROFILE(0)) >> 5;
    *exists = (int)p < m.num_prf;
    return &m.shadow.prf[p][(addr & 31u) >> 2];
  }
  if (addr >= FW_REG_SF_RANGE(0)) {
    uint32_t s = (addr - FW_REG_SF_RANGE(0)) >> 4;
    return &m.shadow.sf[s][(addr & 15u) >> 2];
  }
  return &m.shadow.global[addr >> 2];
}

static void reset_cfg(cfg_t *cfg) {
  memset(cfg, 0, sizeof *cfg);
  cfg->global[FW_REG_FRAME_CFG >> 2]   = FW_FRAME_CFG(1u, 0u, 0u);
  cfg->global[FW_REG_FRAME_COUNT >> 2] = 1u;
  cfg->global[FW_REG_ADC_CFG >> 2]     = 1u;
  cfg->global[FW_REG_CSYNC_CFG >> 2]   = FW_CSYNC_CFG(FW_ROLE_SINGLE, 0u, 1u, 0u, 1u);
  cfg->global[FW_REG_FS_LATENCY >> 2]  = 128u;
  cfg->global[FW_REG_PWR_HOLD >> 2]    = 0xFFFF0000u;
  cfg->global[FW_REG_PWR_IDLE >> 2]    = 256u;
  for (int p = 0; p < MAX_PROFILES; p++) {
    if (p < m.num_prf) cfg->prf[p][FW_PRF_TIMING >> 2] = FW_PRF_TIMING_VAL(16u, 16u);
  }
  for (int s = 0; s < MAX_SUBFRAMES; s++) {
    cfg->sf[s][0] = FW_SF_RANGE_VAL(0u, 1u);
    cfg->sf[s][1] = FW_SF_REPEAT_VAL(1u, 1u);
  }
}

/* ========================================================================== */
/* Commit check                                                               */
/* ========================================================================== */

static uint32_t cfg_error(uint32_t rule, uint32_t index) {
  return rule | (index << 8) | FW_CFG_ERR_FAILED;
}

static uint32_t commit_check(const cfg_t *cfg) {
  uint32_t tx_t    = g(cfg, FW_REG_TX_TIMING);
  uint32_t rx_t    = g(cfg, FW_REG_RX_TIMING);
  uint64_t tx_sum  = (uint64_t)(tx_t & 0xFFFu) + ((tx_t >> 16) & 0xFFFu);
  uint64_t rx_sum  = (uint64_t)(rx_t & 0xFFFu) + ((rx_t >> 16) & 0xFFFu);
  uint64_t adc_div = g(cfg, FW_REG_ADC_CFG) & 0xFFu;

  /* rules 1 to 4 per profile */
  for (int p = 0; p < m.num_prf; p++) {
    const uint32_t *prf = cfg->prf[p];
    uint64_t idle   = prf[FW_PRF_TIMING >> 2] & 0xFFFFu;
    uint64_t steps  = prf[FW_PRF_TIMING >> 2] >> 16;
    uint64_t a_strt = prf[FW_PRF_ADC >> 2] & 0xFFFFu;
    uint64_t a_cnt  = prf[FW_PRF_ADC >> 2] >> 16;
    if (steps < 16u) return cfg_error(FW_RULE_STEPS, (uint32_t)p);
    if (!(4u * idle > tx_sum)) return cfg_error(FW_RULE_TX_IDLE, (uint32_t)p);
    if (!(4u * idle > rx_sum)) return cfg_error(FW_RULE_RX_IDLE, (uint32_t)p);
    if (a_strt + a_cnt * adc_div > 4u * steps) return cfg_error(FW_RULE_ADC_WINDOW, (uint32_t)p);
  }

  /* rules 5 and 6 per sub-frame */
  uint32_t last_sf = (g(cfg, FW_REG_FRAME_CFG) >> 4) & 3u;
  for (uint32_t s = 0; s <= last_sf; s++) {
    uint64_t start  = cfg->sf[s][0] & 0xFFFFu;
    uint64_t len    = cfg->sf[s][0] >> 16;
    uint64_t loops  = cfg->sf[s][1] & 0xFFFFu;
    uint64_t bursts = cfg->sf[s][1] >> 16;
    if (len < 1u || start + len > (uint64_t)m.depth) return cfg_error(FW_RULE_SF_RANGE, s);
    if (loops < 1u || bursts < 1u) return cfg_error(FW_RULE_SF_REPEAT, s);
  }

  /* rules 7 to 10 */
  uint32_t csync = g(cfg, FW_REG_CSYNC_CFG);
  uint32_t role  = csync & 3u;
  uint32_t pos   = (csync >> 4) & 7u;
  if (role == 3u || pos >= (uint32_t)m.max_dev ||
      (role != FW_ROLE_SLAVE && pos != 0u) || (role == FW_ROLE_SLAVE && pos < 1u)) {
    return cfg_error(FW_RULE_ROLE, 0u);
  }
  uint64_t fsl = g(cfg, FW_REG_FS_LATENCY) & 0xFFFFu;
  uint64_t lead_max = 0;
  for (int d = 0; d < 4; d++) {
    uint32_t lat  = g(cfg, FW_REG_PWR_LAT(d));
    uint64_t lead = (uint64_t)(lat & 0xFFFFu) + (lat >> 16);
    if (lead > lead_max) lead_max = lead;
  }
  if (fsl < 32u * pos + 80u + lead_max + 3u) return cfg_error(FW_RULE_FS_LATENCY, 0u);
  uint64_t period = g(cfg, FW_REG_FRAME_PERIOD);
  if (period != 0u && !(4u * period > 32u + fsl)) return cfg_error(FW_RULE_PERIOD, 0u);
  if (adc_div < 1u) return cfg_error(FW_RULE_ADC_DIV, 0u);
  return 0u;
}

/* ========================================================================== */
/* Frame expansion                                                            */
/* ========================================================================== */

static uint32_t phase_code(const uint32_t *prf, uint32_t entry, uint32_t mcount) {
  uint32_t code = 0;
  for (int t = 0; t < m.num_tx; t++) {
    uint32_t init = (prf[FW_PRF_PH_INIT >> 2] >> (8 * t)) & 63u;
    uint32_t inc  = (prf[FW_PRF_PH_INC >> 2] >> (8 * t)) & 63u;
    uint32_t bpm  = (entry >> (8 + t)) & 1u;
    uint32_t ph   = (init + ((mcount * inc) & 63u) + 32u * bpm) & 63u;
    code |= ph << (6 * t);
  }
  return code;
}

static void build_frame(frame_t *fr, cyc_t ft0) {
  const cfg_t *cfg = &m.active;
  uint32_t tx_t = g(cfg, FW_REG_TX_TIMING);
  uint32_t rx_t = g(cfg, FW_REG_RX_TIMING);
  size_t   cap  = 1024;

  free(fr->chirp);
  memset(fr, 0, sizeof *fr);
  fr->chirp   = (chirp_t *)malloc(cap * sizeof *fr->chirp);
  fr->live    = 1;
  fr->ft0     = ft0;
  fr->tx_lead = tx_t & 0xFFFu;
  fr->tx_lag  = (tx_t >> 16) & 0xFFFu;
  fr->rx_lead = rx_t & 0xFFFu;
  fr->rx_lag  = (rx_t >> 16) & 0xFFFu;
  fr->adc_div = g(cfg, FW_REG_ADC_CFG) & 0xFFu;

  uint64_t t       = 0;
  uint32_t last_sf = (g(cfg, FW_REG_FRAME_CFG) >> 4) & 3u;
  for (uint32_t s = 0; s <= last_sf; s++) {
    uint32_t start  = cfg->sf[s][0] & 0xFFFFu;
    uint32_t len    = cfg->sf[s][0] >> 16;
    uint32_t loops  = cfg->sf[s][1] & 0xFFFFu;
    uint32_t bursts = cfg->sf[s][1] >> 16;
    uint64_t bidle  = cfg->sf[s][2];
    uint32_t mcount = 0;
    for (uint32_t b = 0; b < bursts; b++) {
      for (uint32_t l = 0; l < loops; l++) {
        for (uint32_t i = 0; i < len; i++) {
          if (fr->count == MAX_CHIRPS) {
            model_error("frame longer than %u chirps", MAX_CHIRPS);
            return;
          }
          if (fr->count == cap) {
            cap *= 2;
            fr->chirp = (chirp_t *)realloc(fr->chirp, cap * sizeof *fr->chirp);
          }
          uint32_t entry = cfg->table[(start + i) % MAX_TABLE];
          const uint32_t *prf = cfg->prf[entry & (uint32_t)(m.num_prf - 1)];
          uint64_t idle  = prf[FW_PRF_TIMING >> 2] & 0xFFFFu;
          uint64_t steps = prf[FW_PRF_TIMING >> 2] >> 16;
          uint64_t a_st  = prf[FW_PRF_ADC >> 2] & 0xFFFFu;
          uint64_t a_cnt = prf[FW_PRF_ADC >> 2] >> 16;
          chirp_t *c     = &fr->chirp[fr->count++];
          c->s         = t;
          c->r         = t + 4u * idle;
          c->e         = c->r + 4u * steps;
          c->start     = prf[FW_PRF_START >> 2];
          c->slope     = prf[FW_PRF_SLOPE >> 2];
          c->ret_slope = prf[FW_PRF_RET_SLOPE >> 2];
          c->steps     = (uint32_t)steps;
          c->tx_mask   = ((entry >> 4) & 0xFu) & prf[FW_PRF_TX >> 2] & tx_bits();
          c->phase     = phase_code(prf, entry, mcount);
          c->profile   = entry & (uint32_t)(m.num_prf - 1);
          c->adc_used  = a_cnt != 0u;
          c->a_on      = c->r + a_st;
          c->a_off     = c->a_on + a_cnt * fr->adc_div;
          mcount       = (mcount + 1u) & 63u;
          t            = c->e;
          if (l + 1u == loops && i + 1u == len) t += 4u * bidle;
        }
      }
    }
  }
  uint32_t lag = fr->tx_lag > fr->rx_lag ? fr->tx_lag : fr->rx_lag;
  fr->fe = fr->chirp[fr->count - 1].e + lag;
}

/* ========================================================================== */
/* Scheduling                                                                 */
/* ========================================================================== */

static int frame_busy(void) { return m.pending || m.running; }

static void end_run(cyc_t c) {
  if (!m.run_active) return;
  m.run_active   = 0;
  m.stop_pending = 0;
  m.pt_valid     = 0;
  raise_irq(11, c);
}

/* A swap between the frames of a run that brings FRAME_COUNT down to the
   frames already ended ends the run in the next cycle, as its last frame end
   would have */
static void do_swap(cyc_t c) {
  m.active     = m.staged;
  m.commit     = COMMIT_IDLE;
  m.swap_time  = c;
  m.commit_end = c;
  m.swaps++;
  m.table_free_min = (m.swap_open != NEVER ? m.swap_open : c) + m.depth;
  m.table_free_max = c + 2 * (cyc_t)m.depth + 8;
  raise_irq(2, c);
  touch(ITEM_IRQ + 2, c + SETTLE);

  uint32_t fc = g(&m.active, FW_REG_FRAME_COUNT);
  if (m.run_active && fc != 0u && m.frames_done >= fc) m.run_end_due = c + 1;
}

static int swap_window_open(cyc_t c) {
  cyc_t earliest = m.commit_start + 1;
  if (m.table_free_min > earliest) earliest = m.table_free_min;
  return c >= earliest;
}

static cyc_t swap_certain_time(void) {
  cyc_t t = m.check_max;
  if (m.table_free_max > t) t = m.table_free_max;
  return t;
}

/* The cycle after an ABORT that found a frame holds the swap, so a request
   accepted there makes a pending swap wait for the end of its frame */
static int swap_may_take_place(cyc_t c) {
  return m.commit == COMMIT_SWAP && !frame_busy() && c != m.flush_cycle;
}

/* With the table free by the verdict, the swap cycle is known exactly: the
   verdict cycle P + NUM_PROFILES + 6 or the first later cycle without a
   frame. Otherwise the mirror time leaves a window of possible cycles. */
static void update_commit(cyc_t c) {
  if (m.commit == COMMIT_FAIL && c >= m.check_max) {
    m.commit     = COMMIT_IDLE;
    m.commit_end = c;
    m.cfg_err    = m.staged_err;
    raise_irq(3, c);
  }
  if (!swap_may_take_place(c)) return;
  if (m.swap_exact) {
    if (c >= m.swap_earliest) do_swap(c);
  } else if (swap_window_open(c)) {
    if (m.swap_open == NEVER) m.swap_open = c;
    touch(ITEM_IRQ + 2, c + SETTLE);
    if (c >= swap_certain_time()) do_swap(c);
  }
}

/* A frame that ABORT stops in this cycle no longer refuses a request */
static int refuses_request(cyc_t c) {
  return m.pending || (m.running && !(m.abort_cycle != NEVER && c == m.abort_cycle + 1));
}

/* A request accepted in the command cycle of STOP or ABORT while no run is
   active plays its frame outside any run */
static void accept_request(cyc_t c, int ending) {
  if (!m.swap_exact && swap_may_take_place(c) && swap_window_open(c)) {
    model_error("frame request in cycle %lld while the swap time is unknown", c);
  }
  if (refuses_request(c)) {
    if (overrun_queued < 4) overrun_due[overrun_queued++] = c + 1;
    touch(ITEM_OVERRUN, c + 1 + SETTLE);
    return;
  }
  if (!m.run_active && !ending) {
    m.run_active     = 1;
    m.stop_pending   = 0;
    m.frames_done    = 0;
    m.frames_started = 0;
    m.pt_valid       = 0;
    touch(ITEM_FRAME_STATUS, c + SETTLE);
  }
  uint32_t fsl = g(&m.active, FW_REG_FS_LATENCY) & 0xFFFFu;
  m.pend_slot  = m.running ? 1 - m.run_slot : m.run_slot;
  build_frame(&m.frame[m.pend_slot], c + 32 + fsl);
  m.frame[m.pend_slot].runless = !m.run_active;
  m.pending = 1;
  m.frames_started++;
}

static int period_request(cyc_t c) {
  uint32_t fc     = g(&m.active, FW_REG_FRAME_COUNT);
  uint64_t period = 4u * (uint64_t)g(&m.active, FW_REG_FRAME_PERIOD);
  uint64_t fsl    = g(&m.active, FW_REG_FS_LATENCY) & 0xFFFFu;
  if (!m.run_active || !m.pt_valid || m.stop_pending || period == 0u) return 0;
  if (fc != 0u && m.frames_started >= fc) return 0;
  if (c <= m.pt_base) return 0;
  return (uint64_t)(c - m.pt_base) % period == period - (32u + fsl);
}

static void do_abort(cyc_t c) {
  if (frame_busy()) m.flush_cycle = c + 1;
  m.pending = 0;
  if (m.running) {
    m.abort_cycle = c;
  }
  end_run(c);
}

/* ========================================================================== */
/* Outputs                                                                    */
/* ========================================================================== */

static void frame_outputs(frame_t *fr, uint64_t x, uint32_t *flags, int *fe_hit) {
  chirp_t *ch = fr->chirp;
  size_t   n  = fr->count;

  while (fr->cur + 1 < n && ch[fr->cur + 1].s <= x) fr->cur++;
  size_t cur = fr->cur;

  /* windows of the current and the previous chirp */
  for (size_t k = (cur > 0 ? cur - 1 : 0); k <= cur; k++) {
    const chirp_t *c = &ch[k];
    if (c->tx_mask && x + fr->tx_lead >= c->r && x < c->e + fr->tx_lag) {
      *flags |= c->tx_mask << FW_OUT_TX_SHIFT;
    }
    if (c->adc_used) {
      if (x + fr->rx_lead >= c->a_on && x < c->a_off + fr->rx_lag) *flags |= FW_OUT_RX_EN;
      if (x >= c->a_on && x < c->a_off) {
        *flags |= FW_OUT_ADC_WIN;
        if ((x - c->a_on) % fr->adc_div == 0u) *flags |= FW_OUT_ADC_SAMPLE;
      }
    }
  }

  /* phase codes */
  if (x == 0u) m.phase = ch[0].phase;
  for (size_t k = cur; k <= cur + 1 && k < n; k++) {
    if (k >= 1 && x == ch[k - 1].e + fr->tx_lag) m.phase = ch[k].phase;
  }

  /* ramp accumulator */
  if ((x & 3u) == 0u && x <= ch[n - 1].e) {
    size_t k;
    if (cur >= 1 && x <= ch[cur - 1].e) {
      k = cur - 1;
    } else if (x <= ch[cur].e) {
      k = cur;
    } else {
      k = cur + 1;
    }
    const chirp_t *c = &ch[k];
    uint64_t target  = ((uint64_t)c->start << 16) & ACC_MASK;
    if (k == 0 && x <= c->r) {
      fr->acc = target;
    } else if (x == c->r) {
      if (fr->acc != target) count_late(FW_LATE_RETURN, m.cycle);
      fr->acc = target;
    } else if (x > c->r) {
      uint64_t slope = (uint64_t)(int64_t)(int32_t)c->slope;
      fr->acc = (fr->acc + slope) & ACC_MASK;
      if (x == c->e) {
        uint64_t closed = (target + slope * c->steps) & ACC_MASK;
        if (closed != fr->acc) model_error("ramp end %llx differs from closed form %llx",
                                           (unsigned long long)fr->acc,
                                           (unsigned long long)closed);
      }
    } else {
      uint64_t step = (uint64_t)c->ret_slope << 16;
      if (fr->acc < target) {
        fr->acc = (target - fr->acc <= step) ? target : fr->acc + step;
      } else if (fr->acc > target) {
        fr->acc = (fr->acc - target <= step) ? target : fr->acc - step;
      }
    }
    m.fcw = (uint32_t)(fr->acc >> 16);
    m.tag = (x == c->r ? FW_TAG_START : 0u) | (x >= c->r && x <= c->e ? FW_TAG_RAMP : 0u) |
            (c->profile << FW_TAG_PROFILE_SHIFT);
    *flags |= FW_OUT_FCW_VALID;
  }

  *fe_hit = x == fr->fe;
}

static uint32_t status_word(cyc_t c) {
  uint32_t st = 0;
  if (m.run_active) st |= FW_STATUS_RUN_ACTIVE;
  if (m.pending) st |= FW_STATUS_FRAME_PENDING;
  if (m.running) st |= FW_STATUS_FRAME_ACTIVE;
  if (m.stop_pending) st |= FW_STATUS_STOP_PENDING;
  if (m.commit != COMMIT_IDLE) st |= FW_STATUS_COMMIT_BUSY;
  if (m.commit == COMMIT_SWAP) st |= FW_STATUS_SWAP_PENDING;
  if (c < m.table_free_max) st |= FW_STATUS_TABLE_BUSY;
  return st;
}

/* ========================================================================== */
/* DPI-C entry points                                                         */
/* ========================================================================== */

void fw_model_init(int num_tx, int max_dev, int num_profiles, int table_depth, int ts_depth) {
  m.num_tx   = num_tx;
  m.max_dev  = max_dev;
  m.num_prf  = num_profiles;
  m.depth    = table_depth;
  m.ts_depth = ts_depth;
  m.errors   = 0;
  m.message[0] = '\0';
  fw_model_reset();
}

void fw_model_reset(void) {
  free(m.frame[0].chirp);
  free(m.frame[1].chirp);
  memset(m.frame, 0, sizeof m.frame);
  reset_cfg(&m.shadow);
  reset_cfg(&m.active);
  m.staged         = m.active;
  m.cycle          = -1;
  m.commit         = COMMIT_IDLE;
  m.commit_start   = NEVER;
  m.check_max      = NEVER;
  m.swap_earliest  = NEVER;
  m.swap_exact     = 0;
  m.swap_time      = NEVER;
  m.swap_open      = NEVER;
  m.commit_end     = NEVER;
  m.table_free_min = m.depth;
  m.table_free_max = 2 * (cyc_t)m.depth + 8;
  m.swaps          = 0;
  m.run_active     = 0;
  m.stop_pending   = 0;
  m.frames_done    = 0;
  m.frames_started = 0;
  m.pending        = 0;
  m.running        = 0;
  m.pend_slot      = 0;
  m.run_slot       = 0;
  m.pt_valid       = 0;
  m.cmd_cycle      = NEVER;
  m.cmd_bits       = 0;
  m.trig_count     = 0;
  m.last_fs        = NEVER;
  m.last_fe        = NEVER;
  m.run_end_due    = NEVER;
  m.abort_cycle    = NEVER;
  m.flush_cycle    = NEVER;
  m.abort_alt      = 0;
  m.fcw            = 0;
  m.phase          = 0;
  m.tag            = 0;
  m.irq_raw        = 0;
  m.irq_en         = 0;
  m.late_count     = 0;
  m.late_cause     = 0;
  m.overrun_count  = 0;
  m.cfg_err        = 0;
  m.status_prev    = status_word(0);
  m.deep_idle_en_seen = NEVER;
  m.deep_idle_prev    = 0;
  m.deep_idle_flag    = 0;
  m.deep_idle_count   = 0;
  m.deep_idle_entries = 0;
  overrun_queued      = 0;
  for (int i = 0; i < NUM_ITEMS; i++) m.unsure[i] = NEVER;
  if (ts_hooks) ts_hooks->reset();
}

int fw_model_step(long long cycle, unsigned int *fcw, unsigned int *phase, unsigned int *flags,
                  unsigned int *care, unsigned int *alt_fcw, unsigned int *alt_phase) {
  cyc_t    c       = cycle;
  uint32_t out     = 0;
  int      alt     = 0;
  int      request = 0;
  int      chirp_start = 0;

  *alt_fcw   = 0;
  *alt_phase = 0;
  if (c != m.cycle + 1) model_error("step to cycle %lld after %lld", c, m.cycle);
  m.cycle = c;
  *care   = FW_OUT_FCW | FW_OUT_PHASE | FW_OUT_FCW_VALID | FW_OUT_RX_EN | FW_OUT_ADC_WIN |
          FW_OUT_ADC_SAMPLE | FW_OUT_FS_STROBE | FW_OUT_IRQ | (tx_bits() << FW_OUT_TX_SHIFT);


  for (int i = 0; i < overrun_queued; i++) {
    if (overrun_due[i] == c) {
      if (m.overrun_count != 0xFFFFFFFFu) m.overrun_count++;
      raise_irq(5, c);
      overrun_due[i--] = overrun_due[--overrun_queued];
    }
  }

  update_commit(c);
  if (m.run_end_due == c) {
    m.run_end_due = NEVER;
    end_run(c);
  }

  /* frame-start requests */
  int slave = (g(&m.active, FW_REG_CSYNC_CFG) & 3u) == FW_ROLE_SLAVE;
  if (m.cmd_cycle == c && (m.cmd_bits & FW_CTRL_START) && (g(&m.active, FW_REG_FRAME_CFG) & 1u) &&
      !slave) {
    request++;
  }
  for (int i = 0; i < m.trig_count; i++) {
    if (m.trig[i] == c) {
      if ((g(&m.active, FW_REG_FRAME_CFG) & 2u) && !slave) request++;
      m.trig[i--] = m.trig[--m.trig_count];
    }
  }
  if (period_request(c)) request++;

  /* A request met by ABORT in its command cycle starts no run and no frame */
  int aborting = m.cmd_cycle == c && (m.cmd_bits & FW_CTRL_ABORT);
  int ending   = m.cmd_cycle == c && (m.cmd_bits & (FW_CTRL_STOP | FW_CTRL_ABORT));
  for (int i = 0; i < request; i++) {
    if (aborting && !frame_busy()) continue;
    accept_request(c, ending);
  }

  /* A request accepted in the command cycle belongs to the run that STOP or
     ABORT ends, so the commands act after the requests of their cycle */
  if (m.cmd_cycle == c) {
    if (m.cmd_bits & FW_CTRL_ABORT) do_abort(c);
    if (m.cmd_bits & FW_CTRL_STOP) {
      if (frame_busy() && m.abort_cycle != c) {
        m.stop_pending = m.run_active;
      } else {
        end_run(c);
      }
    }
  }

  /* frame start */
  if (m.pending && m.frame[m.pend_slot].ft0 == c) {
    m.pending  = 0;
    m.running  = 1;
    m.run_slot = m.pend_slot;
    m.pt_base  = c;
    m.pt_valid = g(&m.active, FW_REG_FRAME_PERIOD) != 0u;
    m.last_fs  = c;
    out |= FW_OUT_FS_STROBE;
    raise_irq(0, c);
    if (ts_hooks) {
      ts_hooks->frame_start(c, m.frames_started - 1u, g(&m.active, FW_REG_TS_CFG),
                            ((unsigned long long)g(&m.active, FW_REG_TIME_LOAD_HI) << 32) |
                                g(&m.active, FW_REG_TIME_LOAD_LO));
    }
  }

  /* running frame */
  if (m.running) {
    frame_t *fr = &m.frame[m.run_slot];
    uint32_t held_fcw = m.fcw;
    uint32_t held_ph  = m.phase;
    uint32_t held_tag = m.tag;
    int      fe_hit   = 0;
    if (m.abort_cycle != NEVER && c >= m.abort_cycle + 1) {
      if (c == m.abort_cycle + 1) {
        frame_outputs(fr, (uint64_t)(c - fr->ft0), &out, &fe_hit);
        alt        = 1;
        *alt_fcw   = held_fcw;
        *alt_phase = held_ph;
        m.abort_alt = 1;
        m.alt_fcw   = held_fcw;
        m.alt_phase = held_ph;
        m.alt_tag   = held_tag;
        *care &= ~(FW_OUT_FCW_VALID | FW_OUT_RX_EN | FW_OUT_ADC_WIN | FW_OUT_ADC_SAMPLE |
                   (tx_bits() << FW_OUT_TX_SHIFT));
        out &= ~(FW_OUT_FCW_VALID | FW_OUT_RX_EN | FW_OUT_ADC_WIN | FW_OUT_ADC_SAMPLE |
                 (0xFu << FW_OUT_TX_SHIFT));
      }
      m.running     = 0;
      m.abort_cycle = NEVER;
      fe_hit        = 0;
    } else {
      frame_outputs(fr, (uint64_t)(c - fr->ft0), &out, &fe_hit);
      chirp_start = fr->chirp[fr->cur].s == (uint64_t)(c - fr->ft0);
      if (chirp_start && ts_hooks) ts_hooks->chirp_start(c, (unsigned int)fr->cur);
    }
    if (fe_hit) {
      m.running = 0;
      m.last_fe = c;
      raise_irq(1, c);
      if (!fr->runless) {
        m.frames_done++;
        touch(ITEM_FRAME_STATUS, c + SETTLE);
        uint32_t fc = g(&m.active, FW_REG_FRAME_COUNT);
        if (m.stop_pending || (fc != 0u && m.frames_done >= fc)) end_run(c);
      }
    }
  }

  /* domain gating and its late events */
  if (gate_hook) {
    uint32_t late = gate_hook(c, &out, chirp_start);
    for (int b = 0; b < 8; b++) {
      if ((late >> b) & 1u) count_late(1u << b, c);
    }
  }
  if ((g(&m.active, FW_REG_PWR_IDLE) | fw_model_staged_reg(FW_REG_PWR_IDLE)) >> 31) {
    m.deep_idle_en_seen = c;
  }

  /* status bookkeeping */
  uint32_t st = status_word(c);
  for (int b = 0; b < 16; b++) {
    if (((st ^ m.status_prev) >> b) & 1u) touch(ITEM_STATUS + b, c + SETTLE);
  }
  m.status_prev = st;
  if (m.commit != COMMIT_IDLE &&
      (c <= m.check_max || m.commit == COMMIT_FAIL || !frame_busy())) {
    touch(ITEM_STATUS + 4, c + SETTLE);
    touch(ITEM_STATUS + 5, c + SETTLE);
  }
  if (c >= m.table_free_min - SETTLE && c <= m.table_free_max + SETTLE) {
    touch(ITEM_STATUS + 6, c + SETTLE);
  }

  /* timestamps, and events raised by the tests */
  if (ts_hooks) {
    uint32_t ts_bits = ts_hooks->step(c);
    for (int b = 0; b < 12; b++) {
      if ((ts_bits >> b) & 1u) raise_irq(b, c);
    }
  }

  /* interrupt pin */
  if (m.irq_raw & m.irq_en) out |= FW_OUT_IRQ;
  for (int b = 0; b < 12; b++) {
    if (((m.irq_en >> b) & 1u) && is_unsure(ITEM_IRQ + b, c)) *care &= ~FW_OUT_IRQ;
  }
  if (is_unsure(ITEM_IRQ_PIN, c)) *care &= ~FW_OUT_IRQ;

  *fcw   = m.fcw;
  *phase = m.phase & packed_phase_bits();
  *flags = out;
  return alt;
}

/* The tag after the step, and the held one that the cycle after ABORT may
   show instead */
unsigned int fw_model_fcw_tag(unsigned int *alt_tag) {
  *alt_tag = m.abort_alt ? m.alt_tag : m.tag;
  return m.tag;
}

void fw_model_observe(unsigned int fcw, unsigned int phase, unsigned int tag) {
  if (!m.abort_alt) return;
  m.abort_alt = 0;
  m.fcw       = fcw;
  m.phase     = phase;
  m.tag       = tag;
}

/* An entry is the first cycle with o_deep_idle high and shows from the next
   cycle. No entry can fall inside an APB transfer, so reads and clears act
   on the record as it stands when the transfer is checked. */
void fw_model_deep_idle(long long cycle, int deep_idle) {
  (void)cycle;
  if (deep_idle && !m.deep_idle_prev) {
    m.deep_idle_flag = FW_DEEP_IDLE_ENTERED;
    if (m.deep_idle_count != 0xFFFFFFFFu) m.deep_idle_count++;
    m.deep_idle_entries++;
  }
  m.deep_idle_prev = deep_idle != 0;
}

int fw_model_write(long long cycle, unsigned int addr, unsigned int data, unsigned int strb,
                   int observed_error) {
  cyc_t    c = cycle;
  uint32_t field;
  int      skip;
  kind_t   kind = addr_kind(addr & 0x1FFFu, &field, &skip);
  uint32_t bytes = 0;
  int      expect = FW_RESP_OKAY;
  int      busy;

  for (int b = 0; b < 4; b++) {
    if ((strb >> b) & 1u) bytes |= 0xFFu << (8 * b);
  }

  /* commit busy as seen by a write ending in this cycle */
  if (m.commit == COMMIT_IDLE) {
    busy = (c > m.commit_start && c <= m.commit_end + SETTLE) ? FW_RESP_EITHER : FW_RESP_OKAY;
  } else if (m.commit == COMMIT_SWAP && frame_busy()) {
    busy = FW_RESP_ERROR;
  } else {
    busy = FW_RESP_EITHER;
  }

  switch (kind) {
    case K_NONE:
    case K_RO:
      expect = FW_RESP_ERROR;
      break;
    case K_TABLE:
      expect = (strb != 0xFu) ? FW_RESP_ERROR : busy;
      break;
    case K_SHADOW:
    case K_SF:
    case K_PRF:
      expect = busy;
      break;
    case K_WO:
      if (addr == FW_REG_COMMIT) expect = busy;
      break;
    default:
      break;
  }

  if (expect != FW_RESP_EITHER && expect != observed_error) {
    model_error("write 0x%03x: PSLVERR %d, expected %d", addr, observed_error, expect);
  }
  if (observed_error || expect == FW_RESP_ERROR) return expect;

  switch (kind) {
    case K_TABLE:
    case K_SHADOW:
    case K_SF:
    case K_PRF: {
      int exists;
      uint32_t *word = shadow_word(addr, &exists);
      if (exists) *word = ((*word & ~bytes) | (data & bytes)) & field;
      break;
    }
    case K_RW:
      m.irq_en = ((m.irq_en & ~bytes) | (data & bytes)) & field;
      touch(ITEM_IRQ_PIN, c + SETTLE);
      break;
    case K_W1C:
      if (addr == FW_REG_IRQ_STATUS) {
        uint32_t clear = data & bytes & 0xFFFu;
        m.irq_raw &= ~clear;
        if (ts_hooks && ((clear >> 10) & 1u)) ts_hooks->clear_overflow(c);
        for (int b = 0; b < 12; b++) {
          if ((clear >> b) & 1u) touch(ITEM_IRQ + b, c + SETTLE);
        }
        touch(ITEM_IRQ_PIN, c + SETTLE);
      } else if (addr == FW_REG_DEEP_IDLE_FLAG) {
        m.deep_idle_flag &= ~(data & bytes & field);
      } else {
        m.late_cause &= ~(data & bytes);
        touch(ITEM_LATE_CAUSE, c + SETTLE);
      }
      break;
    case K_WC:
      if (addr == FW_REG_LATE_COUNT) {
        m.late_count = 0;
        touch(ITEM_LATE_COUNT, c + SETTLE);
      } else if (addr == FW_REG_OVERRUN_COUNT) {
        m.overrun_count = 0;
        touch(ITEM_OVERRUN, c + SETTLE);
      } else if (addr == FW_REG_DEEP_IDLE_CNT) {
        m.deep_idle_count = 0;
      }
      break;
    case K_WO:
      if (addr == FW_REG_CTRL && (strb & 1u)) {
        m.cmd_cycle = c + 1;
        m.cmd_bits  = data & 0xFu;
      } else if (addr == FW_REG_TS_POP) {
        if (ts_hooks) ts_hooks->pop(c + 1);
      } else if (addr == FW_REG_COMMIT && (strb & 1u) && (data & 1u)) {
        if (m.commit == COMMIT_SWAP) do_swap(c);
        if (m.commit == COMMIT_FAIL) {
          m.commit  = COMMIT_IDLE;
          m.cfg_err = m.staged_err;
          raise_irq(3, c);
        }
        m.commit_end    = NEVER;
        m.commit_start  = c;
        m.check_max     = c + 1 + m.num_prf + 16;
        m.swap_earliest = c + m.num_prf + 6;
        m.swap_exact    = m.swap_earliest > m.table_free_max;
        m.swap_time     = NEVER;
        m.swap_open     = NEVER;
        m.staged_err    = commit_check(&m.shadow);
        touch(ITEM_CFG_ERR, m.check_max + SETTLE);
        touch(ITEM_IRQ + 3, m.check_max + SETTLE);
        if (m.staged_err) {
          m.commit = COMMIT_FAIL;
        } else {
          m.commit  = COMMIT_SWAP;
          m.staged  = m.shadow;
          m.cfg_err = 0;
          touch(ITEM_IRQ + 2, m.check_max + SETTLE);
        }
      }
      break;
    default:
      break;
  }
  return expect;
}

int fw_model_read(long long cycle, unsigned int addr, unsigned int *expected, unsigned int *mask) {
  cyc_t    c = cycle;
  uint32_t field;
  int      skip;
  kind_t   kind = addr_kind(addr & 0x1FFFu, &field, &skip);
  uint32_t value = 0;
  uint32_t care  = 0xFFFFFFFFu;

  if (kind == K_NONE) {
    *expected = 0;
    *mask     = 0;
    return FW_RESP_ERROR;
  }
  if (ts_hooks && ts_hooks->read(c, addr & 0x1FFFu, expected, mask)) {
    *expected &= *mask;
    return FW_RESP_OKAY;
  }
  if (skip) care = 0;

  switch (kind) {
    case K_TABLE:
    case K_SHADOW:
    case K_SF:
    case K_PRF: {
      int exists;
      uint32_t *word = shadow_word(addr, &exists);
      value = exists ? *word : 0u;
      break;
    }
    default:
      break;
  }

  switch (addr) {
    case FW_REG_ID:
      value = (FW_ID_MAGIC << 16) | (FW_ID_MAJOR << 8) | FW_ID_MINOR;
      break;
    case FW_REG_BUILD:
      value = (uint32_t)m.num_tx | ((uint32_t)m.max_dev << 4) | ((uint32_t)m.num_prf << 8) |
              ((uint32_t)m.depth << 16);
      break;
    case FW_REG_STATUS:
      value = status_word(c);
      for (int b = 0; b < 16; b++) {
        if (is_unsure(ITEM_STATUS + b, c)) care &= ~(1u << b);
      }
      break;
    case FW_REG_CFG_ERR:
      value = m.cfg_err;
      if (is_unsure(ITEM_CFG_ERR, c)) care = 0;
      break;
    case FW_REG_IRQ_RAW:
    case FW_REG_IRQ_STATUS:
      value = m.irq_raw & (addr == FW_REG_IRQ_RAW ? 0xFFFu : m.irq_en);
      for (int b = 0; b < 12; b++) {
        if (is_unsure(ITEM_IRQ + b, c)) care &= ~(1u << b);
      }
      if (addr == FW_REG_IRQ_STATUS && is_unsure(ITEM_IRQ_PIN, c)) care = 0;
      break;
    case FW_REG_IRQ_EN:
      value = m.irq_en;
      break;
    case FW_REG_LATE_COUNT:
      value = m.late_count;
      if (is_unsure(ITEM_LATE_COUNT, c)) care = 0;
      break;
    case FW_REG_LATE_CAUSE:
      value = m.late_cause;
      if (is_unsure(ITEM_LATE_CAUSE, c)) care = 0;
      break;
    case FW_REG_OVERRUN_COUNT:
      value = m.overrun_count;
      if (is_unsure(ITEM_OVERRUN, c)) care = 0;
      break;
    case FW_REG_FRAME_STATUS:
      value = m.frames_done;
      if (is_unsure(ITEM_FRAME_STATUS, c)) care = 0;
      break;
    case FW_REG_DEEP_IDLE_FLAG:
      value = m.deep_idle_flag;
      break;
    case FW_REG_DEEP_IDLE_CNT:
      value = m.deep_idle_count;
      break;
    default:
      break;
  }
  if (kind == K_WO) value = 0;

  *expected = value & care;
  *mask     = care;
  return FW_RESP_OKAY;
}

void fw_model_request(long long cycle) {
  if (m.trig_count == (int)(sizeof m.trig / sizeof m.trig[0])) {
    model_error("too many trigger requests queued");
    return;
  }
  m.trig[m.trig_count++] = cycle;
}

static cyc_t next_period_request(void) {
  uint32_t fc     = g(&m.active, FW_REG_FRAME_COUNT);
  uint64_t period = 4u * (uint64_t)g(&m.active, FW_REG_FRAME_PERIOD);
  uint64_t fsl    = g(&m.active, FW_REG_FS_LATENCY) & 0xFFFFu;
  if (!m.run_active || !m.pt_valid || m.stop_pending || period == 0u) return -1;
  if (fc != 0u && m.frames_started >= fc) return -1;
  cyc_t first = m.pt_base + (cyc_t)(period - (32u + fsl));
  if (first > m.cycle) return first;
  return first + ((m.cycle - first) / (cyc_t)period + 1) * (cyc_t)period;
}

long long fw_model_info(int what) {
  const frame_t *fr = m.pending ? &m.frame[m.pend_slot] : &m.frame[m.run_slot];
  switch (what) {
    case FW_INFO_FRAME_BUSY:     return frame_busy();
    case FW_INFO_RUN_ACTIVE:     return m.run_active;
    case FW_INFO_CFG_SETTLED:
      return m.commit == COMMIT_IDLE && m.cycle > m.check_max + SETTLE &&
             (m.swap_time == NEVER || m.cycle > m.swap_time + SETTLE);
    case FW_INFO_ERRORS:         return m.errors;
    case FW_INFO_LATE_COUNT:     return m.late_count;
    case FW_INFO_FRAMES_DONE:    return m.frames_done;
    case FW_INFO_FRAME_FT0:      return fr->live ? fr->ft0 : -1;
    case FW_INFO_FRAME_END:      return fr->live ? fr->ft0 + (cyc_t)fr->fe : -1;
    case FW_INFO_CHIRPS:         return fr->live ? (long long)fr->count : 0;
    case FW_INFO_CFG_ERR:        return m.cfg_err;
    case FW_INFO_OVERRUNS:       return m.overrun_count;
    case FW_INFO_IRQ_RAW:        return m.irq_raw;
    case FW_INFO_FRAMES_STARTED: return m.frames_started;
    case FW_INFO_TABLE_SETTLED:  return m.cycle > m.table_free_max + SETTLE;
    case FW_INFO_SWAPS:          return m.swaps;
    case FW_INFO_LAST_FS_CYCLE:  return m.last_fs;
    case FW_INFO_LAST_FE_CYCLE:  return m.last_fe;
    case FW_INFO_DEEP_IDLE_EN:   return m.cycle <= m.deep_idle_en_seen + 2;
    case FW_INFO_NEXT_PERIOD:    return next_period_request();
    case FW_INFO_DEEP_ENTRIES:   return m.deep_idle_entries;
    default:                     return -1;
  }
}

const char *fw_model_message(void) { return m.message; }

/* ========================================================================== */
/* Access for the power model                                                 */
/* ========================================================================== */

int fw_model_chirp_uses(long long index, long long window[8]) {
  const frame_t *fr = m.pending ? &m.frame[m.pend_slot] : &m.frame[m.run_slot];
  if (!fr->live || index < 0 || (size_t)index >= fr->count) return -1;
  const chirp_t *c = &fr->chirp[index];
  int used = 1;
  window[0] = (long long)c->s;
  window[1] = (long long)c->e;
  window[2] = (long long)c->r - fr->tx_lead;
  window[3] = (long long)(c->e + fr->tx_lag);
  window[4] = (long long)c->a_on - fr->rx_lead;
  window[5] = (long long)(c->a_off + fr->rx_lag);
  window[6] = (long long)c->a_on;
  window[7] = (long long)c->a_off;
  if (c->tx_mask) used |= 2;
  if (c->adc_used) used |= 4 | 8;
  return used;
}

unsigned int fw_model_active_reg(unsigned int addr) { return g(&m.active, addr); }

unsigned int fw_model_staged_reg(unsigned int addr) {
  return g(m.commit == COMMIT_SWAP ? &m.staged : &m.active, addr);
}

void fw_model_set_gate(fw_model_gate_fn gate) { gate_hook = gate; }

void fw_model_raise_event(long long cycle, int irq_bit) { raise_irq(irq_bit, cycle); }

void fw_model_set_ts(const fw_model_ts_hooks_t *hooks) { ts_hooks = hooks; }
