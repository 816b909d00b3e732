/* ========================================================================== */
/* fw_chain_model.c : cascade chain reference model                            */
/* ========================================================================== */

#include <math.h>
#include <stdint.h>

#include "fw_chain_model.h"

/* ========================================================================== */
/* Chain state                                                                 */
/* ========================================================================== */

#define CYCLE_PS (1.0e6 / 600.0)

static int    chain_devices;
static double first_edge_ps[FW_CHAIN_MAX_DEV];
static double forward_ps[FW_CHAIN_MAX_DEV];
static double asymmetry_ps[FW_CHAIN_MAX_DEV];

static int clamp_device(int device)
{
  if (device < 0) return 0;
  if (device >= FW_CHAIN_MAX_DEV) return FW_CHAIN_MAX_DEV - 1;
  return device;
}

static double wrap_cycle(double ps)
{
  double wrapped = fmod(ps, CYCLE_PS);
  if (wrapped < 0.0) wrapped += CYCLE_PS;
  return wrapped;
}

void fw_chain_reset(int devices)
{
  chain_devices = devices;
  for (int device = 0; device < FW_CHAIN_MAX_DEV; device++) {
    first_edge_ps[device] = 0.0;
    forward_ps[device]    = 0.0;
    asymmetry_ps[device]  = 0.0;
  }
}

void fw_chain_set_clock(int device, double first_edge)
{
  first_edge_ps[clamp_device(device)] = first_edge;
}

void fw_chain_set_hop(int hop, double forward, double asymmetry)
{
  hop               = clamp_device(hop);
  forward_ps[hop]   = forward;
  asymmetry_ps[hop] = asymmetry;
}

/* ========================================================================== */
/* Ideal values                                                                */
/* ========================================================================== */

/* Master clock edge seen in the device's own cycle, in 1/512 cycle */
double fw_chain_ideal_phi(int device)
{
  double offset = wrap_cycle(first_edge_ps[0] - first_edge_ps[clamp_device(device)]);
  return offset * FW_CHAIN_PHI_UNITS / CYCLE_PS;
}

/* True forward delay of the hop below the device, in 1/1024 cycle */
double fw_chain_ideal_delay(int hop)
{
  return forward_ps[clamp_device(hop)] * FW_CHAIN_DELAY_UNITS / CYCLE_PS;
}

/* Half the loop delay, which is what a round trip can observe */
double fw_chain_loop_delay(int hop)
{
  hop = clamp_device(hop);
  return (forward_ps[hop] + 0.5 * asymmetry_ps[hop]) * FW_CHAIN_DELAY_UNITS / CYCLE_PS;
}

/* Every device starts at the master's instant */
double fw_chain_fs_target(int device, double master_start_ps)
{
  (void)device;
  return master_start_ps;
}

/* Strobe edge and code that place a device's start nearest the instant */
static void fs_place(int device, double instant_ps, int64_t *edge, int *code)
{
  double  position = (instant_ps - first_edge_ps[clamp_device(device)]) / CYCLE_PS;
  int64_t whole    = (int64_t)floor(position);
  int     rounded  = (int)floor((position - (double)whole) * FW_CHAIN_CODE_UNITS + 0.5);
  if (rounded >= FW_CHAIN_CODE_UNITS) {
    whole   += 1;
    rounded -= FW_CHAIN_CODE_UNITS;
  }
  *edge = whole;
  *code = rounded;
}

int64_t fw_chain_fs_edge(int device, double instant_ps)
{
  int64_t edge;
  int     code;
  fs_place(device, instant_ps, &edge, &code);
  return edge;
}

int fw_chain_fs_code(int device, double instant_ps)
{
  int64_t edge;
  int     code;
  fs_place(device, instant_ps, &edge, &code);
  return code;
}

/* ========================================================================== */
/* Arrivals                                                                    */
/* ========================================================================== */

#define PHY_RX_LAT_CYCLES 2

/* Far-end pin time of a launch of value q by the device above the hop. The
   pin transition lies at local time q/64 cycle of that device. */
double fw_chain_arrival_ps(int hop, int64_t q)
{
  hop = clamp_device(hop);
  return first_edge_ps[hop] + (double)q * CYCLE_PS / FW_CHAIN_CODE_UNITS + forward_ps[hop];
}

/* Instant that bit j of the vector of a cycle samples */
static double sample_ps(int device, int64_t cycle, int bit)
{
  return first_edge_ps[device] + (double)(cycle - PHY_RX_LAT_CYCLES) * CYCLE_PS +
         bit * CYCLE_PS / FW_CHAIN_THERM_BITS;
}

/* First vector whose bit 7 shows a level change at the pin. A sample at the
   instant of the change already shows the new level. */
int64_t fw_chain_vector_cycle(int device, double at_ps)
{
  int64_t cycle;
  device = clamp_device(device);
  cycle  = (int64_t)floor((at_ps - first_edge_ps[device]) / CYCLE_PS) + PHY_RX_LAT_CYCLES;
  while (sample_ps(device, cycle, FW_CHAIN_THERM_BITS - 1) < at_ps) cycle++;
  while (sample_ps(device, cycle - 1, FW_CHAIN_THERM_BITS - 1) >= at_ps) cycle--;
  return cycle;
}

