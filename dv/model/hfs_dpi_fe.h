// Bit-true front end over DPI
#ifndef HFS_DPI_FE_H
#define HFS_DPI_FE_H

int hfs_dpi_fe_cycle(int n, int adc_re, int adc_im, int dc_shift, int agc_enable, int agc_target,
                     int agc_attack, int agc_settle, int agc_init, int iq_enable, int iq_step,
                     int iq_hold, int *gain, int *fill, int *out_re, int *out_im);

#endif
