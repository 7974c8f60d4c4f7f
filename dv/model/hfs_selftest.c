// Model self-test
#include <stdlib.h>
#include <string.h>

#include "hfs_bittrue.h"
#include "hfs_model.h"

static int checks;
static int failures;

static void expect(int ok, const char *what) {
  checks++;
  if (!ok) {
    failures++;
    if (failures <= 20) printf("  FAIL %s\n", what);
  } else {
    printf("  ok %s\n", what);
  }
}

static int finish(const char *name) {
  printf("%s: %d checks, %d failed\n", name, checks, failures);
  printf("RESULT: %s\n", failures == 0 && checks > 0 ? "PASS" : "FAIL");
  return failures == 0 && checks > 0 ? 0 : 1;
}

// m-sequence properties
static void test_mseq(int degree, uint32_t taps) {
  hfs_pn_t pn = {.degree = degree, .taps = taps, .base = 1, .phase_count = 1};
  pn.phase_state[0] = 1;
  char what[128];
  snprintf(what, sizeof what, "degree %d taps 0x%x is primitive", degree, taps);
  expect(hfs_pn_init(&pn) == 0, what);
  int len = hfs_pn_len(&pn);

  int ones = 0;
  for (int i = 0; i < len; i++) ones += pn.mseq[i];
  snprintf(what, sizeof what, "degree %d balance %d ones", degree, ones);
  expect(ones == (len + 1) / 2, what);

  int bad = 0;
  for (int shift = 0; shift < len; shift++) {
    int acc = 0;
    for (int i = 0; i < len; i++)
      acc += hfs_chip_value(pn.mseq[i]) * hfs_chip_value(pn.mseq[(i + shift) % len]);
    if (acc != (shift == 0 ? len : -1)) bad++;
  }
  snprintf(what, sizeof what, "degree %d autocorrelation, %d bad lags", degree, bad);
  expect(bad == 0, what);

  static const int delay[] = {10, 50};
  for (int d = 0; d < 2; d++) {
    int found = -1;
    for (int s = 0; s < len && found < 0; s++) {
      int same = 1;
      for (int i = 0; i < len && same; i++)
        same = (pn.mseq[i] ^ pn.mseq[(i + delay[d]) % len]) == pn.mseq[(i + s) % len];
      if (same) found = s;
    }
    snprintf(what, sizeof what, "degree %d shift-and-add at D=%d", degree, delay[d]);
    expect(found > 0, what);
  }

  // State and shift round trip
  int walk = 0;
  for (int s = 0; s < len; s += 17) walk += hfs_pn_shift_of(&pn, hfs_pn_state_at(&pn, s)) != s;
  snprintf(what, sizeof what, "degree %d state and shift round trip", degree);
  expect(walk == 0, what);
}

// Head amble layout
static void test_head(int degree, uint32_t taps, int pre, int post, int head_len) {
  hfs_pn_t pn = {.degree = degree, .taps = taps, .base = 1, .pre_len = pre, .post_len = post};
  pn.phase_count = 2;
  pn.phase_state[0] = 1;
  pn.phase_state[1] = 1;
  hfs_pn_init(&pn);
  pn.phase_state[1] = hfs_pn_state_at(&pn, 77);
  expect(hfs_pn_init(&pn) == 0, "head table");
  int len = hfs_pn_len(&pn);
  char what[128];
  snprintf(what, sizeof what, "head length %d", head_len);
  expect(hfs_head_len(&pn) == head_len, what);

  int chips[HFS_HEAD_MAX_LEN], base_chips[HFS_HEAD_MAX_LEN];
  hfs_head_chips(&pn, 0, base_chips);
  hfs_head_chips(&pn, 1, chips);
  int bad = 0;
  for (int i = 0; i < pre; i++) bad += chips[i] != chips[i + len];
  for (int i = 0; i < post; i++) bad += chips[pre + len + i] != chips[pre + i];
  for (int i = 0; i + 77 < head_len; i++) bad += chips[i] != base_chips[i + 77];
  snprintf(what, sizeof what, "head %d amble layout, %d bad chips", head_len, bad);
  expect(bad == 0, what);
}

static double rel_error(const cplx *a, const cplx *b, int n) {
  double e = 0, s = 0;
  for (int i = 0; i < n; i++) {
    e += cabs(a[i] - b[i]) * cabs(a[i] - b[i]);
    s += cabs(b[i]) * cabs(b[i]);
  }
  return sqrt(e / s);
}

static void test_fft(int n, hfs_rng_t *rng) {
  cplx *x = malloc(sizeof(cplx) * (size_t)n * 4);
  cplx *fast = x + n, *direct = x + 2 * n, *back = x + 3 * n;
  for (int i = 0; i < n; i++) x[i] = hfs_rng_gauss(rng) + I * hfs_rng_gauss(rng);
  hfs_fft(x, fast, n, -1);
  hfs_dft(x, direct, n, -1);
  hfs_fft(fast, back, n, +1);
  for (int i = 0; i < n; i++) back[i] /= n;
  char what[128];
  double e = rel_error(fast, direct, n);
  snprintf(what, sizeof what, "FFT %d against direct DFT, relative error %.2e", n, e);
  expect(e < 1e-11, what);
  e = rel_error(back, x, n);
  snprintf(what, sizeof what, "FFT %d round trip, relative error %.2e", n, e);
  expect(e < 1e-12, what);
  free(x);
}

static void test_eq(void) {
  cplx h[4] = {1, I, 0.5, 2 - I}, y[4], x[4], ref[4] = {1, -1, I, 1 + I};
  double snr[4];
  for (int k = 0; k < 4; k++) y[k] = h[k] * ref[k];
  hfs_eq_in_t in = {.antennas = 1, .y = {y}, .h = {h}, .noise_var = {0.01}};
  hfs_eq_mmse(&in, 4, x, snr);
  int bad = 0;
  for (int k = 0; k < 4; k++) {
    double g = cabs(h[k]) * cabs(h[k]) / 0.01;
    bad += cabs(x[k] - ref[k] * g / (g + 1)) > 1e-12 || fabs(snr[k] - g) > 1e-9;
  }
  expect(bad == 0, "MMSE closed form, one antenna");

  // Two equal antennas
  hfs_eq_in_t two = {.antennas = 2, .y = {y, y}, .h = {h, h}, .noise_var = {0.02, 0.02}};
  cplx x2[4];
  hfs_eq_mmse(&two, 4, x2, NULL);
  bad = 0;
  for (int k = 0; k < 4; k++) bad += cabs(x2[k] - x[k]) > 1e-12;
  expect(bad == 0, "MRC of two equal antennas");

  cplx err[4];
  for (int k = 0; k < 4; k++) err[k] = ref[k] * (1 + 0.1);
  double mer = hfs_mer_db(err, ref, 4);
  expect(fabs(mer - 20.0) < 1e-9, "MER of a 10% amplitude error is 20 dB");
}

