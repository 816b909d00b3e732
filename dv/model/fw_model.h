/* ========================================================================== */
/* fw_model.h : chirp-path reference model, DPI-C entry points                */
/* ========================================================================== */

#ifndef FW_MODEL_H
#define FW_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Expected output flags (fw_model_step) */
#define FW_OUT_FCW_VALID   (1u << 0)
#define FW_OUT_RX_EN       (1u << 1)
#define FW_OUT_ADC_WIN     (1u << 2)
#define FW_OUT_ADC_SAMPLE  (1u << 3)
#define FW_OUT_FS_STROBE   (1u << 4)
#define FW_OUT_IRQ         (1u << 5)
#define FW_OUT_TX_SHIFT    8
#define FW_OUT_FCW         (1u << 16)
#define FW_OUT_PHASE       (1u << 17)

/* Expected FCW update tag (fw_model_fcw_tag) */
#define FW_TAG_START          (1u << 0)
#define FW_TAG_RAMP           (1u << 1)
#define FW_TAG_PROFILE_SHIFT  4

/* Expected write and read responses */
#define FW_RESP_OKAY       0
#define FW_RESP_ERROR      1
#define FW_RESP_EITHER     2

/* Selectors of fw_model_info */
#define FW_INFO_FRAME_BUSY     0
#define FW_INFO_RUN_ACTIVE     1
#define FW_INFO_CFG_SETTLED    2
#define FW_INFO_ERRORS         3
#define FW_INFO_LATE_COUNT     4
#define FW_INFO_FRAMES_DONE    5
#define FW_INFO_FRAME_FT0      6
#define FW_INFO_FRAME_END      7
#define FW_INFO_CHIRPS         8
#define FW_INFO_CFG_ERR        9
#define FW_INFO_OVERRUNS       10
#define FW_INFO_IRQ_RAW        11
#define FW_INFO_FRAMES_STARTED 12
#define FW_INFO_TABLE_SETTLED  13
#define FW_INFO_SWAPS          14
#define FW_INFO_LAST_FS_CYCLE  15
#define FW_INFO_LAST_FE_CYCLE  16
#define FW_INFO_DEEP_IDLE_EN   17
#define FW_INFO_NEXT_PERIOD    18
#define FW_INFO_DEEP_ENTRIES   19

void        fw_model_init(int num_tx, int max_dev, int num_profiles,
                          int table_depth, int ts_depth);
void        fw_model_reset(void);
int         fw_model_step(long long cycle, unsigned int *fcw,
                          unsigned int *phase, unsigned int *flags,
                          unsigned int *care, unsigned int *alt_fcw,
                          unsigned int *alt_phase);
unsigned int fw_model_fcw_tag(unsigned int *alt_tag);
void        fw_model_observe(unsigned int fcw, unsigned int phase, unsigned int tag);
void        fw_model_deep_idle(long long cycle, int deep_idle);
int         fw_model_write(long long cycle, unsigned int addr,
                           unsigned int data, unsigned int strb,
                           int observed_error);
int         fw_model_read(long long cycle, unsigned int addr,
                          unsigned int *expected, unsigned int *mask);
void        fw_model_request(long long cycle);
long long   fw_model_info(int what);
const char *fw_model_message(void);

/* Power model access: use windows in FT of chirp index of the pending or
   running frame (PLL, TX, RX, ADC, on and off each), the active copy of a
   global register and the copy a passed commit will swap in, the domain
   gating hook and interrupt events */
typedef unsigned int (*fw_model_gate_fn)(long long cycle, unsigned int *flags, int chirp_start);

int          fw_model_chirp_uses(long long index, long long window[8]);
unsigned int fw_model_active_reg(unsigned int addr);
unsigned int fw_model_staged_reg(unsigned int addr);
void         fw_model_set_gate(fw_model_gate_fn gate);
void         fw_model_raise_event(long long cycle, int irq_bit);

/* Time base and timestamp model: hooks installed by fw_ts_enable */
typedef struct {
  void         (*reset)(void);
  void         (*frame_start)(long long cycle, unsigned int frame, unsigned int ts_cfg,
                              unsigned long long time_load);
  void         (*chirp_start)(long long cycle, unsigned int chirp);
  unsigned int (*step)(long long cycle);
  void         (*pop)(long long cycle);
  void         (*clear_overflow)(long long cycle);
  int          (*read)(long long cycle, unsigned int addr, unsigned int *value,
                       unsigned int *care);
} fw_model_ts_hooks_t;

void fw_model_set_ts(const fw_model_ts_hooks_t *hooks);

#ifdef __cplusplus
}
#endif

#endif
