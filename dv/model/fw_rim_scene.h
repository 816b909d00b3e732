/* ========================================================================== */
/* fw_rim_scene.h : receive scene and range spectrum figures, DPI-C           */
/* ========================================================================== */

#ifndef FW_RIM_SCENE_H
#define FW_RIM_SCENE_H

#ifdef __cplusplus
extern "C" {
#endif

#define FW_RIM_SCENE_MAX_RX       4
#define FW_RIM_SCENE_MAX_LEN      4096
#define FW_RIM_SCENE_SLOTS        8
#define FW_RIM_SCENE_MAX_TONES    8
#define FW_RIM_SCENE_MAX_BURSTS   3

/* Scoring flags of fw_rim_scene_score */
#define FW_RIM_SCORE_DETECT       0x01
#define FW_RIM_SCORE_FALSE        0x02
#define FW_RIM_SCORE_SUPPRESS     0x04
#define FW_RIM_SCORE_OUTPUT       0x08
#define FW_RIM_SCORE_BURSTS       0x10
#define FW_RIM_SCORE_PAIR         0x20

/* Selectors of fw_rim_scene_figure */
#define FW_RIM_FIG_BURSTS_PLAIN    0
#define FW_RIM_FIG_BURSTS_TONES    1
#define FW_RIM_FIG_STRONG_PLAIN    2
#define FW_RIM_FIG_CAUGHT_PLAIN    3
#define FW_RIM_FIG_STRONG_TONES    4
#define FW_RIM_FIG_CAUGHT_TONES    5
#define FW_RIM_FIG_WORST_BURST     6
#define FW_RIM_FIG_QUIET_PLAIN     7
#define FW_RIM_FIG_FALSE_PLAIN     8
#define FW_RIM_FIG_QUIET_TONES     9
#define FW_RIM_FIG_FALSE_TONES     10
#define FW_RIM_FIG_FLOOR_RUNS      11
#define FW_RIM_FIG_FLOOR_WORST     12
#define FW_RIM_FIG_FLOOR_MEAN      13
#define FW_RIM_FIG_TONE_WORST      14
#define FW_RIM_FIG_TONES           15
#define FW_RIM_FIG_LOSS_WORST      16
#define FW_RIM_FIG_LOSS_TONES      17
#define FW_RIM_FIG_CONTROL         18
#define FW_RIM_FIG_CONTROL_MIN     19
#define FW_RIM_FIG_CLIPPED         20
#define FW_RIM_FIG_MISMATCH        21
#define FW_RIM_FIG_PEAK            22
#define FW_RIM_FIG_INTF_MASKED     23
#define FW_RIM_FIG_INTF_VECTORS    24
#define FW_RIM_FIG_LOSS_MEAN       25
#define FW_RIM_FIG_SIGMA           26
#define FW_RIM_FIG_HP_RMS          27
#define FW_RIM_FIG_CHIRPS          28
#define FW_RIM_FIG_MEAN_WORST      29
#define FW_RIM_FIG_MEAN_CONTROL    30
#define FW_RIM_FIG_FLOOR_OVER      31
#define FW_RIM_FIG_TONE_OVER       32
#define FW_RIM_FIG_SPREAD_REF      33
#define FW_RIM_FIG_SPREAD_PLAIN    34
#define FW_RIM_FIG_SIGMA_MIN       35
#define FW_RIM_FIG_SIGMA_MAX       36
#define FW_RIM_FIG_NOISE_DB_MIN    37
#define FW_RIM_FIG_NOISE_DB_MAX    38
#define FW_RIM_FIG_LOSS_ALONE      39
#define FW_RIM_FIG_ALONE_MEAN      40
#define FW_RIM_FIG_RUN_BURSTS      41
#define FW_RIM_FIG_RUN_LENGTH      42
#define FW_RIM_FIG_RUN_MASKED      43
#define FW_RIM_FIG_RUN_ALL         44
#define FW_RIM_FIG_RUN_HOLED       45
#define FW_RIM_FIG_PAIRS           46
#define FW_RIM_FIG_PAIRS_JOINED    47
#define FW_RIM_FIG_PAIR_MASKED     48

void   fw_rim_scene_init(int num_rx, int seed, int taper);
void   fw_rim_scene_trace(int on);
void   fw_rim_scene_relative(int on);
void   fw_rim_scene_segment(int tones_min, int tones_max);
int    fw_rim_scene_chirp(int length, int bursts_min, int bursts_max, int db_min, int db_max,
                          int cover_permille);
int    fw_rim_scene_pair(int length, int first_length, int second_length, int spacing, int db);
int    fw_rim_scene_sample(int id, int n, int c);
void   fw_rim_scene_output(int id, int n, int mask, int y0, int y1, int y2, int y3);
int    fw_rim_scene_score(int id, int flags);
double fw_rim_scene_figure(int what);

#ifdef __cplusplus
}
#endif

#endif