static void test_vec(const char *dir) {
  char path[1024];
  snprintf(path, sizeof path, "%s/selftest_vec.txt", dir);
  FILE *f = fopen(path, "w");
  if (!f) {
    expect(0, "vector file written");
    return;
  }
  fprintf(f, "# index value\n0 -5\n1 7\n\n2 123456789012\n");
  fclose(f);
  hfs_vec_t vec;
  int ok = hfs_vec_read(&vec, path) == 0 && vec.records == 3 && vec.fields == 2 &&
           hfs_vec_at(&vec, 2, hfs_vec_field(&vec, "value")) == 123456789012LL;
  expect(ok, "vector file read");
  hfs_vec_free(&vec);

  f = fopen(path, "w");
  fprintf(f, "# index value\n0 -5\n1 x\n");
  fclose(f);
  expect(hfs_vec_read(&vec, path) != 0, "unparsable vector file rejected");
  hfs_vec_free(&vec);

  f = fopen(path, "w");
  fprintf(f, "# index value\n0 -5 3\n");
  fclose(f);
  expect(hfs_vec_read(&vec, path) != 0, "record of the wrong width rejected");
  hfs_vec_free(&vec);
}

static double bessel_j0(double x) {
  double term = 1, sum = 1;
  for (int k = 1; k < 40; k++) {
    term *= -(x * x / 4.0) / ((double)k * k);
    sum += term;
  }
  return sum;
}

// Fading power and autocorrelation J0(2 pi fd tau) at 100 Hz
static void test_fading(void) {
  const double doppler = 100.0, taus[2] = {1e-3, 2.4048 / (2.0 * HFS_PI * 100.0)};
  hfs_rng_t rng;
  hfs_rng_seed(&rng, 11);
  double power = 0;
  cplx corr[2] = {0, 0};
  int count = 0;
  for (int r = 0; r < 400; r++) {
    hfs_fading_t fade;
    hfs_fading_init(&fade, doppler, &rng);
    for (int n = 0; n < 50; n++, count++) {
      double t = n * 0.01;
      cplx g = hfs_fading_at(&fade, t);
      power += creal(g * conj(g));
      for (int k = 0; k < 2; k++) corr[k] += g * conj(hfs_fading_at(&fade, t + taus[k]));
    }
  }
  power /= count;
  char what[160];
  snprintf(what, sizeof what, "fading power %.3f within 5%% of 1", power);
  expect(fabs(power - 1.0) < 0.05, what);
  for (int k = 0; k < 2; k++) {
    double rho = creal(corr[k]) / count, want = bessel_j0(2.0 * HFS_PI * doppler * taus[k]);
    snprintf(what, sizeof what, "fading autocorrelation %.3f at %.2f ms, J0 gives %.3f", rho,
             taus[k] * 1e3, want);
    expect(fabs(rho - want) < 0.05, what);
  }
}

// Pulse table of the far slots: the centre fraction is a unit impulse, every fraction has unit
// energy within its rounding, and fraction 32 + d mirrors fraction 32 - d
static void test_far_pulse(void) {
  static double unit[HFS_FAR_FRACTIONS][HFS_FAR_BLOCK];
  static int64_t table[HFS_FAR_FRACTIONS][HFS_FAR_BLOCK];
  hfs_far_pulse(unit, table);
  int centre = HFS_FAR_FRACTIONS / 2, impulse = 1, energy = 1, mirror = 1;
  for (int k = 0; k < HFS_FAR_BLOCK; k++)
    impulse &= table[centre][k] == (k == HFS_FAR_BLOCK / 2 ? 16384 : 0);
  for (int j = 0; j < HFS_FAR_FRACTIONS; j++) {
    int64_t sum = 0;
    for (int k = 0; k < HFS_FAR_BLOCK; k++) sum += table[j][k] * table[j][k];
    energy &= fabs((double)sum - 268435456.0) <= sqrt((double)HFS_FAR_BLOCK) * 16384.0 + 4.0;
  }
  for (int d = 1; d < centre; d++)
    for (int k = 0; k < HFS_FAR_BLOCK; k++)
      mirror &= table[centre + d][k] == table[centre - d][HFS_FAR_BLOCK - 1 - k];
  expect(impulse, "far pulse at the centre fraction is 16384 on lag 6 alone");
  expect(energy, "far pulse energy 2^28 within rounding on every fraction");
  expect(mirror, "far pulse fractions mirror about the centre");
}

static int run_closed_forms(const char *dir) {
  test_mseq(8, 0x63);
  test_mseq(9, 0x59);
  test_mseq(8, 0x1d);
  test_mseq(9, 0x11);
  test_head(8, 0x63, 82, 83, 420);
  test_head(9, 0x59, 217, 217, 945);

  hfs_rng_t rng;
  hfs_rng_seed(&rng, 7);
  static const int sizes[] = {4, 12, 60, 105, 420, 3780};
  for (unsigned i = 0; i < sizeof sizes / sizeof sizes[0]; i++) test_fft(sizes[i], &rng);
  test_eq();
  test_far_pulse();
  test_fading();
  test_vec(dir);
  hfs_bittrue_selftest(expect);
  return finish("model closed forms");
}

