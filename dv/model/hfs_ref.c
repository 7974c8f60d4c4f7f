// Double-precision receiver chain
#include <stdlib.h>
#include <string.h>

#include "hfs_model.h"

#define MAX_ANTENNAS 2
#define TAPS_MAX 64
#define CIR_MAX 512
#define GENIE_REACH 48
#define FAR_SLOTS 4
#define FAR_HALF 6
#define FAR_LAGS (2 * FAR_HALF + 1)
#define FAR_SENT_HALF HFS_FAR_SENT_HALF
#define FAR_SENT HFS_FAR_SENT
#define FAR_OFFSET (FAR_SENT_HALF - FAR_HALF)
#define FAR_EDGE 2
#define FAR_EDGE_WEIGHT 1
#define SCAN_CHUNK HFS_SCAN_CHUNK
#define SCAN_LIST 8
#define RESID_SAMPLES 16

typedef struct {
  const char *dir;
  int margin;
  int taps;
  double threshold;
  int avg_shift;
  int first_frame;
  double head_amp;
  int debias;
  double mer_min, mer_max;
  int antenna;
  const char *mer_out, *mer_min_file;
  const char *rtl;
  double loss_max;
  int frames_min;
  int mf_span;
  double sample_offset;
  int genie;
  double mer_slack;
  int scan;
  int lock_frame;
  const char *lock_file;
  int discards, discard[16];
  int path_thr;
  int true_noise;
} options_t;

typedef struct {
  int count;
  int pos[CIR_MAX];
  cplx value[CIR_MAX];
  double noise_var;
} cir_t;

// Far slots of the long-echo path: shared delays and lag choice, and per antenna one average
// for each lag from delay - FAR_HALF to delay + FAR_HALF and one sent value (the fitted pulse,
// or the average) for each lag from delay - FAR_SENT_HALF to delay + FAR_SENT_HALF
typedef struct {
  int valid, delay, measured, count;
  cplx value[MAX_ANTENNAS][FAR_LAGS], sent[MAX_ANTENNAS][FAR_SENT];
  int used[FAR_SENT], taps;
} far_slot_t;

// Results of the last complete scan and the scan in progress
typedef struct {
  int valid[FAR_SLOTS], delay[FAR_SLOTS], span_echo;
  int chunk;
  hfs_scan_found_t found;
  far_slot_t slot[FAR_SLOTS];
} echo_t;

// What the long-echo path hands one head's estimate. A late head has a published delay past
// G - m - 16 and sends the held noise variance of the last residual head that was not late.
// far_taps counts the used lags of the sent slots, and owned marks the lags that they send.
typedef struct {
  int sent[FAR_SLOTS], any_sent, far_taps, span_echo, late;
  int owned[FAR_SLOTS][FAR_SENT];
  echo_t *echo;
  int antenna, aligned, kept[FAR_SLOTS];
  double *held;
  int *held_valid;
} head_far_t;

static void usage(void) {
  fprintf(stderr,
          "usage: hfs_ref DIR [--margin M] [--taps N] [--threshold T] [--avg-shift S] "
          "[--first-frame K] [--debias 0|1] [--antenna A]\n"
          "  [--mer-min DB] [--mer-max DB] [--mer-min-file FILE [--mer-slack DB]]\n"
          "  [--mer-out FILE] [--scan 0|1 [--lock-frame K | --lock-file FILE] [--path-thr T]]\n"
          "  [--noise estimated|true]\n"
          "  [--mf-span SYMBOLS] [--sample-offset SYMBOLS] [--channel estimated|true]\n"
          "  [--rtl AXIS_FILE [--loss-max DB] [--frames-min N]]\n");
  exit(2);
}

// Matched filter at symbol instants
static cplx *symbols(const hfs_params_t *p, const hfs_vec_t *samples, int antenna, long count,
                     int span, double offset) {
  int sym = strcmp(p->rate, "sym") == 0;
  double per_symbol = sym ? 1.0 : HFS_ADC_RATE / HFS_SYMBOL_RATE;
  double step = 1.0 / (per_symbol * (1.0 + p->sco_ppm * 1e-6));
  long total = samples->records;
  int re_field = 2 * antenna, im_field = 2 * antenna + 1;

  cplx *x = malloc(sizeof(cplx) * (size_t)total);
  for (long m = 0; m < total; m++) {
    double t = p->timing + m * step;
    double a = -(2.0 * HFS_PI * p->cfo_hz * t / HFS_SYMBOL_RATE + p->carrier_phase);
    cplx v = (hfs_vec_at(samples, m, re_field) + I * hfs_vec_at(samples, m, im_field)) / p->rms;
    x[m] = v * (cos(a) + I * sin(a));
  }

  hfs_pulse_t pulse;
  hfs_pulse_build(&pulse, span, p->rolloff, 0);
  cplx *r = calloc((size_t)count, sizeof(cplx));
  long reach = (long)(span * per_symbol) + 2;
  for (long n = 0; n < count; n++) {
    if (sym) {
      long m = lround((n - p->timing) / step);
      r[n] = (m >= 0 && m < total) ? x[m] : 0;
      continue;
    }
    double at = n + offset;
    long centre = (long)floor((at - p->timing) / step);
    cplx acc = 0;
    for (long m = centre - reach; m <= centre + reach; m++)
      if (m >= 0 && m < total) acc += x[m] * hfs_pulse_at(&pulse, at - (p->timing + m * step));
    r[n] = acc * step;
  }
  free(pulse.value);
  free(x);
  return r;
}

// Linear correlation of the head's PN section at one lag, in the units of a circular tap
static cplx linear_tap(const hfs_pn_t *pn, const cplx *r, long count, long t0, const int *chips,
                       int lag, double amp) {
  int len = hfs_pn_len(pn);
  long first = t0 + pn->pre_len + lag;
  if (first < 0 || first + len > count) return 0;
  cplx c = 0;
  for (int j = 0; j < len; j++) c += chips[pn->pre_len + j] * r[first + j];
  return c / ((len + 1) * amp);
}

