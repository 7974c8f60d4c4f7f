// Transforms in double precision
#include <stdlib.h>
#include <string.h>

#include "hfs_model.h"

static cplx unit_root(long num, long den, int sign) {
  long r = num % den;
  if (r < 0) r += den;
  double angle = sign * 2.0 * HFS_PI * (double)r / (double)den;
  return cos(angle) + I * sin(angle);
}

void hfs_dft(const cplx *in, cplx *out, int n, int sign) {
  for (int k = 0; k < n; k++) {
    long double complex acc = 0;
    for (int j = 0; j < n; j++) acc += in[j] * unit_root((long)j * k, n, sign);
    out[k] = (cplx)acc;
  }
}

// Factors in hardware order
static int factorize(int n, int *factor) {
  static const int order[] = {4, 3, 5, 7, 2};
  int count = 0;
  for (unsigned i = 0; i < sizeof order / sizeof order[0]; i++)
    while (n % order[i] == 0 && n > 1) {
      factor[count++] = order[i];
      n /= order[i];
    }
  for (int p = 11; n > 1; p += 2)
    while (n % p == 0) {
      factor[count++] = p;
      n /= p;
    }
  return count;
}

// Decimation in time
static void fft_level(const cplx *in, int stride, cplx *out, int n, const int *factor,
                      int sign, cplx *scratch) {
  if (n == 1) {
    out[0] = in[0];
    return;
  }

  int p = factor[0];
  int m = n / p;
  for (int q = 0; q < p; q++)
    fft_level(in + q * stride, stride * p, out + q * m, m, factor + 1, sign, scratch);

  cplx *column = scratch;
  for (int k = 0; k < m; k++) {
    for (int q = 0; q < p; q++) column[q] = out[q * m + k] * unit_root((long)q * k, n, sign);
    for (int r = 0; r < p; r++) {
      cplx acc = 0;
      for (int q = 0; q < p; q++) acc += column[q] * unit_root((long)q * r, p, sign);
      out[r * m + k] = acc;
    }
  }
}

void hfs_fft(const cplx *in, cplx *out, int n, int sign) {
  int factor[32];
  factorize(n, factor);
  cplx *scratch = malloc(sizeof(cplx) * (size_t)n);
  cplx *copy = malloc(sizeof(cplx) * (size_t)n);
  memcpy(copy, in, sizeof(cplx) * (size_t)n);
  fft_level(copy, 1, out, n, factor, sign, scratch);
  free(copy);
  free(scratch);
}
