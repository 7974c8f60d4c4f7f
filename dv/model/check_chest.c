// Channel-estimate checker
#include <stdlib.h>
#include <string.h>

#include "hfs_check.h"
#include "hfs_fixed.h"

#define LAG_MAX 511
#define TAPS_MAX 64
#define FAR_SLOTS 4
#define FAR_HALF 6
#define FAR_LAGS (2 * FAR_HALF + 1)
#define FAR_SENT_HALF HFS_FAR_SENT_HALF
#define FAR_SENT HFS_FAR_SENT
#define FAR_OFFSET (FAR_SENT_HALF - FAR_HALF)
#define FAR_EDGE 2
#define FAR_EDGE_WEIGHT 1
#define RESID_SAMPLES 16

typedef struct {
  int64_t seq, frame;
  int degree, pre, post, margin, avg_shift, thr_factor, taps, move, discard, long_echo;
  int antennas, cir_taps, span_echo, lock;
  int far_valid[FAR_SLOTS], far_delay[FAR_SLOTS];
  int chips_known;
  uint32_t chip_taps, chip_state;
} pass_t;

typedef struct {
  int kind, antenna, index, pos;
  int64_t re, im, noise_var, taps, span_warn, long_echo;
} out_t;

static int64_t rnd(int64_t v, int s) { return s > 0 ? (v + (1ll << (s - 1))) >> s : v; }

// Unit phasor in Q2.14 along z
static void unit_phasor(int64_t zr, int64_t zi, int64_t *wr, int64_t *wi) {
  int b_re = hfs_bit_length_signed(zr), b_im = hfs_bit_length_signed(zi);
  int b = b_re > b_im ? b_re : b_im;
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

  // Mean power less the power of the unrounded mean
  int64_t spread = (sp << k) - (sr * sr + si * si);
  *floor = ((spread > 0 ? spread : 0) + (1ll << (2 * k - 1))) >> (2 * k);
  *mean_r = rnd(sr, k);
  *mean_i = rnd(si, k);
}

typedef struct {
  int valid;
  int degree, pre, post, margin, avg_shift;
  int64_t ar[2][LAG_MAX], ai[2][LAG_MAX];
  int far_valid[FAR_SLOTS], far_delay[FAR_SLOTS], far_measured[FAR_SLOTS], far_count[FAR_SLOTS];
  int64_t fr[2][FAR_SLOTS][FAR_LAGS], fi[2][FAR_SLOTS][FAR_LAGS];
  int64_t vr[2][FAR_SLOTS][FAR_SENT], vi[2][FAR_SLOTS][FAR_SENT];
  int far_used[FAR_SLOTS][FAR_SENT], far_taps[FAR_SLOTS];
  int held_valid[2];
  int64_t held_noise[2];
} state_t;

// Noise of the last RESID_SAMPLES window samples, rebuilt from the raw lags less the
// estimate: sample L - 1 - q sums the lags i whose head chip G - 1 - q - i is 1
static int64_t residual_noise(const pass_t *p, int len, int head, const int64_t *xr,
                              const int64_t *xi, const int64_t *model_r, const int64_t *model_i) {
  int d = p->degree;
  uint8_t bit[1024];
  uint32_t state = p->chip_state;
  for (int h = 0; h < head; h++) {
    int b;
    state = hfs_lfsr_step(d, p->chip_taps, state, &b);
    bit[h] = (uint8_t)b;
  }
  int64_t total_r = 0, total_i = 0, sum_r[RESID_SAMPLES] = {0}, sum_i[RESID_SAMPLES] = {0};
  for (int i = 0; i < len; i++) {
    total_r += model_r[i];
    total_i += model_i[i];
    for (int q = 0; q < RESID_SAMPLES; q++) {
      if (!bit[head - 1 - q - i]) continue;
      sum_r[q] += xr[i] - model_r[i];
      sum_i[q] += xi[i] - model_i[i];
    }
  }
  int64_t energy = 0;
  for (int q = 0; q < RESID_SAMPLES; q++) {
    int64_t ur = hfs_sat(2 * sum_r[q] + total_r, 18), ui = hfs_sat(2 * sum_i[q] + total_i, 18);
    energy += ur * ur + ui * ui;
  }
  int64_t noise = energy >> 12;
  return noise < 1 ? 1 : noise > (1 << 24) - 1 ? (1 << 24) - 1 : noise;
}