// Noise of the last window samples less the estimate rebuilt from the head's chips
static double residual_noise(const hfs_pn_t *pn, int margin, double amp, const cplx *r, long t0,
                             const int *chips, const cplx *estimate) {
  int len = hfs_pn_len(pn), head = hfs_head_len(pn);
  long window = t0 + pn->pre_len + pn->post_len - margin;
  double energy = 0;
  for (int q = 0; q < RESID_SAMPLES; q++) {
    cplx rebuilt = 0;
    for (int i = 0; i < len; i++)
      if (estimate[i] != 0) rebuilt += estimate[i] * chips[head - 1 - q - i];
    cplx e = r[window + len - 1 - q] - amp * rebuilt;
    energy += creal(e * conj(e));
  }
  return energy / (RESID_SAMPLES * amp * amp);
}

// Share of the sent far taps in a circular lag: a far path at P puts its first G - m - P head
// chips into the end of the CIR window, and they correlate with the chips of every lag
static cplx window_share(const hfs_pn_t *pn, int margin, const int *chips, int i,
                         const int *far_pos, const cplx *far_value, int far_n) {
  int len = hfs_pn_len(pn), head = hfs_head_len(pn);
  cplx share = 0;
  for (int f = 0; f < far_n; f++) {
    int sum = 0;
    for (int t = 0; t < head - margin - far_pos[f]; t++)
      sum += chips[t] * chips[((t + far_pos[f] - i + margin) % len + len) % len];
    share += far_value[f] * sum;
  }
  return share / (len + 1);
}

// Channel estimate
static void estimate_cir(const options_t *opt, const hfs_pn_t *pn, const cplx *r, long t0,
                         const int *chips, cplx *average, int restart, const head_far_t *far,
                         cir_t *cir) {
  int len = hfs_pn_len(pn), head = hfs_head_len(pn), m = opt->margin;
  int q = pn->pre_len + pn->post_len - m;
  cplx x[HFS_PN_MAX_LEN];
  for (int i = 0; i < len; i++) {
    int lag = i - m;
    cplx c = 0;
    for (int j = 0; j < len; j++) c += chips[q + j] * r[t0 + q + ((j + lag) % len + len) % len];
    x[i] = c / ((len + 1) * opt->head_amp);
  }

  // With the long-echo path an aligned head turns the previous average and the kept far slots
  // by the phase of its correlation with that average, as the fixed-point unit does. The carrier
  // is exact here, so this adds only the noise of that phase.
  if (far && far->aligned) {
    cplx z = 0;
    for (int i = 0; i < len; i++) z += x[i] * conj(average[i]);
    cplx w = cabs(z) > 0 ? z / cabs(z) : 1;
    for (int i = 0; i < len; i++) average[i] *= w;
    for (int j = 0; j < FAR_SLOTS; j++)
      for (int k = 0; far->kept[j] && k < FAR_SENT; k++) {
        if (k < FAR_LAGS) far->echo->slot[j].value[far->antenna][k] *= w;
        far->echo->slot[j].sent[far->antenna][k] *= w;
      }
  }

  double weight = ldexp(1.0, -opt->avg_shift);
  for (int i = 0; i < len; i++)
    average[i] = restart ? x[i] : average[i] + (x[i] - average[i]) * weight;

  // Off-window noise floor
  int off_first = head - len + 1, off_lags = 2 * len - head - 1;
  int off_count = off_lags >= 64 ? 64 : off_lags >= 32 ? 32 : off_lags >= 16 ? 16 : 8;
  if (off_lags < 8) off_count = 0;
  double raw = 0, avg = 0;
  cplx raw_mean = 0, avg_mean = 0;
  for (int i = 0; i < off_count; i++) {
    raw_mean += x[off_first + i] / off_count;
    avg_mean += average[off_first + i] / off_count;
  }
  for (int i = 0; i < off_count; i++) {
    cplx a = x[off_first + i] - raw_mean, b = average[off_first + i] - avg_mean;
    raw += creal(a * conj(a)) / off_count;
    avg += creal(b * conj(b)) / off_count;
  }
  cir->noise_var = raw * (len + 1) * (len + 1) / len;

  // Circular images of the used far lags of the sent slots
  int image_slot[HFS_PN_MAX_LEN], image_lag[HFS_PN_MAX_LEN], lost[FAR_SLOTS][FAR_SENT] = {{0}};
  int far_count = far ? far->far_taps : 0;
  for (int i = 0; i < len; i++) image_slot[i] = -1;
  for (int j = 0; far && j < FAR_SLOTS; j++)
    for (int k = 0; far->sent[j] && k < FAR_SENT; k++) {
      if (!far->owned[j][k]) continue;
      int image = (far->echo->slot[j].delay - FAR_SENT_HALF + k + m) % len;
      image_slot[image] = j;
      image_lag[image] = k;
    }

  // With the long-echo path a lag past the clean span must pass four times the threshold. Of a
  // far lag and its image, the image holds the pair only above its own threshold and the far
  // lag's power.
  int order[HFS_PN_MAX_LEN], n = 0;
  for (int i = 0; i < len; i++) {
    cplx e = average[i] - (opt->debias ? avg_mean : 0);
    double power = creal(e * conj(e));
    if (image_slot[i] >= 0) {
      cplx f = far->echo->slot[image_slot[i]].sent[far->antenna][image_lag[i]];
      double limit = opt->threshold * avg * (i > head - len ? 4 : 1);
      if (power <= limit || power < creal(f * conj(f))) continue;
      lost[image_slot[i]][image_lag[i]] = 1;
    }
    if (power > opt->threshold * avg * (far && i > head - len ? 4 : 1)) order[n++] = i;
  }
  for (int a = 1; a < n; a++)
    for (int b = a; b > 0; b--) {
      double pb = creal(average[order[b]] * conj(average[order[b]]));
      double pa = creal(average[order[b - 1]] * conj(average[order[b - 1]]));
      if (pb <= pa) break;
      int t = order[b];
      order[b] = order[b - 1];
      order[b - 1] = t;
    }
  if (n > opt->taps - far_count) n = opt->taps - far_count;

  // Far taps this lane sends
  int far_pos[HFS_PN_MAX_LEN], far_n = 0;
  cplx far_value[HFS_PN_MAX_LEN];
  for (int j = 0; far && j < FAR_SLOTS; j++)
    for (int k = 0; far->sent[j] && k < FAR_SENT; k++) {
      const far_slot_t *slot = &far->echo->slot[j];
      if (!far->owned[j][k] || lost[j][k]) continue;
      far_pos[far_n] = slot->delay - FAR_SENT_HALF + k;
      far_value[far_n++] = slot->sent[far->antenna][k];
    }

  // Far taps come off the retained lags before the bias
  cplx corrected[HFS_PN_MAX_LEN];
  for (int k = 0; k < n; k++)
    corrected[k] = average[order[k]] - window_share(pn, m, chips, order[k], far_pos, far_value,
                                                    far_n);

  cplx sum = 0;
  for (int k = 0; k < n; k++) sum += corrected[k];
  cplx bias = sum / (len + 1 - n);
  cir->count = n;
  for (int k = 0; k < n; k++) {
    cir->pos[k] = order[k] - m;
    cir->value[k] = corrected[k] + bias;
  }
  if (!far) return;

  // A circular tap past the clean span holds only (G - m - p) / L of its path, and the gain
  // stops at two
  for (int k = 0; k < n; k++) {
    int i = order[k];
    if (i > head - len) cir->value[k] *= (double)len / (head - i > (len + 1) / 2 ? head - i
                                                                                  : (len + 1) / 2);
  }

  // Far taps follow the circular ones, at their true delays
  cplx estimate[HFS_PN_MAX_LEN] = {0};
  for (int k = 0; k < n; k++) estimate[order[k]] = cir->value[k];
  for (int f = 0; f < far_n; f++) {
    cir->pos[cir->count] = far_pos[f];
    cir->value[cir->count] = far_value[f];
    cir->count++;
    estimate[(far_pos[f] + m) % len] = far_value[f];
  }
  if (!far->aligned) *far->held_valid = 0;
  if ((far->any_sent || far->span_echo) && pn->pre_len + pn->post_len >= RESID_SAMPLES) {
    cir->noise_var = residual_noise(pn, m, opt->head_amp, r, t0, chips, estimate);
    if (!far->late) {
      *far->held = cir->noise_var;
      *far->held_valid = 1;
    } else if (*far->held_valid) {
      cir->noise_var = *far->held;
    }
  }
}