// Genie receiver
static int run_gen_check(const char *dir, double mer_min, double mer_max) {
  hfs_params_t p;
  char path[1024];
  if (hfs_params_read(dir, &p) != 0) {
    expect(0, "params.txt read");
    return finish("generator round trip");
  }
  int sym = strcmp(p.rate, "sym") == 0;
  snprintf(path, sizeof path, "%s/%s", dir, sym ? "sym.txt" : "adc.txt");
  hfs_vec_t samples, carriers, frames;
  int ok = hfs_vec_read(&samples, path) == 0;
  snprintf(path, sizeof path, "%s/carriers.txt", dir);
  ok = ok && hfs_vec_read(&carriers, path) == 0;
  snprintf(path, sizeof path, "%s/frames.txt", dir);
  ok = ok && hfs_vec_read(&frames, path) == 0;
  expect(ok, "generator files read");
  if (!ok) return finish("generator round trip");
  expect(carriers.records == (long)p.frames * HFS_BODY_LEN, "carrier count");
  expect(frames.records == p.frames, "frame count");

  double per_symbol = sym ? 1.0 : HFS_ADC_RATE / HFS_SYMBOL_RATE;
  double step = 1.0 / (per_symbol * (1.0 + p.sco_ppm * 1e-6));
  long count = samples.records;
  cplx *x = malloc(sizeof(cplx) * (size_t)count);
  int head = p.head_len;
  int t0_field = hfs_vec_field(&frames, "t0");
  char what[128];
  for (int antenna = 0; antenna < p.antennas; antenna++) {
    cplx gain = p.gain[antenna][0];
    for (long m = 0; m < count; m++) {
      double t = p.timing + m * step;
      double a = -(2.0 * HFS_PI * p.cfo_hz * t / HFS_SYMBOL_RATE + p.carrier_phase);
      int64_t re = hfs_vec_at(&samples, m, 2 * antenna);
      int64_t im = hfs_vec_at(&samples, m, 2 * antenna + 1);
      cplx v = (re + I * im) / p.rms;
      x[m] = v * (cos(a) + I * sin(a));
    }

    double worst = 1e9, best = -1e9;
    cplx body[HFS_BODY_LEN], spectrum[HFS_BODY_LEN], ref[HFS_BODY_LEN];
    for (int f = 0; f < p.frames; f++) {
      long t0 = hfs_vec_at(&frames, f, t0_field);
      for (int n = 0; n < HFS_BODY_LEN; n++) {
        double tau = (double)(t0 + head + n) + p.path_delay[0];
        if (sym) {
          double pos = (tau - p.timing) / step;
          long m = lround(pos);
          body[n] = (m >= 0 && m < count) ? x[m] : 0;
        } else {
          long centre = (long)floor((tau - p.timing) / step);
          long reach = (long)(p.span * per_symbol) + 2;
          cplx acc = 0;
          for (long m = centre - reach; m <= centre + reach; m++) {
            if (m < 0 || m >= count) continue;
            acc += x[m] * hfs_srrc_at(tau - (p.timing + m * step), p.rolloff);
          }
          body[n] = acc * step;
        }
        body[n] /= gain;
      }
      hfs_fft(body, spectrum, HFS_BODY_LEN, -1);
      for (int k = 0; k < HFS_BODY_LEN; k++) {
        long r = (long)f * HFS_BODY_LEN + k;
        spectrum[k] /= sqrt((double)HFS_BODY_LEN);
        ref[k] = (hfs_vec_at(&carriers, r, 2) + I * hfs_vec_at(&carriers, r, 3)) * hfs_qam64_norm();
      }
      double mer = hfs_mer_db(spectrum, ref, HFS_BODY_LEN);
      printf("antenna %d frame %d MER %.2f dB\n", antenna, f, mer);
      if (mer < worst) worst = mer;
      if (mer > best) best = mer;
    }
    snprintf(what, sizeof what, "antenna %d body MER %.2f to %.2f dB within %.1f to %.1f dB",
             antenna, worst, best,
             mer_min, mer_max);
    expect(worst >= mer_min && best <= mer_max, what);

    // Head chip signs
    if (sym && p.paths == 1) {
      int bad = 0;
      for (int f = 0; f < p.frames; f++) {
        long t0 = hfs_vec_at(&frames, f, t0_field);
        for (int i = 0; i < head; i++) {
          long m = lround(((double)(t0 + i) - p.timing) / step);
          if (m < 0 || m >= count) continue;
          bad += fabs(creal(x[m] / gain) - 1.0) > 0.05 &&
                 fabs(creal(x[m] / gain) + 1.0) > 0.05;
        }
      }
      snprintf(what, sizeof what, "head chips are +-1, %d bad", bad);
      expect(bad == 0, what);
    }
  }

  // Matched filter DC gain at 2 sps, within the rounding of 129 words
  hfs_vec_t fir;
  snprintf(path, sizeof path, "%s/fir.txt", dir);
  if (hfs_vec_read(&fir, path) == 0 && fir.records == 65) {
    long dc = 0;
    for (int d = 0; d < 65; d++) dc += (d ? 2 : 1) * (long)hfs_vec_at(&fir, d, 1);
    snprintf(what, sizeof what, "fir.txt DC gain %ld, 32768 within 65", dc);
    expect(labs(dc - 32768) <= 65, what);
    hfs_vec_free(&fir);
  } else {
    expect(0, "fir.txt holds 65 coefficients");
  }

  free(x);
  hfs_vec_free(&samples);
  hfs_vec_free(&carriers);
  hfs_vec_free(&frames);
  return finish("generator round trip");
}

// Statistics of one fading process, pooled over independent realizations
typedef struct {
  double power;
  double worst_rho;
  double worst_rho_x;
  double ks;
  double deep;
  double cross;
} fading_stats_t;

#define FADING_LAGS 17
#define FADING_RUNS 2000
#define FADING_TIMES 20

static void fading_stats(double doppler, int uniform, hfs_rng_t *rng, fading_stats_t *out) {
  static double power_samples[FADING_RUNS * FADING_TIMES];
  cplx corr[FADING_LAGS] = {0};
  cplx cross = 0;
  double power = 0;
  int count = 0;
  for (int r = 0; r < FADING_RUNS; r++) {
    hfs_fading_t fade[2];
    for (int a = 0; a < 2; a++) {
      hfs_fading_init(&fade[a], doppler, rng);
      if (uniform)
        for (int m = 0; m < HFS_FADING_SINES; m++)
          fade[a].freq[m] = doppler * (2.0 * hfs_rng_uniform(rng) - 1.0);
    }
    for (int n = 0; n < FADING_TIMES; n++, count++) {
      double t = n * 0.25;
      cplx g = hfs_fading_at(&fade[0], t);
      power_samples[count] = creal(g * conj(g));
      power += power_samples[count];
      cross += g * conj(hfs_fading_at(&fade[1], t));
      for (int k = 0; k < FADING_LAGS; k++) {
        double tau = 0.5 * k / (2.0 * HFS_PI * doppler);
        corr[k] += g * conj(hfs_fading_at(&fade[0], t + tau));
      }
    }
  }
  out->power = power / count;
  out->cross = cabs(cross) / count;
  out->worst_rho = 0;
  for (int k = 0; k < FADING_LAGS; k++) {
    double error = fabs(creal(corr[k]) / count - bessel_j0(0.5 * k));
    if (error >= out->worst_rho) {
      out->worst_rho = error;
      out->worst_rho_x = 0.5 * k;
    }
  }

  // Kolmogorov-Smirnov distance of the power from the exponential law
  int below[64] = {0};
  out->ks = 0;
  out->deep = 0;
  for (int i = 0; i < count; i++) {
    for (int b = 0; b < 64; b++)
      if (power_samples[i] < 0.05 * (b + 1)) below[b]++;
    if (power_samples[i] < 0.1) out->deep += 1.0 / count;
  }
  for (int b = 0; b < 64; b++) {
    double error = fabs((double)below[b] / count - (1.0 - exp(-0.05 * (b + 1))));
    if (error > out->ks) out->ks = error;
  }
}

