// Bit-true functions of the units
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hfs_bittrue.h"
#include "hfs_fixed.h"
#include "hfs_model.h"

// CORDIC
static const int64_t atan_table32[24] = {
    536870912, 316933406, 167458907, 85004756, 42667331, 21354465, 10679838, 5340245,
    2670163,   1335087,   667544,    333772,   166886,   83443,    41722,    20861,
    10430,     5215,      2608,      1304,     652,      326,      163,      81};

int hfs_bt_cordic_kinv(int width) {
  double gain = 1;
  for (int i = 0; i < width; i++) gain *= sqrt(1.0 + ldexp(1.0, -2 * i));
  return (int)lround(65536.0 / gain);
}

int hfs_bt_cordic(const hfs_cordic_t *cfg, int vector, int32_t in_x, int32_t in_y, int32_t in_angle,
                  int32_t *out_x, int32_t *out_y, int32_t *out_angle) {
  const int gx = 4, gz = 4;
  int w = cfg->width, a = cfg->angle_w;
  int xy_bits = w + 2 + gx, z_bits = a + gz;
  if (w < 4 || w > 24 || a < 4 || a + gz > 31) return -1;

  int64_t x = (int64_t)in_x * (1 << gx);
  int64_t y = (int64_t)in_y * (1 << gx);
  int64_t z;
  if (!vector) {
    int64_t angle = hfs_wrap(in_angle, a);
    z = hfs_wrap(angle * (1 << gz), z_bits);
    int top = (int)(((uint64_t)angle >> (a - 2)) & 3);
    if (top == 1 || top == 2) {
      x = -x;
      y = -y;
      z = hfs_wrap(z + (1ll << (z_bits - 1)), z_bits);
    }
  } else if (in_x < 0) {
    x = -x;
    y = -y;
    z = -(1ll << (z_bits - 1));
  } else {
    z = 0;
  }

  for (int i = 0; i < w; i++) {
    int64_t t = (atan_table32[i] + (1ll << (31 - z_bits))) >> (32 - z_bits);
    int d = vector ? (y < 0 ? 1 : -1) : (z >= 0 ? 1 : -1);
    int64_t nx = x - d * (y >> i);
    int64_t ny = y + d * (x >> i);
    x = hfs_wrap(nx, xy_bits);
    y = hfs_wrap(ny, xy_bits);
    z = hfs_wrap(z - d * t, z_bits);
  }

  int64_t kinv = hfs_bt_cordic_kinv(w);
  *out_x = (int32_t)hfs_sat((x * kinv + (1ll << (15 + gx))) >> (16 + gx), w);
  *out_y = (int32_t)hfs_sat((y * kinv + (1ll << (15 + gx))) >> (16 + gx), w);
  *out_angle = (int32_t)hfs_wrap((z + (1ll << (gz - 1))) >> gz, a);
  return 0;
}

int hfs_bt_cordic_rotate(int32_t x, int32_t y, int angle, int32_t *out_x, int32_t *out_y) {
  static const hfs_cordic_t cfg = {16, 16};
  int32_t residual;
  return hfs_bt_cordic(&cfg, 0, x, y, angle, out_x, out_y, &residual);
}

// FFT passes
#define FFT_N 3780
#define FFT_QUARTER 945

typedef struct {
  int64_t r, i;
} bt_cplx_t;

static int64_t round_shift(int64_t v, int n) {
  if (n <= 0) return v * (1ll << -n);
  return (v + (1ll << (n - 1))) >> n;
}

static bt_cplx_t add(bt_cplx_t a, bt_cplx_t b) { return (bt_cplx_t){a.r + b.r, a.i + b.i}; }
static bt_cplx_t sub(bt_cplx_t a, bt_cplx_t b) { return (bt_cplx_t){a.r - b.r, a.i - b.i}; }
static bt_cplx_t times4(bt_cplx_t a) { return (bt_cplx_t){4 * a.r, 4 * a.i}; }
static bt_cplx_t times_j(bt_cplx_t a) { return (bt_cplx_t){-a.i, a.r}; }

static bt_cplx_t mul_m(int64_t c, bt_cplx_t v) {
  return (bt_cplx_t){round_shift(c * v.r, 14), round_shift(c * v.i, 14)};
}

static bt_cplx_t mul_j(int64_t c, bt_cplx_t v) {
  return (bt_cplx_t){round_shift(c * v.i, 14), round_shift(-c * v.r, 14)};
}

static int64_t twiddle_cos[FFT_QUARTER], twiddle_sin[FFT_QUARTER];

static void twiddle_init(void) {
  static int ready;
  if (ready) return;
  for (int i = 0; i < FFT_QUARTER; i++) {
    twiddle_cos[i] = lround(65536.0 * cos(2.0 * HFS_PI * i / FFT_N));
    twiddle_sin[i] = lround(65536.0 * sin(2.0 * HFS_PI * i / FFT_N));
  }
  ready = 1;
}

static bt_cplx_t twiddle(int e) {
  int d = e / FFT_QUARTER, r = e - FFT_QUARTER * d;
  int64_t c = twiddle_cos[r], s = twiddle_sin[r];
  switch (d) {
    case 0: return (bt_cplx_t){c, -s};
    case 1: return (bt_cplx_t){-s, -c};
    case 2: return (bt_cplx_t){-c, s};
    default: return (bt_cplx_t){s, c};
  }
}

static void kernel(int p, const bt_cplx_t *u, bt_cplx_t *y) {
  if (p == 4) {
    bt_cplx_t t0 = add(u[0], u[2]), t1 = sub(u[0], u[2]);
    bt_cplx_t t2 = add(u[1], u[3]), t3 = sub(u[1], u[3]);
    y[0] = times4(add(t0, t2));
    y[1] = times4(sub(t1, times_j(t3)));
    y[2] = times4(sub(t0, t2));
    y[3] = times4(add(t1, times_j(t3)));
  } else if (p == 3) {
    bt_cplx_t t1 = add(u[1], u[2]), t2 = sub(u[1], u[2]);
    y[0] = times4(add(u[0], t1));
    bt_cplx_t s1 = add(times4(u[0]), mul_m(-32768, t1));
    bt_cplx_t m2 = mul_j(56756, t2);
    y[1] = add(s1, m2);
    y[2] = sub(s1, m2);
  } else if (p == 5) {
    bt_cplx_t s1 = add(u[1], u[4]), s2 = sub(u[1], u[4]);
    bt_cplx_t s3 = add(u[2], u[3]), s4 = sub(u[2], u[3]);
    bt_cplx_t s5 = add(s1, s3), s6 = sub(s1, s3), s7 = add(s2, s4);
    y[0] = times4(add(u[0], s5));
    bt_cplx_t m1 = mul_m(-16384, s5), m2 = mul_m(36636, s6), m3 = mul_j(38521, s7);
    bt_cplx_t m4 = mul_j(-100850, s4), m5 = mul_j(23807, s2);
    bt_cplx_t s8 = add(times4(u[0]), m1), s9 = add(s8, m2), s10 = sub(s8, m2);
    bt_cplx_t s11 = add(m3, m4), s12 = add(m3, m5);
    y[1] = add(s9, s12);
    y[2] = add(s10, s11);
    y[3] = sub(s10, s11);
    y[4] = sub(s9, s12);
  } else {
    bt_cplx_t s1 = add(u[1], u[6]), s2 = sub(u[1], u[6]);
    bt_cplx_t s3 = add(u[4], u[3]), s4 = sub(u[4], u[3]);
    bt_cplx_t s5 = add(u[2], u[5]), s6 = sub(u[2], u[5]);
    bt_cplx_t s7 = add(s1, s3), s8 = add(s7, s5), s10 = sub(s1, s3);
    bt_cplx_t s11 = sub(s3, s5), s12 = sub(s5, s1);
    bt_cplx_t s13 = add(s2, s4), s14 = add(s13, s6), s15 = sub(s2, s4);
    bt_cplx_t s16 = sub(s4, s6), s17 = sub(s6, s2);
    y[0] = times4(add(u[0], s8));
    bt_cplx_t m1 = mul_m(-10923, s8), m2 = mul_m(51784, s10), m3 = mul_m(3660, s11);
    bt_cplx_t m4 = mul_m(48123, s12);
    bt_cplx_t m5 = mul_j(28899, s14), m6 = mul_j(22339, s15), m7 = mul_j(-34994, s16);
    bt_cplx_t m8 = mul_j(57334, s17);
    bt_cplx_t s18 = add(times4(u[0]), m1);
    bt_cplx_t s19 = add(add(s18, m2), m3), s20 = sub(sub(s18, m2), m4);
    bt_cplx_t s21 = add(sub(s18, m3), m4);
    bt_cplx_t s22 = add(add(m5, m6), m7), s23 = sub(sub(m5, m6), m8);
    bt_cplx_t s24 = add(sub(m5, m7), m8);
    y[1] = add(s19, s22);
    y[6] = sub(s19, s22);
    y[2] = add(s20, s23);
    y[5] = sub(s20, s23);
    y[3] = sub(s21, s24);
    y[4] = add(s21, s24);
  }
}