// Far slots kept and sent on a head, from the delays published before it. A discard restarts
// the average but keeps the slots, and only the first head of the lock drops them.
static void far_select(const options_t *opt, const hfs_pn_t *pn, int aligned, echo_t *echo,
                       head_far_t *far) {
  int late_from = hfs_head_len(pn) - opt->margin - RESID_SAMPLES;
  far->any_sent = far->far_taps = 0;
  far->span_echo = echo->span_echo;
  far->echo = echo;
  far->late = 0;
  far->aligned = aligned;
  for (int j = 0; j < FAR_SLOTS; j++) {
    far_slot_t *slot = &echo->slot[j];
    far->late |= echo->valid[j] && echo->delay[j] > late_from;
    int shadowed = 0;
    for (int i = 0; i < j; i++)
      shadowed |= echo->valid[i] && abs(echo->delay[i] - echo->delay[j]) <= 2 * FAR_HALF;
    int kept = aligned && echo->valid[j] && slot->valid && slot->measured &&
               slot->delay == echo->delay[j] && !shadowed;
    far->kept[j] = kept;
    far->sent[j] = kept && far->far_taps + slot->taps <= opt->taps - 1;
    far->far_taps += far->sent[j] ? slot->taps : 0;
    far->any_sent |= far->sent[j];
    slot->valid = echo->valid[j];
    slot->delay = echo->delay[j];
    slot->measured = kept;
  }

  // A lag within FAR_SENT_HALF of the delay of a lower sent slot is left to that slot
  for (int j = 0; j < FAR_SLOTS; j++)
    for (int k = 0; k < FAR_SENT; k++) {
      int lag = echo->delay[j] - FAR_SENT_HALF + k, covered = 0;
      for (int i = 0; i < j; i++)
        covered |= far->sent[i] && abs(lag - echo->delay[i]) <= FAR_SENT_HALF;
      far->owned[j][k] = far->sent[j] && echo->slot[j].used[k] && !covered;
    }
}

