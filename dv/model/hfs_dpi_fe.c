// Bit-true front end over DPI
#include <stdio.h>

#include "hfs_bittrue.h"
#include "hfs_dpi_fe.h"

static hfs_bt_fe_t front_end;
static long next_cycle = -1;

// One ADC cycle, numbered from the release of the ADC reset, so n = 0 starts the model again.
// Returns the expected gain word and FIFO word, and -1 when n is out of sequence.
int hfs_dpi_fe_cycle(int n, int adc_re, int adc_im, int dc_shift, int agc_enable, int agc_target,
                     int agc_attack, int agc_settle, int agc_init, int iq_enable, int iq_step,
                     int iq_hold, int *gain, int *fill, int *out_re, int *out_im) {
  if (n == 0) {
    hfs_bt_fe_reset(&front_end);
  } else if (n != next_cycle) {
    printf("hfs_dpi_fe_cycle: cycle %d, the model expects %ld\n", n, next_cycle);
    return -1;
  }
  next_cycle = n + 1;

  hfs_bt_fe_cfg_t cfg = {dc_shift,   agc_enable, agc_target, agc_attack, agc_settle,
                         agc_init,   iq_enable,  iq_step,    iq_hold};
  hfs_bt_fe_out_t want;
  hfs_bt_fe_step(&front_end, &cfg, adc_re, adc_im, &want);
  *gain = want.gain;
  *fill = want.fill;
  *out_re = want.out_re;
  *out_im = want.out_im;
  return 0;
}