static int64_t abs64(int64_t v) { return v < 0 ? -v : v; }

static int headroom_of(const bt_cplx_t *z) {
  uint64_t o = 0;
  for (int k = 0; k < FFT_N; k++) {
    int64_t a = abs64(z[k].r), b = abs64(z[k].i);
    int64_t v = (a > b ? a : b) + (a > b ? b : a) / 2;
    o |= (uint64_t)v;
  }
  return 15 - hfs_bit_length(o);
}

int hfs_bt_fft_overflows;

int hfs_bt_fft(int32_t *re, int32_t *im, int headroom, int *exponent, int *pass_shift) {
  static const int radix[6] = {4, 3, 3, 3, 5, 7};
  static const int growth[6] = {3, 2, 2, 2, 3, 3};
  static bt_cplx_t buffer[2][FFT_N];
  twiddle_init();
  hfs_bt_fft_overflows = 0;
  if (headroom < 0 || headroom > 15) return -1;

  for (int n = 0; n < FFT_N; n++) buffer[0][n] = (bt_cplx_t){re[n], im[n]};
  int h = headroom - 1;
  int e = 0;
  int stride = FFT_N;
  for (int t = 0; t < 6; t++) {
    int p = radix[t];
    stride /= p;
    int s = stride, count = FFT_N / p;
    int shift = growth[t] + 4 - h;
    const bt_cplx_t *src = buffer[t & 1];
    bt_cplx_t *dst = buffer[(t + 1) & 1];
    for (int b = 0; b < count; b++) {
      int j = b % s, q = b / s;
      bt_cplx_t u[7], y[7];
      for (int l = 0; l < p; l++) {
        bt_cplx_t a = src[j + s * (p * q + l)];
        bt_cplx_t w = twiddle(l * q * s);
        u[l] = (bt_cplx_t){round_shift(a.r * w.r - a.i * w.i, 14),
                           round_shift(a.r * w.i + a.i * w.r, 14)};
      }
      kernel(p, u, y);
      for (int k = 0; k < p; k++) {
        bt_cplx_t z = {round_shift(y[k].r, shift), round_shift(y[k].i, shift)};
        if (z.r < -32768 || z.r > 32767 || z.i < -32768 || z.i > 32767) hfs_bt_fft_overflows++;
        dst[b + k * count] = z;
      }
    }
    if (pass_shift) pass_shift[t] = shift;
    e += growth[t] - h;
    h = headroom_of(dst);
  }

  for (int n = 0; n < FFT_N; n++) {
    re[n] = (int32_t)buffer[0][n].r;
    im[n] = (int32_t)buffer[0][n].i;
  }
  *exponent = e;
  return 0;
}

// Resampler
static const int32_t rsmp_aa_coef[HFS_BT_RSMP_AA_TAPS] = {53,   0, -262, 0,   1236, 2048,
                                                          1236, 0, -262, 0,   53};

void hfs_bt_rsmp_reset(hfs_bt_rsmp_t *rsmp, int antennas, uint32_t nominal, int fir_taps,
                       const int32_t *coef) {
  memset(rsmp, 0, sizeof *rsmp);
  rsmp->antennas = antennas;
  rsmp->nominal = nominal;
  rsmp->half_span = fir_taps >> 1 > 64 ? 64 : fir_taps >> 1;
  for (int d = 0; d <= rsmp->half_span; d++) rsmp->coef[d] = coef[d];
  rsmp->latest_break = -1;
  rsmp->position = 1ull << 30;
  rsmp->rate = nominal;
  rsmp->previous_top = -1;
  rsmp->last_mark = -1;
}

// One pop through the anti-alias filter. A break clears the filter history first.
void hfs_bt_rsmp_push(hfs_bt_rsmp_t *rsmp, const int32_t *re, const int32_t *im, int brk) {
  long slot = rsmp->samples % HFS_BT_RSMP_RING;
  if (brk) rsmp->latest_break = rsmp->samples;
  rsmp->last_break[slot] = rsmp->latest_break;
  for (int a = 0; a < rsmp->antennas; a++) {
    for (int c = 0; c < 2; c++) {
      int32_t *history = rsmp->history[a][c];
      if (brk) memset(history, 0, sizeof rsmp->history[a][c]);
      memmove(history + 1, history, sizeof(int32_t) * (HFS_BT_RSMP_AA_TAPS - 1));
      history[0] = c == 0 ? re[a] : im[a];
      int64_t acc = 0;
      for (int k = 0; k < HFS_BT_RSMP_AA_TAPS; k++) acc += (int64_t)rsmp_aa_coef[k] * history[k];
      rsmp->y[a][c][slot] = (int32_t)hfs_sat((acc + (1 << 11)) >> 12, 12);
    }
  }
  rsmp->samples++;
}

// An update of kind 0 (timing) or 1 (carrier), in the order the unit receives it. A pending
// update of the same kind is replaced.
int hfs_bt_rsmp_update(hfs_bt_rsmp_t *rsmp, int kind, uint32_t apply_at, int64_t value,
                       int64_t step) {
  int32_t ahead = (int32_t)(apply_at - (uint32_t)(rsmp->h >> 1));
  if (ahead < 0 || (ahead == 0 && (rsmp->h & 1))) return HFS_BT_RSMP_BEHIND;
  int replaced = rsmp->pending[kind];
  rsmp->pending[kind] = 1;
  rsmp->next[kind] = (hfs_bt_rsmp_upd_t){apply_at, value, step};
  return replaced ? HFS_BT_RSMP_REPLACED : HFS_BT_RSMP_OK;
}

static int32_t rsmp_farrow(int32_t a, int32_t b, int32_t c, int32_t d, int64_t m) {
  int64_t d3 = (d - a) + 3 * (b - c);
  int64_t d2 = 3 * (a + c - 2 * b);
  int64_t d1 = 3 * (2 * c - b) - (2 * a + d);
  int64_t v2 = 4 * d2 + ((m * d3) >> 14);
  int64_t v1 = 4 * d1 + ((m * v2) >> 16);
  int64_t v0 = (m * v1) >> 16;
  int64_t t = b * (1ll << 18) + v0 * 10923;
  return (int32_t)((t + (1 << 14)) >> 15);
}

// The next half sample. Nothing changes unless it returns HFS_BT_RSMP_OK, so after
// HFS_BT_RSMP_NEED_INPUT the caller pushes the next pop and asks again.
int hfs_bt_rsmp_half(hfs_bt_rsmp_t *rsmp, hfs_bt_rsmp_out_t *out) {
  long h = rsmp->h;
  uint32_t symbol = (uint32_t)(h >> 1);
  int even = (h & 1) == 0;
  int take_timing = even && rsmp->pending[0] && rsmp->next[0].apply_at == symbol;
  int take_carrier = even && rsmp->pending[1] && rsmp->next[1].apply_at == symbol;

  // Timing NCO
  uint64_t position = rsmp->position;
  uint32_t rate = rsmp->rate;
  int64_t step_high = 0;
  if (take_timing) {
    const hfs_bt_rsmp_upd_t *u = &rsmp->next[0];
    rate = (uint32_t)u->value;
    if (h > 0) {
      step_high = (int64_t)(((uint64_t)u->step >> 15) & 0xffff);
      if (step_high >= 32768) step_high -= 65536;
      position += (uint64_t)((int64_t)rate + 2 * step_high * (int64_t)(rate >> 16));
    }
  } else if (h > 0) {
    position += rate;
  }

  // Carrier NCO, turned by the carrier advance over a timing step
  int32_t freq = take_carrier ? (int32_t)rsmp->next[1].value : rsmp->freq;
  uint32_t psi = rsmp->psi;
  if (h > 0) {
    psi -= (uint32_t)freq;
    psi -= (uint32_t)(2 * (int64_t)(freq >> 16) * step_high);
  }

  long n = (long)(position >> 30);
  int64_t m = (int64_t)((position & ((1u << 30) - 1)) >> 14);
  long top = n + 2;
  if (top >= rsmp->samples) return HFS_BT_RSMP_NEED_INPUT;
  if (rsmp->samples - (n - 1) > HFS_BT_RSMP_RING) return HFS_BT_RSMP_RING_FULL;

  // Interpolation and derotation
  long brk = rsmp->last_break[top % HFS_BT_RSMP_RING];
  int marked = brk > rsmp->previous_top;
  int32_t u[2][2];
  int angle = (int)(psi >> 16);
  for (int a = 0; a < rsmp->antennas; a++) {
    int32_t tap[2][4];
    for (int t = 0; t < 4; t++) {
      long index = n - 1 + t;
      for (int c = 0; c < 2; c++)
        tap[c][t] = brk > index ? 0 : rsmp->y[a][c][index % HFS_BT_RSMP_RING];
    }
    int32_t yr = rsmp_farrow(tap[0][0], tap[0][1], tap[0][2], tap[0][3], m);
    int32_t yi = rsmp_farrow(tap[1][0], tap[1][1], tap[1][2], tap[1][3], m);
    if (hfs_bt_cordic_rotate(yr, yi, angle, &u[a][0], &u[a][1]) != 0) return HFS_BT_RSMP_NO_CORDIC;
  }

  // The update and the sample are taken
  if (take_timing) rsmp->pending[0] = 0;
  if (take_carrier) rsmp->pending[1] = 0;
  rsmp->position = position;
  rsmp->rate = rate;
  rsmp->freq = freq;
  rsmp->psi = psi;
  rsmp->previous_top = top;
  int previous_marked = h > 0 && rsmp->last_mark == h - 1;
  if (marked) rsmp->last_mark = h;

  // Matched filter over the derotated history, flushed before the latest mark
  out->h = h;
  out->marked = marked;
  out->sym_brk = even && (marked || previous_marked);
  for (int a = 0; a < rsmp->antennas; a++) {
    int64_t acc[2] = {0, 0};
    for (int c = 0; c < 2; c++) {
      rsmp->u[a][c][h % HFS_BT_RSMP_FIR_LEN] = u[a][c];
      for (int k = 0; k < HFS_BT_RSMP_FIR_LEN; k++) {
        int distance = k > 64 ? k - 64 : 64 - k;
        if (h - k < 0 || h - k < rsmp->last_mark || distance > rsmp->half_span) continue;
        acc[c] += rsmp->coef[distance] * rsmp->u[a][c][(h - k) % HFS_BT_RSMP_FIR_LEN];
      }
    }
    out->re[a] = (int32_t)hfs_sat((acc[0] + (1 << 14)) >> 15, 16);
    out->im[a] = (int32_t)hfs_sat((acc[1] + (1 << 14)) >> 15, 16);
  }
  rsmp->h = h + 1;
  return HFS_BT_RSMP_OK;
}