// A measurement block of far slot j: one beat per lag from delay - FAR_HALF up
static void far_block(state_t *st, int antennas, int j, const int64_t (*re)[FAR_LAGS],
                      const int64_t (*im)[FAR_LAGS]) {
  int len = (1 << st->degree) - 1, head = st->pre + len + st->post, m = st->margin;

  // A running mean over the first measurements, then at least a 16-head average
  int before = st->far_measured[j] ? st->far_count[j] : 0;
  int depth = before >= 8 ? 4 : before >= 4 ? 3 : before >= 2 ? 2 : 1;
  int shift = st->avg_shift > depth ? st->avg_shift : depth;
  int64_t power[2][FAR_LAGS], edge[2] = {0, 0};
  for (int a = 0; a < antennas; a++)
    for (int k = 0; k < FAR_LAGS; k++) {
      int64_t xr = hfs_sat(rnd(re[a][k], st->degree - 2), 18);
      int64_t xi = hfs_sat(rnd(im[a][k], st->degree - 2), 18);
      int64_t *fr = &st->fr[a][j][k], *fi = &st->fi[a][j][k];
      if (st->far_measured[j]) {
        *fr = hfs_sat(*fr + rnd(xr - *fr, shift), 18);
        *fi = hfs_sat(*fi + rnd(xi - *fi, shift), 18);
      } else {
        *fr = xr;
        *fi = xi;
      }
      power[a][k] = (*fr >> 2) * (*fr >> 2) + (*fi >> 2) * (*fi >> 2);
      if (k < FAR_EDGE || k >= FAR_LAGS - FAR_EDGE) edge[a] += power[a][k];
    }

  // Pulse fit over every antenna at once, sent beside the averages
  static double unit[HFS_FAR_FRACTIONS][FAR_SENT];
  static int64_t pulse[HFS_FAR_FRACTIONS][FAR_SENT];
  static int pulse_ready;
  if (!pulse_ready) {
    hfs_far_pulse_sent(unit, pulse);
    pulse_ready = 1;
  }
  int64_t cr[HFS_FAR_FRACTIONS][2], ci[HFS_FAR_FRACTIONS][2], score[HFS_FAR_FRACTIONS];
  int64_t outer = 0, total = 0;
  for (int a = 0; a < antennas; a++) {
    outer += edge[a];
    for (int k = 0; k < FAR_LAGS; k++) total += power[a][k];
  }
  int best = 0;
  for (int f = 0; f < HFS_FAR_FRACTIONS; f++) {
    score[f] = 0;
    for (int a = 0; a < antennas; a++) {
      int64_t sr = 0, si = 0;
      for (int k = 0; k < FAR_LAGS; k++) {
        sr += pulse[f][k + FAR_OFFSET] * st->fr[a][j][k];
        si += pulse[f][k + FAR_OFFSET] * st->fi[a][j][k];
      }
      cr[f][a] = hfs_sat(rnd(sr, 14), 18);
      ci[f][a] = hfs_sat(rnd(si, 14), 18);
      score[f] += cr[f][a] * cr[f][a] + ci[f][a] * ci[f][a];
    }
    if (score[f] > score[best]) best = f;
  }
  int centre = HFS_FAR_FRACTIONS / 2;
  if (score[best] <= score[centre] + 16 * outer) best = centre;
  int fitted = 4 * score[best] > 48 * total;
  // A fitted slot sends its pulse over FAR_SENT lags, an unfitted one its averages
  for (int a = 0; a < antennas; a++)
    for (int k = 0; k < FAR_SENT; k++) {
      int b = k - FAR_OFFSET, measured = b >= 0 && b < FAR_LAGS;
      st->vr[a][j][k] = fitted      ? hfs_sat(rnd(cr[best][a] * pulse[best][k], 14), 18)
                        : measured ? st->fr[a][j][b]
                                   : 0;
      st->vi[a][j][k] = fitted      ? hfs_sat(rnd(ci[best][a] * pulse[best][k], 14), 18)
                        : measured ? st->fi[a][j][b]
                                   : 0;
    }

  // Every lag of a fitted pulse, or else the centre lag and each neighbour of it that stands
  // out of the block's outer lags in some antenna, past the clean span and up to G
  st->far_taps[j] = 0;
  for (int k = 0; k < FAR_SENT; k++) {
    int b = k - FAR_OFFSET;
    int lag = st->far_delay[j] - FAR_SENT_HALF + k, pass = b == FAR_HALF;
    int neighbour = b == FAR_HALF - 1 || b == FAR_HALF + 1;
    for (int a = 0; a < antennas; a++)
      pass |= neighbour && power[a][b] > FAR_EDGE_WEIGHT * edge[a];
    if (fitted) pass = pulse[best][k] != 0;
    st->far_used[j][k] = pass && lag > head - len - m && lag <= head;
    st->far_taps[j] += st->far_used[j][k];
  }
  st->far_count[j] = st->far_measured[j] ? (before < 15 ? before + 1 : 15) : 1;
  st->far_measured[j] = 1;
}

