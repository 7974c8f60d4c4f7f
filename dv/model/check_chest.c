// Channel-estimate checker
#include <stdlib.h>
#include <string.h>

#include "hfs_check.h"

#define LAG_MAX 511
#define TAPS_MAX 64

typedef struct {
  int64_t seq, frame;
  int degree, pre, post, margin, avg_shift, thr_factor, taps, move, discard, long_echo;
  int antennas, cir_taps, span_echo;
} pass_t;

typedef struct {
  int kind, antenna, index, pos;
  int64_t re, im, noise_var, taps, span_warn, long_echo;
} out_t;

static int64_t rnd(int64_t v, int s) { return s > 0 ? (v + (1ll << (s - 1))) >> s : v; }

static int64_t sat16(int64_t v) { return v > 32767 ? 32767 : v < -32768 ? -32768 : v; }

static int64_t sat18(int64_t v) { return v > 131071 ? 131071 : v < -131072 ? -131072 : v; }

static int bitlen(int64_t v) {
  if (v < 0) v = -1 - v;
  int n = 0;
  while (v) {
    n++;
    v >>= 1;
  }
  return n;
}

// Unit phasor in Q2.14 along z
static void unit_phasor(int64_t zr, int64_t zi, int64_t *wr, int64_t *wi) {
  int b = bitlen(zr) > bitlen(zi) ? bitlen(zr) : bitlen(zi);
  if (b == 0) {
    *wr = 16384;
    *wi = 0;
    return;
  }
  int64_t sr = b > 15 ? zr >> (b - 15) : zr * (1ll << (15 - b));
  int64_t si = b > 15 ? zi >> (b - 15) : zi * (1ll << (15 - b));
  int64_t r = sr >> 1, i = si >> 1;
  for (int n = 0; n < 6; n++) {
    int64_t q = (r * r + i * i) >> 14;
    int64_t f = (49152 - q) >> 1;
    r = (r * f) >> 14;
    i = (i * f) >> 14;
  }
  *wr = r;
  *wi = i;
}

static void noise_floor(const int64_t *vr, const int64_t *vi, int first, int count, int64_t *floor,
                        int64_t *mean_r, int64_t *mean_i) {
  int k = count >= 64 ? 6 : count >= 32 ? 5 : count >= 16 ? 4 : count >= 8 ? 3 : -1;
  *mean_r = *mean_i = 0;
  if (k < 0) {
    *floor = 0;
    return;
  }
  int n = 1 << k;
  int64_t sp = 0, sr = 0, si = 0;
  for (int j = 0; j < n; j++) {
    sp += vr[first + j] * vr[first + j] + vi[first + j] * vi[first + j];
    sr += vr[first + j];
    si += vi[first + j];
  }
  int64_t mr = sr >> k, mi = si >> k;
  int64_t f = (sp >> k) - (mr * mr + mi * mi);
  *floor = f > 0 ? f : 0;
  *mean_r = mr;
  *mean_i = mi;
}

typedef struct {
  int valid;
  int degree, pre, post, margin;
  int64_t ar[2][LAG_MAX], ai[2][LAG_MAX];
} state_t;

