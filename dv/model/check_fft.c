// FFT checker
#include <stdlib.h>

#include "hfs_bittrue.h"
#include "hfs_check.h"

#define FFT_N HFS_BODY_LEN

int hfs_check_fft(const char *dir) {
  hfs_report_t report;
  hfs_report_init(&report, "fft");
  hfs_vec_t vec, jobs;
  int f[9], jf[5];
  if (hfs_load(&report, &vec, dir, "fft_vectors.txt",
               "job kind headroom point in_re in_im out_re out_im exponent", f) ||
      hfs_load(&report, &jobs, dir, "fft_jobs.txt", "job kind headroom exponent cycles", jf))
    return hfs_report_finish(&report);

  if (vec.records % FFT_N != 0 || vec.records / FFT_N != jobs.records) {
    hfs_error(&report, "fft_vectors.txt holds %ld records for %ld jobs of %d points", vec.records,
              jobs.records, FFT_N);
    return hfs_report_finish(&report);
  }
  if (jobs.records == 0) hfs_error(&report, "fft_jobs.txt holds no job");

  static int32_t re[FFT_N], im[FFT_N];
  static cplx x[FFT_N], y[FFT_N];
  double worst_sqnr = 1e9;
  for (long job = 0; job < jobs.records; job++) {
    long base = job * FFT_N;
    int headroom = (int)hfs_vec_at(&jobs, job, jf[2]);
    int bad_layout = hfs_vec_at(&jobs, job, jf[0]) != job;
    for (int n = 0; n < FFT_N; n++) {
      long r = base + n;
      bad_layout |= hfs_vec_at(&vec, r, f[0]) != job || hfs_vec_at(&vec, r, f[3]) != n ||
                    hfs_vec_at(&vec, r, f[1]) != hfs_vec_at(&jobs, job, jf[1]) ||
                    hfs_vec_at(&vec, r, f[2]) != headroom;
      re[n] = (int32_t)hfs_vec_at(&vec, r, f[4]);
      im[n] = (int32_t)hfs_vec_at(&vec, r, f[5]);
      x[n] = re[n] + I * im[n];
    }
    if (bad_layout) {
      hfs_error(&report, "job %ld: records out of order or fields differ from fft_jobs.txt", job);
      continue;
    }

    int exponent;
    if (hfs_bt_fft(re, im, headroom, &exponent, NULL) != 0) {
      hfs_error(&report, "job %ld: headroom %d out of range", job, headroom);
      continue;
    }
    if (hfs_bt_fft_overflows)
      printf("  job %ld: the model overflows 16 bits %d times (input breaks its headroom claim?)\n",
             job, hfs_bt_fft_overflows);

    report.compared++;
    if (hfs_vec_at(&jobs, job, jf[3]) != exponent)
      hfs_mismatch(&report, job, "fft_jobs.txt exponent", exponent, hfs_vec_at(&jobs, job, jf[3]));
    for (int k = 0; k < FFT_N; k++) {
      long r = base + k;
      report.compared += 3;
      if (hfs_vec_at(&vec, r, f[6]) != re[k])
        hfs_mismatch(&report, r, "out_re", re[k], hfs_vec_at(&vec, r, f[6]));
      if (hfs_vec_at(&vec, r, f[7]) != im[k])
        hfs_mismatch(&report, r, "out_im", im[k], hfs_vec_at(&vec, r, f[7]));
      if (hfs_vec_at(&vec, r, f[8]) != exponent)
        hfs_mismatch(&report, r, "exponent", exponent, hfs_vec_at(&vec, r, f[8]));
    }

    // SQNR against double
    hfs_fft(x, y, FFT_N, -1);
    double signal = 0, noise = 0;
    int seen_exponent = (int)hfs_vec_at(&jobs, job, jf[3]);
    for (int k = 0; k < FFT_N; k++) {
      long r = base + k;
      cplx z = ldexp(1.0, seen_exponent) * (hfs_vec_at(&vec, r, f[6]) + I * hfs_vec_at(&vec, r,
                                                                                       f[7]));
      signal += creal(y[k] * conj(y[k]));
      noise += creal((z - y[k]) * conj(z - y[k]));
    }
    double sqnr = noise > 0 ? 10.0 * log10(signal / noise) : 400.0;
    if (signal > 0 && sqnr < worst_sqnr) worst_sqnr = sqnr;
    printf("  job %ld: kind %lld headroom %d exponent %d cycles %lld SQNR %.2f dB\n", job,
           (long long)hfs_vec_at(&jobs, job, jf[1]), headroom, exponent,
           (long long)hfs_vec_at(&jobs, job, jf[4]), sqnr);
  }
  if (jobs.records > 0) printf("fft: %ld jobs, lowest SQNR %.2f dB\n", jobs.records, worst_sqnr);
  hfs_vec_free(&vec);
  hfs_vec_free(&jobs);
  return hfs_report_finish(&report);
}