// Tracking loops
#define TRK_WIDE_FINE 2
#define TRK_WIDE_TIMING 3
#define TRK_SETTLE_SYMS 64
#define TRK_PAIR_SLACK 3
#define TRK_PAIR_SPAN 65535

enum { TRK_COARSE, TRK_WRAP, TRK_PEAK, TRK_ALIAS, TRK_DRIFT };

static int32_t trk_angle(int64_t x, int64_t y) {
  static const hfs_cordic_t cfg = {24, 16};
  while (x < -(1 << 20) || x > (1 << 20) - 1 || y < -(1 << 20) || y > (1 << 20) - 1) {
    x >>= 1;
    y >>= 1;
  }
  int32_t ox, oy, angle;
  hfs_bt_cordic(&cfg, 1, (int32_t)x, (int32_t)y, 0, &ox, &oy, &angle);
  return angle;
}

static int64_t trk_clip(int64_t v, int64_t lo, int64_t hi) { return v < lo ? lo : v > hi ? hi : v; }

// Offset of one path from the detector quotient, through the inverse of the detector curve
static int64_t trk_reading(int64_t quotient) {
  int64_t w = trk_clip(quotient, -40960, 40960);
  int64_t w2 = (w * w) >> 16, w3 = (w2 * w) >> 16, w5 = (w2 * w3) >> 16;
  return w - ((11 * w3) >> 4) + (w5 >> 1);
}

void hfs_bt_trk_reset(hfs_bt_trk_t *trk, const hfs_bt_trk_cfg_t *cfg) {
  memset(trk, 0, sizeof *trk);
  trk->cfg = *cfg;
  trk->carrier_at = -1;
  trk->timing_at = -1;
  trk->fine_wide = TRK_WIDE_FINE;
  trk->timing_wide = TRK_WIDE_TIMING;
}

// Fine update from the pair phase phi over distance symbols, the pair starting at start
static void trk_fine(const hfs_bt_trk_t *trk, int source, int64_t seq, uint32_t apply_at,
                     int32_t phi, int32_t distance, uint32_t start, hfs_bt_trk_upd_t *update) {
  const hfs_bt_trk_cfg_t *cfg = &trk->cfg;

  // Full gain only away from the ends of the fine range, where an aliased reading is likely
  int wide = (trk->fine_wide || source == HFS_BT_TRK_DRIFT_FIRST) && llabs(phi) < (1 << 14);

  // The symbols between the start of the pair and the latest carrier update ran under the word
  // before it, so their share of the phase is put back
  int64_t span = trk->carrier_at < 0 ? 0 : (int32_t)((uint32_t)trk->carrier_at - start);
  if (span < 0 || span >= 8192) span = 0;
  int64_t change = trk_clip((int32_t)(trk->w_before - trk->w), -(1 << 23), (1 << 23) - 1);
  int64_t e = ((int64_t)phi * 32768 + span * change) / distance;

  // Once settled, the loop narrows by narrow_shift
  int narrow = cfg->narrow_shift != 0 && trk->settled >= cfg->narrow_after;
  int shift = wide ? 0 : narrow ? cfg->dpll_shift + cfg->narrow_shift : cfg->dpll_shift;
  int64_t dw = e >> (shift > 31 ? 31 : shift);
  *update = (hfs_bt_trk_upd_t){.kind = HFS_BT_TRK_CARRIER,
                               .source = source,
                               .seq = seq,
                               .apply_at = apply_at,
                               .value = (int32_t)(trk->w + (uint32_t)dw),
                               .wide = wide};
}

