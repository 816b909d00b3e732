/* ========================================================================== */
/* fw_model_ts.h : time base and timestamp FIFO model                         */
/* ========================================================================== */

#ifndef FW_MODEL_TS_H
#define FW_MODEL_TS_H

#ifdef __cplusplus
extern "C" {
#endif

/* Selectors of fw_ts_info */
#define FW_TS_INFO_LEVEL     0
#define FW_TS_INFO_OVERFLOW  1
#define FW_TS_INFO_PUSHES    2
#define FW_TS_INFO_DROPS     3
#define FW_TS_INFO_POPS      4
#define FW_TS_INFO_LAST_PUSH 5
#define FW_TS_INFO_ERRORS    6

/* DPI-C entry points */
void      fw_ts_enable(int depth);
void      fw_model_event(long long cycle, int bit);
long long fw_ts_info(int what);
long long fw_ts_time(long long cycle);

#ifdef __cplusplus
}
#endif

#endif
