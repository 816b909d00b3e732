/* ========================================================================== */
/* fw_model_test.c : hand-computed checks of the reference model              */
/* ========================================================================== */

#include <stdio.h>

#include "fw_model.h"
#include "../../sw/fw_rcs_regs.h"

static long long cycle = -1;
static int       failures;

typedef struct {
  unsigned int fcw;
  unsigned int phase;
  unsigned int flags;
  unsigned int tag;
} sample_t;

static sample_t step(void) {
  sample_t     s;
  unsigned int care, alt_fcw, alt_phase, alt_tag;
  fw_model_step(++cycle, &s.fcw, &s.phase, &s.flags, &care, &alt_fcw, &alt_phase);
  s.tag = fw_model_fcw_tag(&alt_tag);
  fw_model_observe(s.fcw, s.phase, s.tag);
  return s;
}

static void wr(unsigned int addr, unsigned int data) {
  step();
  if (fw_model_write(cycle, addr, data, 0xFu, 0) != FW_RESP_OKAY) {
    printf("FAIL write 0x%03x refused\n", addr);
    failures++;
  }
}

static void expect(const char *what, long long got, long long want) {
  if (got != want) {
    printf("FAIL %s: got %lld (0x%llx), want %lld (0x%llx)\n", what, got,
           (unsigned long long)got, want, (unsigned long long)want);
    failures++;
  }
}

static void init(void) {
  if (cycle >= 0 && fw_model_info(FW_INFO_ERRORS) != 0) failures++;
  fw_model_init(4, 8, 16, 512, 16);
  cycle = -1;
}

static void settle(void) {
  while (!fw_model_info(FW_INFO_CFG_SETTLED) || !fw_model_info(FW_INFO_TABLE_SETTLED)) step();
}

static void commit(void) {
  wr(FW_REG_COMMIT, 1u);
  settle();
}

/* Frame start at the cycle after the CTRL write plus 32 + FS_LATENCY */
static long long start_frame(void) {
  wr(FW_REG_CTRL, FW_CTRL_START);
  return cycle + 1 + 32 + 128;
}

static sample_t run_to(long long c) {
  sample_t s = {0, 0, 0, 0};
  while (cycle < c) s = step();
  return s;
}

/* ========================================================================== */
/* Cases                                                                      */
/* ========================================================================== */

static void case_reset_frame(void) {
  init();
  settle();
  long long ft0 = start_frame();
  sample_t  s   = run_to(ft0 - 1);
  expect("no strobe before FT 0", s.flags & FW_OUT_FS_STROBE, 0);
  s = run_to(ft0);
  expect("strobe at FT 0", (s.flags & FW_OUT_FS_STROBE) != 0, 1);
  expect("fcw valid at FT 0", (s.flags & FW_OUT_FCW_VALID) != 0, 1);
  int ticks = 0;
  if (s.flags & FW_OUT_FCW_VALID) ticks++;
  while (cycle < ft0 + 200) {
    s = step();
    if (s.flags & FW_OUT_FCW_VALID) ticks++;
  }
  expect("ticks of a 16 + 16 tick chirp", ticks, 33);
  expect("frames done", fw_model_info(FW_INFO_FRAMES_DONE), 1);
  expect("run ended", fw_model_info(FW_INFO_RUN_ACTIVE), 0);
}