// The updates of one record, carrier first: 0, 1 or 2 of them, or -1 with the reason in error
int hfs_bt_trk_measure(hfs_bt_trk_t *trk, const int64_t *v, hfs_bt_trk_upd_t *updates,
                       const char **error) {
  static char message[96];
  const hfs_bt_trk_cfg_t *cfg = &trk->cfg;
  int64_t seq = v[0];
  int kind = (int)v[1];
  uint32_t apply_at = (uint32_t)v[2] + (uint32_t)cfg->apply_offset;
  const int64_t *value = v + 11, *value_next = v + 15, *early = v + 19, *late = v + 23;
  int count = 0;

  // Coarse measurement or wrap step
  if (kind == TRK_COARSE || kind == TRK_WRAP) {
    int64_t d = v[9];
    trk->fine_wide = TRK_WIDE_FINE;
    trk->settled = 0;
    trk->drift_started = 0;
    trk->timing_wide = TRK_WIDE_TIMING;
    trk->ref_ok = 0;
    if (d < 1) {
      snprintf(message, sizeof message, "delay %lld", (long long)d);
      *error = message;
      return -1;
    }
    int64_t dw;
    if (kind == TRK_COARSE)
      dw = ((int64_t)trk_angle(value[0], value[1]) * 32768) / d;
    else
      dw = v[10] ? -((1ll << 31) / d) : (1ll << 31) / d;
    updates[count++] = (hfs_bt_trk_upd_t){.kind = HFS_BT_TRK_CARRIER,
                                          .source = HFS_BT_TRK_COARSE,
                                          .seq = seq,
                                          .apply_at = apply_at,
                                          .value = (int32_t)(trk->w + (uint32_t)dw)};
    return count;
  }

  // Frame-rate alias: products summed over the alias heads, whole frame-rate steps at the last
  if (kind == TRK_ALIAS) {
    if (v[3]) trk->alias_r = trk->alias_i = trk->alias_span = trk->alias_reports = 0;
    trk->alias_span += v[8];
    trk->alias_reports++;
    for (int a = 0; a < 2; a++) {
      int64_t pr = value_next[2 * a] >> 8, pi = value_next[2 * a + 1] >> 8;
      int64_t cr = value[2 * a] >> 8, ci = value[2 * a + 1] >> 8;
      trk->alias_r = hfs_wrap(trk->alias_r + pr * cr + pi * ci, 38);
      trk->alias_i = hfs_wrap(trk->alias_i + pr * ci - pi * cr, 38);
    }
    if (!v[10]) return count;

    // Heads of one check can have different spans, so the phase is scaled by their mean
    int64_t frame_len = v[6], span = trk->alias_span, reports = trk->alias_reports;
    int32_t theta = trk_angle(trk->alias_r, trk->alias_i);
    trk->alias_r = trk->alias_i = trk->alias_span = trk->alias_reports = 0;
    if (frame_len < 1 || span < 1) {
      *error = "alias report without frame or head length";
      return -1;
    }
    int64_t k = (((2 * llabs(theta) * frame_len * reports) / span + (1 << 15)) >> 16) & 31;
    int64_t dw = k * ((1ll << 31) / frame_len);
    if (theta < 0) dw = -dw;
    if (k != 0)
      updates[count++] = (hfs_bt_trk_upd_t){.kind = HFS_BT_TRK_CARRIER,
                                            .source = HFS_BT_TRK_ALIAS,
                                            .seq = seq,
                                            .apply_at = apply_at,
                                            .value = (int32_t)(trk->w + (uint32_t)dw)};
    return count;
  }

  // A loop uses a measurement only once its previous update has reached the symbols,
  // TRK_SETTLE_SYMS before its place
  int fine_fresh = trk->carrier_at < 0 ||
                   (int32_t)((uint32_t)v[4] - (uint32_t)trk->carrier_at) >= TRK_SETTLE_SYMS;

  // Frame-to-frame phase over every path from the channel estimate, between two CIR windows
  if (kind == TRK_DRIFT) {
    int32_t distance = (int32_t)((uint32_t)v[4] - trk->drift_pos);
    if (v[3] && trk->have_drift && cfg->drift_enable && cfg->fine_enable && distance >= 1 &&
        distance <= 8191 && fine_fresh)
      trk_fine(trk, trk->drift_started ? HFS_BT_TRK_DRIFT : HFS_BT_TRK_DRIFT_FIRST, seq, apply_at,
               trk_angle(value[0], value[1]), distance, trk->drift_pos, &updates[count++]);
    if (!v[3]) trk->drift_started = 0;
    trk->have_drift = 1;
    trk->drift_locked = (int)v[3];
    trk->drift_pos = (uint32_t)v[4];
    return count;
  }
  if (kind != TRK_PEAK) {
    snprintf(message, sizeof message, "kind %d", kind);
    *error = message;
    return -1;
  }

  // Fine offset, left to the drift reports while they arrive in lock
  int32_t distance = (int32_t)((uint32_t)v[4] - trk->prev_pos);
  int timing_fresh = trk->timing_at < 0 ||
                     (int32_t)((uint32_t)v[4] - (uint32_t)trk->timing_at) >= TRK_SETTLE_SYMS;
  int drift_active = cfg->drift_enable && trk->have_drift && trk->drift_locked &&
                     (int32_t)((uint32_t)v[4] - trk->drift_pos) < 8192;
  if (v[3] && trk->have_prev && cfg->fine_enable && distance >= 1 && distance <= 8191 &&
      fine_fresh && !drift_active) {
    int64_t xr = 0, xi = 0;
    for (int a = 0; a < 2; a++) {
      int64_t pr = trk->prev_re[a] >> 8, pi = trk->prev_im[a] >> 8;
      int64_t cr = value[2 * a] >> 8, ci = value[2 * a + 1] >> 8;
      xr += pr * cr + pi * ci;
      xi += pr * ci - pi * cr;
    }
    trk_fine(trk, HFS_BT_TRK_FINE, seq, apply_at, trk_angle(xr, xi), distance, trk->prev_pos,
             &updates[count++]);
  }
  for (int a = 0; a < 2; a++) {
    trk->prev_re[a] = value_next[2 * a];
    trk->prev_im[a] = value_next[2 * a + 1];
  }
  trk->prev_pos = (uint32_t)v[5];
  trk->have_prev = 1;

  // Every peak report adds its nominal distance to the reference span
  trk->ref_span = (uint32_t)(trk->ref_span + (uint32_t)v[9]);
  if (!v[3] || v[9] == 0) trk->ref_ok = 0;

  // Timing loop on the complex neighbours of the reference lag. An unpaired report restarts
  // the settling and is measured as the aligning one.
  if (!v[3]) trk->timing_wide = TRK_WIDE_TIMING;
  if (cfg->timing_enable && timing_fresh) {
    int64_t num = 0;
    for (int k = 0; k < 4; k++) num += (value[k] >> 8) * ((late[k] >> 8) - (early[k] >> 8));
    int sh = hfs_bit_length((uint64_t)v[7]) - 16;
    if (sh < 0) sh = 0;
    int64_t numq = num >> sh, den = v[7] >> sh, quotient = 0;
    if (den > 0) {
      quotient = (llabs(numq) * 25721) / den;
      if (numq < 0) quotient = -quotient;
    }
    int64_t delta = trk_clip(quotient, -32767, 32767), reading = trk_reading(quotient);
    int reads = v[7] != 0 && (v[6] != 0 || v[8] != 0);

    // Settled gains, or full gain with I left alone
    int64_t integral = trk->integral, lead = 0, step;
    if (trk->timing_wide) {
      step = trk_clip(delta * 32768, -(1ll << 30), (1ll << 30) - 1);
    } else {
      integral = (int32_t)(trk->integral + ((delta * 16384) >> cfg->ki_shift));
      step = trk_clip((delta * 32768) >> cfg->kp_shift, -(1ll << 30), (1ll << 30) - 1);
    }

    // Drift pair against the reference report, on the second and third full-gain updates
    int64_t span = (uint32_t)v[4] - trk->ref_pos;
    int64_t slip = (int32_t)((uint32_t)span - trk->ref_span);
    if (trk->timing_wide && trk->timing_wide != TRK_WIDE_TIMING && trk->ref_ok && v[3] && reads &&
        span >= 1 && span <= TRK_PAIR_SPAN && llabs(slip) <= TRK_PAIR_SLACK) {
      int applied = trk->timing_at >= 0 &&
                    (int32_t)((uint32_t)trk->timing_at - trk->ref_pos) > 0;
      int64_t moved = slip * 65536 + reading +
                      (applied ? trk->timing_step - trk->timing_lead : 0) - trk->ref_reading;
      int64_t rate = (trk_clip(llabs(moved), 0, (1 << 18) - 1) * 65536) / span;
      rate = trk_clip(moved < 0 ? -rate : rate, -((1 << 23) - 1), (1 << 23) - 1);
      int64_t ahead = trk_clip((int32_t)(apply_at - (uint32_t)v[4]), 0, 8191);
      lead = (rate * ahead) >> 16;
      integral = (int32_t)(trk->integral + ((rate * (int64_t)(cfg->nominal >> 16)) >> 16));
      step = trk_clip((reading + lead) * 32768, -(1ll << 30), (1ll << 30) - 1);
    }

    // The measured report becomes the reference, whether its update goes out or not
    trk->ref_ok = (uint32_t)v[5] == (uint32_t)v[4] && reads;
    trk->ref_pos = (uint32_t)v[4];
    trk->ref_reading = reading;
    trk->ref_span = 0;
    updates[count++] = (hfs_bt_trk_upd_t){.kind = HFS_BT_TRK_TIMING,
                                          .seq = seq,
                                          .apply_at = apply_at,
                                          .value = (uint32_t)(cfg->nominal + (uint32_t)integral),
                                          .step = step,
                                          .lead = lead,
                                          .counts = v[6] != 0 || v[8] != 0,
                                          .integral = integral};
  }
  return count;
}

// An update the unit issued, at applied_at (later than asked only for an alias move)
void hfs_bt_trk_commit(hfs_bt_trk_t *trk, const hfs_bt_trk_upd_t *update, uint32_t applied_at) {
  if (update->kind == HFS_BT_TRK_TIMING) {
    trk->integral = update->integral;
    trk->timing_at = update->apply_at;
    trk->timing_step = update->step >> 15;
    trk->timing_lead = update->lead;
    if (trk->timing_wide && update->counts) trk->timing_wide--;
    return;
  }
  trk->w_before = trk->w;
  trk->w = (uint32_t)update->value;
  trk->carrier_at = applied_at;

  // The first drift update takes what the single-path pairs left and restarts the settled count
  if (update->source == HFS_BT_TRK_DRIFT_FIRST) {
    trk->settled = 0;
  } else if (update->source == HFS_BT_TRK_FINE || update->source == HFS_BT_TRK_DRIFT) {
    if (update->wide)
      trk->fine_wide--;
    else if (trk->settled < 15)
      trk->settled++;
  }
  if (update->source == HFS_BT_TRK_DRIFT || update->source == HFS_BT_TRK_DRIFT_FIRST)
    trk->drift_started = 1;
}

// Index of an alias move asked for symbol asked, decided with n the latest symbol index. A move
// that finds the latest carrier update still waiting goes out once that one has left the unit,
// so it applies no sooner than HFS_BT_TRK_LEAD_SYMS + 1 symbols after it, and a late move
// applies at the soonest index the deadline test allows.
uint32_t hfs_bt_trk_move_at(const hfs_bt_trk_t *trk, uint32_t asked, uint32_t n) {
  uint32_t after = n;
  if (trk->carrier_at >= 0 && (int32_t)((uint32_t)trk->carrier_at - n) > 0)
    after = (uint32_t)trk->carrier_at;
  uint32_t soonest = after + 1 + HFS_BT_TRK_LEAD_SYMS;
  return (int32_t)(asked - soonest) >= 0 ? asked : soonest;
}

// Equalizer
static int lzc(uint64_t v, int width) {
  int n = 0;
  for (int b = width - 1; b >= 0 && !((v >> b) & 1); b--) n++;
  return n;
}

static int top_bit(uint64_t v) { return hfs_bit_length(v) - 1; }

