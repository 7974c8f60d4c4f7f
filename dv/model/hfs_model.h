// Reference model types
#ifndef HFS_MODEL_H
#define HFS_MODEL_H

#include <complex.h>
#include <math.h>
#include <stdint.h>
#include <stdio.h>

#define HFS_PI 3.14159265358979323846
#define HFS_BODY_LEN 3780
#define HFS_SYMBOL_RATE 7.56e6
#define HFS_ADC_RATE 30.4e6
#define HFS_PN_MAX_LEN 511
#define HFS_HEAD_MAX_LEN 945
#define HFS_PHASE_MAX 256

typedef double complex cplx;

// PN generator
typedef struct {
  int degree;
  uint32_t taps;
  uint32_t base;
  int pre_len;
  int post_len;
  int phase_count;
  uint32_t phase_state[HFS_PHASE_MAX];
  int phase_shift[HFS_PHASE_MAX];
  uint8_t mseq[HFS_PN_MAX_LEN];
} hfs_pn_t;

int hfs_pn_len(const hfs_pn_t *pn);
int hfs_head_len(const hfs_pn_t *pn);
uint32_t hfs_lfsr_step(int degree, uint32_t taps, uint32_t state, int *bit);
int hfs_lfsr_period(int degree, uint32_t taps, uint32_t state);
int hfs_pn_init(hfs_pn_t *pn);
uint32_t hfs_pn_state_at(const hfs_pn_t *pn, int shift);
int hfs_pn_shift_of(const hfs_pn_t *pn, uint32_t state);
void hfs_head_chips(const hfs_pn_t *pn, int phase, int *chips);
int hfs_chip_value(int bit);

// Transforms in double precision
void hfs_dft(const cplx *in, cplx *out, int n, int sign);
void hfs_fft(const cplx *in, cplx *out, int n, int sign);

// Equalizer and MER in double precision
typedef struct {
  int antennas;
  const cplx *y[2];
  const cplx *h[2];
  double noise_var[2];
} hfs_eq_in_t;

void hfs_eq_mmse(const hfs_eq_in_t *in, int carriers, cplx *x, double *snr);
double hfs_mer_db(const cplx *x, const cplx *ref, int n);

// Pulses
double hfs_srrc_at(double t, double beta);
double hfs_rc_at(double t, double beta);

// Far-slot pulses: for every fraction (j - 32) / 64 the raised cosine of roll-off 0.05 on the 13
// lags of a block at unit energy, and the same rounded to Q2.14. A double value is 0 where the
// rounded one is. The sent table reaches 11 lags either side with the energy of the block, so
// its columns 5 to 17 are the block's.
#define HFS_FAR_FRACTIONS 64
#define HFS_FAR_BLOCK 13
#define HFS_FAR_SENT_HALF 11
#define HFS_FAR_SENT (2 * HFS_FAR_SENT_HALF + 1)
#define HFS_FAR_SENT_OFFSET (HFS_FAR_SENT_HALF - HFS_FAR_BLOCK / 2)
void hfs_far_pulse(double unit[HFS_FAR_FRACTIONS][HFS_FAR_BLOCK],
                   int64_t table[HFS_FAR_FRACTIONS][HFS_FAR_BLOCK]);
void hfs_far_pulse_sent(double unit[HFS_FAR_FRACTIONS][HFS_FAR_SENT],
                        int64_t table[HFS_FAR_FRACTIONS][HFS_FAR_SENT]);

// Pulse table
typedef struct {
  int span;
  double *value;
} hfs_pulse_t;

void hfs_pulse_build(hfs_pulse_t *pulse, int span, double beta, int matched);
double hfs_pulse_at(const hfs_pulse_t *pulse, double t);

// 64QAM levels
int hfs_qam64_level(int bits3);
double hfs_qam64_norm(void);

typedef struct {
  uint64_t s[4];
} hfs_rng_t;

void hfs_rng_seed(hfs_rng_t *rng, uint64_t seed);
uint64_t hfs_rng_next(hfs_rng_t *rng);
double hfs_rng_uniform(hfs_rng_t *rng);
double hfs_rng_gauss(hfs_rng_t *rng);

// Rayleigh fading, sum of sinusoids with random arrival angles
#define HFS_FADING_SINES 16

typedef struct {
  double amplitude;
  double freq[HFS_FADING_SINES];
  double phase[HFS_FADING_SINES];
} hfs_fading_t;

void hfs_fading_init(hfs_fading_t *fade, double doppler, hfs_rng_t *rng);
cplx hfs_fading_at(const hfs_fading_t *fade, double seconds);

