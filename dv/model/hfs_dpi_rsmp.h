// Bit-true resampler over DPI
#ifndef HFS_DPI_RSMP_H
#define HFS_DPI_RSMP_H

#include "svdpi.h"

int hfs_dpi_rsmp_start(int antennas, int nominal, int fir_taps, const svOpenArrayHandle coef);
int hfs_dpi_rsmp_pop(int i, int re0, int im0, int re1, int im1, int brk);
int hfs_dpi_rsmp_update(int kind, int apply_at, long long value, long long step);
int hfs_dpi_rsmp_half(int h, int *re0, int *im0, int *re1, int *im1, int *sym_brk);

#endif