static void case_ramp_and_return(unsigned int ret_slope, int late) {
  init();
  settle();
  wr(FW_REG_PROFILE(0) + FW_PRF_START, 1000u);
  wr(FW_REG_PROFILE(0) + FW_PRF_SLOPE, 0x10000u);
  wr(FW_REG_PROFILE(1) + FW_PRF_START, 2000u);
  wr(FW_REG_PROFILE(1) + FW_PRF_SLOPE, 0xFFFF8000u);
  wr(FW_REG_PROFILE(1) + FW_PRF_RET_SLOPE, ret_slope);
  wr(FW_REG_PROFILE(1) + FW_PRF_TX, 0xFu);
  wr(FW_REG_PROFILE(1) + FW_PRF_PH_INIT, 5u);
  wr(FW_REG_PROFILE(1) + FW_PRF_PH_INC, 3u);
  wr(FW_REG_TX_TIMING, FW_LEAD_LAG(10u, 6u));
  wr(FW_REG_PROFILE(1) + FW_PRF_ADC, FW_PRF_ADC_VAL(8u, 4u));
  wr(FW_REG_ADC_CFG, 3u);
  wr(FW_REG_TABLE(0), FW_TABLE_ENTRY(0u, 0u, 0u));
  wr(FW_REG_TABLE(1), FW_TABLE_ENTRY(1u, 0x5u, 0x1u));
  wr(FW_REG_TABLE(2), FW_TABLE_ENTRY(1u, 0x1u, 0u));
  wr(FW_REG_SF_RANGE(0), FW_SF_RANGE_VAL(0u, 3u));
  commit();
  expect("cfg err", fw_model_info(FW_INFO_CFG_ERR), 0);

  long long ft0 = start_frame();
  run_to(ft0 - 1);

  /* chirp 0: R = 64, E = 128, words 1000 to 1016 */
  sample_t s = run_to(ft0);
  expect("idle tag at FT 0", s.tag, 0);
  s = run_to(ft0 + 60);
  expect("idle tag before R", s.tag, 0);
  s = run_to(ft0 + 64);
  expect("ramp start word", s.fcw, 1000);
  expect("start tag", s.tag, FW_TAG_START | FW_TAG_RAMP);
  s = run_to(ft0 + 68);
  expect("first step", s.fcw, 1001);
  expect("ramp tag", s.tag, FW_TAG_RAMP);
  s = run_to(ft0 + 128);
  expect("ramp end word", s.fcw, 1016);
  expect("ramp tag at E", s.tag, FW_TAG_RAMP);

  /* chirp 1: S = 128, R = 192, return of 984 in steps of RET_SLOPE */
  s = run_to(ft0 + 132);
  expect("return first tick", s.fcw, 1016 + ret_slope);
  expect("return tag of chirp 1", s.tag, 1u << FW_TAG_PROFILE_SHIFT);
  s = run_to(ft0 + 133);
  expect("tag held between ticks", s.tag, 1u << FW_TAG_PROFILE_SHIFT);
  expect("chirp 0 codes before E + TX_LAG", s.phase & 63u, 0);
  s = run_to(ft0 + 134);
  expect("chirp 1 codes at E + TX_LAG", s.phase & 63u, (5u + 3u + 32u) & 63u);
  s = run_to(ft0 + 192 - 11);
  expect("tx off before lead", (s.flags >> FW_OUT_TX_SHIFT) & 0xFu, 0);
  s = run_to(ft0 + 192 - 10);
  expect("tx on at R - TX_LEAD", (s.flags >> FW_OUT_TX_SHIFT) & 0xFu, 0x5u);
  s = run_to(ft0 + 192);
  expect("chirp 1 start word", s.fcw, 2000);
  expect("chirp 1 start tag", s.tag, FW_TAG_START | FW_TAG_RAMP | (1u << FW_TAG_PROFILE_SHIFT));
  expect("late count", fw_model_info(FW_INFO_LATE_COUNT), late);
  s = run_to(ft0 + 196);
  expect("negative slope half step", s.fcw, 1999);
  s = run_to(ft0 + 200);
  expect("adc window open", (s.flags & FW_OUT_ADC_WIN) != 0, 1);
  expect("adc sample k = 0", (s.flags & FW_OUT_ADC_SAMPLE) != 0, 1);
  s = run_to(ft0 + 201);
  expect("no sample between", (s.flags & FW_OUT_ADC_SAMPLE) != 0, 0);
  s = run_to(ft0 + 209);
  expect("adc sample k = 3", (s.flags & FW_OUT_ADC_SAMPLE) != 0, 1);
  s = run_to(ft0 + 211);
  expect("adc window last cycle", (s.flags & FW_OUT_ADC_WIN) != 0, 1);
  s = run_to(ft0 + 212);
  expect("adc window closed", (s.flags & FW_OUT_ADC_WIN) != 0, 0);
  s = run_to(ft0 + 256);
  expect("chirp 1 end word", s.fcw, 2000 - 8);
  expect("chirp 1 end tag", s.tag, FW_TAG_RAMP | (1u << FW_TAG_PROFILE_SHIFT));
  s = run_to(ft0 + 260);
  expect("chirp 2 idle tag", s.tag, 1u << FW_TAG_PROFILE_SHIFT);

  /* chirp 2: m = 2, no BPM */
  s = run_to(ft0 + 256 + 6);
  expect("chirp 2 codes", s.phase & 63u, 11u);
  s = run_to(ft0 + 256 + 6 + 1);
  expect("transmitters off at E + TX_LAG", (s.flags >> FW_OUT_TX_SHIFT) & 0xFu, 0);
}

static void case_rule(unsigned int addr, unsigned int data, unsigned int rule, unsigned int idx) {
  init();
  settle();
  wr(addr, data);
  commit();
  expect("CFG_ERR", fw_model_info(FW_INFO_CFG_ERR), (long long)(rule | (idx << 8) | FW_CFG_ERR_FAILED));
}

int main(void) {
  case_reset_frame();
  case_ramp_and_return(100u, 0);
  case_ramp_and_return(50u, 1);
  case_rule(FW_REG_PROFILE(2) + FW_PRF_TIMING, FW_PRF_TIMING_VAL(16u, 15u), FW_RULE_STEPS, 2);
  case_rule(FW_REG_TX_TIMING, FW_LEAD_LAG(40u, 24u), FW_RULE_TX_IDLE, 0);
  case_rule(FW_REG_RX_TIMING, FW_LEAD_LAG(60u, 4u), FW_RULE_RX_IDLE, 0);
  case_rule(FW_REG_PROFILE(5) + FW_PRF_ADC, FW_PRF_ADC_VAL(60u, 5u), FW_RULE_ADC_WINDOW, 5);
  case_rule(FW_REG_FS_LATENCY, 66u, FW_RULE_FS_LATENCY, 0);
  case_rule(FW_REG_FRAME_PERIOD, 40u, FW_RULE_PERIOD, 0);
  case_rule(FW_REG_ADC_CFG, 0u, FW_RULE_ADC_DIV, 0);
  case_rule(FW_REG_CSYNC_CFG, FW_CSYNC_CFG(3u, 0u, 1u, 0u, 1u), FW_RULE_ROLE, 0);
  expect("model errors", fw_model_info(FW_INFO_ERRORS), 0);
  printf("%d passed, %d failed\n", failures ? 0 : 1, failures ? 1 : 0);
  return failures != 0;
}
