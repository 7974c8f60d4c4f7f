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

void hfs_bittrue_selftest(hfs_expect_fn expect);

#endif