// Measurement of the lags around every published delay, averaged into its slot and fitted with
// one pulse, which is sent over FAR_SENT lags in place of the averages when it holds. A lag is
// used when it lies past the clean span and inside G, and it is a lag of the fitted pulse or,
// when the fit explains too little of the block, the centre lag or a neighbour of it whose
// average stands out of the block's outer lags on some antenna.
static void far_measure(const options_t *opt, const hfs_pn_t *pn, cplx *const *r, int antennas,
                        long count, long t0, const int *chips, echo_t *echo) {
  int len = hfs_pn_len(pn), head = hfs_head_len(pn);
  static double pulse[HFS_FAR_FRACTIONS][FAR_LAGS], sent[HFS_FAR_FRACTIONS][FAR_SENT];
  static int64_t table[HFS_FAR_FRACTIONS][FAR_LAGS], sent_table[HFS_FAR_FRACTIONS][FAR_SENT];
  hfs_far_pulse(pulse, table);
  hfs_far_pulse_sent(sent, sent_table);
  for (int j = 0; j < FAR_SLOTS; j++) {
    far_slot_t *slot = &echo->slot[j];
    if (!echo->valid[j] || !slot->valid || slot->delay != echo->delay[j]) continue;
    int before = slot->measured ? slot->count : 0;
    int depth = before >= 8 ? 4 : before >= 4 ? 3 : before >= 2 ? 2 : 1;
    double weight = ldexp(1.0, -(opt->avg_shift > depth ? opt->avg_shift : depth));
    double power[MAX_ANTENNAS][FAR_LAGS], edge[MAX_ANTENNAS] = {0};
    for (int a = 0; a < antennas; a++)
      for (int k = 0; k < FAR_LAGS; k++) {
        cplx x = linear_tap(pn, r[a], count, t0, chips, slot->delay - FAR_HALF + k,
                            opt->head_amp);
        cplx *f = &slot->value[a][k];
        *f = slot->measured ? *f + (x - *f) * weight : x;
        power[a][k] = creal(*f * conj(*f));
        if (k < FAR_EDGE || k >= FAR_LAGS - FAR_EDGE) edge[a] += power[a][k];
      }

    // Pulse fit over every antenna at once
    double outer = 0, total = 0, score[HFS_FAR_FRACTIONS];
    cplx fit[HFS_FAR_FRACTIONS][MAX_ANTENNAS];
    for (int a = 0; a < antennas; a++) {
      outer += edge[a];
      for (int k = 0; k < FAR_LAGS; k++) total += power[a][k];
    }
    int best = 0, centre = HFS_FAR_FRACTIONS / 2;
    for (int f = 0; f < HFS_FAR_FRACTIONS; f++) {
      score[f] = 0;
      for (int a = 0; a < antennas; a++) {
        fit[f][a] = 0;
        for (int k = 0; k < FAR_LAGS; k++) fit[f][a] += pulse[f][k] * slot->value[a][k];
        score[f] += creal(fit[f][a] * conj(fit[f][a]));
      }
      if (score[f] > score[best]) best = f;
    }
    if (score[best] <= score[centre] + outer) best = centre;
    int fitted = 4 * score[best] > 3 * total;
    for (int a = 0; a < antennas; a++)
      for (int k = 0; k < FAR_SENT; k++) {
        int b = k - FAR_OFFSET;
        slot->sent[a][k] = fitted                      ? fit[best][a] * sent[best][k]
                           : b >= 0 && b < FAR_LAGS ? slot->value[a][b]
                                                    : 0;
      }

    slot->taps = 0;
    for (int k = 0; k < FAR_SENT; k++) {
      int b = k - FAR_OFFSET;
      int lag = slot->delay - FAR_SENT_HALF + k, pass = b == FAR_HALF;
      int neighbour = b == FAR_HALF - 1 || b == FAR_HALF + 1;
      for (int a = 0; a < antennas; a++)
        pass |= neighbour && power[a][b] > FAR_EDGE_WEIGHT * edge[a];
      if (fitted) pass = sent[best][k] != 0;
      slot->used[k] = pass && lag > head - len - opt->margin && lag <= head;
      slot->taps += slot->used[k];
    }
    slot->count = before < 15 ? before + 1 : 15;
    slot->measured = 1;
  }
}

HFS_PAIR_SCAN(scan, double, SCAN_LIST)

// One chunk of the long-echo scan on a head, with the linear correlations in double
static void scan_head(const options_t *opt, const hfs_pn_t *pn, cplx *const *r, int antennas,
                      long count, long t0, const int *chips, echo_t *echo) {
  int len = hfs_pn_len(pn), head = hfs_head_len(pn), m = opt->margin;
  int chunks = len > SCAN_CHUNK ? 2 : 1, ranks = chunks == 1 ? 3 : 2;
  static double power[3][SCAN_CHUNK + 1];

  // The main path's power sets the level, as the tracking window sees it
  double level = 0;
  for (int lag = -m; lag <= m; lag++) {
    double p = 0;
    for (int a = 0; a < antennas; a++) {
      cplx v = linear_tap(pn, r[a], count, t0, chips, lag, opt->head_amp);
      p += creal(v * conj(v));
    }
    if (p > level) level = p;
  }

  if (echo->chunk == 0) memset(&echo->found, 0, sizeof echo->found);
  int first_lag = -m + SCAN_CHUNK * echo->chunk;
  int lags = len - SCAN_CHUNK * echo->chunk < SCAN_CHUNK ? len - SCAN_CHUNK * echo->chunk
                                                          : SCAN_CHUNK;
  for (int rank = 0; rank < ranks; rank++) {
    int lead = hfs_scan_lead(len, echo->chunk, rank);
    power[rank][0] = 0;
    for (int i = -lead; i < lags; i++) {
      power[rank][1 + i] = 0;
      for (int a = 0; a < antennas; a++) {
        cplx v = linear_tap(pn, r[a], count, t0, chips, first_lag + rank * len + i,
                            opt->head_amp);
        power[rank][1 + i] += creal(v * conj(v));
      }
    }
  }
  hfs_scan_chunk_t geometry = {ranks, lags, first_lag, len, head, m, echo->valid, echo->delay};
  scan_chunk(&geometry, power, level * opt->path_thr, &echo->found);

  if (++echo->chunk < chunks) return;
  echo->chunk = 0;
  echo->span_echo = echo->found.span_found;
  for (int j = 0; j < FAR_SLOTS; j++) {
    echo->valid[j] = echo->found.valid[j];
    echo->delay[j] = echo->found.delay[j];
    if (echo->found.valid[j] && echo->found.span[j]) echo->span_echo = 1;
  }
}

// One numeric setting of params.txt
static double params_value(const char *dir, const char *name, double fallback) {
  char path[1024], key[64], value[64];
  snprintf(path, sizeof path, "%s/params.txt", dir);
  FILE *f = fopen(path, "r");
  if (!f) return fallback;
  double result = fallback;
  while (fscanf(f, "%63s %63s", key, value) == 2)
    if (strcmp(key, name) == 0) result = atof(value);
  fclose(f);
  return result;
}

