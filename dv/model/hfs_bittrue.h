// Bit-true unit functions
#ifndef HFS_BITTRUE_H
#define HFS_BITTRUE_H

#include <stdint.h>

typedef void (*hfs_expect_fn)(int ok, const char *what);

typedef struct {
  int width;
  int angle_w;
} hfs_cordic_t;

int hfs_bt_cordic_kinv(int width);
int hfs_bt_cordic(const hfs_cordic_t *cfg, int vector, int32_t in_x, int32_t in_y, int32_t in_angle,
                  int32_t *out_x, int32_t *out_y, int32_t *out_angle);
int hfs_bt_cordic_rotate(int32_t x, int32_t y, int angle, int32_t *out_x, int32_t *out_y);
extern int hfs_bt_fft_overflows;
int hfs_bt_fft(int32_t *re, int32_t *im, int headroom, int *exponent, int *pass_shift);
typedef struct {
  int antennas;
  int ey[2], eh[2];
  int64_t noise_var[2];
  int csi_scale;
  int r[2], sn[2], sd[2];
  int en, ed;
  int64_t one;
} hfs_bt_eq_t;

typedef struct {
  int constellation;
  int64_t grid_step;
  int64_t err, lev;
} hfs_bt_mer_t;

int hfs_bt_recip_seed(int index);
int hfs_bt_recip(int qv);
void hfs_bt_eq_setup(hfs_bt_eq_t *eq);
void hfs_bt_eq_carrier(const hfs_bt_eq_t *eq, const int32_t *yr, const int32_t *yi,
                       const int32_t *hr, const int32_t *hi, int32_t *out_i, int32_t *out_q,
                       int *csi);
void hfs_bt_mer_add(hfs_bt_mer_t *mer, int32_t i, int32_t q);
int hfs_bt_mer_value(const hfs_bt_mer_t *mer);

// Front end, one ADC cycle at a time from the release of its reset
#define HFS_BT_FE_HISTORY 8

typedef struct {
  int dc_shift, agc_enable, agc_target, agc_attack, agc_settle, agc_init, iq_enable, iq_step;
} hfs_bt_fe_cfg_t;

typedef struct {
  long n;
  int64_t acc[2], e_prev[2];
  int64_t block_sum, block_power;
  int64_t gain;
  int64_t wr, wi;
  int64_t y[HFS_BT_FE_HISTORY][2], w[HFS_BT_FE_HISTORY][2], z[HFS_BT_FE_HISTORY][2];
  int64_t target[HFS_BT_FE_HISTORY];
  int64_t step_pending;
  int mode, blocks;
  int64_t error_sum;
  long tracking_steps;
} hfs_bt_fe_t;

// Expected values of one cycle: the gain word in force during it and, from cycle 4 on, the
// FIFO word. Before cycle 4 fill is set and nothing may be written.
typedef struct {
  int gain;
  int fill;
  int32_t out_re, out_im;
} hfs_bt_fe_out_t;

void hfs_bt_fe_reset(hfs_bt_fe_t *fe);
void hfs_bt_fe_step(hfs_bt_fe_t *fe, const hfs_bt_fe_cfg_t *cfg, int32_t adc_re, int32_t adc_im,
                    hfs_bt_fe_out_t *out);

void hfs_bittrue_selftest(hfs_expect_fn expect);

#endif
