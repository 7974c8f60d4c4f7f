// Tracking-loop checker
#include <stdlib.h>

#include "hfs_bittrue.h"
#include "hfs_check.h"
#include "hfs_fixed.h"

#define LEAD_SYMS HFS_BT_TRK_LEAD_SYMS

typedef struct {
  hfs_report_t *report;
  const hfs_vec_t *cnco, *tnco, *miss;
  const int *cf, *tf, *mf;
  long cnco_row, tnco_row, miss_row;
} streams_t;

// A skip must be recorded and late
static int take_update(streams_t *s, int64_t seq, int kind, uint32_t apply_at, int64_t value,
                       int64_t step) {
  const hfs_vec_t *vec = kind == 0 ? s->cnco : s->tnco;
  long *row = kind == 0 ? &s->cnco_row : &s->tnco_row;
  const int *f = kind == 0 ? s->cf : s->tf;
  s->report->compared++;

  long m = s->miss_row;
  if (m < s->miss->records && hfs_vec_at(s->miss, m, s->mf[0]) == seq &&
      hfs_vec_at(s->miss, m, s->mf[1]) == kind) {
    uint32_t n = (uint32_t)hfs_vec_at(s->miss, m, s->mf[2]);
    s->miss_row = m + 1;
    if ((int32_t)(apply_at - n - 1) >= LEAD_SYMS)
      hfs_error(s->report, "measurement %lld: skipped at n = %u although apply_at %u is in time",
                (long long)seq, n, apply_at);
    return 0;
  }

  const char *name = kind == 0 ? "cnco.txt" : "tnco.txt";
  if (*row < vec->records && (uint32_t)hfs_vec_at(vec, *row, f[0]) == apply_at &&
      hfs_vec_at(vec, *row, f[1]) == value && (kind == 0 || hfs_vec_at(vec, *row, f[2]) == step)) {
    (*row)++;
    return 1;
  }
  if (*row >= vec->records) {
    hfs_error(s->report, "%s ends, expected an update at %u with value %lld", name, apply_at,
              (long long)value);
    return -1;
  }
  char what[64];
  snprintf(what, sizeof what, "%s apply_at", name);
  if ((uint32_t)hfs_vec_at(vec, *row, f[0]) != apply_at)
    hfs_mismatch(s->report, *row, what, apply_at, (uint32_t)hfs_vec_at(vec, *row, f[0]));
  snprintf(what, sizeof what, "%s %s", name, kind == 0 ? "freq" : "rate");
  if (hfs_vec_at(vec, *row, f[1]) != value)
    hfs_mismatch(s->report, *row, what, value, hfs_vec_at(vec, *row, f[1]));
  if (kind == 1 && hfs_vec_at(vec, *row, f[2]) != step)
    hfs_mismatch(s->report, *row, "tnco.txt phase_step", step, hfs_vec_at(vec, *row, f[2]));
  (*row)++;
  return 1;
}

// An alias move is never skipped. One that would miss its deadline applies at the soonest index
// the deadline test allows, which depends on when the engine finished, so the files cannot give
// it. Any apply_at from the reported one on is taken, but never one that the previous carrier
// update (at previous) would still be waiting for.
static int take_alias(streams_t *s, int64_t seq, uint32_t apply_at, int64_t previous,
                      int64_t value, uint32_t *applied) {
  s->report->compared++;
  long m = s->miss_row;
  if (m < s->miss->records && hfs_vec_at(s->miss, m, s->mf[0]) == seq &&
      hfs_vec_at(s->miss, m, s->mf[1]) == 0) {
    s->miss_row = m + 1;
    hfs_error(s->report, "measurement %lld: alias move skipped", (long long)seq);
    return 0;
  }
  if (s->cnco_row >= s->cnco->records) {
    hfs_error(s->report, "cnco.txt ends, expected an alias move from %u on with value %lld",
              apply_at, (long long)value);
    return -1;
  }

  long row = s->cnco_row++;
  uint32_t at = (uint32_t)hfs_vec_at(s->cnco, row, s->cf[0]);
  if ((int32_t)(at - apply_at) < 0)
    hfs_mismatch(s->report, row, "cnco.txt apply_at of an alias move (at least)", apply_at, at);
  uint32_t after = (uint32_t)previous + 1 + LEAD_SYMS;
  if (previous >= 0 && (int32_t)(at - after) < 0)
    hfs_mismatch(s->report, row, "cnco.txt apply_at of an alias move behind an update (at least)",
                 after, at);
  if (hfs_vec_at(s->cnco, row, s->cf[1]) != value)
    hfs_mismatch(s->report, row, "cnco.txt freq", value, hfs_vec_at(s->cnco, row, s->cf[1]));
  *applied = at;
  return 1;
}

