// Checker helpers shared by the unit checkers
#ifndef HFS_CHECK_H
#define HFS_CHECK_H

#include "hfs_model.h"

#define HFS_SHOW_MISMATCHES 10

typedef struct {
  const char *unit;
  long compared;
  long mismatches;
  long errors;
} hfs_report_t;

void hfs_report_init(hfs_report_t *report, const char *unit);
void hfs_mismatch(hfs_report_t *report, long index, const char *what, int64_t expected,
                  int64_t seen);
void hfs_error(hfs_report_t *report, const char *format, ...);
int hfs_report_finish(hfs_report_t *report);

// File load with named fields
int hfs_load(hfs_report_t *report, hfs_vec_t *vec, const char *dir, const char *name,
             const char *fields, int *index);

int hfs_check_lfsr(const char *dir);
int hfs_check_cordic(const char *dir);
int hfs_check_corr(const char *dir);
int hfs_check_echo(const char *dir);
int hfs_check_rsmp(const char *dir);
int hfs_check_fft(const char *dir);
int hfs_check_chest(const char *dir);
int hfs_check_drift(const char *dir);
int hfs_check_eq(const char *dir);
int hfs_check_pnr(const char *dir);
int hfs_check_trk(const char *dir);
int hfs_check_ted(const char *dir);
int hfs_ted_vectors(const char *dir);
int hfs_check_fe(const char *dir);
int hfs_check_sched(const char *dir);
int hfs_check_regs(const char *dir);
int hfs_check_acq(const char *dir);

// Recorded traffic of the running chain
int hfs_check_top_fe(const char *dir);
int hfs_check_stream(const char *dir);
int hfs_check_links(const char *dir);

#endif
