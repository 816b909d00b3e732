/* ========================================================================== */
/* fw_rlc_model.h : calibration engine reference model, DPI-C entry points    */
/* ========================================================================== */

#ifndef FW_RLC_MODEL_H
#define FW_RLC_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Verdicts */
#define FW_RLC_RESP_OKAY        0
#define FW_RLC_RESP_ERROR       1
#define FW_RLC_RESP_EITHER      2

/* Selectors of fw_rlc_model_info */
#define FW_RLC_INFO_ERRORS      0
#define FW_RLC_INFO_LEARN_BUSY  1
#define FW_RLC_INFO_CLEAR_BUSY  2
#define FW_RLC_INFO_IN_FLIGHT   3
#define FW_RLC_INFO_ACTIVE_MODE 4
#define FW_RLC_INFO_SHADOW_MODE 5
#define FW_RLC_INFO_VERDICT     6
#define FW_RLC_INFO_REFUSED     7
#define FW_RLC_INFO_TRANSFERS   8
#define FW_RLC_INFO_OUTPUTS     9
#define FW_RLC_INFO_SAMPLES     10
#define FW_RLC_INFO_WINDOWS     11
#define FW_RLC_INFO_NODE_WRITES 12
#define FW_RLC_INFO_RETIRED     13
#define FW_RLC_INFO_RESIDUAL    14
#define FW_RLC_INFO_IRQ_STATUS  15
#define FW_RLC_INFO_LEARNED     16
#define FW_RLC_INFO_SKIPPED     17
#define FW_RLC_INFO_APPLIED     18
#define FW_RLC_INFO_FCW_SAT     19
#define FW_RLC_INFO_TAG_ERRORS  20
#define FW_RLC_INFO_MISSING     21
#define FW_RLC_INFO_SETTLED     22
#define FW_RLC_INFO_NODE_SAT    23
#define FW_RLC_INFO_AMBIGUOUS   24
#define FW_RLC_INFO_CONVERGED   25
#define FW_RLC_INFO_RAMP_OPEN   26
#define FW_RLC_INFO_WAIT_STATES 27
#define FW_RLC_INFO_CYCLE       28
#define FW_RLC_INFO_TABLE_WAIT_MAX 29
#define FW_RLC_INFO_OPEN_REFUSED   30
#define FW_RLC_INFO_OPEN_ACCEPTED  31

void        fw_rlc_model_init(int num_profiles);
void        fw_rlc_model_trace(int on);
void        fw_rlc_model_reset(void);
int         fw_rlc_model_cycle(long long cycle,
                               unsigned int fcw, int fcw_valid, int fcw_start,
                               int fcw_ramp, int fcw_profile,
                               int err, int err_valid,
                               int psel, int penable, int pwrite,
                               unsigned int paddr, unsigned int pwdata,
                               int pstrb,
                               unsigned int out_fcw, int out_fcw_valid,
                               int irq, unsigned int prdata, int pready,
                               int pslverr);
const char *fw_rlc_model_message(void);
long long   fw_rlc_model_info(int what);
unsigned int fw_rlc_model_reg(unsigned int addr);
int         fw_rlc_model_node(int profile, int node, int *candidates);

#ifdef __cplusplus
}
#endif

#endif
