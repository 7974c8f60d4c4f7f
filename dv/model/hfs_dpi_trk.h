// Bit-true tracking loops over DPI
#ifndef HFS_DPI_TRK_H
#define HFS_DPI_TRK_H

int hfs_dpi_trk_start(int fine_enable, int timing_enable, int dpll_shift, int kp_shift,
                      int ki_shift, int nco_hold, long long nco_hold_freq, int apply_offset,
                      int nominal, int narrow_shift, int narrow_after, int drift_enable,
                      int first_symbol);
int hfs_dpi_trk_offer(const char *record);
int hfs_dpi_trk_lost(void);
int hfs_dpi_trk_update(int kind, int apply_at, long long value, long long step, int n,
                       int *want_kind, int *want_apply_at, long long *want_value,
                       long long *want_step);
int hfs_dpi_trk_miss(int n, int *want_kind, int *want_apply_at);
int hfs_dpi_trk_finish(void);

#endif
