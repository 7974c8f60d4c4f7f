// Bit-true equalizer over DPI
#include <stdint.h>
#include <stdio.h>

#include "hfs_bittrue.h"
#include "hfs_dpi_eq.h"
#include "hfs_model.h"

static int size_is(const svOpenArrayHandle array, int dimension, int want, const char *name) {
  if (svSize(array, dimension) == want) return 1;
  printf("hfs_dpi_eq_job: %s has %d elements in dimension %d, the job needs %d\n", name,
         svSize(array, dimension), dimension, want);
  return 0;
}

static int *element1(const svOpenArrayHandle array, int index) {
  return (int *)svGetArrElemPtr1(array, svLow(array, 1) + index);
}

static int *element2(const svOpenArrayHandle array, int antenna, int k) {
  return (int *)svGetArrElemPtr2(array, svLow(array, 1) + antenna, svLow(array, 2) + k);
}

// One whole job: the expected word and CSI of every carrier, and the response MER as the
// return value. A transform word holds {im[31:16], re[15:0]}. Returns -1 when the arrays do
// not fit the job.
int hfs_dpi_eq_job(int constellation, int grid_step, int csi_scale,
                   const svOpenArrayHandle exponent_y, const svOpenArrayHandle exponent_h,
                   const svOpenArrayHandle noise_var, const svOpenArrayHandle y_word,
                   const svOpenArrayHandle h_word, const svOpenArrayHandle out_i,
                   const svOpenArrayHandle out_q, const svOpenArrayHandle out_csi) {
  int antennas = svSize(y_word, 1);
  if (antennas < 1 || antennas > 2) {
    printf("hfs_dpi_eq_job: %d antennas, the model takes 1 or 2\n", antennas);
    return -1;
  }
  if (!size_is(exponent_y, 1, antennas, "exponent_y") ||
      !size_is(exponent_h, 1, antennas, "exponent_h") ||
      !size_is(noise_var, 1, antennas, "noise_var") || !size_is(h_word, 1, antennas, "h_word") ||
      !size_is(y_word, 2, HFS_BODY_LEN, "y_word") || !size_is(h_word, 2, HFS_BODY_LEN, "h_word") ||
      !size_is(out_i, 1, HFS_BODY_LEN, "out_i") || !size_is(out_q, 1, HFS_BODY_LEN, "out_q") ||
      !size_is(out_csi, 1, HFS_BODY_LEN, "out_csi"))
    return -1;

  hfs_bt_eq_t eq = {.antennas = antennas, .csi_scale = csi_scale};
  for (int a = 0; a < antennas; a++) {
    eq.ey[a] = *element1(exponent_y, a);
    eq.eh[a] = *element1(exponent_h, a);
    eq.noise_var[a] = *element1(noise_var, a);
  }
  hfs_bt_eq_setup(&eq);
  hfs_bt_mer_t mer = {.constellation = constellation, .grid_step = grid_step};

  for (int k = 0; k < HFS_BODY_LEN; k++) {
    int32_t yr[2], yi[2], hr[2], hi[2], i, q;
    int csi;
    for (int a = 0; a < antennas; a++) {
      uint32_t y = (uint32_t)*element2(y_word, a, k);
      uint32_t h = (uint32_t)*element2(h_word, a, k);
      yr[a] = (int16_t)(y & 0xffff);
      yi[a] = (int16_t)(y >> 16);
      hr[a] = (int16_t)(h & 0xffff);
      hi[a] = (int16_t)(h >> 16);
    }
    hfs_bt_eq_carrier(&eq, yr, yi, hr, hi, &i, &q, &csi);
    hfs_bt_mer_add(&mer, i, q);
    *element1(out_i, k) = i;
    *element1(out_q, k) = q;
    *element1(out_csi, k) = csi;
  }
  return hfs_bt_mer_value(&mer);
}
