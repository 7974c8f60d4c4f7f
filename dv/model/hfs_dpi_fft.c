// Bit-true FFT over DPI
#include <stdint.h>
#include <stdio.h>

#include "hfs_bittrue.h"
#include "hfs_dpi_fft.h"
#include "hfs_model.h"

// One transform of the operand buffer into the expected points and block exponent. An input
// word holds {im[31:16], re[15:0]}. Returns -1 when the arrays or the headroom do not fit.
int hfs_dpi_fft_job(int headroom, const svOpenArrayHandle in_word,
                    const svOpenArrayHandle out_re, const svOpenArrayHandle out_im,
                    int *exponent) {
  static int32_t re[HFS_BODY_LEN], im[HFS_BODY_LEN];
  if (svSize(in_word, 1) != HFS_BODY_LEN || svSize(out_re, 1) != HFS_BODY_LEN ||
      svSize(out_im, 1) != HFS_BODY_LEN) {
    printf("hfs_dpi_fft_job: %d input words and %d and %d outputs, the job needs %d\n",
           svSize(in_word, 1), svSize(out_re, 1), svSize(out_im, 1), HFS_BODY_LEN);
    return -1;
  }

  for (int n = 0; n < HFS_BODY_LEN; n++) {
    uint32_t word = (uint32_t)*(int *)svGetArrElemPtr1(in_word, svLow(in_word, 1) + n);
    re[n] = (int16_t)(word & 0xffff);
    im[n] = (int16_t)(word >> 16);
  }
  if (hfs_bt_fft(re, im, headroom, exponent, NULL) != 0) {
    printf("hfs_dpi_fft_job: headroom %d out of range\n", headroom);
    return -1;
  }
  if (hfs_bt_fft_overflows)
    printf("hfs_dpi_fft_job: the model overflows 16 bits %d times (input breaks its headroom "
           "claim?)\n",
           hfs_bt_fft_overflows);

  for (int k = 0; k < HFS_BODY_LEN; k++) {
    *(int *)svGetArrElemPtr1(out_re, svLow(out_re, 1) + k) = re[k];
    *(int *)svGetArrElemPtr1(out_im, svLow(out_im, 1) + k) = im[k];
  }
  return 0;
}