int hfs_check_trk(const char *dir) {
  hfs_report_t report;
  hfs_report_init(&report, "trk");
  hfs_vec_t cfgv, in, cnco, tnco, miss, sym;
  int gf[9], inf[27], cf[2], tf[3], mf[3], sf[1];
  if (hfs_load(&report, &cfgv, dir, "trk_cfg.txt",
               "fine_enable timing_enable dpll_shift kp_shift ki_shift nco_hold nco_hold_freq "
               "apply_offset tnco_nominal",
               gf) ||
      hfs_load(&report, &in, dir, "trk_in.txt",
               "seq kind last_idx pair pos pos_next early on_time late delay down re0 im0 re1 im1 "
               "nre0 nim0 nre1 nim1 ere0 eim0 ere1 eim1 lre0 lim0 lre1 lim1",
               inf) ||
      hfs_load(&report, &cnco, dir, "cnco.txt", "apply_at freq", cf) ||
      hfs_load(&report, &tnco, dir, "tnco.txt", "apply_at rate phase_step", tf) ||
      hfs_load(&report, &miss, dir, "trk_miss.txt", "seq kind n", mf) ||
      hfs_load(&report, &sym, dir, "sym.txt", "idx", sf))
    return hfs_report_finish(&report);
  if (cfgv.records != 1) {
    hfs_error(&report, "trk_cfg.txt must hold one record");
    return hfs_report_finish(&report);
  }

  hfs_bt_trk_cfg_t cfg = {.fine_enable = (int)hfs_vec_at(&cfgv, 0, gf[0]),
                          .timing_enable = (int)hfs_vec_at(&cfgv, 0, gf[1]),
                          .dpll_shift = (int)hfs_vec_at(&cfgv, 0, gf[2]),
                          .kp_shift = (int)hfs_vec_at(&cfgv, 0, gf[3]),
                          .ki_shift = (int)hfs_vec_at(&cfgv, 0, gf[4]),
                          .apply_offset = (int)hfs_vec_at(&cfgv, 0, gf[7]),
                          .nominal = (uint32_t)hfs_vec_at(&cfgv, 0, gf[8])};
  int nco_hold = (int)hfs_vec_at(&cfgv, 0, gf[5]);
  int64_t hold_freq = hfs_vec_at(&cfgv, 0, gf[6]);
  // Vector sets written without the narrowing and drift fields come from runs with both off
  int nf_shift = hfs_vec_find(&cfgv, "narrow_shift"), nf_after = hfs_vec_find(&cfgv, "narrow_after");
  if (nf_shift >= 0 && nf_after >= 0) {
    cfg.narrow_shift = (int)hfs_vec_at(&cfgv, 0, nf_shift);
    cfg.narrow_after = (int)hfs_vec_at(&cfgv, 0, nf_after);
  }
  int df = hfs_vec_find(&cfgv, "drift_enable");
  if (df >= 0) cfg.drift_enable = (int)hfs_vec_at(&cfgv, 0, df);
  streams_t s = {&report, &cnco, &tnco, &miss, cf, tf, mf, 0, 0, 0};
  hfs_bt_trk_t trk;
  hfs_bt_trk_reset(&trk, &cfg);

  // Held NCO
  if (nco_hold) {
    if (sym.records == 0) {
      hfs_error(&report, "sym.txt holds no symbol");
    } else {
      uint32_t first = (uint32_t)hfs_vec_at(&sym, 0, sf[0]);
      if (take_update(&s, -1, 0, first + 1 + LEAD_SYMS, (int32_t)hold_freq, 0) == 1)
        trk.carrier_at = (uint32_t)(first + 1 + LEAD_SYMS);
    }
  }

  // Every update a record yields is matched with the recorded updates and skips, and only an
  // issued one moves the model on
  for (long r = 0; r < in.records && !nco_hold; r++) {
    int64_t v[HFS_BT_TRK_FIELDS];
    for (int k = 0; k < HFS_BT_TRK_FIELDS; k++) v[k] = hfs_vec_at(&in, r, inf[k]);
    hfs_bt_trk_upd_t updates[2];
    const char *error = "";
    int count = hfs_bt_trk_measure(&trk, v, updates, &error);
    if (count < 0) hfs_error(&report, "trk_in.txt record %ld: %s", r, error);
    for (int k = 0; k < count; k++) {
      const hfs_bt_trk_upd_t *u = &updates[k];
      uint32_t applied = u->apply_at;
      int taken = u->source == HFS_BT_TRK_ALIAS
                      ? take_alias(&s, u->seq, u->apply_at, trk.carrier_at, u->value, &applied)
                      : take_update(&s, u->seq, u->kind, u->apply_at, u->value, u->step);
      if (taken == 1) hfs_bt_trk_commit(&trk, u, applied);
    }
  }

  if (s.cnco_row != cnco.records || s.tnco_row != tnco.records || s.miss_row != miss.records)
    hfs_error(&report, "unexplained records: cnco %ld of %ld, tnco %ld of %ld, skips %ld of %ld",
              s.cnco_row, cnco.records, s.tnco_row, tnco.records, s.miss_row, miss.records);
  printf("trk: %ld measurements, %ld carrier and %ld timing updates, %ld skips\n", in.records,
         cnco.records, tnco.records, miss.records);
  return hfs_report_finish(&report);
}