// Vector files
typedef struct {
  char path[512];
  int fields;
  char *name[64];
  long records;
  long capacity;
  int64_t *value;
} hfs_vec_t;

int hfs_vec_read(hfs_vec_t *vec, const char *path);
void hfs_vec_free(hfs_vec_t *vec);
int hfs_vec_field(const hfs_vec_t *vec, const char *name);
int hfs_vec_find(const hfs_vec_t *vec, const char *name);
int64_t hfs_vec_at(const hfs_vec_t *vec, long record, int field);

// Generator run settings
typedef struct {
  char rate[8];
  int antennas, frames, lead, span, head_len;
  double rms, timing, sco_ppm, cfo_hz, carrier_phase, rolloff, head_gain_db;
  double path_delay[8];
  cplx path_gain[8];
  cplx gain[2][8];
  int paths;
  double delay[2][8];
  int antenna_paths[2];
} hfs_params_t;

int hfs_params_read(const char *dir, hfs_params_t *p);
int hfs_pn_read(const char *dir, hfs_pn_t *pn, int *phase_first);

// Ranked partner list of the long-echo scan
// A new entry goes behind every entry of at least its power. This is a macro because the integer
// checker and the double chain rank different power types with the same rule.
#define HFS_RANKED_LIST(name, power_type, size)                                                 \
  typedef struct {                                                                              \
    int count, partner[size];                                                                   \
    power_type power[size];                                                                     \
  } name##_list_t;                                                                              \
                                                                                                \
  static inline void name##_offer(name##_list_t *list, int partner, power_type power) {         \
    int at = 0;                                                                                 \
    while (at < list->count && list->power[at] >= power) at++;                                  \
    if (at == (size)) return;                                                                   \
    int last = list->count < (size) ? list->count : (size) - 1;                                 \
    for (int k = last; k > at; k--) {                                                           \
      list->partner[k] = list->partner[k - 1];                                                  \
      list->power[k] = list->power[k - 1];                                                      \
    }                                                                                           \
    list->partner[at] = partner;                                                                \
    list->power[at] = power;                                                                    \
    if (list->count < (size)) list->count++;                                                    \
  }                                                                                             \
                                                                                                \
  static inline int name##_holds(const name##_list_t *list, int partner, power_type power) {    \
    for (int k = 0; k < list->count; k++)                                                       \
      if (list->partner[k] == partner && list->power[k] >= power) return 1;                     \
    return 0;                                                                                   \
  }

// One chunk of the long-echo scan on lag pairs
// The power of pair u is P(u - 1) + P(u), across rank and chunk borders too. Only the scan's
// first lag -m pairs with nothing. At L = 511 every rank request but the first near rank starts
// one lag early, and that lead lag only pairs with the rank's first lag. A pair across a rank
// border takes its upper lag as its delay. The results go into found, and a pair holding a
// published delay keeps it at half the path level.
#define HFS_SCAN_FAR_SLOTS 4
#define HFS_SCAN_CHUNK 264

typedef struct {
  int ranks, lags, first_lag, len, head, margin;
  const int *published_valid, *published_delay;
} hfs_scan_chunk_t;

// A run of late pairs goes on across the border of two chunks
typedef struct {
  int valid[HFS_SCAN_FAR_SLOTS], delay[HFS_SCAN_FAR_SLOTS], span[HFS_SCAN_FAR_SLOTS];
  int span_found, any, first, last;
  int run, run_slot, run_sticky;
  double run_best;
} hfs_scan_found_t;

static inline void hfs_scan_path(hfs_scan_found_t *found, int delay) {
  if (!found->any || delay < found->first) found->first = delay;
  if (!found->any || delay > found->last) found->last = delay;
  found->any = 1;
}

// Lead lag of a rank request: 1 when it starts one lag before the rank's first lag
static inline int hfs_scan_lead(int len, int chunk, int rank) {
  return len > HFS_SCAN_CHUNK && (chunk > 0 || rank > 0);
}