// One antenna lane of one head
static int lane(const pass_t *p, state_t *st, int a, int restart, const int64_t *cr,
                const int64_t *ci, out_t *out) {
  int d = p->degree, len = (1 << d) - 1, m = p->margin, head = p->pre + len + p->post;
  int64_t xr[LAG_MAX], xi[LAG_MAX], x16r[LAG_MAX], x16i[LAG_MAX];
  for (int i = 0; i < len; i++) {
    xr[i] = sat18(rnd(cr[i], d - 2));
    xi[i] = sat18(rnd(ci[i], d - 2));
    x16r[i] = xr[i] >> 2;
    x16i[i] = xi[i] >> 2;
  }

  // Aligned recursive average
  int64_t ar[LAG_MAX], ai[LAG_MAX];
  if (restart) {
    memcpy(ar, xr, sizeof(int64_t) * (size_t)len);
    memcpy(ai, xi, sizeof(int64_t) * (size_t)len);
  } else {
    int64_t zr = 0, zi = 0;
    for (int i = 0; i < len; i++) {
      int j = ((i + p->move) % len + len) % len;
      int64_t or16 = st->ar[a][j] >> 2, oi16 = st->ai[a][j] >> 2;
      zr += rnd(x16r[i] * or16 + x16i[i] * oi16, 10);
      zi += rnd(x16i[i] * or16 - x16r[i] * oi16, 10);
    }
    int64_t wr, wi;
    unit_phasor(zr, zi, &wr, &wi);
    for (int i = 0; i < len; i++) {
      int j = ((i + p->move) % len + len) % len;
      int64_t rr = sat18(rnd(st->ar[a][j] * wr - st->ai[a][j] * wi, 14));
      int64_t ri = sat18(rnd(st->ar[a][j] * wi + st->ai[a][j] * wr, 14));
      ar[i] = sat18(rr + rnd(xr[i] - rr, p->avg_shift));
      ai[i] = sat18(ri + rnd(xi[i] - ri, p->avg_shift));
    }
  }
  memcpy(st->ar[a], ar, sizeof(int64_t) * (size_t)len);
  memcpy(st->ai[a], ai, sizeof(int64_t) * (size_t)len);

  // Off-window noise floors
  int64_t a16r[LAG_MAX], a16i[LAG_MAX];
  for (int i = 0; i < len; i++) {
    a16r[i] = ar[i] >> 2;
    a16i[i] = ai[i] >> 2;
  }
  int off_first = head - len + 1, off_count = 2 * len - head - 1;
  int64_t floor_raw, floor_avg, raw_mr, raw_mi, mu_r, mu_i;
  noise_floor(x16r, x16i, off_first, off_count, &floor_raw, &raw_mr, &raw_mi);
  noise_floor(a16r, a16i, off_first, off_count, &floor_avg, &mu_r, &mu_i);
  int64_t noise_var = d >= 4 ? floor_raw << (d - 4) : floor_raw >> (4 - d);
  if (noise_var < 1) noise_var = 1;
  if (noise_var > (1 << 24) - 1) noise_var = (1 << 24) - 1;

  // Strongest candidates
  int64_t threshold = (floor_avg * p->thr_factor) >> 4;
  if (threshold > 0xffffffffll) threshold = 0xffffffffll;
  int n_max = (p->taps >= 1 && p->taps <= p->cir_taps) ? p->taps : p->cir_taps;
  int kept[TAPS_MAX];
  int64_t kept_power[TAPS_MAX];
  int n = 0;
  for (int i = 0; i < len; i++) {
    int64_t er = sat16(a16r[i] - mu_r), ei = sat16(a16i[i] - mu_i);
    int64_t power = er * er + ei * ei;
    if (power <= threshold) continue;
    int at = n;
    while (at > 0 && kept_power[at - 1] < power) at--;
    if (at >= n_max) continue;
    int last = n < n_max ? n : n_max - 1;
    for (int k = last; k > at; k--) {
      kept[k] = kept[k - 1];
      kept_power[k] = kept_power[k - 1];
    }
    kept[at] = i;
    kept_power[at] = power;
    if (n < n_max) n++;
  }

  // Bias removal
  int64_t sr = 0, si = 0;
  for (int k = 0; k < n; k++) {
    sr += ar[kept[k]];
    si += ai[kept[k]];
  }
  int64_t br = 0, bi = 0;
  for (int j = 0; j < 4; j++) {
    br = (sr + n * br + (1ll << (d - 1))) >> d;
    bi = (si + n * bi + (1ll << (d - 1))) >> d;
  }

  int records = 0, span_warn = p->span_echo;
  for (int k = 0; k < n; k++) {
    int pos = kept[k] - m;
    if (pos > head - len - m) span_warn = 1;
    int64_t hr = sat18(ar[kept[k]] + br), hi = sat18(ai[kept[k]] + bi);
    out[records++] = (out_t){0, a, k, pos, hr, hi, 0, 0, 0, 0};
  }
  out[records++] = (out_t){1, a, 0, 0, 0, 0, noise_var, n, span_warn, p->long_echo};
  return records;
}