// True channel of one head or body from the generator's path gains, on the symbol grid
static int true_cir(const hfs_params_t *p, const hfs_vec_t *channel, int frame, int antenna,
                    int body, int margin, double noise_var, cir_t *cir) {
  int ff = hfs_vec_field(channel, "frame"), af = hfs_vec_field(channel, "antenna");
  int pf = hfs_vec_field(channel, "path");
  int re = hfs_vec_field(channel, body ? "body_re" : "head_re");
  int im = hfs_vec_field(channel, body ? "body_im" : "head_im");
  if (ff < 0 || af < 0 || pf < 0 || re < 0 || im < 0) return -1;

  cplx gain[8] = {0};
  int found = 0;
  for (long row = 0; row < channel->records; row++)
    if (hfs_vec_at(channel, row, ff) == frame && hfs_vec_at(channel, row, af) == antenna) {
      int path = (int)hfs_vec_at(channel, row, pf);
      if (path < 0 || path >= p->antenna_paths[antenna]) return -1;
      gain[path] = 1e-9 * (hfs_vec_at(channel, row, re) + I * hfs_vec_at(channel, row, im));
      found++;
    }
  int paths = p->antenna_paths[antenna];
  if (found != paths) return -1;

  // Every lag near a path, once
  static int used[8192];
  memset(used, 0, sizeof used);
  cir->count = 0;
  cir->noise_var = noise_var;
  for (int path = 0; path < paths; path++) {
    int first = (int)floor(p->delay[antenna][path]) - GENIE_REACH;
    int last = (int)ceil(p->delay[antenna][path]) + GENIE_REACH;
    if (first < -margin) first = -margin;
    for (int lag = first; lag <= last; lag++) {
      if (lag + margin >= 8192 || used[lag + margin]) continue;
      if (cir->count == CIR_MAX) return -1;
      used[lag + margin] = 1;
      cplx value = 0;
      for (int q = 0; q < paths; q++)
        value += gain[q] * hfs_rc_at(lag - p->delay[antenna][q], p->rolloff);
      cir->pos[cir->count] = lag;
      cir->value[cir->count] = value;
      cir->count++;
    }
  }
  return 0;
}

// PN removal and fold
static void cyclic_body(const hfs_pn_t *pn, int margin, double amp, const cplx *r, long t0,
                        const int *chips_this, const int *chips_next, const cir_t *this_cir,
                        const cir_t *next_cir, cplx *body) {
  int len = hfs_pn_len(pn), head = hfs_head_len(pn);

  // The body tail reaches as far as the latest tap, so the fold covers at least that
  int fold = len;
  for (int t = 0; t < this_cir->count; t++)
    if (this_cir->pos[t] + margin + 1 > fold) fold = this_cir->pos[t] + margin + 1;
  for (int t = 0; t < next_cir->count; t++)
    if (next_cir->pos[t] + margin + 1 > fold) fold = next_cir->pos[t] + margin + 1;
  if (fold > head) fold = head;
  int rows = HFS_BODY_LEN + fold, end = HFS_BODY_LEN + margin;
  cplx *y = malloc(sizeof(cplx) * (size_t)rows);
  for (int row = 0; row < rows; row++) y[row] = r[t0 + head - margin + row];

  for (int row = HFS_BODY_LEN - 1; row < rows; row++)
    for (int t = 0; t < next_cir->count; t++) {
      int j = row - end - next_cir->pos[t];
      if (j >= 0 && j < head) y[row] -= amp * chips_next[j] * next_cir->value[t];
    }
  for (int row = 0; row < fold; row++) {
    cplx acc = 0;
    for (int t = 0; t < this_cir->count; t++) {
      int j = row + head - margin - this_cir->pos[t];
      if (j >= 0 && j < head) acc += amp * chips_this[j] * this_cir->value[t];
    }
    cplx u = y[row] + y[row + HFS_BODY_LEN] - acc;
    y[row >= margin ? row : row + HFS_BODY_LEN] = u;
  }
  memcpy(body, y + margin, sizeof(cplx) * HFS_BODY_LEN);
  free(y);
}

// Nearest 64QAM level of one axis, in units of the odd integer grid
static int qam64_decide(double v) {
  int level = 2 * (int)floor(v / 2.0) + 1;
  return level > 7 ? 7 : level < -7 ? -7 : level;
}