// Rayleigh fading with the classic spectrum at 10, 50 and 100 Hz, and a flat spectrum rejected
static int run_fading_check(void) {
  static const double dopplers[] = {10.0, 50.0, 100.0};
  hfs_rng_t rng;
  hfs_rng_seed(&rng, 17);
  char what[200];
  for (int d = 0; d < 3; d++) {
    fading_stats_t st;
    fading_stats(dopplers[d], 0, &rng, &st);
    printf("doppler %.0f Hz: power %.4f, worst J0 error %.4f at 2 pi fd tau = %.1f, KS %.4f, "
           "P(power < 0.1) %.4f, antenna correlation %.4f\n",
           dopplers[d], st.power, st.worst_rho, st.worst_rho_x, st.ks, st.deep, st.cross);
    snprintf(what, sizeof what, "%.0f Hz power %.3f within 0.03 of 1", dopplers[d], st.power);
    expect(fabs(st.power - 1.0) <= 0.03, what);
    snprintf(what, sizeof what, "%.0f Hz autocorrelation within 0.03 of J0 up to 8 rad (%.4f)",
             dopplers[d], st.worst_rho);
    expect(st.worst_rho <= 0.03, what);
    snprintf(what, sizeof what, "%.0f Hz power distribution within KS 0.02 of exponential (%.4f)",
             dopplers[d], st.ks);
    expect(st.ks <= 0.02, what);
    snprintf(what, sizeof what, "%.0f Hz power below 0.1 in %.4f of samples (0.0952 +- 0.01)",
             dopplers[d], st.deep);
    expect(fabs(st.deep - (1.0 - exp(-0.1))) <= 0.01, what);
    snprintf(what, sizeof what, "%.0f Hz antennas uncorrelated (%.4f at most 0.03)", dopplers[d],
             st.cross);
    expect(st.cross <= 0.03, what);
  }

  fading_stats_t flat;
  fading_stats(100.0, 1, &rng, &flat);
  snprintf(what, sizeof what, "flat Doppler spectrum fails the J0 test (%.4f at %.1f rad)",
           flat.worst_rho, flat.worst_rho_x);
  expect(flat.worst_rho > 0.03, what);
  return finish("fading statistics");
}

// Head correlation loss under a carrier offset against sin(pi f T L) / (L sin(pi f T))
static int run_metric_check(const char *dir) {
  hfs_params_t p;
  hfs_pn_t pn;
  int phase_first;
  char path[1024];
  hfs_vec_t samples, frames;
  snprintf(path, sizeof path, "%s/sym.txt", dir);
  if (hfs_params_read(dir, &p) != 0 || hfs_pn_read(dir, &pn, &phase_first) != 0 ||
      hfs_vec_read(&samples, path) != 0) {
    expect(0, "symbol-rate generator run read");
    return finish("correlation loss");
  }
  snprintf(path, sizeof path, "%s/frames.txt", dir);
  if (hfs_vec_read(&frames, path) != 0) return finish("correlation loss");

  int len = hfs_pn_len(&pn), chips[HFS_HEAD_MAX_LEN];
  double sum = 0;
  int used = 0;
  for (int f = 0; f < p.frames; f++) {
    long start = hfs_vec_at(&frames, f, hfs_vec_field(&frames, "t0")) + pn.pre_len;
    if (start + len > samples.records) continue;
    hfs_head_chips(&pn, (int)hfs_vec_at(&frames, f, hfs_vec_field(&frames, "phase")), chips);
    cplx acc = 0;
    for (int j = 0; j < len; j++)
      acc += chips[pn.pre_len + j] *
             (hfs_vec_at(&samples, start + j, 0) + I * hfs_vec_at(&samples, start + j, 1));
    sum += cabs(acc) / (len * p.rms);
    used++;
  }
  double x = HFS_PI * p.cfo_hz / HFS_SYMBOL_RATE;
  double want = 20.0 * log10(fabs(sin(x * len) / (len * sin(x))));
  double seen = 20.0 * log10(sum / used);
  char what[160];
  snprintf(what, sizeof what, "correlation loss %.3f dB at %.0f Hz, formula %.3f dB (%d heads)",
           seen, p.cfo_hz, want, used);
  expect(used > 0 && fabs(seen - want) < 0.1, what);
  hfs_vec_free(&samples);
  hfs_vec_free(&frames);
  return finish("correlation loss");
}

// Model transform of a file
static int run_fft(const char *mode, const char *in_path, const char *out_path) {
  hfs_vec_t in;
  if (hfs_vec_read(&in, in_path) != 0 || in.records != HFS_BODY_LEN) {
    fprintf(stderr, "hfs_selftest: %s must hold %d records\n", in_path, HFS_BODY_LEN);
    return 1;
  }
  FILE *out = fopen(out_path, "w");
  if (!out) return 1;
  if (strcmp(mode, "double") == 0) {
    cplx x[HFS_BODY_LEN], y[HFS_BODY_LEN];
    for (int i = 0; i < HFS_BODY_LEN; i++) x[i] = hfs_vec_at(&in, i, 0) + I * hfs_vec_at(&in, i, 1);
    hfs_fft(x, y, HFS_BODY_LEN, -1);
    fprintf(out, "# re im exponent\n");
    for (int i = 0; i < HFS_BODY_LEN; i++)
      fprintf(out, "%.17g %.17g 0\n", creal(y[i]), cimag(y[i]));
  } else if (strcmp(mode, "bittrue") == 0) {
    int32_t re[HFS_BODY_LEN], im[HFS_BODY_LEN];
    // 12-bit input placement
    for (int i = 0; i < HFS_BODY_LEN; i++) {
      re[i] = (int32_t)hfs_vec_at(&in, i, 0) * 16;
      im[i] = (int32_t)hfs_vec_at(&in, i, 1) * 16;
    }
    int exponent;
    if (hfs_bt_fft(re, im, 0, &exponent, NULL) != 0) {
      fclose(out);
      return 1;
    }
    exponent -= 4;
    fprintf(out, "# re im exponent\n");
    for (int i = 0; i < HFS_BODY_LEN; i++) fprintf(out, "%d %d %d\n", re[i], im[i], exponent);
  } else {
    fclose(out);
    return 2;
  }
  fclose(out);
  hfs_vec_free(&in);
  return 0;
}