static int64_t rnd_half_up(int64_t v, int s) {
  if (s <= 0) return v;
  if (s >= 62) return 0;
  return (v + (1ll << (s - 1))) >> s;
}

int hfs_bt_recip_seed(int index) {
  int64_t den = 129 + 2 * index;
  int64_t v = ((1ll << 24) + den) / (2 * den);
  return v > 65535 ? 65535 : (int)v;
}

int hfs_bt_recip(int qv) {
  int64_t r = hfs_bt_recip_seed((qv >> 9) & 63);
  for (int n = 0; n < 2; n++) {
    int64_t p = ((int64_t)qv * r) >> 16;
    int64_t t = 65536 - p;
    r = (r * t) >> 15;
    if (r > 65535) r = 65535;
  }
  return (int)r;
}

void hfs_bt_eq_setup(hfs_bt_eq_t *eq) {
  int gn[2] = {0}, gd[2] = {0};
  for (int a = 0; a < eq->antennas; a++) {
    int64_t nv = eq->noise_var[a] < 1 ? 1 : eq->noise_var[a];
    int lz = lzc((uint64_t)nv, 24);
    int qv = (int)((nv << lz) >> 8);
    eq->r[a] = hfs_bt_recip(qv);
    int c = eq->eh[a] + lz - 28;
    gn[a] = c + eq->ey[a];
    gd[a] = c + eq->eh[a];
  }
  int en = gn[0], ed0 = gd[0];
  for (int a = 1; a < eq->antennas; a++) {
    if (gn[a] > en) en = gn[a];
    if (gd[a] > ed0) ed0 = gd[a];
  }
  int dsh = 0;
  eq->ed = ed0;
  if (ed0 < -32) {
    eq->ed = -32;
    dsh = -32 - ed0;
  }
  eq->en = en;
  for (int a = 0; a < eq->antennas; a++) {
    eq->sn[a] = en - gn[a] > 63 ? 63 : en - gn[a];
    eq->sd[a] = ed0 - gd[a] + dsh > 63 ? 63 : ed0 - gd[a] + dsh;
  }
  eq->one = eq->ed <= 0 ? (1ll << -eq->ed) : 0;
}

static int64_t shift_right(int64_t v, int s) { return s >= 63 ? (v < 0 ? -1 : 0) : v >> s; }

void hfs_bt_eq_carrier(const hfs_bt_eq_t *eq, const int32_t *yr, const int32_t *yi,
                       const int32_t *hr, const int32_t *hi, int32_t *out_i, int32_t *out_q,
                       int *csi) {
  int64_t nr = 0, ni = 0, dv = 0;
  for (int a = 0; a < eq->antennas; a++) {
    int64_t wr = rnd_half_up((int64_t)hr[a] * eq->r[a], 15);
    int64_t wi = rnd_half_up((int64_t)hi[a] * eq->r[a], 15);
    int64_t n_r = wr * yr[a] + wi * yi[a];
    int64_t n_i = wr * yi[a] - wi * yr[a];
    int64_t d = wr * hr[a] + wi * hi[a];
    nr += shift_right(n_r, eq->sn[a]);
    ni += shift_right(n_i, eq->sn[a]);
    dv += shift_right(d, eq->sd[a]);
  }
  int64_t dp = dv + eq->one;

  *out_i = *out_q = 0;
  if (dp != 0) {
    int lzd = lzc((uint64_t)dp, 36);
    int qd = (int)(((uint64_t)dp << lzd) >> 20);
    int64_t rd = hfs_bt_recip(qd);
    int bl_re = hfs_bit_length_signed(nr), bl_im = hfs_bit_length_signed(ni);
    int bl = bl_re > bl_im ? bl_re : bl_im;
    int lzn = 34 - bl;
    int64_t nnr = (nr * (1ll << lzn)) >> 17;
    int64_t nni = (ni * (1ll << lzn)) >> 17;
    int64_t pr = nnr * rd, pi = nni * rd;
    int sh = lzd - lzn + eq->en - eq->ed - 27;
    if (sh >= 0) {
      *out_i = (int32_t)(pr == 0 ? 0 : sh > 30 ? (pr > 0 ? 32767 : -32768) : hfs_sat(pr << sh, 16));
      *out_q = (int32_t)(pi == 0 ? 0 : sh > 30 ? (pi > 0 ? 32767 : -32768) : hfs_sat(pi << sh, 16));
    } else if (-sh < 36) {
      *out_i = (int32_t)hfs_sat(rnd_half_up(pr, -sh), 16);
      *out_q = (int32_t)hfs_sat(rnd_half_up(pi, -sh), 16);
    }
  }

  *csi = 0;
  if (dv > 0) {
    int pd = top_bit((uint64_t)dv);
    int f = (int)((((uint64_t)dv << 3) >> pd) & 7);
    int64_t l2 = 8 * (int64_t)(pd + eq->ed) + f;
    int64_t v = (l2 * eq->csi_scale) >> 5;
    *csi = (int)(v < 0 ? 0 : v > 255 ? 255 : v);
  }
}

static int decide_level(int64_t v, int64_t d, int levels) {
  int64_t m = v < 0 ? -v : v;
  int index = 0;
  for (int j = 1; j < levels; j++) index += m >= 2 * j * d;
  int l = 2 * index + 1;
  return v < 0 ? -l : l;
}

void hfs_bt_mer_add(hfs_bt_mer_t *mer, int32_t i, int32_t q) {
  static const int levels[4] = {1, 2, 4, 3};
  int n = levels[mer->constellation & 3];
  int64_t d = mer->grid_step;
  int li = decide_level(i, d, n), lq = decide_level(q, d, n);
  if ((mer->constellation & 3) == 3 && abs(li) == 5 && abs(lq) == 5) {
    if (llabs(i) >= llabs(q))
      lq = lq < 0 ? -3 : 3;
    else
      li = li < 0 ? -3 : 3;
  }
  int64_t ei = hfs_sat(i - li * d, 17), eq = hfs_sat(q - lq * d, 17);
  mer->err += ei * ei + eq * eq;
  mer->lev += li * li + lq * lq;
}

static int64_t log_octave(uint64_t v) {
  int p = top_bit(v);
  return 256 * (int64_t)p + (int64_t)(((v << 8) >> p) & 255);
}

int hfs_bt_mer_value(const hfs_bt_mer_t *mer) {
  uint64_t err = (uint64_t)mer->err & ((1ull << 48) - 1);
  uint64_t lev = (uint64_t)mer->lev & ((1ull << 20) - 1);
  uint64_t sig = (uint64_t)mer->grid_step * (uint64_t)mer->grid_step * lev;
  if (sig == 0) return 0;
  if (err == 0) return 65535;
  int64_t v = log_octave(sig) - log_octave(err);
  return (int)(v < 0 ? 0 : v > 65535 ? 65535 : v);
}

// Leading-one position and 8-bit fraction, plus the log correction at the centre of
// the fraction's quarter
static int64_t lg24(int64_t v) {
  if (v <= 0) return 0;
  int q = 0;
  while ((v >> (q + 1)) != 0) q++;
  int64_t f = ((v << (23 - q)) >> 15) & 255;
  double m = 4.0 * (double)(f >> 2) + 1.5;
  int64_t correction = (int64_t)floor(256.0 * log2(1.0 + m / 256.0) - m + 0.5);
  return 256 * q + f + correction;
}

// AGC loop modes: acquire, 16 blocks of settling, then one step per 16 blocks
enum { AGC_ACQUIRE, AGC_SETTLE, AGC_TRACK };

void hfs_bt_fe_reset(hfs_bt_fe_t *fe) {
  memset(fe, 0, sizeof *fe);
  fe->gain = 2048 * 256;
  fe->mode = AGC_ACQUIRE;
}