#define HFS_PAIR_SCAN(name, power_type, size)                                                   \
  HFS_RANKED_LIST(name, power_type, size)                                                       \
                                                                                                \
  /* power[rank][0] is the lead lag (0 without one), power[rank][1 + i] lag first + i */        \
  static inline void name##_chunk(const hfs_scan_chunk_t *c,                                    \
                                  power_type (*power)[HFS_SCAN_CHUNK + 1], power_type limit,    \
                                  hfs_scan_found_t *found) {                                    \
    static power_type pair[3][HFS_SCAN_CHUNK];                                                  \
    static int upper[3][HFS_SCAN_CHUNK];                                                        \
    int len = c->len, chunk = (c->first_lag + c->margin) / HFS_SCAN_CHUNK;                      \
    int border[3] = {0, 0, 0}, lower[3] = {0, 0, 0};                                            \
    for (int rank = 0; rank < c->ranks; rank++) {                                               \
      int lead = hfs_scan_lead(len, chunk, rank);                                               \
      int joined = len <= HFS_SCAN_CHUNK && rank > 0;                                           \
      border[rank] = chunk == 0 && rank > 0;                                                    \
      lower[rank] = (lead || joined) && !border[rank];                                          \
      for (int i = 0; i < c->lags; i++) {                                                       \
        power_type before = i > 0 || lead ? power[rank][i]                                      \
                            : joined ? power[rank - 1][c->lags] : 0;                            \
        pair[rank][i] = before + power[rank][1 + i];                                            \
        upper[rank][i] = (i == 0 && border[rank]) || power[rank][1 + i] >= before;              \
      }                                                                                         \
    }                                                                                           \
    int span_end = c->head - len - c->margin, late_end = c->head - c->margin;                   \
                                                                                                \
    name##_list_t near = {0}, far = {0};                                                        \
    for (int i = 0; i < c->lags; i++)                                                           \
      if (pair[0][i] * 256 >= limit) name##_offer(&near, c->first_lag + len + i, pair[0][i]);   \
                                                                                                \
    for (int i = 0; i < c->lags; i++) {                                                         \
      int lag = c->first_lag + len + i, sticky = 0;                                             \
      power_type q = pair[1][i];                                                                \
      int delay = upper[1][i] ? lag : lag - 1;                                                  \
      for (int j = HFS_SCAN_FAR_SLOTS - 1; j >= 0; j--)                                         \
        if (c->published_valid[j] && (i > 0 || lower[1]) && c->published_delay[j] == lag - 1) { \
          sticky = 1;                                                                           \
          delay = lag - 1;                                                                      \
        }                                                                                       \
      for (int j = HFS_SCAN_FAR_SLOTS - 1; j >= 0; j--)                                         \
        if (c->published_valid[j] && c->published_delay[j] == lag) {                            \
          sticky = 1;                                                                           \
          delay = lag;                                                                          \
        }                                                                                       \
      int pass = q * 256 >= limit || (sticky && q * 512 >= limit);                              \
      if (c->ranks == 3 && pass) name##_offer(&far, lag + len, q);                              \
      int near_wins = name##_holds(&near, lag, q), far_wins = pass && !near_wins;               \
      if (near_wins || far_wins) hfs_scan_path(found, near_wins ? delay - len : delay);         \
      int late = far_wins && delay <= c->head;                                                  \
      int span = (late && delay > span_end) || (near_wins && delay > late_end);                 \
      if (!late) {                                                                              \
        found->run = 0;                                                                         \
        if (span) found->span_found = 1;                                                        \
        continue;                                                                               \
      }                                                                                         \
      int better = !found->run || (sticky ? !found->run_sticky                                  \
                                          : !found->run_sticky && q > found->run_best);         \
      if (!found->run) {                                                                        \
        found->run_slot = -1;                                                                   \
        for (int j = 0; j < HFS_SCAN_FAR_SLOTS && found->run_slot < 0; j++)                     \
          if (!found->valid[j]) found->run_slot = j;                                            \
        if (found->run_slot >= 0) found->valid[found->run_slot] = 1;                            \
      }                                                                                         \
      found->run = 1;                                                                           \
      if (found->run_slot < 0 && span) found->span_found = 1;                                   \
      if (!better) continue;                                                                    \
      found->run_best = (double)q;                                                              \
      found->run_sticky = sticky;                                                               \
      if (found->run_slot < 0) continue;                                                        \
      found->delay[found->run_slot] = delay;                                                    \
      found->span[found->run_slot] = span;                                                      \
    }                                                                                           \
    /* The run ends with the far rank of the last chunk */                                      \
    if (len <= HFS_SCAN_CHUNK || chunk > 0) found->run = 0;                                     \
                                                                                                \
    for (int i = 0; c->ranks == 3 && i < c->lags; i++) {                                        \
      int lag = c->first_lag + 2 * len + i;                                                     \
      power_type q = pair[2][i];                                                                \
      if (q * 256 < limit || name##_holds(&far, lag, q)) continue;                              \
      hfs_scan_path(found, upper[2][i] ? lag : lag - 1);                                        \
      for (int j = 0; j < HFS_SCAN_FAR_SLOTS; j++)                                              \
        if (found->valid[j] &&                                                                  \
            (found->delay[j] == lag - len || found->delay[j] == lag - 1 - len))                 \
          found->valid[j] = 0;                                                                  \
    }                                                                                           \
  }

#endif
