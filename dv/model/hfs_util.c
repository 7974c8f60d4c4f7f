// Model utilities
#include <ctype.h>
#include <errno.h>
#include <stdlib.h>
#include <string.h>

#include "hfs_model.h"

// xoshiro256** seeded through splitmix64
static uint64_t splitmix(uint64_t *x) {
  uint64_t z = (*x += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

void hfs_rng_seed(hfs_rng_t *rng, uint64_t seed) {
  for (int i = 0; i < 4; i++) rng->s[i] = splitmix(&seed);
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

uint64_t hfs_rng_next(hfs_rng_t *rng) {
  uint64_t *s = rng->s;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

double hfs_rng_uniform(hfs_rng_t *rng) { return (double)(hfs_rng_next(rng) >> 11) * 0x1.0p-53; }

double hfs_rng_gauss(hfs_rng_t *rng) {
  double u = 1.0 - hfs_rng_uniform(rng);
  double v = hfs_rng_uniform(rng);
  return sqrt(-2.0 * log(u)) * cos(2.0 * HFS_PI * v);
}

// Gray-coded levels -7..7 from three bits
int hfs_qam64_level(int bits3) {
  static const int level[8] = {-7, -5, -1, -3, 7, 5, 1, 3};
  return level[bits3 & 7];
}

double hfs_qam64_norm(void) { return 1.0 / sqrt(42.0); }

// MMSE with MRC, unit signal power
void hfs_eq_mmse(const hfs_eq_in_t *in, int carriers, cplx *x, double *snr) {
  for (int k = 0; k < carriers; k++) {
    cplx num = 0;
    double den = 0;
    for (int a = 0; a < in->antennas; a++) {
      num += conj(in->h[a][k]) * in->y[a][k] / in->noise_var[a];
      den += creal(in->h[a][k] * conj(in->h[a][k])) / in->noise_var[a];
    }
    x[k] = num / (den + 1.0);
    if (snr) snr[k] = den;
  }
}

double hfs_mer_db(const cplx *x, const cplx *ref, int n) {
  double signal = 0, error = 0;
  for (int k = 0; k < n; k++) {
    signal += creal(ref[k] * conj(ref[k]));
    cplx e = x[k] - ref[k];
    error += creal(e * conj(e));
  }
  if (error <= 0) return 400.0;
  return 10.0 * log10(signal / error);
}

// Rayleigh fading
void hfs_fading_init(hfs_fading_t *fade, double doppler, hfs_rng_t *rng) {
  fade->amplitude = 1.0 / sqrt((double)HFS_FADING_SINES);
  for (int m = 0; m < HFS_FADING_SINES; m++) {
    fade->freq[m] = doppler * cos(2.0 * HFS_PI * hfs_rng_uniform(rng));
    fade->phase[m] = 2.0 * HFS_PI * hfs_rng_uniform(rng);
  }
}

cplx hfs_fading_at(const hfs_fading_t *fade, double seconds) {
  cplx sum = 0;
  for (int m = 0; m < HFS_FADING_SINES; m++) {
    double a = 2.0 * HFS_PI * fade->freq[m] * seconds + fade->phase[m];
    sum += cos(a) + I * sin(a);
  }
  return sum * fade->amplitude;
}

// Pulses
double hfs_srrc_at(double t, double beta) {
  if (fabs(t) < 1e-12) return 1.0 + beta * (4.0 / HFS_PI - 1.0);
  if (fabs(fabs(t) - 1.0 / (4.0 * beta)) < 1e-9) {
    double a = HFS_PI / (4.0 * beta);
    return beta / sqrt(2.0) * ((1.0 + 2.0 / HFS_PI) * sin(a) + (1.0 - 2.0 / HFS_PI) * cos(a));
  }
  double x = 4.0 * beta * t;
  return (sin(HFS_PI * t * (1.0 - beta)) + x * cos(HFS_PI * t * (1.0 + beta))) /
         (HFS_PI * t * (1.0 - x * x));
}

// The rc denominator vanishes at |t| = 10, where the limit (pi / 4) sinc(10) is 0
static double far_rc(double t) {
  if (t == 0) return 1.0;
  if (fabs(t) == 10.0) return 0.0;
  return sin(HFS_PI * t) / (HFS_PI * t) * cos(0.05 * HFS_PI * t) / (1.0 - (0.1 * t) * (0.1 * t));
}

void hfs_far_pulse_sent(double unit[HFS_FAR_FRACTIONS][HFS_FAR_SENT],
                        int64_t table[HFS_FAR_FRACTIONS][HFS_FAR_SENT]) {
  int half = HFS_FAR_BLOCK / 2;
  for (int j = 0; j < HFS_FAR_FRACTIONS; j++) {
    double tau = (j - HFS_FAR_FRACTIONS / 2) / (double)HFS_FAR_FRACTIONS, rc[HFS_FAR_SENT];
    double energy = 0;
    for (int k = 0; k < HFS_FAR_BLOCK; k++) {
      double v = far_rc((k - half) - tau);
      energy += v * v;
    }
    energy = sqrt(energy);
    for (int k = 0; k < HFS_FAR_SENT; k++) {
      rc[k] = far_rc((k - HFS_FAR_SENT_HALF) - tau);
      table[j][k] = (int64_t)floor(16384.0 * rc[k] / energy + 0.5);
      unit[j][k] = table[j][k] == 0 ? 0.0 : rc[k] / energy;
    }
  }
}

void hfs_far_pulse(double unit[HFS_FAR_FRACTIONS][HFS_FAR_BLOCK],
                   int64_t table[HFS_FAR_FRACTIONS][HFS_FAR_BLOCK]) {
  static double wide_unit[HFS_FAR_FRACTIONS][HFS_FAR_SENT];
  static int64_t wide[HFS_FAR_FRACTIONS][HFS_FAR_SENT];
  hfs_far_pulse_sent(wide_unit, wide);
  for (int j = 0; j < HFS_FAR_FRACTIONS; j++)
    for (int k = 0; k < HFS_FAR_BLOCK; k++) {
      table[j][k] = wide[j][k + HFS_FAR_SENT_OFFSET];
      unit[j][k] = wide_unit[j][k + HFS_FAR_SENT_OFFSET];
    }
}

static double sinc(double t) { return fabs(t) < 1e-12 ? 1.0 : sin(HFS_PI * t) / (HFS_PI * t); }

// Raised cosine, the SRRC after its own matched filter
double hfs_rc_at(double t, double beta) {
  if (fabs(fabs(t) - 1.0 / (2.0 * beta)) < 1e-9) return HFS_PI / 4.0 * sinc(1.0 / (2.0 * beta));
  double x = 2.0 * beta * t;
  return sinc(t) * cos(HFS_PI * beta * t) / (1.0 - x * x);
}

// Pulse table
#define PULSE_STEPS 1024

void hfs_pulse_build(hfs_pulse_t *pulse, int span, double beta, int matched) {
  int points = 2 * span * PULSE_STEPS + 1;
  pulse->span = span;
  pulse->value = malloc(sizeof(double) * (size_t)(points + 1));
  for (int j = 0; j < points; j++) {
    double t = -span + (double)j / PULSE_STEPS;
    pulse->value[j] = matched ? hfs_rc_at(t, beta) : hfs_srrc_at(t, beta);
  }
  pulse->value[points] = 0;
}

double hfs_pulse_at(const hfs_pulse_t *pulse, double t) {
  double x = (t + pulse->span) * PULSE_STEPS;
  if (x < 0 || x >= 2.0 * pulse->span * PULSE_STEPS) return 0;
  long j = (long)x;
  double f = x - (double)j;
  return pulse->value[j] * (1.0 - f) + pulse->value[j + 1] * f;
}

// Vector files
static int add_record(hfs_vec_t *vec) {
  if (vec->records < vec->capacity) return 0;
  long capacity = vec->capacity ? vec->capacity * 2 : 4096;
  int64_t *value = realloc(vec->value, sizeof(int64_t) * (size_t)capacity * (size_t)vec->fields);
  if (!value) return -1;
  vec->value = value;
  vec->capacity = capacity;
  return 0;
}

static int parse_header(hfs_vec_t *vec, char *line) {
  char *p = line + 1;
  char *token;
  while ((token = strtok(p, " \t\r\n")) != NULL) {
    p = NULL;
    if (vec->fields >= 64) return -1;
    vec->name[vec->fields++] = strdup(token);
  }
  return vec->fields > 0 ? 0 : -1;
}

int hfs_vec_read(hfs_vec_t *vec, const char *path) {
  memset(vec, 0, sizeof *vec);
  snprintf(vec->path, sizeof vec->path, "%s", path);
  FILE *f = fopen(path, "r");
  if (!f) {
    fprintf(stderr, "%s: cannot open\n", path);
    return -1;
  }

  char line[8192];
  long number = 0;
  int status = 0;
  while (fgets(line, sizeof line, f)) {
    number++;
    char *p = line;
    while (isspace((unsigned char)*p)) p++;
    if (*p == 0) continue;
    if (*p == '#') {
      if (vec->fields == 0 && parse_header(vec, p) != 0) {
        fprintf(stderr, "%s:%ld: bad header\n", path, number);
        status = -1;
        break;
      }
      continue;
    }
    if (vec->fields == 0) {
      fprintf(stderr, "%s:%ld: record before the '#' header\n", path, number);
      status = -1;
      break;
    }
    if (add_record(vec) != 0) {
      status = -1;
      break;
    }

    int64_t *row = vec->value + vec->records * vec->fields;
    int count = 0;
    for (;;) {
      while (isspace((unsigned char)*p)) p++;
      if (*p == 0) break;
      char *end;
      errno = 0;
      long long v = strtoll(p, &end, 10);
      int bad_end = *end && !isspace((unsigned char)*end);
      if (end == p || errno != 0 || bad_end || count >= vec->fields) {
        count = -1;
        break;
      }
      row[count++] = v;
      p = end;
    }
    if (count != vec->fields) {
      fprintf(stderr, "%s:%ld: expected %d integers\n", path, number, vec->fields);
      status = -1;
      break;
    }
    vec->records++;
  }
  fclose(f);
  if (status == 0 && vec->fields == 0) {
    fprintf(stderr, "%s: no header\n", path);
    status = -1;
  }
  return status;
}

void hfs_vec_free(hfs_vec_t *vec) {
  for (int i = 0; i < vec->fields; i++) free(vec->name[i]);
  free(vec->value);
  memset(vec, 0, sizeof *vec);
}

int hfs_vec_find(const hfs_vec_t *vec, const char *name) {
  for (int i = 0; i < vec->fields; i++)
    if (strcmp(vec->name[i], name) == 0) return i;
  return -1;
}

int hfs_vec_field(const hfs_vec_t *vec, const char *name) {
  int i = hfs_vec_find(vec, name);
  if (i < 0) fprintf(stderr, "%s: no field '%s'\n", vec->path, name);
  return i;
}

int64_t hfs_vec_at(const hfs_vec_t *vec, long record, int field) {
  return vec->value[record * vec->fields + field];
}

// Settings of a generator run
int hfs_params_read(const char *dir, hfs_params_t *p) {
  char path[1024], key[64];
  snprintf(path, sizeof path, "%s/params.txt", dir);
  FILE *f = fopen(path, "r");
  if (!f) return -1;
  memset(p, 0, sizeof *p);
  while (fscanf(f, "%63s", key) == 1) {
    if (strcmp(key, "rate") == 0) {
      if (fscanf(f, "%7s", p->rate) != 1) break;
    } else if (strcmp(key, "path") == 0) {
      int a, k;
      double d, re, im;
      if (fscanf(f, "%d %d %lf %lf %lf", &a, &k, &d, &re, &im) != 5) break;
      if (a >= 0 && a < 2 && k >= 0 && k < 8) {
        if (a == 0) p->path_delay[k] = d;
        p->delay[a][k] = d;
        if (k + 1 > p->antenna_paths[a]) p->antenna_paths[a] = k + 1;
        p->gain[a][k] = re + I * im;
        if (a == 0) p->path_gain[k] = re + I * im;
        if (k + 1 > p->paths) p->paths = k + 1;
      }
    } else {
      double v;
      if (fscanf(f, "%lf", &v) != 1) break;
      if (strcmp(key, "antennas") == 0) p->antennas = (int)v;
      if (strcmp(key, "frames") == 0) p->frames = (int)v;
      if (strcmp(key, "lead") == 0) p->lead = (int)v;
      if (strcmp(key, "span") == 0) p->span = (int)v;
      if (strcmp(key, "head_len") == 0) p->head_len = (int)v;
      if (strcmp(key, "rms") == 0) p->rms = v;
      if (strcmp(key, "timing") == 0) p->timing = v;
      if (strcmp(key, "sco_ppm") == 0) p->sco_ppm = v;
      if (strcmp(key, "cfo_hz") == 0) p->cfo_hz = v;
      if (strcmp(key, "carrier_phase") == 0) p->carrier_phase = v;
      if (strcmp(key, "rolloff") == 0) p->rolloff = v;
      if (strcmp(key, "head_gain_db") == 0) p->head_gain_db = v;
    }
  }
  fclose(f);
  return p->frames > 0 ? 0 : -1;
}


// Generator tables
int hfs_pn_read(const char *dir, hfs_pn_t *pn, int *phase_first) {
  char path[1024];
  hfs_vec_t cfg, table;
  snprintf(path, sizeof path, "%s/config.txt", dir);
  if (hfs_vec_read(&cfg, path) != 0 || cfg.records != 1) return -1;
  memset(pn, 0, sizeof *pn);
  pn->degree = (int)hfs_vec_at(&cfg, 0, hfs_vec_field(&cfg, "degree"));
  pn->taps = (uint32_t)hfs_vec_at(&cfg, 0, hfs_vec_field(&cfg, "taps"));
  pn->base = (uint32_t)hfs_vec_at(&cfg, 0, hfs_vec_field(&cfg, "base"));
  pn->pre_len = (int)hfs_vec_at(&cfg, 0, hfs_vec_field(&cfg, "pre_len"));
  pn->post_len = (int)hfs_vec_at(&cfg, 0, hfs_vec_field(&cfg, "post_len"));
  *phase_first = (int)hfs_vec_at(&cfg, 0, hfs_vec_field(&cfg, "phase_first"));
  hfs_vec_free(&cfg);
  snprintf(path, sizeof path, "%s/phases.txt", dir);
  if (hfs_vec_read(&table, path) != 0 || table.records < 1 || table.records > HFS_PHASE_MAX)
    return -1;
  pn->phase_count = (int)table.records;
  int state = hfs_vec_field(&table, "state");
  for (long k = 0; k < table.records; k++)
    pn->phase_state[k] = (uint32_t)hfs_vec_at(&table, k, state);
  hfs_vec_free(&table);
  return hfs_pn_init(pn);
}