// Gain of a circular tap past the clean span, 2^14 L / k rounded half up
static int64_t span_gain(int len, int head, int i) {
  int k = head - i > (len + 1) / 2 ? head - i : (len + 1) / 2;
  return ((1ll << 15) * len + k) / (2 * k);
}

// Head chips of a pass as +1 and -1, one period from the recorded chip state
static void head_chips(const pass_t *p, int len, int *chip) {
  uint32_t state = p->chip_state;
  for (int k = 0; k < len; k++) {
    int b;
    state = hfs_lfsr_step(p->degree, p->chip_taps, state, &b);
    chip[k] = 1 - 2 * b;
  }
}

// Taps whose walk from state 1 first comes back to it after exactly L steps
static int maximal_taps(int degree, uint32_t taps) {
  int len = (1 << degree) - 1;
  uint32_t state = 1;
  for (int step = 1; step <= len; step++) {
    state = hfs_lfsr_step(degree, taps, state, NULL);
    if (state == 1) return step == len;
  }
  return 0;
}

// Partial correlation of the first G - m - P head chips, which a far path at P puts into the
// end of the CIR window, with the chips of lag index i
static int64_t window_share(const int *chip, int len, int head, int m, int i, int pos) {
  int64_t sum = 0;
  for (int t = 0; t < head - m - pos; t++)
    sum += chip[t] * chip[((t + pos - i + m) % len + len) % len];
  return sum;
}