// Correlator fixture
static int write_corr_fixture(const char *dir, int corrupt) {
  hfs_pn_t pn = {.degree = 8, .taps = 0x63, .base = 1, .pre_len = 82, .post_len = 83};
  pn.phase_count = 1;
  pn.phase_state[0] = 1;
  if (hfs_pn_init(&pn) != 0) return 1;
  const int len = 255, head = 420, shift = 200, margin = 20, amp = 4096, count = 2000;
  const uint32_t first_idx = 4294967000u, t0 = first_idx + 300u;
  uint32_t sigma = hfs_pn_state_at(&pn, shift);

  char path[1024];
  snprintf(path, sizeof path, "%s/cfg.txt", dir);
  FILE *f = fopen(path, "w");
  if (!f) return 1;
  fprintf(f, "# degree pre_len post_len pn_taps pn_base margin antennas\n8 82 83 %u 1 %d 2\n",
          pn.taps, margin);
  fclose(f);

  // Clean head per antenna
  snprintf(path, sizeof path, "%s/sym.txt", dir);
  f = fopen(path, "w");
  fprintf(f, "# idx brk re0 im0 re1 im1\n");
  for (int n = 0; n < count; n++) {
    uint32_t idx = first_idx + (uint32_t)n;
    int32_t i = (int32_t)(idx - t0);
    int v = (i >= 0 && i < head) ? amp * hfs_chip_value(pn.mseq[(i + shift) % len]) : 0;
    fprintf(f, "%u 0 %d 0 0 %d\n", idx, v, -v);
  }
  fclose(f);

  typedef struct {
    int pass, lag_first, lags, delay, flushed, peak, beats;
    uint32_t first;
  } request_t;
  const int search_first = 40, peak = len - shift - search_first;
  request_t req[5] = {
      {1, 0, 40, 0, 0, peak, 40, t0 + (uint32_t)search_first},
      {2, -10, 30, 0, 0, 0, 30, t0 + 82u},
      {3, -margin, len, 0, 0, 0, len, t0 + (uint32_t)(82 + 83 - margin)},
      {0, 0, 40, 10, 0, peak, 40, t0 + (uint32_t)search_first},
      {1, 0, 40, 0, 1, peak, 5, t0 + (uint32_t)search_first},
  };

  snprintf(path, sizeof path, "%s/corr_req.txt", dir);
  f = fopen(path, "w");
  fprintf(f, "# seq pass first lag_first lags delay state frame flushed\n");
  for (int r = 0; r < 5; r++)
    fprintf(f, "%d %d %u %d %d %d %u %d %d\n", r, req[r].pass, req[r].first, req[r].lag_first,
            req[r].lags, req[r].delay, sigma, 100 + r, req[r].flushed);
  fclose(f);

  // Closed-form beats
  snprintf(path, sizeof path, "%s/corr_rsp.txt", dir);
  f = fopen(path, "w");
  fprintf(f, "# seq pass lag frame last energy re0 im0 re1 im1\n");
  long long energy = 2LL * len * amp * amp;
  for (int r = 0; r < 5; r++)
    for (int i = 0; i < req[r].beats; i++) {
      int lag = req[r].lag_first + i;
      int scale = req[r].pass == 0 ? 1024 : amp;
      int value = (lag == req[r].peak ? len : -1) * scale;
      long long e = req[r].pass == 1 || req[r].pass == 2 ? energy : 0;
      int im1 = req[r].pass == 0 ? 0 : -value;
      int re1 = req[r].pass == 0 ? value : 0;
      if (corrupt && r == 2 && lag == 0) im1 += 1;
      fprintf(f, "%d %d %d %d %d %lld %d 0 %d %d\n", r, req[r].pass, lag, 100 + r,
              i == req[r].lags - 1, e, value, re1, im1);
    }
  fclose(f);
  return 0;
}

// Channel-estimate fixture
static int write_chest_fixture(const char *dir, int corrupt) {
  const int len = 255, margin = 20, h0 = 4096, h1 = 2048;
  char path[1024];
  snprintf(path, sizeof path, "%s/chest_pass.txt", dir);
  FILE *f = fopen(path, "w");
  if (!f) return 1;
  fprintf(f, "# seq frame degree pre post margin avg_shift thr_factor taps move discard long_echo "
             "antennas cir_taps span_echo valid0 delay0 valid1 delay1 valid2 delay2 valid3 "
             "delay3\n0 7 8 82 83 %d 2 64 2 0 0 0 2 64 0 0 0 0 0 0 0 0 0\n",
          margin);
  fclose(f);

  // No far slot in use
  snprintf(path, sizeof path, "%s/chest_far.txt", dir);
  f = fopen(path, "w");
  if (!f) return 1;
  fprintf(f, "# seq lag first last re0 im0 re1 im1\n");
  fclose(f);

  // Correlator beats
  snprintf(path, sizeof path, "%s/chest_beats.txt", dir);
  f = fopen(path, "w");
  fprintf(f, "# seq lag re0 im0 re1 im1\n");
  int total = h0 + h1;
  for (int i = 0; i < len; i++) {
    int lag = i - margin;
    int h = lag == 0 ? h0 : lag == 10 ? h1 : 0;
    int c = (len + 1) * h - total;
    fprintf(f, "0 %d %d 0 0 %d\n", lag, c, -c);
  }
  fclose(f);

  snprintf(path, sizeof path, "%s/chest_out.txt", dir);
  f = fopen(path, "w");
  fprintf(f, "# seq kind antenna index pos re im noise_var taps span_warn long_echo\n");
  for (int a = 0; a < 2; a++) {
    int sign = a == 0 ? 1 : -1;
    fprintf(f, "0 0 %d 0 0 %d %d 0 0 0 0\n", a, a == 0 ? 4 * h0 : 0, a == 0 ? 0 : -4 * h0);
    fprintf(f, "0 0 %d 1 10 %d %d 0 0 0 0\n", a, a == 0 ? 4 * h1 : 0,
            a == 0 ? 0 : sign * 4 * h1 + (corrupt ? 1 : 0));
    fprintf(f, "0 1 %d 0 0 0 0 1 2 0 0\n", a);
  }
  fclose(f);
  return 0;
}

// Pass file of a far-slot fixture, opened with its field line
static FILE *open_far_pass(const char *dir, char *path, size_t size) {
  snprintf(path, size, "%s/chest_pass.txt", dir);
  FILE *f = fopen(path, "w");
  if (f)
    fprintf(f, "# seq frame degree pre post margin avg_shift thr_factor taps move discard "
               "long_echo antennas cir_taps span_echo valid0 delay0 valid1 delay1 valid2 delay2 "
               "valid3 delay3 lock\n");
  return f;
}

