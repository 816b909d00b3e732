/* ========================================================================== */
/* fw_chain_model.h : cascade chain reference model                            */
/* ========================================================================== */

#ifndef FW_CHAIN_MODEL_H
#define FW_CHAIN_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define FW_CHAIN_MAX_DEV     8
#define FW_CHAIN_PHI_UNITS   512
#define FW_CHAIN_DELAY_UNITS 1024
#define FW_CHAIN_CODE_UNITS  64
#define FW_CHAIN_THERM_BITS  8

#define FW_CHAIN_RX_NONE     0
#define FW_CHAIN_RX_RISE     1
#define FW_CHAIN_RX_PULSE    2

#define FW_CHAIN_SYM_ERROR   0
#define FW_CHAIN_SYM_PROBE   1
#define FW_CHAIN_SYM_ROUND   2
#define FW_CHAIN_SYM_FS      3

/* Chain geometry */
void    fw_chain_reset(int devices);
void    fw_chain_set_clock(int device, double first_edge_ps);
void    fw_chain_set_hop(int hop, double forward_ps, double asymmetry_ps);

/* Ideal values */
double  fw_chain_ideal_phi(int device);
double  fw_chain_ideal_delay(int hop);
double  fw_chain_loop_delay(int hop);
double  fw_chain_fs_target(int device, double master_start_ps);
int64_t fw_chain_fs_edge(int device, double instant_ps);
int     fw_chain_fs_code(int device, double instant_ps);

/* Arrival of a launch at the device below a hop, without jitter */
double  fw_chain_arrival_ps(int hop, int64_t q);
int64_t fw_chain_vector_cycle(int device, double at_ps);
int64_t fw_chain_reading_at(int device, double at_ps);

/* Symbol receiver, side 0 upstream and side 1 echo */
int64_t fw_chain_edge_reading(int64_t cycle, int therm, int rising);
void    fw_chain_rx_reset(int side);
int     fw_chain_rx_vector(int side, int64_t cycle, int therm);
int64_t fw_chain_rx_rise(int side);
int64_t fw_chain_rx_fall(int side);
int     fw_chain_symbol(int64_t width);

/* Launches and frame start */
int64_t fw_chain_launch_q(int64_t grid, int phi, int delay, int sweep, int rho);
int     fw_chain_probe_rho(int slot);
int64_t fw_chain_snap(int64_t reading, int phi);
int     fw_chain_phi_code(int phi);
int     fw_chain_phi_carry(int phi);
int64_t fw_chain_strobe_cycle(int64_t grid, int latency, int position, int phi);
int     fw_chain_fs_kept(int64_t first_rise, int64_t request);

/* Round estimates */
void    fw_chain_up_begin(int64_t round_rise);
void    fw_chain_up_pulse(int64_t rise, int64_t fall);
int     fw_chain_up_end(int *phi);
void    fw_chain_dn_begin(void);
void    fw_chain_dn_launch(int slot, int64_t q);
void    fw_chain_dn_pulse(int64_t rise, int64_t fall);
int     fw_chain_dn_end(int *delay);
int     fw_chain_up_tie_down(void);
int     fw_chain_dn_tie_down(void);

#ifdef __cplusplus
}
#endif

#endif
