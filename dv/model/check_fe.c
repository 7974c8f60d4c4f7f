// Front-end checker
#include "hfs_bittrue.h"
#include "hfs_check.h"

#define FIELDS 17

enum {
  F_N,
  F_ADC_RE,
  F_ADC_IM,
  F_DC_SHIFT,
  F_AGC_ENABLE,
  F_AGC_TARGET,
  F_AGC_ATTACK,
  F_AGC_SETTLE,
  F_AGC_INIT,
  F_IQ_ENABLE,
  F_IQ_STEP,
  F_IQ_HOLD,
  F_GAIN,
  F_OUT_RE,
  F_OUT_IM,
  F_WRITTEN
};

int hfs_check_fe(const char *dir) {
  hfs_report_t report;
  hfs_report_init(&report, "fe");
  hfs_vec_t vec;
  int f[FIELDS];
  if (hfs_load(&report, &vec, dir, "fe_vectors.txt",
               "n adc_re adc_im dc_shift agc_enable agc_target agc_attack agc_settle agc_init "
               "iq_enable iq_step iq_hold gain out_re out_im written",
               f))
    return hfs_report_finish(&report);
  if (vec.records == 0) hfs_error(&report, "fe_vectors.txt holds no cycle");

  // New segment after an ADC reset
  hfs_bt_fe_t fe;
  long segments = 0, tracking_steps = 0;
  for (long r = 0; r < vec.records; r++) {
    int64_t n = hfs_vec_at(&vec, r, f[F_N]);
    if (n == 0) {
      if (segments > 0) tracking_steps += fe.tracking_steps;
      hfs_bt_fe_reset(&fe);
      segments++;
    } else if (r == 0 || n != hfs_vec_at(&vec, r - 1, f[F_N]) + 1) {
      hfs_error(&report, "fe_vectors.txt record %ld: cycle %lld out of sequence", r, (long long)n);
      break;
    }

    hfs_bt_fe_cfg_t cfg = {
        .dc_shift = (int)hfs_vec_at(&vec, r, f[F_DC_SHIFT]),
        .agc_enable = (int)hfs_vec_at(&vec, r, f[F_AGC_ENABLE]),
        .agc_target = (int)hfs_vec_at(&vec, r, f[F_AGC_TARGET]),
        .agc_attack = (int)hfs_vec_at(&vec, r, f[F_AGC_ATTACK]),
        .agc_settle = (int)hfs_vec_at(&vec, r, f[F_AGC_SETTLE]),
        .agc_init = (int)hfs_vec_at(&vec, r, f[F_AGC_INIT]),
        .iq_enable = (int)hfs_vec_at(&vec, r, f[F_IQ_ENABLE]),
        .iq_step = (int)hfs_vec_at(&vec, r, f[F_IQ_STEP]),
        .iq_hold = (int)hfs_vec_at(&vec, r, f[F_IQ_HOLD]),
    };
    hfs_bt_fe_out_t want;
    hfs_bt_fe_step(&fe, &cfg, (int32_t)hfs_vec_at(&vec, r, f[F_ADC_RE]),
                   (int32_t)hfs_vec_at(&vec, r, f[F_ADC_IM]), &want);

    report.compared++;
    if (hfs_vec_at(&vec, r, f[F_GAIN]) != want.gain)
      hfs_mismatch(&report, r, "gain", want.gain, hfs_vec_at(&vec, r, f[F_GAIN]));
    if (want.fill) {
      report.compared++;
      if (hfs_vec_at(&vec, r, f[F_WRITTEN]) != 0)
        hfs_mismatch(&report, r, "written before the pipeline fills", 0,
                     hfs_vec_at(&vec, r, f[F_WRITTEN]));
    } else {
      report.compared += 2;
      if (hfs_vec_at(&vec, r, f[F_OUT_RE]) != want.out_re)
        hfs_mismatch(&report, r, "out_re", want.out_re, hfs_vec_at(&vec, r, f[F_OUT_RE]));
      if (hfs_vec_at(&vec, r, f[F_OUT_IM]) != want.out_im)
        hfs_mismatch(&report, r, "out_im", want.out_im, hfs_vec_at(&vec, r, f[F_OUT_IM]));
    }
  }
  if (segments > 0) tracking_steps += fe.tracking_steps;
  printf("fe: %ld cycles in %ld segments, %ld tracking steps\n", vec.records, segments,
         tracking_steps);
  hfs_vec_free(&vec);
  return hfs_report_finish(&report);
}
