/* ========================================================================== */
/* fw_model_pwr.h : power sequencing reference model, DPI-C entry points     */
/* ========================================================================== */

#ifndef FW_MODEL_PWR_H
#define FW_MODEL_PWR_H

#ifdef __cplusplus
extern "C" {
#endif

/* Selectors of fw_model_pwr_info */
#define FW_PWR_INFO_MAX_EARLY     0
#define FW_PWR_INFO_RISES         1
#define FW_PWR_INFO_INTERVALS     2
#define FW_PWR_INFO_DEEP_CYCLES   3
#define FW_PWR_INFO_DEEP_ENTRIES  4
#define FW_PWR_INFO_TIMEOUTS      5
#define FW_PWR_INFO_LATE_RISES    6

void        fw_model_pwr_enable(int gate, int timing);
const char *fw_model_pwr_sample(long long cycle, int req, int sync_ack, int psel,
                                int trigger_sync, int deep_idle);
void        fw_model_pwr_present(long long cycle, int settled);
void        fw_model_pwr_abort(long long command_cycle);
int         fw_model_pwr_status(long long cycle, unsigned int *expected,
                                unsigned int *mask);
long long   fw_model_pwr_info(int what);

#ifdef __cplusplus
}
#endif

#endif