/* Edge reading of that vector, in 1/512 cycle of local time */
int64_t fw_chain_reading_at(int device, double at_ps)
{
  int64_t cycle = fw_chain_vector_cycle(device, at_ps);
  int     first = 0;
  device = clamp_device(device);
  while (first < FW_CHAIN_THERM_BITS - 1 && sample_ps(device, cycle, first) < at_ps) first++;
  return 512 * (cycle - PHY_RX_LAT_CYCLES) + 64 * first - 32;
}

/* ========================================================================== */
/* Symbol receiver                                                             */
/* ========================================================================== */

#define RX_SIDES    2
#define SLOTS       64
#define SLOT_CYCLES 32
#define SLOT_WINDOW 8192
#define ECHO_WINDOW 6144
#define PHY_LOOP    128

typedef struct {
  int     bit7;
  int     in_pulse;
  int64_t rise;
  int64_t fall;
} receiver_t;

static receiver_t receivers[RX_SIDES];

static int ones(int therm)
{
  int count = 0;
  for (int bit = 0; bit < FW_CHAIN_THERM_BITS; bit++) count += (therm >> bit) & 1;
  return count;
}

static int64_t floor_div(int64_t value, int64_t divisor)
{
  int64_t quotient = value / divisor;
  if ((value % divisor != 0) && ((value < 0) != (divisor < 0))) quotient -= 1;
  return quotient;
}

/* Edge reading for a vector of cycle c: the centre of the bin holding the
   edge, counting the bits that already show the new level */
int64_t fw_chain_edge_reading(int64_t cycle, int therm, int rising)
{
  int count = rising ? ones(therm & 0xFF) : FW_CHAIN_THERM_BITS - ones(therm & 0xFF);
  return 512 * (cycle - 2) + 64 * (FW_CHAIN_THERM_BITS - count) - 32;
}

/* A pulse high when the receiver starts is ignored, so bit 7 starts high */
void fw_chain_rx_reset(int side)
{
  receiver_t *rx = &receivers[side & 1];
  rx->bit7     = 1;
  rx->in_pulse = 0;
  rx->rise     = 0;
  rx->fall     = 0;
}

int fw_chain_rx_vector(int side, int64_t cycle, int therm)
{
  receiver_t *rx     = &receivers[side & 1];
  int         bit7   = (therm >> 7) & 1;
  int         result = FW_CHAIN_RX_NONE;
  if (!rx->bit7 && bit7) {
    rx->rise     = fw_chain_edge_reading(cycle, therm, 1);
    rx->in_pulse = 1;
    result       = FW_CHAIN_RX_RISE;
  } else if (rx->bit7 && !bit7 && rx->in_pulse) {
    rx->fall     = fw_chain_edge_reading(cycle, therm, 0);
    rx->in_pulse = 0;
    result       = FW_CHAIN_RX_PULSE;
  }
  rx->bit7 = bit7;
  return result;
}

int64_t fw_chain_rx_rise(int side) { return receivers[side & 1].rise; }
int64_t fw_chain_rx_fall(int side) { return receivers[side & 1].fall; }

int fw_chain_symbol(int64_t width)
{
  if (width >= 768 && width <= 1280) return FW_CHAIN_SYM_PROBE;
  if (width >= 1792 && width <= 2304) return FW_CHAIN_SYM_ROUND;
  if (width >= 2816 && width <= 3328) return FW_CHAIN_SYM_FS;
  return FW_CHAIN_SYM_ERROR;
}

/* ========================================================================== */
/* Launch and frame-start arithmetic                                           */
/* ========================================================================== */

/* Launch value Q in 1/64 cycle for master-grid instant g */
int64_t fw_chain_launch_q(int64_t grid, int phi, int delay, int sweep, int rho)
{
  int64_t value = 1024 * grid + 2 * (int64_t)phi - delay + 16 * sweep + rho;
  return floor_div(value, 16);
}

/* Master-grid instant nearest to a rising edge reading */
int64_t fw_chain_snap(int64_t reading, int phi)
{
  return floor_div(reading - phi + 256, 512);
}

/* Nearest 1/64 cycle to PHI, 0 to 64, ties to the even code */
static int phi_rounded(int phi)
{
  int code = (phi + 4) >> 3;
  if ((phi & 7) == 4) code &= ~1;
  return code;
}

int fw_chain_phi_code(int phi)
{
  return phi_rounded(phi) & (FW_CHAIN_CODE_UNITS - 1);
}

int fw_chain_phi_carry(int phi)
{
  return phi_rounded(phi) >= FW_CHAIN_CODE_UNITS;
}

/* Strobe cycle of a slave at a position for the grid instant of its FS */
int64_t fw_chain_strobe_cycle(int64_t grid, int latency, int position, int phi)
{
  return grid + latency - 32 * (int64_t)position + fw_chain_phi_carry(phi);
}