// The IQ correction of sample n depends on iq_enable three cycles later, so cycle n corrects
// sample n - 3. Its word is compared in cycle n + 1 and feeds the weights in cycle n + 3.
void hfs_bt_fe_step(hfs_bt_fe_t *fe, const hfs_bt_fe_cfg_t *cfg, int32_t adc_re, int32_t adc_im,
                    hfs_bt_fe_out_t *out) {
  const int history = HFS_BT_FE_HISTORY;
  long n = fe->n;
  int slot = (int)(n % history);
  int64_t x[2] = {adc_re, adc_im};
  out->gain = (int)(fe->gain >> 8);

  // DC removal
  int k = cfg->dc_shift;
  for (int c = 0; c < 2; c++) {
    int64_t e = k > 0 ? x[c] - (fe->acc[c] >> k) : x[c];
    fe->y[slot][c] = hfs_sat(e, 12);
    fe->acc[c] = k > 0 ? fe->acc[c] + fe->e_prev[c] : 0;
    fe->e_prev[c] = e;
  }
  fe->target[slot] = cfg->agc_target;

  // IQ weights, kept as they are in a cycle with the hold in force. The step shift grows by two
  // after the first 16,384 updates.
  int64_t wr_next = fe->wr, wi_next = fe->wi;
  int step = cfg->iq_step;
  if (fe->iq_updates >= HFS_BT_FE_IQ_SETTLE) step = step + 2 > 15 ? 15 : step + 2;
  if (n >= 6 && cfg->iq_enable && !cfg->iq_hold) {
    int s6 = (int)((n - 6) % history);
    int64_t zr = fe->z[s6][0], zi = fe->z[s6][1];
    wr_next = hfs_sat(fe->wr - ((8 * (zr * zr - zi * zi)) >> step), 32);
    wi_next = hfs_sat(fe->wi - ((8 * (2 * zr * zi)) >> step), 32);
  }
  if (!cfg->iq_enable) {
    wr_next = wi_next = 0;
    fe->iq_updates = 0;
  } else if (!cfg->iq_hold && fe->iq_updates < HFS_BT_FE_IQ_SETTLE) {
    fe->iq_updates++;
  }
  fe->w[slot][0] = wr_next >> 16;
  fe->w[slot][1] = wi_next >> 16;

  // IQ correction of sample n - 3
  if (n >= 3) {
    int s3 = (int)((n - 3) % history);
    const int64_t *y = fe->y[s3], *w = fe->w[s3];
    fe->z[s3][0] = y[0];
    fe->z[s3][1] = y[1];
    if (cfg->iq_enable) {
      int64_t cr = w[0] * y[0] + w[1] * y[1] + (1 << 14);
      int64_t ci = w[1] * y[0] - w[0] * y[1] + (1 << 14);
      fe->z[s3][0] = hfs_sat(y[0] + (cr >> 15), 12);
      fe->z[s3][1] = hfs_sat(y[1] + (ci >> 15), 12);
    }
  }

  // FIFO word
  out->fill = n < 4;
  out->out_re = out->out_im = 0;
  if (n >= 4) {
    int s4 = (int)((n - 4) % history);
    out->out_re = (int32_t)fe->z[s4][0];
    out->out_im = (int32_t)fe->z[s4][1];
  }

  // AGC block and gain update
  fe->block_sum += fe->y[slot][0] * fe->y[slot][0] + fe->y[slot][1] * fe->y[slot][1];
  if (n % 256 == 255) {
    fe->block_power = fe->block_sum >> 8;
    fe->block_sum = 0;
  }
  // Mode and step of block b in cycle 256 b + 261, applied at the end of 256 b + 262
  if (n >= 261 && (n - 261) % 256 == 0) {
    int64_t err = lg24(fe->block_power) - lg24(128 * fe->target[(n - 2) % history]);
    int acquiring = fe->mode == AGC_ACQUIRE || llabs(err) >= 256;
    int period_end = fe->blocks == 15;
    if (acquiring) {
      fe->step_pending = (192 * err) >> cfg->agc_attack;
      fe->mode = llabs(err) < 64 ? AGC_SETTLE : AGC_ACQUIRE;
      fe->blocks = 0;
      fe->error_sum = 0;
    } else if (fe->mode == AGC_SETTLE) {
      fe->step_pending = (192 * err) >> cfg->agc_settle;
      if (period_end) fe->mode = AGC_TRACK;
      fe->blocks = (fe->blocks + 1) % 16;
    } else {
      int64_t total = fe->error_sum + err;
      fe->step_pending = period_end ? (192 * total) >> (cfg->agc_settle + 4) : 0;
      if (period_end) fe->tracking_steps++;
      fe->error_sum = period_end ? 0 : total;
      fe->blocks = (fe->blocks + 1) % 16;
    }
  }
  int64_t gain_next = fe->gain;
  if (n >= 262 && (n - 262) % 256 == 0) {
    gain_next = fe->gain - fe->step_pending;
    if (gain_next < 0) gain_next = 0;
    if (gain_next > (1 << 20) - 1) gain_next = (1 << 20) - 1;
  }
  if (!cfg->agc_enable) {
    gain_next = (int64_t)cfg->agc_init * 256;
    fe->mode = AGC_ACQUIRE;
    fe->blocks = 0;
    fe->error_sum = 0;
  }
  fe->gain = gain_next;
  fe->wr = wr_next;
  fe->wi = wi_next;
  fe->n = n + 1;
}

// Closed forms of the leaves
static void selftest_leaves(hfs_expect_fn expect) {
  uint32_t s = hfs_lfsr_step(8, 0x1d, 0x01, NULL);
  expect(s == 0x80 && hfs_lfsr_step(8, 0x1d, s, NULL) == 0x40, "LFSR example 0x01, 0x80, 0x40");
  expect(hfs_bt_cordic_kinv(16) == 39797, "CORDIC KINV is 39797 at 16 iterations");

  // CORDIC accuracy bounds
  static const hfs_cordic_t cfg = {16, 16};
  uint64_t seed = 12345;
  int bad_rotate = 0, bad_vector = 0, bad_magnitude = 0;
  for (int n = 0; n < 20000; n++) {
    seed = seed * 6364136223846793005ull + 1442695040888963407ull;
    int32_t x = (int32_t)((seed >> 16) & 0xffff) - 32768;
    int32_t y = (int32_t)((seed >> 32) & 0xffff) - 32768;
    int32_t angle = (int32_t)((seed >> 48) & 0xffff) - 32768;
    int shrink = (int)((seed >> 8) & 7);
    x >>= shrink;
    y >>= shrink;
    int32_t ox, oy, oa;
    hfs_bt_cordic(&cfg, 0, x, y, angle, &ox, &oy, &oa);
    double r = 2.0 * HFS_PI * angle / 65536.0;
    double ex = x * cos(r) - y * sin(r), ey = x * sin(r) + y * cos(r);
    if (fabs(ex) < 32760 && fabs(ey) < 32760 && (fabs(ox - ex) > 3 || fabs(oy - ey) > 3))
      bad_rotate++;

    hfs_bt_cordic(&cfg, 1, x, y, 0, &ox, &oy, &oa);
    double m = sqrt((double)x * x + (double)y * y);
    if (m < 100 || m > 32760) continue;
    if (fabs(ox - m) > 3) bad_magnitude++;
    double e = oa - atan2(y, x) * 65536.0 / (2.0 * HFS_PI);
    e = fmod(e + 98304.0, 65536.0) - 32768.0;
    if (fabs(e) > 1.5 + 6400.0 / m) bad_vector++;
  }
  char what[128];
  snprintf(what, sizeof what, "CORDIC rotation within 3 LSB, %d outside", bad_rotate);
  expect(bad_rotate == 0, what);
  snprintf(what, sizeof what, "CORDIC magnitude within 3 LSB, %d outside", bad_magnitude);
  expect(bad_magnitude == 0, what);
  snprintf(what, sizeof what, "CORDIC angle within 1.5 + 6400/m LSB, %d outside", bad_vector);
  expect(bad_vector == 0, what);
}

// FFT SQNR
static double fft_sqnr(const int32_t *re, const int32_t *im, int headroom, int *overflows) {
  static int32_t zr[FFT_N], zi[FFT_N];
  static cplx x[FFT_N], y[FFT_N];
  for (int n = 0; n < FFT_N; n++) {
    zr[n] = re[n];
    zi[n] = im[n];
    x[n] = re[n] + I * im[n];
  }
  int e;
  hfs_bt_fft(zr, zi, headroom, &e, NULL);
  *overflows = hfs_bt_fft_overflows;
  hfs_fft(x, y, FFT_N, -1);
  double signal = 0, noise = 0;
  for (int k = 0; k < FFT_N; k++) {
    cplx d = ldexp(1.0, e) * (zr[k] + I * zi[k]) - y[k];
    signal += creal(y[k] * conj(y[k]));
    noise += creal(d * conj(d));
  }
  return noise > 0 ? 10.0 * log10(signal / noise) : 400.0;
}