// Timing error detector on generated heads: for every head the correlation at the reference lag,
// the half-symbol correlations either side of it and the on-time neighbour powers, for the
// detector testbench. Case N reads its generator run in cN/gen, whose half.txt record m is the
// off-time sample x(m - 1/2).
static int64_t power_of(int64_t re, int64_t im) { return (re >> 8) * (re >> 8) + (im >> 8) * (im >> 8); }

int hfs_ted_vectors(const char *dir) {
  hfs_report_t report;
  hfs_report_init(&report, "ted_vectors");
  hfs_vec_t cases;
  int kf[4];
  if (hfs_load(&report, &cases, dir, "ted_cases.txt", "case lag kind snr_db", kf))
    return hfs_report_finish(&report);
  char path[1024];
  snprintf(path, sizeof path, "%s/ted_in.txt", dir);
  FILE *out = fopen(path, "w");
  if (!out) {
    hfs_error(&report, "cannot write %s", path);
    return hfs_report_finish(&report);
  }
  fprintf(out, "# case head re im ere eim lre lim early on_time late\n");
  for (long c = 0; c < cases.records; c++) {
    int id = (int)hfs_vec_at(&cases, c, kf[0]), lag = (int)hfs_vec_at(&cases, c, kf[1]);
    char gen[900];
    snprintf(gen, sizeof gen, "%s/c%d/gen", dir, id);
    hfs_pn_t pn;
    int phase_first;
    hfs_vec_t sym, half, frames;
    snprintf(path, sizeof path, "%s/sym.txt", gen);
    int sym_ok = hfs_vec_read(&sym, path) == 0;
    snprintf(path, sizeof path, "%s/half.txt", gen);
    int half_ok = hfs_vec_read(&half, path) == 0;
    snprintf(path, sizeof path, "%s/frames.txt", gen);
    int frames_ok = hfs_vec_read(&frames, path) == 0;
    if (hfs_pn_read(gen, &pn, &phase_first) != 0 || !sym_ok || !half_ok || !frames_ok) {
      hfs_error(&report, "case %d: no generator run with off-time samples in %s", id, gen);
      continue;
    }
    int chips[HFS_HEAD_MAX_LEN], len = hfs_pn_len(&pn);
    int ft0 = hfs_vec_field(&frames, "t0"), fphase = hfs_vec_field(&frames, "phase");
    long heads = 0;
    // The first head has no settled channel history in the stream, so it is left out
    for (long f = 1; f < frames.records; f++) {
      long first = hfs_vec_at(&frames, f, ft0) + pn.pre_len;
      hfs_head_chips(&pn, (int)hfs_vec_at(&frames, f, fphase), chips);
      if (first + lag - 1 < 0 || first + lag + 1 + len > sym.records ||
          first + lag + 1 + len > half.records)
        continue;
      // On-time lags r - 1, r, r + 1, then the off-time sums at r - 1/2 and r + 1/2
      int64_t re[5], im[5];
      for (int k = 0; k < 5; k++) {
        const hfs_vec_t *source = k < 3 ? &sym : &half;
        long offset = k < 3 ? k - 1 : k - 3;
        int64_t sr = 0, si = 0;
        for (int j = 0; j < len; j++) {
          long n = first + lag + offset + j;
          sr += chips[pn.pre_len + j] * hfs_vec_at(source, n, 0);
          si += chips[pn.pre_len + j] * hfs_vec_at(source, n, 1);
        }
        re[k] = hfs_sat(sr, 24);
        im[k] = hfs_sat(si, 24);
      }
      fprintf(out, "%d %ld %lld %lld %lld %lld %lld %lld %lld %lld %lld\n", id, f, (long long)re[1],
              (long long)im[1], (long long)re[3], (long long)im[3], (long long)re[4], (long long)im[4],
              (long long)power_of(re[0], im[0]), (long long)power_of(re[1], im[1]),
              (long long)power_of(re[2], im[2]));
      heads++;
    }
    report.compared += heads;
    hfs_vec_free(&sym);
    hfs_vec_free(&half);
    hfs_vec_free(&frames);
  }
  fclose(out);
  printf("ted_vectors: %ld heads over %ld cases\n", report.compared, cases.records);
  return hfs_report_finish(&report);
}