// Output carriers of an RTL run, each frame matched to the transmitted frame it is closest to
static int compare_rtl(const options_t *opt, const hfs_params_t *p, const hfs_vec_t *carriers,
                       const double *frame_signal, const double *frame_error) {
  hfs_vec_t axis;
  if (hfs_vec_read(&axis, opt->rtl) != 0) {
    printf("RESULT: FAIL\n");
    return 1;
  }
  int ff = hfs_vec_field(&axis, "frame"), ef = hfs_vec_field(&axis, "exponent");
  int qf = hfs_vec_field(&axis, "q"), inf = hfs_vec_field(&axis, "i");
  if (ff < 0 || ef < 0 || qf < 0 || inf < 0) {
    printf("RESULT: FAIL\n");
    return 1;
  }

  static cplx x[HFS_BODY_LEN];
  double scale = sqrt((double)HFS_BODY_LEN), rtl_signal = 0, rtl_error = 0;
  double ref_signal = 0, ref_error = 0;
  int matched = 0;
  printf("# rtl_frame frame rtl_mer_mdb double_mer_mdb\n");
  for (long base = 0; base + HFS_BODY_LEN <= axis.records;) {
    int64_t frame = hfs_vec_at(&axis, base, ff);
    int whole = 1;
    for (int k = 0; k < HFS_BODY_LEN && whole; k++)
      whole = hfs_vec_at(&axis, base + k, ff) == frame;
    if (!whole) {
      base++;
      continue;
    }
    for (int k = 0; k < HFS_BODY_LEN; k++) {
      long r = base + k;
      x[k] = ldexp(1.0, (int)hfs_vec_at(&axis, r, ef)) *
             (hfs_vec_at(&axis, r, inf) + I * hfs_vec_at(&axis, r, qf)) / scale;
    }
    base += HFS_BODY_LEN;

    int best = -1;
    double best_error = 0, best_signal = 0;
    for (int f = opt->first_frame; f + 1 < p->frames; f++) {
      double s = 0, e = 0;
      for (int k = 0; k < HFS_BODY_LEN; k++) {
        long row = (long)f * HFS_BODY_LEN + k;
        cplx ref = (hfs_vec_at(carriers, row, 2) + I * hfs_vec_at(carriers, row, 3)) *
                   hfs_qam64_norm();
        s += creal(ref * conj(ref));
        e += creal((x[k] - ref) * conj(x[k] - ref));
      }
      if (best < 0 || e < best_error) {
        best = f;
        best_error = e;
        best_signal = s;
      }
    }
    if (best < 0 || best_error * 10.0 > best_signal) {
      printf("%lld unmatched\n", (long long)frame);
      continue;
    }
    rtl_signal += best_signal;
    rtl_error += best_error;
    ref_signal += frame_signal[best];
    ref_error += frame_error[best];
    matched++;
    printf("%lld %d %ld %ld\n", (long long)frame, best,
           lround(1e4 * log10(best_signal / best_error)),
           lround(1e4 * log10(frame_signal[best] / frame_error[best])));
  }
  hfs_vec_free(&axis);

  double rtl_mer = matched ? 10.0 * log10(rtl_signal / rtl_error) : 0;
  double ref_mer = matched ? 10.0 * log10(ref_signal / ref_error) : 0;
  int pass = matched >= opt->frames_min && ref_mer - rtl_mer <= opt->loss_max;
  printf("# %d frames: RTL MER %.3f dB, double MER %.3f dB, loss %.3f dB (at most %.2f)\n",
         matched, rtl_mer, ref_mer, ref_mer - rtl_mer, opt->loss_max);
  if (matched < opt->frames_min) printf("# fewer than %d frames matched\n", opt->frames_min);
  printf("RESULT: %s\n", pass ? "PASS" : "FAIL");
  return pass ? 0 : 1;
}