static void selftest_fft(hfs_expect_fn expect) {
  static int32_t re[FFT_N], im[FFT_N];
  hfs_rng_t rng;
  hfs_rng_seed(&rng, 99);
  char what[160];
  int overflows;

  for (int trial = 0; trial < 4; trial++) {
    for (int n = 0; n < FFT_N; n++) {
      re[n] = ((int32_t)(hfs_rng_next(&rng) % 4096) - 2048) * 16;
      im[n] = ((int32_t)(hfs_rng_next(&rng) % 4096) - 2048) * 16;
    }
    double sqnr = fft_sqnr(re, im, 0, &overflows);
    snprintf(what, sizeof what,
             "bit-true FFT SQNR %.2f dB on full-scale 12-bit noise, %d overflows",
             sqnr, overflows);
    expect(sqnr >= 62.0 && overflows == 0, what);
  }

  // Tone and impulse
  for (int n = 0; n < FFT_N; n++) {
    double a = 2.0 * HFS_PI * 1234.0 * n / FFT_N;
    re[n] = (int32_t)lround(2047.0 * cos(a)) * 16;
    im[n] = (int32_t)lround(2047.0 * sin(a)) * 16;
  }
  double sqnr = fft_sqnr(re, im, 0, &overflows);
  snprintf(what, sizeof what, "bit-true FFT SQNR %.2f dB on a tone, %d overflows", sqnr, overflows);
  expect(sqnr >= 62.0 && overflows == 0, what);

  memset(re, 0, sizeof re);
  memset(im, 0, sizeof im);
  re[0] = 32752;
  im[0] = -32768;
  sqnr = fft_sqnr(re, im, 0, &overflows);
  snprintf(what, sizeof what, "bit-true FFT SQNR %.2f dB on an impulse, %d overflows", sqnr,
           overflows);
  expect(sqnr >= 62.0 && overflows == 0, what);

  // Headroom equivalence
  for (int n = 0; n < FFT_N; n++) {
    re[n] = (int32_t)(hfs_rng_next(&rng) % 4096) - 2048;
    im[n] = (int32_t)(hfs_rng_next(&rng) % 4096) - 2048;
  }
  static int32_t ar[FFT_N], ai[FFT_N], br[FFT_N], bi[FFT_N];
  for (int n = 0; n < FFT_N; n++) {
    ar[n] = re[n] * 16;
    ai[n] = im[n] * 16;
    br[n] = re[n] * 8;
    bi[n] = im[n] * 8;
  }
  int ea, eb;
  hfs_bt_fft(ar, ai, 0, &ea, NULL);
  hfs_bt_fft(br, bi, 1, &eb, NULL);
  int same = ea == eb + 1;
  for (int n = 0; n < FFT_N && same; n++) same = ar[n] == br[n] && ai[n] == bi[n];
  expect(same, "FFT input shifted by 3 with headroom 1 gives the same words, exponent one less");
}

// Reciprocal bound
static void selftest_eq(hfs_expect_fn expect) {
  int bad = 0;
  for (int qv = 1 << 15; qv < 1 << 16; qv++)
    if (fabs(hfs_bt_recip(qv) - ldexp(1.0, 31) / qv) > 2.0) bad++;
  char what[128];
  snprintf(what, sizeof what, "reciprocal within 2 LSB of 2^31/qv, %d outside", bad);
  expect(bad == 0, what);
  expect(hfs_bt_recip_seed(0) == 65028 && hfs_bt_recip_seed(63) == 32897,
         "reciprocal seeds 65028 and 32897 at the ends");
}

// Block floating point
static int to_block(const cplx *v, int n, int32_t *re, int32_t *im) {
  double peak = 0;
  for (int k = 0; k < n; k++) {
    if (fabs(creal(v[k])) > peak) peak = fabs(creal(v[k]));
    if (fabs(cimag(v[k])) > peak) peak = fabs(cimag(v[k]));
  }
  int e = (int)ceil(log2(peak / 32000.0));
  for (int k = 0; k < n; k++) {
    re[k] = (int32_t)lround(ldexp(creal(v[k]), -e));
    im[k] = (int32_t)lround(ldexp(cimag(v[k]), -e));
  }
  return e;
}

// Equalizer against double
static void selftest_eq_accuracy(hfs_expect_fn expect, int antennas) {
  static cplx ref[FFT_N], y[2][FFT_N], h[2][FFT_N], x[FFT_N], bt[FFT_N];
  static int32_t yr[2][FFT_N], yi[2][FFT_N], hr[2][FFT_N], hi[2][FFT_N];
  hfs_rng_t rng;
  hfs_rng_seed(&rng, 500 + antennas);
  const double amp = 4096.0, snr_db[2] = {25.0, 21.0};
  hfs_eq_in_t in = {.antennas = antennas};
  hfs_bt_eq_t eq = {.antennas = antennas, .csi_scale = 32};
  for (int k = 0; k < FFT_N; k++) {
    int bits = (int)(hfs_rng_next(&rng) & 63);
    ref[k] = (hfs_qam64_level(bits >> 3) + I * hfs_qam64_level(bits)) * hfs_qam64_norm();
  }
  for (int a = 0; a < antennas; a++) {
    double sigma2 = amp * amp * pow(10.0, -snr_db[a] / 10.0);
    for (int k = 0; k < FFT_N; k++) {
      double phase = 2.0 * HFS_PI * hfs_rng_uniform(&rng);
      cplx g = (1.0 + 0.4 * (cos(phase) + I * sin(phase))) / sqrt(1.16);
      cplx noise = sqrt(FFT_N * sigma2 / 2.0) * (hfs_rng_gauss(&rng) + I * hfs_rng_gauss(&rng));
      h[a][k] = amp * g;
      y[a][k] = amp * sqrt((double)FFT_N) * g * ref[k] + noise;
    }
    eq.ey[a] = to_block(y[a], FFT_N, yr[a], yi[a]);
    eq.eh[a] = to_block(h[a], FFT_N, hr[a], hi[a]);
    eq.noise_var[a] = lround(sigma2 / 16.0);
    for (int k = 0; k < FFT_N; k++) {
      y[a][k] = ldexp(1.0, eq.ey[a]) * (yr[a][k] + I * yi[a][k]);
      h[a][k] = ldexp(1.0, eq.eh[a]) * (hr[a][k] + I * hi[a][k]);
    }
    in.y[a] = y[a];
    in.h[a] = h[a];
    in.noise_var[a] = 16.0 * (double)eq.noise_var[a];
  }
  hfs_eq_mmse(&in, FFT_N, x, NULL);
  hfs_bt_eq_setup(&eq);

  hfs_bt_mer_t mer = {2, 1214, 0, 0};
  double scale = sqrt((double)FFT_N);
  for (int k = 0; k < FFT_N; k++) {
    int32_t ay[2], by[2], ah[2], bh[2], oi, oq;
    int csi;
    for (int a = 0; a < antennas; a++) {
      ay[a] = yr[a][k];
      by[a] = yi[a][k];
      ah[a] = hr[a][k];
      bh[a] = hi[a][k];
    }
    hfs_bt_eq_carrier(&eq, ay, by, ah, bh, &oi, &oq, &csi);
    hfs_bt_mer_add(&mer, oi, oq);
    bt[k] = (oi + I * oq) / 128.0 / scale;
    x[k] /= scale;
  }
  double fixed = hfs_mer_db(bt, x, FFT_N);
  double mer_double = hfs_mer_db(x, ref, FFT_N), mer_bt = hfs_mer_db(bt, ref, FFT_N);
  char what[200];
  snprintf(what, sizeof what,
           "equalizer, %d antenna(s): fixed-point noise %.1f dB below the double output (at least "
           "45), MER %.3f dB against %.3f dB double",
           antennas, fixed, mer_bt, mer_double);
  expect(fixed >= 45.0 && fabs(mer_bt - mer_double) < 0.05, what);

  // The unit's own MER estimate is decision-directed, so it reads above the true MER
  double estimate = hfs_bt_mer_value(&mer) * 0.011759;
  snprintf(what, sizeof what, "equalizer MER estimate %.2f dB near the true %.2f dB", estimate,
           mer_bt);
  expect(fabs(estimate - mer_bt) < 0.5, what);
}

// CSI monotonic and scaled
static void selftest_csi(hfs_expect_fn expect) {
  hfs_bt_eq_t eq = {.antennas = 1, .ey = {0}, .eh = {0}, .noise_var = {4096}, .csi_scale = 32};
  hfs_bt_eq_setup(&eq);
  int32_t zero = 0, h = (int32_t)lround(sqrt(316.2 * 16.0 * 4096.0)), i, q;
  int csi, previous = -1, monotonic = 1, at25 = -1;
  for (int32_t hv = 1; hv < 32767; hv += 7) {
    hfs_bt_eq_carrier(&eq, &zero, &zero, &hv, &zero, &i, &q, &csi);
    monotonic &= csi >= previous;
    previous = csi;
  }
  hfs_bt_eq_carrier(&eq, &zero, &zero, &h, &zero, &i, &q, &at25);
  char what[128];
  snprintf(what, sizeof what, "CSI never decreases with D, reads %d at 25 dB", at25);
  expect(monotonic && at25 >= 64 && at25 <= 68, what);
}

// Timing record whose detector reads x symbols: on-time value 1024 << 8, early value 0
static int64_t selftest_late(double x) { return lround(x * 65536.0 * 1024.0 / 25721.0); }

// The detector quotient of such a record, its clipped error, and the inverse curve in double
static int64_t selftest_quotient(double x) {
  int64_t late = selftest_late(x), q = llabs(late) * 25721 / 1024;
  return late < 0 ? -q : q;
}

static int64_t selftest_delta(double x) { return trk_clip(selftest_quotient(x), -32767, 32767); }

static double selftest_inverse(double x) {
  double w = selftest_quotient(x) / 65536.0;
  w = w < -0.625 ? -0.625 : w > 0.625 ? 0.625 : w;
  return w - 11.0 / 16.0 * w * w * w + 0.5 * w * w * w * w * w;
}

