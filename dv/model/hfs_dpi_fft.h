// Bit-true FFT over DPI
#ifndef HFS_DPI_FFT_H
#define HFS_DPI_FFT_H

#include "svdpi.h"

int hfs_dpi_fft_job(int headroom, const svOpenArrayHandle in_word,
                    const svOpenArrayHandle out_re, const svOpenArrayHandle out_im,
                    int *exponent);

#endif