int hfs_check_chest(const char *dir) {
  hfs_report_t report;
  hfs_report_init(&report, "chest");
  hfs_vec_t passes, beats, outs;
  int pf[15], bf[6], of[11];
  if (hfs_load(&report, &passes, dir, "chest_pass.txt",
               "seq frame degree pre post margin avg_shift thr_factor taps move discard long_echo "
               "antennas cir_taps span_echo",
               pf))
    return hfs_report_finish(&report);
  int antennas = passes.records ? (int)hfs_vec_at(&passes, 0, pf[12]) : 1;
  if (antennas < 1 || antennas > 2) {
    hfs_error(&report, "chest_pass.txt: %d antennas", antennas);
    return hfs_report_finish(&report);
  }
  if (hfs_load(&report, &beats, dir, "chest_beats.txt",
               antennas == 2 ? "seq lag re0 im0 re1 im1" : "seq lag re0 im0", bf) ||
      hfs_load(&report, &outs, dir, "chest_out.txt",
               "seq kind antenna index pos re im noise_var taps span_warn long_echo", of))
    return hfs_report_finish(&report);
  if (passes.records == 0) hfs_error(&report, "chest_pass.txt holds no pass");

  static state_t st;
  static out_t want[2 * (TAPS_MAX + 1)];
  long beat_row = 0, out_row = 0;
  for (long r = 0; r < passes.records; r++) {
    pass_t p;
    int64_t v[15];
    for (int k = 0; k < 15; k++) v[k] = hfs_vec_at(&passes, r, pf[k]);
    p = (pass_t){v[0],      v[1],       (int)v[2],  (int)v[3],  (int)v[4],
                 (int)v[5], (int)v[6],  (int)v[7],  (int)v[8],  (int)v[9],
                 (int)v[10], (int)v[11], (int)v[12], (int)v[13], (int)v[14]};
    if (p.degree < 4 || p.degree > 9 || p.cir_taps < 1 || p.cir_taps > TAPS_MAX ||
        p.avg_shift < 0 || p.avg_shift > 15 || p.move < -4 || p.move > 4) {
      hfs_error(&report, "pass %ld: configuration out of range", r);
      break;
    }
    int len = (1 << p.degree) - 1;

    // Beats of this pass
    static int64_t cr[2][LAG_MAX], ci[2][LAG_MAX];
    int bad = 0;
    for (int i = 0; i < len; i++, beat_row++) {
      if (beat_row >= beats.records || hfs_vec_at(&beats, beat_row, bf[0]) != p.seq ||
          hfs_vec_at(&beats, beat_row, bf[1]) != i - p.margin) {
        bad = 1;
        break;
      }
      for (int a = 0; a < antennas; a++) {
        cr[a][i] = hfs_vec_at(&beats, beat_row, bf[2 + 2 * a]);
        ci[a][i] = hfs_vec_at(&beats, beat_row, bf[3 + 2 * a]);
      }
    }
    if (bad) {
      hfs_error(&report, "pass %lld: chest_beats.txt lacks its %d beats from lag %d",
                (long long)p.seq,
                len, -p.margin);
      break;
    }

    int restart = !st.valid || p.discard || p.degree != st.degree || p.pre != st.pre ||
                  p.post != st.post || p.margin != st.margin;
    int count = 0;
    for (int a = 0; a < antennas; a++)
      count += lane(&p, &st, a, restart, cr[a], ci[a], want + count);
    st.valid = 1;
    st.degree = p.degree;
    st.pre = p.pre;
    st.post = p.post;
    st.margin = p.margin;

    for (int k = 0; k < count; k++, out_row++) {
      if (out_row >= outs.records || hfs_vec_at(&outs, out_row, of[0]) != p.seq) {
        hfs_error(&report, "pass %lld: output ends after %d of %d records", (long long)p.seq, k,
                  count);
        break;
      }
      const out_t *w = &want[k];
      int64_t expected[11] = {p.seq, w->kind, w->antenna, w->index, w->pos, w->re, w->im,
                              w->noise_var, w->taps, w->span_warn, w->long_echo};
      static const char *name[11] = {"seq", "kind", "antenna", "index", "pos", "re", "im",
                                     "noise_var", "taps", "span_warn", "long_echo"};
      for (int f = 1; f < 11; f++) {
        report.compared++;
        if (hfs_vec_at(&outs, out_row, of[f]) != expected[f])
          hfs_mismatch(&report, out_row, name[f], expected[f], hfs_vec_at(&outs, out_row, of[f]));
      }
    }
    while (out_row < outs.records && hfs_vec_at(&outs, out_row, of[0]) == p.seq) {
      hfs_error(&report, "pass %lld: extra output record %ld", (long long)p.seq, out_row);
      out_row++;
    }
    printf("  pass %lld: %s, %d output records\n", (long long)p.seq,
           restart ? "restart" : "average",
           count);
  }
  if (out_row != outs.records)
    hfs_error(&report, "chest_out.txt holds %ld records, the passes give %ld", outs.records,
              out_row);
  if (beat_row != beats.records)
    hfs_error(&report, "chest_beats.txt holds %ld beats, the passes use %ld", beats.records,
              beat_row);
  hfs_vec_free(&passes);
  hfs_vec_free(&beats);
  hfs_vec_free(&outs);
  return hfs_report_finish(&report);
}