static void selftest_peak(int64_t *v, int64_t seq, int pair, uint32_t pos, uint32_t last_idx,
                          int distance, double x) {
  memset(v, 0, HFS_BT_TRK_FIELDS * sizeof *v);
  v[0] = seq;
  v[1] = TRK_PEAK;
  v[2] = last_idx;
  v[3] = pair;
  v[4] = v[5] = pos;
  v[6] = v[8] = 1;
  v[7] = 1 << 20;
  v[9] = distance;
  v[11] = 1024 << 8;
  v[23] = selftest_late(x) * 256;
}

// One record into the model, every update it yields taken as issued
static int selftest_measure(hfs_bt_trk_t *trk, const int64_t *v, hfs_bt_trk_upd_t *timing) {
  hfs_bt_trk_upd_t updates[2];
  const char *error = "";
  int count = hfs_bt_trk_measure(trk, v, updates, &error);
  int found = 0;
  for (int k = 0; k < count; k++) {
    hfs_bt_trk_commit(trk, &updates[k], updates[k].apply_at);
    if (updates[k].kind == HFS_BT_TRK_TIMING) {
      *timing = updates[k];
      found = 1;
    }
  }
  return found;
}

// I, lead and step of a drift pair over span symbols, in which the peak moved by moved symbols
// and whose own reading is x. The inverse curve in double differs from the integer one by a
// few 2^-16 symbol, which is about 40 LSB of I over one frame.
static int selftest_pair_ok(const hfs_bt_trk_cfg_t *cfg, const hfs_bt_trk_upd_t *update,
                            double moved, double span, double ahead, double x) {
  double rate = moved / span, lead = rate * ahead * 65536.0;
  double step = (selftest_inverse(x) * 65536.0 + update->lead) * 32768.0;
  return fabs(update->integral - rate * cfg->nominal) <= 48 && fabs(update->lead - lead) <= 2 &&
         fabs(update->step - step) <= 4.0 * 32768.0;
}

// Raised-cosine pulse of roll-off 0.05 and the detector curve S of one path
static double selftest_pulse(double t) {
  double x = HFS_PI * t, b = 0.1 * t;
  double sinc = fabs(x) < 1e-12 ? 1.0 : sin(x) / x;
  return fabs(1.0 - b * b) < 1e-12 ? HFS_PI / 4.0 * sinc : sinc * cos(0.05 * x) / (1.0 - b * b);
}

static double selftest_curve(double tau) {
  return 25721.0 / 32768.0 * (selftest_pulse(0.5 - tau) - selftest_pulse(-0.5 - tau)) /
         (2.0 * selftest_pulse(-tau));
}

// Full-gain timing on the example of the tracking specification: FH420 at +66 ppm, an aligning
// search peak 0.464 symbol early where the detector reads -0.553, whose update lands after the
// next search peak, and a confirmation two frames and pre_len later, one symbol late, where the
// detector reads -0.468
static void selftest_trk(hfs_expect_fn expect) {
  const hfs_bt_trk_cfg_t cfg = {.timing_enable = 1, .dpll_shift = 1, .kp_shift = 1,
                                .ki_shift = 13, .apply_offset = 64, .nominal = 2158843244u};
  const uint32_t first = 10000, confirm = first + 2 * 4200 + 82 + 1;
  int64_t v[HFS_BT_TRK_FIELDS];
  hfs_bt_trk_upd_t update = {0};
  char what[160];

  // Detector curve of the specification, and the inverse curve within 0.0013 symbol of tau
  double worst = 0;
  for (int k = -500; k <= 500; k++) {
    double tau = k / 1000.0;
    int64_t quotient = lround(selftest_curve(tau) * 65536.0);
    double error = fabs(trk_reading(quotient) / 65536.0 - tau);
    if (error > worst) worst = error;
  }
  snprintf(what, sizeof what,
           "detector curve S(0.2) %.3f, S(0.4) %.3f, S(0.5) %.3f; inverse within %.5f symbol",
           selftest_curve(0.2), selftest_curve(0.4), selftest_curve(0.5), worst);
  expect(fabs(selftest_curve(0.2) - 0.206) < 0.001 && fabs(selftest_curve(0.4) - 0.454) < 0.001 &&
             fabs(selftest_curve(0.5) - 0.617) < 0.001 && worst <= 0.0013,
         what);

  // Confirmation at o = 1, at o = 4, and without a timing reading
  for (int variant = 0; variant < 3; variant++) {
    hfs_bt_trk_t trk;
    hfs_bt_trk_reset(&trk, &cfg);
    selftest_peak(v, 0, 0, first, first + 4300, 4200, -0.553);
    int aligned = selftest_measure(&trk, v, &update) && update.integral == 0 &&
                  update.step == -32767 * 32768;
    selftest_peak(v, 1, 1, first + 4200, first + 8500, 4200, 0.2);
    int stale = !selftest_measure(&trk, v, &update);
    uint32_t pos = confirm + (variant == 1 ? 3 : 0);
    selftest_peak(v, 2, 1, pos, pos + 302, 4282, -0.468);
    if (variant == 2) {
      v[5] = pos + 100;
      v[6] = v[7] = v[8] = v[23] = 0;
    }
    int measured = selftest_measure(&trk, v, &update) && update.apply_at == pos + 366;
    expect(aligned, "full-gain timing: the aligning peak steps by the clipped -0.5 symbol, I kept");
    expect(stale, "full-gain timing: a peak before the previous update applies is not measured");

    if (variant == 0) {
      double moved = 1.0 - 32767 / 65536.0 - selftest_inverse(-0.553) + selftest_inverse(-0.468);
      double ppm = 1e6 * (double)update.integral / cfg.nominal;
      snprintf(what, sizeof what,
               "full-gain timing: the confirmation closes a pair, I %lld (%.2f ppm), lead %lld",
               (long long)update.integral, ppm, (long long)update.lead);
      expect(measured && selftest_pair_ok(&cfg, &update, moved, confirm - first, 366, -0.468) &&
                 fabs(ppm - 65.3) < 0.1,
             what);
    } else if (variant == 1) {
      expect(measured && update.integral == 0 && update.lead == 0 &&
                 update.step == selftest_delta(-0.468) * 32768,
             "full-gain timing: a peak 4 symbols off its distance closes no pair");
    } else {
      expect(measured && update.integral == 0 && update.step == 0 && !update.counts,
             "full-gain timing: a report without timing reading steps nothing and counts not");

      // That report becomes a reference that closes no pair, so the next head on the new path
      // steps at full gain alone, and the one after it closes a pair
      uint32_t next = pos + 100 + 4200;
      selftest_peak(v, 3, 1, next, next + 302, 4200, -0.1);
      expect(selftest_measure(&trk, v, &update) && update.integral == 0 &&
                 update.step == selftest_delta(-0.1) * 32768 && trk.timing_wide == 1,
             "full-gain timing: the head after a report without reading closes no pair");
      selftest_peak(v, 4, 1, next + 4200, next + 4502, 4200, 0.02);
      double moved = selftest_delta(-0.1) / 65536.0 - selftest_inverse(-0.1) +
                     selftest_inverse(0.02);
      expect(selftest_measure(&trk, v, &update) &&
                 selftest_pair_ok(&cfg, &update, moved, 4200, 366, 0.02) && trk.timing_wide == 0,
             "full-gain timing: the next head closes a pair and ends the full-gain phase");
    }
  }

  // After a coarse step the loop aligns again, and the next head pairs with that one
  hfs_bt_trk_t trk;
  hfs_bt_trk_reset(&trk, &cfg);
  selftest_peak(v, 0, 0, first, first + 300, 4200, 0.1);
  selftest_measure(&trk, v, &update);
  memset(v, 0, sizeof v);
  v[0] = 1;
  v[1] = TRK_COARSE;
  v[2] = first + 2000;
  v[9] = 50;
  v[11] = 1000;
  selftest_measure(&trk, v, &update);
  selftest_peak(v, 2, 1, first + 4200, first + 4502, 4200, 0.3);
  int realigned = selftest_measure(&trk, v, &update) && update.integral == 0 &&
                  update.step == selftest_delta(0.3) * 32768;
  selftest_peak(v, 3, 1, first + 8400, first + 8702, 4200, 0.1);
  double moved = selftest_delta(0.3) / 65536.0 - selftest_inverse(0.3) + selftest_inverse(0.1);
  expect(realigned && selftest_measure(&trk, v, &update) &&
             selftest_pair_ok(&cfg, &update, moved, 4200, 366, 0.1),
         "full-gain timing: a coarse step restarts with an aligning peak, then pairs");
}

void hfs_bittrue_selftest(hfs_expect_fn expect) {
  selftest_leaves(expect);
  selftest_eq(expect);
  selftest_eq_accuracy(expect, 1);
  selftest_eq_accuracy(expect, 2);
  selftest_csi(expect);
  selftest_fft(expect);
  selftest_trk(expect);
}