// Channel-estimate fixture with far slots: short ambles so that no head uses the window
// residual, a silent first head that publishes delays 244, 268 and 256, one measurement block
// per slot, a second head that sends the far lags whose images do not hold the pair, and a third
// head with three taps, on which both slots leave room for one circular tap
static int write_chest_far_fixture(const char *dir, int corrupt) {
  char path[1024];
  FILE *f = open_far_pass(dir, path, sizeof path);
  if (!f) return 1;
  static const int pass_taps[3] = {2, 8, 3};
  for (int seq = 0; seq < 3; seq++)
    fprintf(f, "%d %d 8 7 7 20 2 64 %d 0 0 0 2 64 0 1 244 1 268 1 256 0 0 0\n", seq, 3 + seq,
            pass_taps[seq]);
  fclose(f);

  // Beats of a block carry 64 times the tap value, which the scaling returns exactly
  snprintf(path, sizeof path, "%s/chest_far.txt", dir);
  f = fopen(path, "w");
  if (!f) return 1;
  fprintf(f, "# seq lag first last re0 im0 re1 im1\n");
  // A single-lag beat and a run that does not follow a last beat measure nothing
  fprintf(f, "0 244 1 1 %d 0 0 0\n", 64 * 5000);
  for (int lag = 238; lag <= 250; lag++)
    fprintf(f, "0 %d 0 %d %d 0 0 0\n", lag, lag == 250, 64 * 5000);
  // Outer lags of power 100 on antenna 0 and 0 on antenna 1, and lag 247, which stands out but
  // lies two lags off the centre
  for (int lag = 238; lag <= 250; lag++) {
    int v[4] = {0, 0, 0, 0};
    if (lag == 238) v[0] = 40;
    if (lag == 243) v[0] = 3, v[2] = 8;
    if (lag == 244) v[0] = 4000, v[1] = -2000, v[2] = -4000, v[3] = 2000;
    if (lag == 245) v[0] = -40;
    if (lag == 247) v[2] = 40;
    fprintf(f, "0 %d %d %d %d %d %d %d\n", lag, lag == 238, lag == 250, 64 * v[0], 64 * v[1],
            64 * v[2], 64 * v[3]);
  }
  // An outer lag of power 90,000 above the centre's 78,125
  for (int lag = 262; lag <= 274; lag++) {
    int re = lag == 262 ? 1200 : lag == 268 ? 1000 : lag == 272 ? 700 : 0;
    int im = lag == 268 ? 500 : lag == 272 ? 700 : 0;
    fprintf(f, "0 %d %d %d %d %d 0 0\n", lag, lag == 262, lag == 274, 64 * re, 64 * im);
  }
  // Delay 256 lies within 12 of 268, so its slot is never kept
  for (int lag = 250; lag <= 262; lag++) {
    int v = lag == 256 ? 64 * 1000 : 0;
    fprintf(f, "0 %d %d %d %d 0 %d 0\n", lag, lag == 250, lag == 262, v, v);
  }

  // Second measurements after the second head, averaged with a shift of 2
  for (int lag = 238; lag <= 250; lag++) {
    int v[4] = {0, 0, 0, 0};
    if (lag == 244) v[0] = 4400, v[1] = -2000, v[2] = -4000, v[3] = 2000;
    fprintf(f, "1 %d %d %d %d %d %d %d\n", lag, lag == 238, lag == 250, 64 * v[0], 64 * v[1],
            64 * v[2], 64 * v[3]);
  }
  // A block that lost lag 271 to a busy unit measures nothing, although its 268 is far off
  for (int lag = 262; lag <= 274; lag++)
    if (lag != 271)
      fprintf(f, "1 %d %d %d %d 0 0 0\n", lag, lag == 262, lag == 274, lag == 268 ? 64 * 9000 : 0);
  for (int lag = 262; lag <= 274; lag++) {
    int re = lag == 268 ? 1000 : lag == 272 ? 700 : 0, im = lag == 268 ? 500 : lag == 272 ? 700 : 0;
    fprintf(f, "1 %d %d %d %d %d 0 0\n", lag, lag == 262, lag == 274, 64 * re, 64 * im);
  }
  fclose(f);

  // Chip state 2 of x^8 + x^4 + x^3 + x^2 + 1 on every head. The five head chips that far lag
  // 244 puts into the window correlate with lags -19, -12 and -10 to 5, 1 and -1.
  snprintf(path, sizeof path, "%s/chest_chips.txt", dir);
  f = fopen(path, "w");
  if (!f) return 1;
  fprintf(f, "# seq taps state\n");
  for (int seq = 0; seq < 3; seq++) fprintf(f, "%d 29 2\n", seq);
  fclose(f);

  // Taps at -19 and -12, one on the image of lag 244 below the far lag, and a weak one at -10 on
  // the image of the unused lag 245
  snprintf(path, sizeof path, "%s/chest_beats.txt", dir);
  f = fopen(path, "w");
  if (!f) return 1;
  fprintf(f, "# seq lag re0 im0 re1 im1\n");
  for (int seq = 0; seq < 3; seq++)
    for (int lag = -20; lag < 235; lag++) {
      int c = lag == -19 || lag == -12 ? 800 : lag == -11 ? 400 : lag == -10 ? 40 : 0;
      c = seq == 0 ? 0 : 64 * c;
      fprintf(f, "%d %d %d 0 %d 0\n", seq, lag, c, c);
    }
  fclose(f);

  // Second head: taps -19, -12 and -10 average to 200, 200 and 10. The fit of slot 244 keeps
  // the centre fraction, since no other fraction gains more than the outer lags hold, and it
  // holds, so the slot sends 244 alone and keeps its other averages beside the pulse. Lag -11
  // does not hold the pair against 244. The fit of slot 268 does not hold (78,125 of 229,375),
  // and its centre lag alone is used. Its image 13 is 0, below the threshold, so 268 goes out on
  // antenna 1 as well, with the value 0. Far tap 244 takes rnd(5 (4000 - 2000j), 8) = 78 - 39j
  // off lag -19, 16 - 8j off -12 and -16 + 8j off -10 on antenna 0, and the negatives on
  // antenna 1, while 268 puts no chip into the window. The bias is then 1 on antenna 0 and 2 on
  // antenna 1.
  snprintf(path, sizeof path, "%s/chest_out.txt", dir);
  f = fopen(path, "w");
  if (!f) return 1;
  fprintf(f, "# seq kind antenna index pos re im noise_var taps span_warn long_echo\n");
  fprintf(f, "0 1 0 0 0 0 0 1 0 0 0\n0 1 1 0 0 0 0 1 0 0 0\n");
  static const int far_tap[2][2][3] = {{{244, 4000, -2000}, {268, 1000, 500}},
                                       {{244, -4000, 2000}, {268, 0, 0}}};
  static const int circular_tap[2][3][2] = {{{123, 39}, {185, 8}, {27, -8}},
                                             {{280, -39}, {218, -8}, {-4, 8}}};
  static const int circular_pos[3] = {-19, -12, -10};
  for (int a = 0; a < 2; a++) {
    for (int k = 0; k < 3; k++)
      fprintf(f, "1 0 %d %d %d %d %d 0 0 0 0\n", a, k, circular_pos[k], circular_tap[a][k][0],
              circular_tap[a][k][1]);
    for (int k = 0; k < 2; k++)
      fprintf(f, "1 0 %d %d %d %d %d 0 0 0 0\n", a, k + 3, far_tap[a][k][0], far_tap[a][k][1],
              far_tap[a][k][2] + (corrupt && a == 1 && k == 0));
    fprintf(f, "1 1 %d 0 0 0 0 1 5 1 0\n", a);
  }

  // Third head: slot 244 averages to 4100 - 2000j, with 30 or less on its other lags, and fits
  // at the centre fraction again, and slot 268 keeps its unfitted average, with 900 on its outer
  // lag 262. The phasor of z = 22 is 16383, which leaves every value here as it
  // was. Each slot uses one lag, so one circular tap is left: -19 at 350, and -12 of equal power
  // falls behind it. Far tap 244 takes 80 - 39j off it on antenna 0 and -78 + 39j on antenna 1,
  // and the bias is 1 and 2.
  for (int a = 0; a < 2; a++) {
    fprintf(f, "2 0 %d 0 -19 %d %d 0 0 0 0\n", a, a == 0 ? 271 : 430, a == 0 ? 39 : -39);
    fprintf(f, "2 0 %d 1 244 %d %d 0 0 0 0\n", a, a == 0 ? 4100 : -4000, a == 0 ? -2000 : 2000);
    fprintf(f, "2 0 %d 2 268 %d %d 0 0 0 0\n", a, a == 0 ? 1000 : 0, a == 0 ? 500 : 0);
    fprintf(f, "2 1 %d 0 0 0 0 1 3 1 0\n", a);
  }
  fclose(f);
  return 0;
}