// One antenna lane of one head; kept and sent mark the far slots of the head, owned the lags
// they send, and far_count is the number of their used lags
static int lane(const pass_t *p, state_t *st, int a, int aligned, int restart, int residual,
                int late, const int *kept_far, const int *sent_far,
                int (*owned)[FAR_SENT], int far_count,
                const int64_t *cr, const int64_t *ci, int64_t *z, out_t *out) {
  int d = p->degree, len = (1 << d) - 1, m = p->margin, head = p->pre + len + p->post;
  int64_t xr[LAG_MAX], xi[LAG_MAX], x16r[LAG_MAX], x16i[LAG_MAX];
  for (int i = 0; i < len; i++) {
    xr[i] = hfs_sat(rnd(cr[i], d - 2), 18);
    xi[i] = hfs_sat(rnd(ci[i], d - 2), 18);
    x16r[i] = xr[i] >> 2;
    x16i[i] = xi[i] >> 2;
  }

  // Phase of an aligned head against the previous average, which a discard restart still
  // needs for its far slots
  int64_t wr = 16384, wi = 0;
  if (aligned) {
    int64_t zr = 0, zi = 0;
    for (int i = 0; i < len; i++) {
      int j = ((i + p->move) % len + len) % len;
      int64_t or16 = st->ar[a][j] >> 2, oi16 = st->ai[a][j] >> 2;
      zr += rnd(x16r[i] * or16 + x16i[i] * oi16, 10);
      zi += rnd(x16i[i] * or16 - x16r[i] * oi16, 10);
    }
    unit_phasor(zr, zi, &wr, &wi);
    z[0] = zr;
    z[1] = zi;
    for (int j = 0; j < FAR_SLOTS; j++) {
      if (!kept_far[j]) continue;
      for (int k = 0; k < FAR_LAGS; k++) {
        int64_t fr = st->fr[a][j][k], fi = st->fi[a][j][k];
        st->fr[a][j][k] = hfs_sat(rnd(fr * wr - fi * wi, 14), 18);
        st->fi[a][j][k] = hfs_sat(rnd(fr * wi + fi * wr, 14), 18);
      }
      for (int k = 0; k < FAR_SENT; k++) {
        int64_t vr = st->vr[a][j][k], vi = st->vi[a][j][k];
        st->vr[a][j][k] = hfs_sat(rnd(vr * wr - vi * wi, 14), 18);
        st->vi[a][j][k] = hfs_sat(rnd(vr * wi + vi * wr, 14), 18);
      }
    }
  }

  // Recursive average
  int64_t ar[LAG_MAX], ai[LAG_MAX];
  if (restart) {
    memcpy(ar, xr, sizeof(int64_t) * (size_t)len);
    memcpy(ai, xi, sizeof(int64_t) * (size_t)len);
  } else {
    for (int i = 0; i < len; i++) {
      int j = ((i + p->move) % len + len) % len;
      int64_t rr = hfs_sat(rnd(st->ar[a][j] * wr - st->ai[a][j] * wi, 14), 18);
      int64_t ri = hfs_sat(rnd(st->ar[a][j] * wi + st->ai[a][j] * wr, 14), 18);
      ar[i] = hfs_sat(rr + rnd(xr[i] - rr, p->avg_shift), 18);
      ai[i] = hfs_sat(ri + rnd(xi[i] - ri, p->avg_shift), 18);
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
  n_max -= far_count;

  // Circular images of the used far lags of the sent slots
  int image_slot[LAG_MAX], image_lag[LAG_MAX], lost[FAR_SLOTS][FAR_SENT] = {{0}};
  for (int i = 0; i < len; i++) image_slot[i] = -1;
  for (int j = 0; j < FAR_SLOTS; j++)
    for (int k = 0; sent_far[j] && k < FAR_SENT; k++) {
      if (!owned[j][k]) continue;
      int image = (p->far_delay[j] - FAR_SENT_HALF + k + m) % len;
      image_slot[image] = j;
      image_lag[image] = k;
    }
  int64_t span_threshold = threshold >= (1ll << 30) ? 0xffffffffll : threshold << 2;
  int kept[TAPS_MAX];
  int64_t kept_power[TAPS_MAX];
  int n = 0, span_warn = p->span_echo;
  for (int i = 0; i < len; i++) {
    int64_t er = hfs_sat(a16r[i] - mu_r, 16), ei = hfs_sat(a16i[i] - mu_i, 16);
    int64_t power = er * er + ei * ei;
    if (i > head - len && power > span_threshold) span_warn = 1;

    // An image holds its pair only above its own threshold and the far lag's power
    if (image_slot[i] >= 0) {
      int j = image_slot[i], k = image_lag[i];
      int64_t vr16 = st->vr[a][j][k] >> 2, vi16 = st->vi[a][j][k] >> 2;
      int64_t limit = i > head - len ? span_threshold : threshold;
      if (power <= limit || power < vr16 * vr16 + vi16 * vi16) continue;
      lost[j][k] = 1;
    }
    if (power <= (i > head - len ? span_threshold : threshold)) continue;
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

  // Far taps this lane sends
  int far_pos[TAPS_MAX], far_slot[TAPS_MAX], far_lag[TAPS_MAX], far_n = 0;
  for (int j = 0; j < FAR_SLOTS; j++)
    for (int k = 0; sent_far[j] && k < FAR_SENT; k++) {
      if (!owned[j][k] || lost[j][k]) continue;
      far_pos[far_n] = p->far_delay[j] - FAR_SENT_HALF + k;
      far_slot[far_n] = j;
      far_lag[far_n++] = k;
    }

  // Share of the far taps' head chips taken out of the retained lags
  int64_t cor_r[TAPS_MAX], cor_i[TAPS_MAX];
  int chip[LAG_MAX];
  int correct = far_n > 0 && n > 0;
  if (correct && !p->chips_known) return -1;

  // The unit corrects nothing when the taps give no m-sequence
  correct = correct && maximal_taps(d, p->chip_taps);
  if (correct) head_chips(p, len, chip);
  for (int k = 0; k < n; k++) {
    int64_t delta_r = 0, delta_i = 0;
    for (int f = 0; correct && f < far_n; f++) {
      int64_t c = window_share(chip, len, head, m, kept[k], far_pos[f]);
      delta_r += st->vr[a][far_slot[f]][far_lag[f]] * c;
      delta_i += st->vi[a][far_slot[f]][far_lag[f]] * c;
    }
    cor_r[k] = hfs_sat(ar[kept[k]] - rnd(delta_r, d), 18);
    cor_i[k] = hfs_sat(ai[kept[k]] - rnd(delta_i, d), 18);
  }

  // Bias removal
  int64_t sr = 0, si = 0;
  for (int k = 0; k < n; k++) {
    sr += cor_r[k];
    si += cor_i[k];
  }
  int64_t br = 0, bi = 0;
  for (int j = 0; j < 4; j++) {
    br = (sr + n * br + (1ll << (d - 1))) >> d;
    bi = (si + n * bi + (1ll << (d - 1))) >> d;
  }

  // Output values, with the gain of a lag past the clean span
  int64_t hr[TAPS_MAX], hi[TAPS_MAX];
  for (int k = 0; k < n; k++) {
    hr[k] = hfs_sat(cor_r[k] + br, 18);
    hi[k] = hfs_sat(cor_i[k] + bi, 18);
    if (kept[k] > head - len) {
      int64_t gain = span_gain(len, head, kept[k]);
      hr[k] = hfs_sat(rnd(hr[k] * gain, 14), 18);
      hi[k] = hfs_sat(rnd(hi[k] * gain, 14), 18);
    }
  }

  // A new lock or mode never takes the held variance of the previous one
  if (!aligned) st->held_valid[a] = 0;

  if (residual) {
    int64_t model_r[LAG_MAX] = {0}, model_i[LAG_MAX] = {0};
    for (int k = 0; k < n; k++) {
      model_r[kept[k]] = hr[k];
      model_i[kept[k]] = hi[k];
    }
    for (int f = 0; f < far_n; f++) {
      int i = (far_pos[f] + m) % len;
      model_r[i] = st->vr[a][far_slot[f]][far_lag[f]];
      model_i[i] = st->vi[a][far_slot[f]][far_lag[f]];
    }
    noise_var = residual_noise(p, len, head, xr, xi, model_r, model_i);

    // A late echo fills the last window samples with its previous body, so the lane sends the
    // variance of its last residual head that was not late
    if (!late) {
      st->held_noise[a] = noise_var;
      st->held_valid[a] = 1;
    } else if (st->held_valid[a]) {
      noise_var = st->held_noise[a];
    }
  }

  int records = 0;
  for (int k = 0; k < n; k++)
    out[records++] = (out_t){0, a, k, kept[k] - m, hr[k], hi[k], 0, 0, 0, 0};
  int index = n;
  for (int j = 0; j < FAR_SLOTS; j++) span_warn |= sent_far[j];
  for (int f = 0; f < far_n; f++)
    out[records++] = (out_t){0, a, index++, far_pos[f], st->vr[a][far_slot[f]][far_lag[f]],
                             st->vi[a][far_slot[f]][far_lag[f]], 0, 0, 0, 0};
  out[records++] = (out_t){1, a, 0, 0, 0, 0, noise_var, index, span_warn, p->long_echo};
  return records;
}

// Replay of the channel estimate; with drift set the drift reports are compared instead of the
// output records
static int chest_replay(const char *dir, int drift) {
  hfs_report_t report;
  hfs_report_init(&report, drift ? "drift" : "chest");
  hfs_vec_t passes, beats, outs, fars;
  int pf[23], bf[6], of[11], ff[8];
  if (hfs_load(&report, &passes, dir, "chest_pass.txt",
               "seq frame degree pre post margin avg_shift thr_factor taps move discard long_echo "
               "antennas cir_taps span_echo valid0 delay0 valid1 delay1 valid2 delay2 valid3 delay3",
               pf))
    return hfs_report_finish(&report);
  int antennas = passes.records ? (int)hfs_vec_at(&passes, 0, pf[12]) : 1;
  // Records without the lock field come from a unit that never saw lock_gained
  int lock_field = hfs_vec_find(&passes, "lock");
  if (antennas < 1 || antennas > 2) {
    hfs_error(&report, "chest_pass.txt: %d antennas", antennas);
    return hfs_report_finish(&report);
  }
  if (hfs_load(&report, &beats, dir, "chest_beats.txt",
               antennas == 2 ? "seq lag re0 im0 re1 im1" : "seq lag re0 im0", bf) ||
      hfs_load(&report, &outs, dir, "chest_out.txt",
               "seq kind antenna index pos re im noise_var taps span_warn long_echo", of) ||
      hfs_load(&report, &fars, dir, "chest_far.txt",
               antennas == 2 ? "seq lag first last re0 im0 re1 im1" : "seq lag first last re0 im0",
               ff))
    return hfs_report_finish(&report);
  if (passes.records == 0) hfs_error(&report, "chest_pass.txt holds no pass");
  // The chip states are needed only by heads that use the window residual
  hfs_vec_t chips = {0};
  int cf[3];
  char chips_path[4096];
  snprintf(chips_path, sizeof chips_path, "%s/chest_chips.txt", dir);
  FILE *chips_file = fopen(chips_path, "r");
  if (chips_file) {
    fclose(chips_file);
    if (hfs_load(&report, &chips, dir, "chest_chips.txt", "seq taps state", cf))
      return hfs_report_finish(&report);
  }

  // Drift reports: one per pass that keeps its average, none for the others
  hfs_vec_t reports = {0};
  int df[6];
  long reports_seen = 0;
  if (drift) {
    if (hfs_load(&report, &reports, dir, "chest_drift.txt", "seq pos last_idx re im taken", df))
      return hfs_report_finish(&report);
    if (reports.records == 0 && passes.records > 0) {
      hfs_error(&report, "chest_drift.txt holds no report for %ld passes", passes.records);
      return hfs_report_finish(&report);
    }
  }

  static state_t st;
  static out_t want[2 * (TAPS_MAX + FAR_SLOTS + 1)];
  long beat_row = 0, out_row = 0, far_row = 0;
  for (long r = 0; r < passes.records; r++) {
    pass_t p;
    int64_t v[23];
    for (int k = 0; k < 23; k++) v[k] = hfs_vec_at(&passes, r, pf[k]);
    memset(&p, 0, sizeof p);
    p.seq = v[0];
    p.frame = v[1];
    p.degree = (int)v[2];
    p.pre = (int)v[3];
    p.post = (int)v[4];
    p.margin = (int)v[5];
    p.avg_shift = (int)v[6];
    p.thr_factor = (int)v[7];
    p.taps = (int)v[8];
    p.move = (int)v[9];
    p.discard = (int)v[10];
    p.long_echo = (int)v[11];
    p.antennas = (int)v[12];
    p.cir_taps = (int)v[13];
    p.span_echo = (int)v[14];
    for (int j = 0; j < FAR_SLOTS; j++) {
      p.far_valid[j] = (int)v[15 + 2 * j];
      p.far_delay[j] = (int)v[16 + 2 * j];
    }
    p.lock = lock_field >= 0 ? (int)hfs_vec_at(&passes, r, lock_field) : 0;
    for (long c = 0; c < chips.records; c++) {
      if (hfs_vec_at(&chips, c, cf[0]) != p.seq) continue;
      p.chips_known = 1;
      p.chip_taps = (uint32_t)hfs_vec_at(&chips, c, cf[1]);
      p.chip_state = (uint32_t)hfs_vec_at(&chips, c, cf[2]);
    }

    // Measurement blocks since the previous pass: a request of FAR_LAGS lags from the delay of a
    // valid slot less FAR_HALF, with every beat taken while idle. Other beats change nothing.
    for (; far_row < fars.records && hfs_vec_at(&fars, far_row, ff[0]) < p.seq; far_row++) {
      int64_t lag0 = hfs_vec_at(&fars, far_row, ff[1]);
      int slot = -1;
      for (int j = 0; j < FAR_SLOTS && slot < 0; j++)
        if (st.far_valid[j] && st.far_delay[j] - FAR_HALF == lag0) slot = j;
      if (!st.valid || slot < 0 || far_row + FAR_LAGS > fars.records) continue;
      int block = 1;
      for (int k = 0; k < FAR_LAGS && block; k++) {
        long row = far_row + k;
        block = hfs_vec_at(&fars, row, ff[0]) < p.seq &&
                hfs_vec_at(&fars, row, ff[1]) == lag0 + k &&
                hfs_vec_at(&fars, row, ff[2]) == (k == 0) &&
                hfs_vec_at(&fars, row, ff[3]) == (k == FAR_LAGS - 1);
      }
      if (!block) continue;
      int64_t re[2][FAR_LAGS], im[2][FAR_LAGS];
      for (int k = 0; k < FAR_LAGS; k++)
        for (int a = 0; a < antennas; a++) {
          re[a][k] = hfs_vec_at(&fars, far_row + k, ff[4 + 2 * a]);
          im[a][k] = hfs_vec_at(&fars, far_row + k, ff[5 + 2 * a]);
        }
      far_block(&st, antennas, slot, re, im);
      far_row += FAR_LAGS - 1;
    }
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

    int aligned = st.valid && !p.lock && p.degree == st.degree && p.pre == st.pre &&
                  p.post == st.post && p.margin == st.margin;
    int restart = !aligned || p.discard;
    // Far slots kept and sent on this head. Two published delays of one pulse are carried by
    // the lower slot, a slot goes whole, and the circular taps keep at least one entry.
    int n_max = (p.taps >= 1 && p.taps <= p.cir_taps) ? p.taps : p.cir_taps;
    int kept_far[FAR_SLOTS], sent_far[FAR_SLOTS], far_count = 0, far_sent = 0;
    for (int j = 0; j < FAR_SLOTS; j++) {
      int shadowed = 0;
      for (int i = 0; i < j; i++)
        shadowed |= p.far_valid[i] && abs(p.far_delay[i] - p.far_delay[j]) <= 2 * FAR_HALF;
      kept_far[j] = aligned && p.move == 0 && p.far_valid[j] && st.far_valid[j] &&
                    st.far_measured[j] && p.far_delay[j] == st.far_delay[j] && !shadowed;
      sent_far[j] = kept_far[j] && far_count + st.far_taps[j] <= n_max - 1;
      far_count += sent_far[j] ? st.far_taps[j] : 0;
      far_sent |= sent_far[j];
      st.far_valid[j] = p.far_valid[j];
      st.far_delay[j] = p.far_delay[j];
      st.far_measured[j] = kept_far[j];
    }

    // A lag within FAR_SENT_HALF of the delay of a lower sent slot is left to that slot
    static int owned[FAR_SLOTS][FAR_SENT];
    for (int j = 0; j < FAR_SLOTS; j++)
      for (int k = 0; k < FAR_SENT; k++) {
        int lag = p.far_delay[j] - FAR_SENT_HALF + k, covered = 0;
        for (int i = 0; i < j; i++)
          covered |= sent_far[i] && abs(lag - p.far_delay[i]) <= FAR_SENT_HALF;
        owned[j][k] = sent_far[j] && st.far_used[j][k] && !covered;
      }

    // The window residual replaces the off-window floor when a path may lie past the span
    int residual = (far_sent || p.span_echo) && p.pre + p.post >= RESID_SAMPLES;
    if (residual && !p.chips_known) {
      hfs_error(&report, "pass %lld: chest_chips.txt lacks the chip state the noise rule needs",
                (long long)p.seq);
      break;
    }
    int late = 0, head_len = p.pre + len + p.post;
    for (int j = 0; j < FAR_SLOTS; j++)
      late |= p.far_valid[j] && p.far_delay[j] > head_len - p.margin - RESID_SAMPLES;
    int count = 0;
    int64_t z[2][2] = {{0}};
    int chips_missing = 0;
    for (int a = 0; a < antennas && !chips_missing; a++) {
      int records = lane(&p, &st, a, aligned, restart, residual, late, kept_far, sent_far,
                         owned, far_count, cr[a], ci[a], z[a], want + count);
      chips_missing = records < 0;
      count += chips_missing ? 0 : records;
    }
    if (chips_missing) {
      hfs_error(&report, "pass %lld: chest_chips.txt lacks the chip state the far taps need",
                (long long)p.seq);
      break;
    }
    st.valid = 1;
    st.avg_shift = p.avg_shift;
    st.degree = p.degree;
    st.pre = p.pre;
    st.post = p.post;
    st.margin = p.margin;

    if (drift) {
      long found = -1, extra = 0;
      for (long d = 0; d < reports.records; d++) {
        if (hfs_vec_at(&reports, d, df[0]) != p.seq) continue;
        extra += found >= 0;
        found = d;
      }
      report.compared++;
      if (restart && found >= 0)
        hfs_error(&report, "pass %lld restarts its average but sent a drift report",
                  (long long)p.seq);
      if (!restart && found < 0)
        hfs_error(&report, "pass %lld keeps its average but sent no drift report",
                  (long long)p.seq);
      if (extra)
        hfs_error(&report, "pass %lld sent %ld drift reports", (long long)p.seq, extra + 1);
      // The window starts pre_len + post_len - m after the head, where the event's t0 is known
      int tf = hfs_vec_find(&reports, "t0");
      if (!restart && found >= 0 && tf >= 0 && hfs_vec_at(&reports, found, tf) >= 0) {
        uint32_t pos = (uint32_t)hfs_vec_at(&reports, found, tf) +
                       (uint32_t)(p.pre + p.post - p.margin);
        uint32_t seen = (uint32_t)hfs_vec_at(&reports, found, df[1]);
        report.compared++;
        if (seen != pos) hfs_mismatch(&report, found, "drift pos", pos, seen);
      }
      if (!restart && found >= 0) {
        int64_t expected[3] = {(int64_t)len - 1 + 1024, z[0][0] + z[1][0], z[0][1] + z[1][1]};
        int64_t seen[3] = {hfs_vec_at(&reports, found, df[2]) - hfs_vec_at(&reports, found, df[1]),
                           hfs_vec_at(&reports, found, df[3]), hfs_vec_at(&reports, found, df[4])};
        static const char *name[3] = {"drift last_idx - pos", "drift re", "drift im"};
        for (int f = 0; f < 3; f++) {
          report.compared++;
          if (seen[f] != expected[f]) hfs_mismatch(&report, found, name[f], expected[f], seen[f]);
        }
        reports_seen++;
      }
    }

    for (int k = 0; k < count && !drift; k++, out_row++) {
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
    while (!drift && out_row < outs.records && hfs_vec_at(&outs, out_row, of[0]) == p.seq) {
      hfs_error(&report, "pass %lld: extra output record %ld", (long long)p.seq, out_row);
      out_row++;
    }
    printf("  pass %lld: %s, %d output records\n", (long long)p.seq,
           restart ? "restart" : "average",
           count);
  }
  if (!drift && out_row != outs.records)
    hfs_error(&report, "chest_out.txt holds %ld records, the passes give %ld", outs.records,
              out_row);
  if (drift) {
    for (long d = 0; d < reports.records; d++) {
      int64_t seq = hfs_vec_at(&reports, d, df[0]);
      int known = 0;
      for (long r = 0; r < passes.records && !known; r++)
        known = hfs_vec_at(&passes, r, pf[0]) == seq;
      if (!known) hfs_error(&report, "drift report %ld belongs to no recorded pass", d);
    }
    printf("drift: %ld reports of %ld passes compared\n", reports_seen, passes.records);
    hfs_vec_free(&reports);
  }
  if (beat_row != beats.records)
    hfs_error(&report, "chest_beats.txt holds %ld beats, the passes use %ld", beats.records,
              beat_row);
  hfs_vec_free(&passes);
  hfs_vec_free(&beats);
  hfs_vec_free(&outs);
  hfs_vec_free(&fars);
  if (chips_file) hfs_vec_free(&chips);
  return hfs_report_finish(&report);
}

int hfs_check_chest(const char *dir) { return chest_replay(dir, 0); }

int hfs_check_drift(const char *dir) { return chest_replay(dir, 1); }
