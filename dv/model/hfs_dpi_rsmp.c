// Bit-true resampler over DPI
#include <stdint.h>
#include <stdio.h>

#include "hfs_bittrue.h"
#include "hfs_dpi_rsmp.h"

static hfs_bt_rsmp_t resampler;
static int started;

// A core reset starts the model again with the configuration in force
int hfs_dpi_rsmp_start(int antennas, int nominal, int fir_taps, const svOpenArrayHandle coef) {
  if (antennas < 1 || antennas > 2 || svSize(coef, 1) != 65) {
    printf("hfs_dpi_rsmp_start: %d antennas and %d coefficients, the model takes 1 or 2 and 65\n",
           antennas, svSize(coef, 1));
    return -1;
  }
  int32_t value[65];
  for (int d = 0; d < 65; d++) value[d] = *(int *)svGetArrElemPtr1(coef, svLow(coef, 1) + d);
  hfs_bt_rsmp_reset(&resampler, antennas, (uint32_t)nominal, fir_taps, value);
  started = 1;
  return 0;
}

// Pop i of every antenna, in pop order from the reset
int hfs_dpi_rsmp_pop(int i, int re0, int im0, int re1, int im1, int brk) {
  if (!started || i != resampler.samples) {
    printf("hfs_dpi_rsmp_pop: pop %d, the model expects %ld\n", i, started ? resampler.samples : -1);
    return -1;
  }
  const int32_t re[2] = {re0, re1}, im[2] = {im0, im1};
  hfs_bt_rsmp_push(&resampler, re, im, brk != 0);
  return 0;
}

// An update the unit must take. The model reports one that comes after it has computed the
// half sample the update applies to, or that replaces a pending one.
int hfs_dpi_rsmp_update(int kind, int apply_at, long long value, long long step) {
  int status = hfs_bt_rsmp_update(&resampler, kind, (uint32_t)apply_at, value, step);
  if (status == HFS_BT_RSMP_OK) return 0;
  printf("hfs_dpi_rsmp_update: %s update for symbol %u %s half sample %ld\n",
         kind == 0 ? "timing" : "carrier", (uint32_t)apply_at,
         status == HFS_BT_RSMP_BEHIND ? "arrives behind" : "replaces a pending one at",
         resampler.h);
  return -1;
}

// Expected half sample h and, for even h, the break mark of its symbol
int hfs_dpi_rsmp_half(int h, int *re0, int *im0, int *re1, int *im1, int *sym_brk) {
  if (!started || h != resampler.h) {
    printf("hfs_dpi_rsmp_half: half sample %d, the model expects %ld\n", h,
           started ? resampler.h : -1);
    return -1;
  }
  hfs_bt_rsmp_out_t out;
  int status = hfs_bt_rsmp_half(&resampler, &out);
  if (status != HFS_BT_RSMP_OK) {
    static const char *reason[] = {"", "needs a sample not yet popped", "", "",
                                   "has lost a tap from its ring", "has no CORDIC"};
    printf("hfs_dpi_rsmp_half: half sample %d after %ld pops: the model %s\n", h,
           resampler.samples, reason[status]);
    return -1;
  }
  *re0 = out.re[0];
  *im0 = out.im[0];
  *re1 = resampler.antennas > 1 ? out.re[1] : 0;
  *im1 = resampler.antennas > 1 ? out.im[1] : 0;
  *sym_brk = out.sym_brk;
  return 0;
}