// Channel-estimate fixture of a fitted pulse: a silent head that publishes 250, a block that
// holds the pulse g of fraction 13/64 plus a part o orthogonal to it on lags 247 and 253 (real
// on antenna 0, imaginary on 1), a head that sends the fit over all 23 lags, a block of g + 5 o and
// a head that sends the lags of an unfitted slot. The average then holds g + 2 o, whose fit
// leaves too much of the block out, while an average replaced by the first fit would hold only
// g + 1.25 o and fit again.
static int write_chest_pulse_fixture(const char *dir, int corrupt) {
  static double unit[HFS_FAR_FRACTIONS][HFS_FAR_BLOCK];
  static int64_t table[HFS_FAR_FRACTIONS][HFS_FAR_BLOCK];
  static double sent_unit[HFS_FAR_FRACTIONS][HFS_FAR_SENT];
  static int64_t sent[HFS_FAR_FRACTIONS][HFS_FAR_SENT];
  hfs_far_pulse(unit, table);
  hfs_far_pulse_sent(sent_unit, sent);
  const int fraction = 45, delay = 250;
  const int64_t *g = table[fraction], *h = sent[fraction];
  int64_t o[HFS_FAR_BLOCK] = {0};
  o[3] = 4 * g[9];
  o[9] = -4 * g[3];
  char path[1024];
  FILE *f = open_far_pass(dir, path, sizeof path);
  if (!f) return 1;
  for (int seq = 0; seq < 3; seq++)
    fprintf(f, "%d %d 8 7 7 20 2 64 32 0 0 0 2 64 0 1 %d 0 0 0 0 0 0 0\n", seq, 3 + seq, delay);
  fclose(f);

  snprintf(path, sizeof path, "%s/chest_far.txt", dir);
  f = fopen(path, "w");
  if (!f) return 1;
  fprintf(f, "# seq lag first last re0 im0 re1 im1\n");
  for (int seq = 0; seq < 2; seq++)
    for (int k = 0; k < HFS_FAR_BLOCK; k++) {
      long long x = 64 * (g[k] + (seq == 0 ? 1 : 5) * o[k]);
      fprintf(f, "%d %d %d %d %lld 0 0 %lld\n", seq, delay - 6 + k, k == 0,
              k == HFS_FAR_BLOCK - 1, x, x);
    }
  fclose(f);

  snprintf(path, sizeof path, "%s/chest_beats.txt", dir);
  f = fopen(path, "w");
  if (!f) return 1;
  fprintf(f, "# seq lag re0 im0 re1 im1\n");
  for (int seq = 0; seq < 3; seq++)
    for (int lag = -20; lag < 235; lag++) fprintf(f, "%d %d 0 0 0 0\n", seq, lag);
  fclose(f);

  // The first fit finds g with the amplitude rnd(sum of g^2, 14), since o adds nothing to it.
  // The second slot is unfitted and sends its centre and both neighbours, which stand out of the
  // outer lags, at their averages g. The empty window leaves every image below the threshold, so
  // every far lag wins.
  int64_t energy = 0;
  for (int k = 0; k < HFS_FAR_BLOCK; k++) energy += g[k] * g[k];
  int64_t amplitude = (energy + 8192) >> 14;
  snprintf(path, sizeof path, "%s/chest_out.txt", dir);
  f = fopen(path, "w");
  if (!f) return 1;
  fprintf(f, "# seq kind antenna index pos re im noise_var taps span_warn long_echo\n");
  fprintf(f, "0 1 0 0 0 0 0 1 0 0 0\n0 1 1 0 0 0 0 1 0 0 0\n");
  for (int a = 0; a < 2; a++) {
    for (int k = 0; k < HFS_FAR_SENT; k++) {
      long long v = (amplitude * h[k] + 8192) >> 14;
      fprintf(f, "1 0 %d %d %d %lld %lld 0 0 0 0\n", a, k, delay - HFS_FAR_SENT_HALF + k,
              a == 0 ? v : 0, a == 0 ? 0 : v);
    }
    fprintf(f, "1 1 %d 0 0 0 0 1 %d 1 0\n", a, HFS_FAR_SENT);
  }
  for (int a = 0; a < 2; a++) {
    for (int k = 5; k <= 7; k++) {
      long long v = g[k] + (corrupt && a == 1 && k == 7);
      fprintf(f, "2 0 %d %d %d %lld %lld 0 0 0 0\n", a, k - 5, delay - 6 + k, a == 0 ? v : 0,
              a == 0 ? 0 : v);
    }
    fprintf(f, "2 1 %d 0 0 0 0 1 3 1 0\n", a);
  }
  fclose(f);
  return 0;
}

