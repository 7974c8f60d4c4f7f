// Equalizer checker
#include "hfs_bittrue.h"
#include "hfs_check.h"

#define EQ_OUT_EXP (-7)

int hfs_check_eq(const char *dir) {
  hfs_report_t report;
  hfs_report_init(&report, "eq");
  hfs_vec_t jobs, in, out, rsp;
  int jf[12], inf[10], of[5], rf[4];
  if (hfs_load(&report, &jobs, dir, "eq_job.txt",
               "seq frame antennas constellation grid_step csi_scale ey0 eh0 nv0", jf))
    return hfs_report_finish(&report);
  int antennas = hfs_vec_find(&jobs, "ey1") >= 0 ? 2 : 1;
  if (antennas == 2) {
    jf[9] = hfs_vec_field(&jobs, "ey1");
    jf[10] = hfs_vec_field(&jobs, "eh1");
    jf[11] = hfs_vec_field(&jobs, "nv1");
    if (jf[10] < 0 || jf[11] < 0) {
      hfs_error(&report, "eq_job.txt lacks eh1 or nv1");
      return hfs_report_finish(&report);
    }
  }
  if (hfs_load(&report, &in, dir, "eq_in.txt",
               antennas == 2 ? "seq k yr0 yi0 hr0 hi0 yr1 yi1 hr1 hi1" : "seq k yr0 yi0 hr0 hi0",
               inf) ||
      hfs_load(&report, &out, dir, "eq_out.txt", "seq k i q csi", of) ||
      hfs_load(&report, &rsp, dir, "eq_rsp.txt", "seq frame exponent mer", rf))
    return hfs_report_finish(&report);

  if (jobs.records == 0) hfs_error(&report, "eq_job.txt holds no job");
  if (in.records != jobs.records * HFS_BODY_LEN || out.records != jobs.records * HFS_BODY_LEN ||
      rsp.records != jobs.records) {
    hfs_error(&report,
              "%ld jobs need %ld input and output records and %ld responses, found %ld, %ld, %ld",
              jobs.records, jobs.records * HFS_BODY_LEN, jobs.records, in.records, out.records,
              rsp.records);
    return hfs_report_finish(&report);
  }

  for (long j = 0; j < jobs.records; j++) {
    hfs_bt_eq_t eq = {0};
    int64_t seq = hfs_vec_at(&jobs, j, jf[0]);
    eq.antennas = (int)hfs_vec_at(&jobs, j, jf[2]);
    if (eq.antennas != antennas) {
      hfs_error(&report, "job %ld: %d antennas, the files hold %d", j, eq.antennas, antennas);
      continue;
    }
    eq.csi_scale = (int)hfs_vec_at(&jobs, j, jf[5]);
    for (int a = 0; a < antennas; a++) {
      eq.ey[a] = (int)hfs_vec_at(&jobs, j, jf[6 + 3 * a]);
      eq.eh[a] = (int)hfs_vec_at(&jobs, j, jf[7 + 3 * a]);
      eq.noise_var[a] = hfs_vec_at(&jobs, j, jf[8 + 3 * a]);
    }
    hfs_bt_eq_setup(&eq);
    hfs_bt_mer_t mer = {(int)hfs_vec_at(&jobs, j, jf[3]), hfs_vec_at(&jobs, j, jf[4]), 0, 0};

    for (int k = 0; k < HFS_BODY_LEN; k++) {
      long r = j * HFS_BODY_LEN + k;
      if (hfs_vec_at(&in, r, inf[0]) != seq || hfs_vec_at(&in, r, inf[1]) != k ||
          hfs_vec_at(&out, r, of[0]) != seq || hfs_vec_at(&out, r, of[1]) != k) {
        hfs_error(&report, "job %ld carrier %d: records out of order", j, k);
        break;
      }
      int32_t yr[2], yi[2], hr[2], hi[2], oi, oq;
      int csi;
      for (int a = 0; a < antennas; a++) {
        yr[a] = (int32_t)hfs_vec_at(&in, r, inf[2 + 4 * a]);
        yi[a] = (int32_t)hfs_vec_at(&in, r, inf[3 + 4 * a]);
        hr[a] = (int32_t)hfs_vec_at(&in, r, inf[4 + 4 * a]);
        hi[a] = (int32_t)hfs_vec_at(&in, r, inf[5 + 4 * a]);
      }
      hfs_bt_eq_carrier(&eq, yr, yi, hr, hi, &oi, &oq, &csi);
      hfs_bt_mer_add(&mer, oi, oq);
      int64_t want[3] = {oi, oq, csi};
      static const char *name[3] = {"i", "q", "csi"};
      for (int f = 0; f < 3; f++) {
        report.compared++;
        if (hfs_vec_at(&out, r, of[2 + f]) != want[f])
          hfs_mismatch(&report, r, name[f], want[f], hfs_vec_at(&out, r, of[2 + f]));
      }
    }

    int value = hfs_bt_mer_value(&mer);
    int64_t want[4] = {seq, hfs_vec_at(&jobs, j, jf[1]), EQ_OUT_EXP, value};
    static const char *name[4] = {"rsp seq", "rsp frame", "rsp exponent", "rsp mer"};
    for (int f = 0; f < 4; f++) {
      report.compared++;
      if (hfs_vec_at(&rsp, j, rf[f]) != want[f])
        hfs_mismatch(&report, j, name[f], want[f], hfs_vec_at(&rsp, j, rf[f]));
    }
    printf("  job %lld: En %d Ed %d, MER %d (%.2f dB)\n", (long long)seq, eq.en, eq.ed, value,
           value * 0.011759);
  }
  hfs_vec_free(&jobs);
  hfs_vec_free(&in);
  hfs_vec_free(&out);
  hfs_vec_free(&rsp);
  return hfs_report_finish(&report);
}
