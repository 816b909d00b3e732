/* ========================================================================== */
/* fw_rim_model.h : interference block reference model, DPI-C entry points    */
/* ========================================================================== */

#ifndef FW_RIM_MODEL_H
#define FW_RIM_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Flags returned by fw_rim_model_vector */
#define FW_RIM_VEC_ACCEPTED     0x01
#define FW_RIM_VEC_TAG_ERROR    0x02
#define FW_RIM_VEC_CLOSES_OPEN  0x04
#define FW_RIM_VEC_CLOSES_SELF  0x08
#define FW_RIM_VEC_TOOK_CHANGE  0x10
#define FW_RIM_VEC_STARTS       0x20

/* Selectors of fw_rim_model_info */
#define FW_RIM_INFO_ERRORS      0
#define FW_RIM_INFO_PENDING     1
#define FW_RIM_INFO_MODE        2
#define FW_RIM_INFO_OPEN        3
#define FW_RIM_INFO_HELD        4
#define FW_RIM_INFO_ACCEPTED    5
#define FW_RIM_INFO_OUTPUTS     6
#define FW_RIM_INFO_CHIRPS      7
#define FW_RIM_INFO_MASKED      8
#define FW_RIM_INFO_BURSTS      9
#define FW_RIM_INFO_DETECTIONS  10
#define FW_RIM_INFO_SEEN        11
#define FW_RIM_INFO_CHANGES     12
#define FW_RIM_INFO_APPLY_IDLE  13
#define FW_RIM_INFO_REFUSED     14
#define FW_RIM_INFO_TAG_ERRORS  15
#define FW_RIM_INFO_STRAYS      16
#define FW_RIM_INFO_TAPERED     17
#define FW_RIM_INFO_LEVEL_LOADS 18
#define FW_RIM_INFO_SATURATED   19
#define FW_RIM_INFO_HEAVY       20
#define FW_RIM_INFO_CLIPS       21
#define FW_RIM_INFO_SHADOW_MODE 22
#define FW_RIM_INFO_OPEN_LENGTH 23
#define FW_RIM_INFO_APPLY_DUE   24
#define FW_RIM_INFO_APPLY_IGNORED 25
#define FW_RIM_INFO_STARVES     26
#define FW_RIM_INFO_BRIDGED     27
#define FW_RIM_INFO_HELD_OFF    28
#define FW_RIM_INFO_GAP         29

void         fw_rim_model_init(int num_rx);
void         fw_rim_model_trace(int on);
void         fw_rim_model_reset(void);
void         fw_rim_model_tick(long long cycle);
int          fw_rim_model_apb(long long cycle, int write, unsigned int addr,
                              unsigned int wdata, int strb, unsigned int *rdata);
int          fw_rim_model_vector(long long cycle, int first, int last,
                                 int d0, int d1, int d2, int d3);
int          fw_rim_model_pop(long long cycle, int *first, int *last,
                              int *mask, int *d0, int *d1, int *d2, int *d3,
                              int *masked, int *bursts, int *heavy,
                              int *tag_error);
int          fw_rim_model_irq(void);
unsigned int fw_rim_model_reg(unsigned int addr);
unsigned int fw_rim_model_care(long long cycle, unsigned int addr);
int          fw_rim_model_weight(int taper, int d);
long long    fw_rim_model_info(int what);
const char  *fw_rim_model_message(void);

#ifdef __cplusplus
}
#endif

#endif