int main(int argc, char **argv) {
  options_t opt = {.margin = 20,
                   .taps = TAPS_MAX,
                   .threshold = 8.0,
                   .avg_shift = 0,
                   .first_frame = 1,
                   .debias = 1,
                   .antenna = -1,
                   .loss_max = 1000,
                   .frames_min = 8,
                   .mer_min = -1000,
                   .mer_max = 1000,
                   .path_thr = 32};
  for (int i = 1; i < argc; i++) {
    if (argv[i][0] != '-') {
      opt.dir = argv[i];
      continue;
    }
    if (i + 1 >= argc) usage();
    const char *key = argv[i], *value = argv[++i];
    if (strcmp(key, "--margin") == 0)
      opt.margin = atoi(value);
    else if (strcmp(key, "--taps") == 0)
      opt.taps = atoi(value);
    else if (strcmp(key, "--threshold") == 0)
      opt.threshold = atof(value);
    else if (strcmp(key, "--avg-shift") == 0)
      opt.avg_shift = atoi(value);
    else if (strcmp(key, "--mer-min") == 0)
      opt.mer_min = atof(value);
    else if (strcmp(key, "--mer-max") == 0)
      opt.mer_max = atof(value);
    else if (strcmp(key, "--sample-offset") == 0)
      opt.sample_offset = atof(value);
    else if (strcmp(key, "--mf-span") == 0)
      opt.mf_span = atoi(value);
    else if (strcmp(key, "--rtl") == 0)
      opt.rtl = value;
    else if (strcmp(key, "--loss-max") == 0)
      opt.loss_max = atof(value);
    else if (strcmp(key, "--frames-min") == 0)
      opt.frames_min = atoi(value);
    else if (strcmp(key, "--antenna") == 0)
      opt.antenna = atoi(value);
    else if (strcmp(key, "--mer-out") == 0)
      opt.mer_out = value;
    else if (strcmp(key, "--mer-min-file") == 0)
      opt.mer_min_file = value;
    else if (strcmp(key, "--mer-slack") == 0)
      opt.mer_slack = atof(value);
    else if (strcmp(key, "--debias") == 0)
      opt.debias = atoi(value);
    else if (strcmp(key, "--first-frame") == 0)
      opt.first_frame = atoi(value);
    else if (strcmp(key, "--scan") == 0)
      opt.scan = atoi(value);
    else if (strcmp(key, "--lock-frame") == 0)
      opt.lock_frame = atoi(value);
    else if (strcmp(key, "--lock-file") == 0)
      opt.lock_file = value;
    else if (strcmp(key, "--path-thr") == 0)
      opt.path_thr = atoi(value);
    else if (strcmp(key, "--noise") == 0 && strcmp(value, "true") == 0)
      opt.true_noise = 1;
    else if (strcmp(key, "--noise") == 0 && strcmp(value, "estimated") == 0)
      opt.true_noise = 0;
    else if (strcmp(key, "--channel") == 0 && strcmp(value, "true") == 0)
      opt.genie = 1;
    else if (strcmp(key, "--channel") == 0 && strcmp(value, "estimated") == 0)
      opt.genie = 0;
    else
      usage();
  }
  if (!opt.dir || opt.taps < 1 || opt.taps > TAPS_MAX || opt.avg_shift < 0 || opt.first_frame < 0 ||
      opt.lock_frame < 0 || opt.path_thr < 1 || opt.path_thr > 255)
    usage();

  hfs_params_t p;
  hfs_pn_t pn;
  int phase_first;
  char path[1024];
  hfs_vec_t samples, carriers, frames;
  if (hfs_params_read(opt.dir, &p) != 0 || hfs_pn_read(opt.dir, &pn, &phase_first) != 0) {
    fprintf(stderr, "hfs_ref: %s holds no generator run\n", opt.dir);
    return 1;
  }
  snprintf(path, sizeof path, "%s/%s", opt.dir, strcmp(p.rate, "sym") == 0 ? "sym.txt" : "adc.txt");
  if (hfs_vec_read(&samples, path) != 0) return 1;
  snprintf(path, sizeof path, "%s/carriers.txt", opt.dir);
  if (hfs_vec_read(&carriers, path) != 0) return 1;
  snprintf(path, sizeof path, "%s/frames.txt", opt.dir);
  if (hfs_vec_read(&frames, path) != 0) return 1;
  int head = hfs_head_len(&pn);
  if (opt.scan && pn.pre_len + pn.post_len + opt.margin >= hfs_pn_len(&pn)) {
    fprintf(stderr, "hfs_ref: margin %d puts the images of far lags past the lag range\n",
            opt.margin);
    return 2;
  }
  if (opt.margin < 0 || opt.margin > pn.pre_len + pn.post_len || p.frames < opt.first_frame + 2) {
    fprintf(stderr, "hfs_ref: margin out of range or too few frames\n");
    return 2;
  }

  if (opt.antenna >= p.antennas) usage();
  if (opt.antenna > 0) {
    p.gain[0][0] = p.gain[opt.antenna][0];
    for (long m = 0; m < samples.records; m++) {
      int64_t *row = samples.value + m * samples.fields;
      row[0] = row[2 * opt.antenna];
      row[1] = row[2 * opt.antenna + 1];
    }
  }
  if (opt.antenna >= 0) p.antennas = 1;
  if (opt.lock_file) {
    FILE *f = fopen(opt.lock_file, "r");
    if (!f || fscanf(f, "%d", &opt.lock_frame) != 1 || opt.lock_frame < 0) {
      fprintf(stderr, "hfs_ref: cannot read the lock frame from %s\n", opt.lock_file);
      return 2;
    }

    // Heads whose events carried discard follow the lock frame
    while (opt.discards < 16 && fscanf(f, "%d", &opt.discard[opt.discards]) == 1) opt.discards++;
    fclose(f);
  }
  if (opt.mer_min_file) {
    FILE *f = fopen(opt.mer_min_file, "r");
    if (!f || fscanf(f, "%lf", &opt.mer_min) != 1) {
      fprintf(stderr, "hfs_ref: cannot read %s\n", opt.mer_min_file);
      return 2;
    }
    fclose(f);
    opt.mer_min -= opt.mer_slack;
  }

  long count = p.lead + (long)p.frames * (head + HFS_BODY_LEN);
  opt.head_amp = pow(10.0, p.head_gain_db / 20.0);
  cplx *r[MAX_ANTENNAS];
  int span = opt.mf_span > 0 ? opt.mf_span : p.span;
  for (int a = 0; a < p.antennas; a++)
    r[a] = symbols(&p, &samples, a, count, span, opt.sample_offset);

  // Channel estimates
  int t0_field = hfs_vec_field(&frames, "t0"), phase_field = hfs_vec_field(&frames, "phase");
  static int chips[HFS_PHASE_MAX][HFS_HEAD_MAX_LEN];
  static cplx average[MAX_ANTENNAS][HFS_PN_MAX_LEN];
  cir_t *cir = calloc((size_t)p.frames * MAX_ANTENNAS, sizeof(cir_t));
  cir_t *body_cir = calloc((size_t)p.frames * MAX_ANTENNAS, sizeof(cir_t));
  hfs_vec_t channel;
  if (opt.genie) {
    snprintf(path, sizeof path, "%s/channel.txt", opt.dir);
    if (hfs_vec_read(&channel, path) != 0) return 1;
  }
  static echo_t echo;
  double held[MAX_ANTENNAS] = {0};
  int held_valid[MAX_ANTENNAS] = {0};
  for (int f = 0; f < p.frames; f++) {
    int phase = (int)hfs_vec_at(&frames, f, phase_field);
    long t0 = hfs_vec_at(&frames, f, t0_field);
    const int *head_chips = chips[f % HFS_PHASE_MAX];
    hfs_head_chips(&pn, phase, chips[f % HFS_PHASE_MAX]);

    // The scan runs from the first locked head on, and the lock starts a new average
    int scanned = opt.scan && !opt.genie && f >= opt.lock_frame;
    int restart = f == 0 || f == opt.lock_frame;
    for (int k = 0; k < opt.discards; k++) restart |= opt.discard[k] == f;
    head_far_t far[MAX_ANTENNAS];
    memset(far, 0, sizeof far);
    if (scanned) far_select(&opt, &pn, f > opt.lock_frame, &echo, &far[0]);
    for (int a = 0; a < p.antennas; a++) {
      if (!opt.genie) {
        far[a] = far[0];
        far[a].antenna = a;
        far[a].held = &held[a];
        far[a].held_valid = &held_valid[a];
        estimate_cir(&opt, &pn, r[a], t0, head_chips, average[a], restart,
                     scanned ? &far[a] : NULL, &cir[f * MAX_ANTENNAS + a]);
        continue;
      }

      // Noise of Es/N0 per symbol, on the channel of the generator's own realisation
      int source = opt.antenna > 0 ? opt.antenna : a;
      double snr = params_value(opt.dir, source ? "snr1_db" : "snr_db", 1e9);
      double noise_var = pow(10.0, -snr / 10.0);
      if (true_cir(&p, &channel, f, source, 0, opt.margin, noise_var, &cir[f * MAX_ANTENNAS + a]) ||
          true_cir(&p, &channel, f, source, 1, opt.margin, noise_var,
                   &body_cir[f * MAX_ANTENNAS + a])) {
        fprintf(stderr, "hfs_ref: %s/channel.txt lacks frame %d antenna %d\n", opt.dir, f, source);
        return 1;
      }
    }
    if (scanned) {
      far_measure(&opt, &pn, r, p.antennas, count, t0, head_chips, &echo);
      scan_head(&opt, &pn, r, p.antennas, count, t0, head_chips, &echo);
    }
  }

  // Equalized frames and MER
  static cplx body[HFS_BODY_LEN], y[MAX_ANTENNAS][HFS_BODY_LEN], h[MAX_ANTENNAS][HFS_BODY_LEN];
  static cplx taps[HFS_BODY_LEN], x[HFS_BODY_LEN], ref[HFS_BODY_LEN];
  double scale = sqrt((double)HFS_BODY_LEN), signal = 0, error = 0;
  double *frame_signal = calloc((size_t)p.frames, sizeof(double));
  double *frame_error = calloc((size_t)p.frames, sizeof(double));
  printf("# frame mer_mdb taps noise_db wrong\n");
  for (int f = opt.first_frame; f + 1 < p.frames; f++) {
    hfs_eq_in_t in = {.antennas = p.antennas};
    long t0 = hfs_vec_at(&frames, f, t0_field);
    for (int a = 0; a < p.antennas; a++) {
      const cir_t *this_cir = &cir[f * MAX_ANTENNAS + a];
      const cir_t *next_cir = &cir[(f + 1) * MAX_ANTENNAS + a];
      cyclic_body(&pn, opt.margin, opt.head_amp, r[a], t0, chips[f % HFS_PHASE_MAX],
                  chips[(f + 1) % HFS_PHASE_MAX], this_cir, next_cir, body);
      hfs_fft(body, y[a], HFS_BODY_LEN, -1);

      memset(taps, 0, sizeof taps);
      if (opt.genie) {
        const cir_t *true_body = &body_cir[f * MAX_ANTENNAS + a];
        for (int k = 0; k < true_body->count; k++)
          taps[(true_body->pos[k] + HFS_BODY_LEN) % HFS_BODY_LEN] += true_body->value[k];
      } else {
        for (int k = 0; k < this_cir->count; k++)
          taps[(this_cir->pos[k] + HFS_BODY_LEN) % HFS_BODY_LEN] += this_cir->value[k] / 2;
        for (int k = 0; k < next_cir->count; k++)
          taps[(next_cir->pos[k] + HFS_BODY_LEN) % HFS_BODY_LEN] += next_cir->value[k] / 2;
      }
      hfs_fft(taps, h[a], HFS_BODY_LEN, -1);
      for (int k = 0; k < HFS_BODY_LEN; k++) y[a][k] /= scale;
      in.y[a] = y[a];
      in.h[a] = h[a];
      in.noise_var[a] = next_cir->noise_var > 1e-12 ? next_cir->noise_var : 1e-12;

      // The estimated taps with the stimulus noise, to tell the two estimates apart
      if (opt.true_noise) {
        int source = opt.antenna > 0 ? opt.antenna : a;
        double snr = params_value(opt.dir, source ? "snr1_db" : "snr_db", 1e9);
        in.noise_var[a] = pow(10.0, -snr / 10.0);
      }
    }
    hfs_eq_mmse(&in, HFS_BODY_LEN, x, NULL);

    int wrong = 0;
    for (int k = 0; k < HFS_BODY_LEN; k++) {
      long row = (long)f * HFS_BODY_LEN + k;
      ref[k] = (hfs_vec_at(&carriers, row, 2) + I * hfs_vec_at(&carriers, row,
                                                               3)) * hfs_qam64_norm();
      wrong += qam64_decide(creal(x[k]) / hfs_qam64_norm()) != hfs_vec_at(&carriers, row, 2) ||
               qam64_decide(cimag(x[k]) / hfs_qam64_norm()) != hfs_vec_at(&carriers, row, 3);
      cplx e = x[k] - ref[k];
      frame_signal[f] += creal(ref[k] * conj(ref[k]));
      frame_error[f] += creal(e * conj(e));
    }
    signal += frame_signal[f];
    error += frame_error[f];
    double mer = hfs_mer_db(x, ref, HFS_BODY_LEN);
    if (getenv("HFS_REF_DEBUG"))
      for (int k = 0; k < cir[f * MAX_ANTENNAS].count; k++)
        fprintf(stderr, "frame %d tap %d pos %d value %.4f %.4f noise %.3e\n", f, k,
                cir[f * MAX_ANTENNAS].pos[k], creal(cir[f * MAX_ANTENNAS].value[k]),
                cimag(cir[f * MAX_ANTENNAS].value[k]), cir[f * MAX_ANTENNAS].noise_var);
    printf("%d %ld %d %ld %d\n", f, lround(1000.0 * mer), cir[f * MAX_ANTENNAS].count,
           lround(10.0 * log10(cir[(f + 1) * MAX_ANTENNAS].noise_var)), wrong);
  }
  double mer = 10.0 * log10(signal / error);
  printf("# MER over frames %d to %d: %.3f dB\n", opt.first_frame, p.frames - 2, mer);
  if (opt.mer_out) {
    FILE *f = fopen(opt.mer_out, "w");
    if (!f) return 2;
    fprintf(f, "%.6f\n", mer);
    fclose(f);
  }
  if (opt.rtl) {
    int status = compare_rtl(&opt, &p, &carriers, frame_signal, frame_error);
    free(frame_signal);
    free(frame_error);
    return status;
  }
  if (opt.mer_min > -1000 || opt.mer_max < 1000) {
    int pass = mer >= opt.mer_min && mer <= opt.mer_max;
    printf("# MER within %.2f to %.2f dB\nRESULT: %s\n", opt.mer_min, opt.mer_max,
           pass ? "PASS" : "FAIL");
    return pass ? 0 : 1;
  }
  return 0;
}