// Detector gain, 1 / |p'(1/2)| of the raised-cosine pulse at roll-off 0.05
#define TED_GAIN (25721.0 / 32768.0)

// Detector response of a set of paths, in symbols, from the raised-cosine pulse: the
// reference lag sits tau before the first path, and the early and late values lie half a
// symbol either side of it
static double ted_formula(const hfs_params_t *p, double tau) {
  static const double at[3] = {-0.5, 0.0, 0.5};
  cplx r[3] = {0, 0, 0};
  for (int k = 0; k < 3; k++)
    for (int q = 0; q < p->paths; q++)
      r[k] += p->path_gain[q] * hfs_rc_at(at[k] - tau - p->path_delay[q], p->rolloff);
  double s = TED_GAIN * creal(conj(r[1]) * (r[2] - r[0])) / (2.0 * creal(conj(r[1]) * r[1]));
  return s > 0.5 ? 0.5 : s < -0.5 ? -0.5 : s;
}

// Detector figures against the formula: S-curve, bias and noise
int hfs_check_ted(const char *dir) {
  hfs_report_t report;
  hfs_report_init(&report, "ted");
  hfs_vec_t cases, got;
  int kf[4], gf[3];
  if (hfs_load(&report, &cases, dir, "ted_cases.txt", "case lag kind snr_db", kf) ||
      hfs_load(&report, &got, dir, "ted_out.txt", "case head delta", gf))
    return hfs_report_finish(&report);
  double last_mean = -1.0, mean_at[2] = {0, 0};
  int have_slope = 0;
  for (long c = 0; c < cases.records; c++) {
    int id = (int)hfs_vec_at(&cases, c, kf[0]), lag = (int)hfs_vec_at(&cases, c, kf[1]);
    int kind = (int)hfs_vec_at(&cases, c, kf[2]);
    char gen[1024];
    snprintf(gen, sizeof gen, "%s/c%d/gen", dir, id);
    hfs_params_t p;
    hfs_pn_t pn;
    int phase_first;
    if (hfs_params_read(gen, &p) != 0 || hfs_pn_read(gen, &pn, &phase_first) != 0) {
      hfs_error(&report, "case %d: no generator parameters", id);
      continue;
    }
    double sum = 0, square = 0;
    long n = 0;
    for (long r = 0; r < got.records; r++)
      if (hfs_vec_at(&got, r, gf[0]) == id) {
        double d = hfs_vec_at(&got, r, gf[2]) / 65536.0;
        sum += d;
        square += d * d;
        n++;
      }
    if (n < 8) {
      hfs_error(&report, "case %d: %ld detector outputs, at least 8 needed", id, n);
      continue;
    }
    report.compared++;
    double mean = sum / n, sd = sqrt(fmax(square / n - mean * mean, 0));
    double tau = -p.timing - lag;
    double expected = ted_formula(&p, tau);
    printf("case %d: tau %+.3f, detector mean %+.5f rms %.5f over %ld heads, formula %+.5f\n", id,
           tau, mean, sd, n, expected);
    if (kind == 0) {
      // S-curve: follows the formula, rises with tau, reads zero at zero
      if (fabs(mean - expected) > 0.01 + 0.03 * fabs(expected))
        hfs_error(&report, "case %d: S-curve %.5f at tau %.3f, formula %.5f", id, mean, tau, expected);
      if (mean < last_mean)
        hfs_error(&report, "case %d: S-curve falls from %.5f to %.5f", id, last_mean, mean);
      last_mean = mean;
      if (fabs(tau) < 1e-9 && fabs(mean) > 0.005)
        hfs_error(&report, "case %d: detector reads %.5f symbol at zero offset", id, mean);
      if (fabs(fabs(tau) - 0.05) < 1e-9) {
        mean_at[tau > 0] = mean;
        have_slope++;
      }
    } else if (kind == 1) {
      // Bias of a multipath channel against the formula and against the few-hundredths limit
      if (fabs(mean - expected) > 0.01)
        hfs_error(&report, "case %d: bias %.5f, formula %.5f", id, mean, expected);
      if (fabs(mean) > 0.02)
        hfs_error(&report, "case %d: bias %.5f symbol, limit 0.02", id, mean);
    } else {
      // Noise: K / (2 sqrt(L SNR)) for one path, L chips per correlation
      double snr_db = (double)hfs_vec_at(&cases, c, kf[3]);
      double limit = TED_GAIN / (2.0 * sqrt(hfs_pn_len(&pn) * pow(10.0, snr_db / 10.0)));
      printf("case %d: noise %.5f symbol rms, formula %.5f\n", id, sd, limit);
      if (sd > 1.3 * limit || sd < 0.7 * limit)
        hfs_error(&report, "case %d: noise %.5f symbol rms, formula %.5f", id, sd, limit);
      if (fabs(mean) > 0.005) hfs_error(&report, "case %d: mean %.5f at zero offset", id, mean);
    }
  }
  if (have_slope != 2) {
    hfs_error(&report, "the S-curve lacks the points at -0.05 and +0.05");
  } else {
    double slope = (mean_at[1] - mean_at[0]) / 0.1;
    printf("ted: slope %.4f at zero offset (1 expected)\n", slope);
    if (fabs(slope - 1.0) > 0.05) hfs_error(&report, "slope %.4f at zero offset, 1 expected", slope);
  }
  return hfs_report_finish(&report);
}
