// Bit-true equalizer over DPI
#ifndef HFS_DPI_EQ_H
#define HFS_DPI_EQ_H

#include "svdpi.h"

int hfs_dpi_eq_job(int constellation, int grid_step, int csi_scale,
                   const svOpenArrayHandle exponent_y, const svOpenArrayHandle exponent_h,
                   const svOpenArrayHandle noise_var, const svOpenArrayHandle y_word,
                   const svOpenArrayHandle h_word, const svOpenArrayHandle out_i,
                   const svOpenArrayHandle out_q, const svOpenArrayHandle out_csi);

#endif