// PN-removal fixture
static int write_pnr_fixture(const char *dir, int corrupt) {
  hfs_pn_t pn = {.degree = 8, .taps = 0x63, .base = 1, .pre_len = 82, .post_len = 83};
  pn.phase_count = 1;
  pn.phase_state[0] = 1;
  if (hfs_pn_init(&pn) != 0) return 1;
  const int len = 255, head = 420, margin = 20, amp = 1000, rows = HFS_BODY_LEN + len;
  const int end = HFS_BODY_LEN + margin;
  uint32_t state_this = hfs_pn_state_at(&pn, 31), state_next = hfs_pn_state_at(&pn, 150);
  int chip_this[HFS_HEAD_MAX_LEN], chip_next[HFS_HEAD_MAX_LEN];
  pn.phase_count = 2;
  pn.phase_state[0] = state_this;
  pn.phase_state[1] = state_next;
  hfs_pn_init(&pn);
  hfs_head_chips(&pn, 0, chip_this);
  hfs_head_chips(&pn, 1, chip_next);

  char path[1024];
  snprintf(path, sizeof path, "%s/pnr_job.txt", dir);
  FILE *f = fopen(path, "w");
  if (!f) return 1;
  fprintf(f, "# seq frame antenna degree pre post margin pn_taps state_this state_next cir_taps\n");
  fprintf(f, "0 9 0 8 82 83 %d %u %u %u 4\n", margin, pn.taps, state_this, state_next);
  fclose(f);

  snprintf(path, sizeof path, "%s/pnr_taps.txt", dir);
  f = fopen(path, "w");
  fprintf(f, "# seq next index pos re im\n");
  for (int next = 0; next < 2; next++)
    for (int i = 0; i < 4; i++) fprintf(f, "0 %d %d 0 %d %d\n", next, i, i ? 0 : 4 * amp, 0);
  fclose(f);

  hfs_rng_t rng;
  hfs_rng_seed(&rng, 33);
  FILE *in_file, *out_file;
  snprintf(path, sizeof path, "%s/pnr_store_in.txt", dir);
  in_file = fopen(path, "w");
  snprintf(path, sizeof path, "%s/pnr_store_out.txt", dir);
  out_file = fopen(path, "w");
  fprintf(in_file, "# seq row re im\n");
  fprintf(out_file, "# seq row re im\n");
  for (int r = 0; r < rows; r++) {
    int re, im = 0, out_re, out_im;
    if (r < margin) {
      re = amp * chip_this[r + head - margin];
      out_re = re;
    } else if (r >= end) {
      re = amp * chip_next[r - end];
      out_re = 0;
    } else {
      re = (int)(hfs_rng_next(&rng) % 16001) - 8000;
      im = (int)(hfs_rng_next(&rng) % 16001) - 8000;
      out_re = re;
    }
    out_im = im;
    if (corrupt && r == end + 5) out_re = 1;
    fprintf(in_file, "0 %d %d %d\n", r, re, im);
    fprintf(out_file, "0 %d %d %d\n", r, out_re, out_im);
  }
  fclose(in_file);
  fclose(out_file);
  return 0;
}

// Output-stream fixture: transmitted carriers of frames 1 to 8 plus noise at a given MER
static int write_axis_fixture(const char *gen_dir, const char *path, double mer_db) {
  char name[1024];
  hfs_vec_t carriers;
  snprintf(name, sizeof name, "%s/carriers.txt", gen_dir);
  if (hfs_vec_read(&carriers, name) != 0) return 1;
  FILE *f = fopen(path, "w");
  if (!f) return 1;
  hfs_rng_t rng;
  hfs_rng_seed(&rng, 77);
  double sd = sqrt(pow(10.0, -mer_db / 10.0) / 2.0), scale = sqrt((double)HFS_BODY_LEN) * 128.0;
  fprintf(f, "# cycle frame phase start last exponent csi q i\n");
  for (int frame = 1; frame <= 8; frame++)
    for (int k = 0; k < HFS_BODY_LEN; k++) {
      long row = (long)frame * HFS_BODY_LEN + k;
      if (row >= carriers.records) break;
      cplx ref = (hfs_vec_at(&carriers, row, 2) + I * hfs_vec_at(&carriers, row, 3)) *
                 hfs_qam64_norm();
      cplx v = (ref + sd * (hfs_rng_gauss(&rng) + I * hfs_rng_gauss(&rng))) * scale;
      fprintf(f, "%d %d 0 %d %d -7 0 %ld %ld\n", k, 200 + frame, k == 0, k == HFS_BODY_LEN - 1,
              lround(cimag(v)), lround(creal(v)));
    }
  fclose(f);
  hfs_vec_free(&carriers);
  return 0;
}

int main(int argc, char **argv) {
  if (argc == 2 && strcmp(argv[1], "fading") == 0) return run_fading_check();
  if (argc == 2) return run_closed_forms(argv[1]);
  if (argc == 4 && strcmp(argv[1], "gen") == 0) return run_gen_check(argv[2], atof(argv[3]), 400);
  if (argc == 5 && strcmp(argv[1], "gen") == 0)
    return run_gen_check(argv[2], atof(argv[3]), atof(argv[4]));
  if (argc == 3 && strcmp(argv[1], "metric") == 0) return run_metric_check(argv[2]);
  if (argc == 5 && strcmp(argv[1], "axis-fixture") == 0)
    return write_axis_fixture(argv[2], argv[3], atof(argv[4]));
  if (argc == 4 && strcmp(argv[1], "corr-fixture") == 0)
    return write_corr_fixture(argv[2], atoi(argv[3]));
  if (argc == 4 && strcmp(argv[1], "chest-fixture") == 0)
    return write_chest_fixture(argv[2], atoi(argv[3]));
  if (argc == 4 && strcmp(argv[1], "chest-far-fixture") == 0)
    return write_chest_far_fixture(argv[2], atoi(argv[3]));
  if (argc == 4 && strcmp(argv[1], "chest-pulse-fixture") == 0)
    return write_chest_pulse_fixture(argv[2], atoi(argv[3]));
  if (argc == 4 && strcmp(argv[1], "pnr-fixture") == 0)
    return write_pnr_fixture(argv[2], atoi(argv[3]));
  if (argc == 5 && strcmp(argv[1], "fft") == 0) return run_fft(argv[2], argv[3], argv[4]);
  fprintf(stderr,
          "usage: hfs_selftest SCRATCH_DIR | fading | gen DIR MIN_DB [MAX_DB] |\n"
          "  metric DIR | axis-fixture GEN_DIR OUT MER_DB | fft double|bittrue IN OUT |\n"
          "  corr-fixture|chest-fixture|chest-far-fixture|chest-pulse-fixture|pnr-fixture DIR CORRUPT\n");
  return 2;
}