/* A master's FS for a frame cancelled by ABORT is still sent when a new
   request is accepted in cycle request, unless the down wire has not risen
   for it by request + 3. Then the new request's FS goes out instead. */
int fw_chain_fs_kept(int64_t first_rise, int64_t request)
{
  return first_rise <= request + 3;
}

/* ========================================================================== */
/* Round estimates                                                             */
/* ========================================================================== */

typedef struct {
  int64_t base;
  int64_t sum;
  int64_t launch[SLOTS];
  int     seen[SLOTS];
  int     error;
  int     down;
} side_t;

static side_t upstream;
static side_t downstream;

static int sweep_of(int slot) { return slot % 8; }

/* Dither of probe slot j in 1/1024 cycle: 2i + 1 for even i = j / 8, 2i for odd i */
int fw_chain_probe_rho(int slot)
{
  int step = (slot / 8) % 8;
  return 2 * step + 1 - (step & 1);
}

/* Mean of the 128 samples of a round, ties to even. A tie whose upper
   neighbour is odd goes down, which is noted for the tests. */
static int64_t round_mean(int64_t sum, int *down)
{
  int64_t mean = floor_div(sum + 64, 128);
  int     tie  = (sum - 128 * floor_div(sum, 128)) == 64;
  *down = tie && (mean & 1);
  if (*down) mean -= 1;
  return mean;
}

/* Upstream side, from the rising reading of the ROUND that started it */
void fw_chain_up_begin(int64_t round_rise)
{
  upstream.base  = floor_div(round_rise, 512);
  upstream.sum   = 0;
  upstream.error = 0;
  upstream.down  = 0;
  for (int slot = 0; slot < SLOTS; slot++) upstream.seen[slot] = 0;
}

void fw_chain_up_pulse(int64_t rise, int64_t fall)
{
  int symbol = fw_chain_symbol(fall - rise);
  int slot   = -1;
  if (symbol != FW_CHAIN_SYM_PROBE) {
    upstream.error = 1;
    return;
  }
  for (int index = 0; index < SLOTS; index++) {
    int64_t nominal = 512 * (upstream.base + SLOT_CYCLES * (index + 1));
    if (rise >= nominal - SLOT_WINDOW && rise < nominal + SLOT_WINDOW) {
      slot = index;
      break;
    }
  }
  if (slot < 0 || upstream.seen[slot]) {
    upstream.error = 1;
    return;
  }
  upstream.seen[slot] = 1;
  {
    int64_t nominal = 512 * (upstream.base + SLOT_CYCLES * (slot + 1));
    upstream.sum += rise - nominal - 8 * sweep_of(slot);
    upstream.sum += fall - 1024 - nominal - 8 * sweep_of(slot);
  }
}

/* Returns the error flag, and the estimate when there is none */
int fw_chain_up_end(int *phi)
{
  for (int slot = 0; slot < SLOTS; slot++) {
    if (!upstream.seen[slot]) upstream.error = 1;
  }
  if (!upstream.error) {
    int64_t mean = round_mean(upstream.sum, &upstream.down);
    *phi = (int)(((mean % 512) + 512) % 512);
  }
  return upstream.error;
}

/* Downstream side, fed with the launch value of every probe */
void fw_chain_dn_begin(void)
{
  downstream.sum   = 0;
  downstream.error = 0;
  downstream.down  = 0;
  for (int slot = 0; slot < SLOTS; slot++) {
    downstream.seen[slot]   = 0;
    downstream.launch[slot] = INT64_MIN / 4;
  }
}

void fw_chain_dn_launch(int slot, int64_t q)
{
  if (slot >= 0 && slot < SLOTS) downstream.launch[slot] = q;
}

void fw_chain_dn_pulse(int64_t rise, int64_t fall)
{
  int symbol = fw_chain_symbol(fall - rise);
  int slot   = -1;
  if (symbol != FW_CHAIN_SYM_PROBE) {
    downstream.error = 1;
    return;
  }
  for (int index = 0; index < SLOTS; index++) {
    int64_t offset = rise - 8 * downstream.launch[index];
    if (offset >= 0 && offset < ECHO_WINDOW) {
      slot = index;
      break;
    }
  }
  if (slot < 0 || downstream.seen[slot]) {
    downstream.error = 1;
    return;
  }
  downstream.seen[slot] = 1;
  downstream.sum += rise - 8 * downstream.launch[slot] - PHY_LOOP;
  downstream.sum += fall - 1024 - 8 * downstream.launch[slot] - PHY_LOOP;
}

int fw_chain_dn_end(int *delay)
{
  for (int slot = 0; slot < SLOTS; slot++) {
    if (!downstream.seen[slot]) downstream.error = 1;
  }
  if (!downstream.error) {
    int64_t mean = round_mean(downstream.sum, &downstream.down);
    *delay = (mean < 0) ? 0 : (int)mean;
  }
  return downstream.error;
}

/* Whether the last estimate of a side was a tie rounded down */
int fw_chain_up_tie_down(void) { return upstream.down; }
int fw_chain_dn_tie_down(void) { return downstream.down; }
