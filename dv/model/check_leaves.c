// Leaf checkers
#include <string.h>

#include "hfs_bittrue.h"
#include "hfs_check.h"

static int lfsr_degree(int64_t degree) { return degree == 8 ? 8 : 9; }

static void check_lfsr_file(hfs_report_t *report, const char *dir) {
  hfs_vec_t vec;
  int f[7];
  if (hfs_load(report, &vec, dir, "lfsr_vectors.txt", "case degree taps init t chip state", f))
    return;

  long cases = 0;
  long r = 0;
  while (r < vec.records) {
    int64_t id = hfs_vec_at(&vec, r, f[0]);
    int n = lfsr_degree(hfs_vec_at(&vec, r, f[1]));
    uint32_t taps = (uint32_t)hfs_vec_at(&vec, r, f[2]) & ((1u << n) - 1);
    uint32_t state = (uint32_t)hfs_vec_at(&vec, r, f[3]) & ((1u << n) - 1);
    long want_records = 2L * ((1L << n) - 1) + 3;
    long t = 0;
    cases++;
    for (; r < vec.records && hfs_vec_at(&vec, r, f[0]) == id; r++, t++) {
      report->compared += 3;
      if (hfs_vec_at(&vec, r, f[4]) != t)
        hfs_mismatch(report, r, "t", t, hfs_vec_at(&vec, r, f[4]));
      if (hfs_vec_at(&vec, r, f[5]) != (state & 1u))
        hfs_mismatch(report, r, "chip", state & 1u, hfs_vec_at(&vec, r, f[5]));
      if (hfs_vec_at(&vec, r, f[6]) != state)
        hfs_mismatch(report, r, "state", state, hfs_vec_at(&vec, r, f[6]));
      state = hfs_lfsr_step(n, taps, state, NULL);
    }
    if (t != want_records)
      hfs_error(report, "lfsr case %lld has %ld records, expected %ld", (long long)id, t,
                want_records);
  }
  printf("lfsr: %ld cases, %ld records\n", cases, vec.records);
  if (cases == 0) hfs_error(report, "lfsr_vectors.txt holds no case");
  hfs_vec_free(&vec);
}

static void check_chipgen_file(hfs_report_t *report, const char *dir) {
  hfs_vec_t vec;
  int f[8];
  if (hfs_load(report, &vec, dir, "chipgen_vectors.txt",
               "case degree taps init head_len i chip last",
               f))
    return;

  long cases = 0;
  long r = 0;
  while (r < vec.records) {
    int64_t id = hfs_vec_at(&vec, r, f[0]);
    int n = lfsr_degree(hfs_vec_at(&vec, r, f[1]));
    uint32_t taps = (uint32_t)hfs_vec_at(&vec, r, f[2]) & ((1u << n) - 1);
    uint32_t state = (uint32_t)hfs_vec_at(&vec, r, f[3]) & ((1u << n) - 1);
    long head_len = (long)hfs_vec_at(&vec, r, f[4]);
    long i = 0;
    cases++;
    for (; r < vec.records && hfs_vec_at(&vec, r, f[0]) == id; r++, i++) {
      int bit;
      state = hfs_lfsr_step(n, taps, state, &bit);
      report->compared += 3;
      if (hfs_vec_at(&vec, r, f[5]) != i)
        hfs_mismatch(report, r, "i", i, hfs_vec_at(&vec, r, f[5]));
      if (hfs_vec_at(&vec, r, f[6]) != bit)
        hfs_mismatch(report, r, "chip", bit, hfs_vec_at(&vec, r, f[6]));
      if (hfs_vec_at(&vec, r, f[7]) != (i == head_len - 1))
        hfs_mismatch(report, r, "last", i == head_len - 1, hfs_vec_at(&vec, r, f[7]));
    }
    if (i != head_len)
      hfs_error(report, "chipgen case %lld has %ld chips, head_len is %ld", (long long)id, i,
                head_len);
  }
  printf("chipgen: %ld cases, %ld records\n", cases, vec.records);
  if (cases == 0) hfs_error(report, "chipgen_vectors.txt holds no case");
  hfs_vec_free(&vec);
}

int hfs_check_lfsr(const char *dir) {
  hfs_report_t report;
  hfs_report_init(&report, "lfsr");
  check_lfsr_file(&report, dir);
  check_chipgen_file(&report, dir);
  return hfs_report_finish(&report);
}

// The leaf test runs the CORDIC at WIDTH = ANGLE_W = 16 unless the file names its sizes
int hfs_check_cordic(const char *dir) {
  hfs_report_t report;
  hfs_report_init(&report, "cordic");
  hfs_vec_t vec;
  int f[7];
  if (hfs_load(&report, &vec, dir, "cordic_vectors.txt", "vector x y angle out_x out_y out_angle",
               f))
    return hfs_report_finish(&report);
  int width_field = hfs_vec_find(&vec, "width");
  int angle_field = hfs_vec_find(&vec, "angle_w");

  for (long r = 0; r < vec.records; r++) {
    hfs_cordic_t cfg = {16, 16};
    if (width_field >= 0) cfg.width = (int)hfs_vec_at(&vec, r, width_field);
    if (angle_field >= 0) cfg.angle_w = (int)hfs_vec_at(&vec, r, angle_field);
    int32_t ox, oy, oa;
    if (hfs_bt_cordic(&cfg, (int)hfs_vec_at(&vec, r, f[0]), (int32_t)hfs_vec_at(&vec, r, f[1]),
                      (int32_t)hfs_vec_at(&vec, r, f[2]), (int32_t)hfs_vec_at(&vec, r, f[3]), &ox,
                      &oy, &oa) != 0) {
      hfs_error(&report, "record %ld: CORDIC sizes %d/%d not supported", r, cfg.width, cfg.angle_w);
      continue;
    }
    int64_t want[3] = {ox, oy, oa};
    static const char *name[3] = {"out_x", "out_y", "out_angle"};
    for (int k = 0; k < 3; k++) {
      report.compared++;
      if (hfs_vec_at(&vec, r, f[4 + k]) != want[k])
        hfs_mismatch(&report, r, name[k], want[k], hfs_vec_at(&vec, r, f[4 + k]));
    }
  }
  printf("cordic: %ld results\n", vec.records);
  hfs_vec_free(&vec);
  return hfs_report_finish(&report);
}
