// DTMB stimulus generator
#include <stdlib.h>
#include <string.h>

#include "hfs_model.h"

#define MAX_PATHS 8
#define MAX_ANTENNAS 2
#define MAX_POINTS 16

// Default generators, checked for a full period at start
#define TAPS_DEG8 0x63u
#define TAPS_DEG9 0x59u

// Gain in dB against time in frames, linear between points and held outside them
typedef struct {
  int path;
  int points;
  double frame[MAX_POINTS];
  double gain_db[MAX_POINTS];
} schedule_t;

typedef struct {
  const char *out;
  uint64_t seed;
  int frames;
  int lead;
  int sym_rate;
  int antennas;
  int bits;
  double rms;
  double snr_db;
  double snr1_db;
  double cfo;
  double sco_ppm;
  double timing;
  double head_gain_db;
  double rolloff;
  int span;
  double doppler;
  int normalize;
  int rotate;
  int phase_count;
  int phase_first;
  int const_shift;
  const char *phase_file;
  int paths[MAX_ANTENNAS];
  int own_paths1;
  double delay[MAX_ANTENNAS][MAX_PATHS];
  double gain_db[MAX_ANTENNAS][MAX_PATHS];
  double phase_deg[MAX_ANTENNAS][MAX_PATHS];
  double path_doppler[MAX_ANTENNAS][MAX_PATHS];
  double antenna_doppler[MAX_ANTENNAS];
  int schedules;
  schedule_t schedule[MAX_PATHS + 1];
} options_t;


static void usage(void) {
  fprintf(stderr,
          "usage: hfs_gen --out DIR [--seed N] [--frames N] [--head 420|945]\n"
          "  [--degree 8|9] [--taps N] [--base N] [--pre N] [--post N]\n"
          "  [--phases const|rotate] [--phase-count N] [--phase-first N] [--shift N]\n"
          "  [--phase-file FILE]\n"
          "  [--rate adc|sym] [--antennas 1|2] [--bits N] [--rms LSB]\n"
          "  [--snr DB] [--snr1 DB] [--cfo HZ] [--sco PPM] [--timing SYMBOLS] [--lead SYMBOLS]\n"
          "  [--paths DELAY:GAIN_DB:PHASE_DEG[:DOPPLER_HZ],...] [--paths1 ...] [--no-normalize]\n"
          "  [--doppler HZ] [--doppler0 HZ] [--doppler1 HZ]\n"
          "  [--schedule PATH|all=FRAME:GAIN_DB/FRAME:GAIN_DB/...]\n"
          "  [--head-gain DB] [--rolloff R] [--span SYMBOLS]\n");
  exit(2);
}

static void parse_paths(options_t *opt, const char *text, int antenna) {
  char *copy = strdup(text);
  char *save = NULL;
  opt->paths[antenna] = 0;
  for (char *item = strtok_r(copy, ",", &save); item; item = strtok_r(NULL, ",", &save)) {
    if (opt->paths[antenna] == MAX_PATHS) usage();
    double d = 0, g = 0, p = 0, f = -1;
    if (sscanf(item, "%lf:%lf:%lf:%lf", &d, &g, &p, &f) < 2) usage();
    int k = opt->paths[antenna]++;
    opt->delay[antenna][k] = d;
    opt->gain_db[antenna][k] = g;
    opt->phase_deg[antenna][k] = p;
    opt->path_doppler[antenna][k] = f;
  }
  free(copy);
  if (opt->paths[antenna] == 0) usage();
}

static void parse_schedule(options_t *opt, const char *text) {
  if (opt->schedules == MAX_PATHS + 1) usage();
  schedule_t *s = &opt->schedule[opt->schedules++];
  const char *points = strchr(text, '=');
  if (!points) usage();
  if (strncmp(text, "all=", 4) == 0) {
    s->path = -1;
  } else {
    char *end = NULL;
    s->path = (int)strtol(text, &end, 10);
    if (end != points || s->path < 0 || s->path >= MAX_PATHS) usage();
  }

  char *copy = strdup(points + 1);
  char *save = NULL;
  s->points = 0;
  for (char *item = strtok_r(copy, "/", &save); item; item = strtok_r(NULL, "/", &save)) {
    if (s->points == MAX_POINTS) usage();
    if (sscanf(item, "%lf:%lf", &s->frame[s->points], &s->gain_db[s->points]) != 2) usage();
    if (s->points > 0 && s->frame[s->points] <= s->frame[s->points - 1]) usage();
    s->points++;
  }
  free(copy);
  if (s->points == 0) usage();
}

static double schedule_db(const schedule_t *s, double frame) {
  if (frame <= s->frame[0]) return s->gain_db[0];
  for (int k = 1; k < s->points; k++)
    if (frame < s->frame[k]) {
      double w = (frame - s->frame[k - 1]) / (s->frame[k] - s->frame[k - 1]);
      return s->gain_db[k - 1] + w * (s->gain_db[k] - s->gain_db[k - 1]);
    }
  return s->gain_db[s->points - 1];
}

// Maximum Doppler of one path, from its own field, its antenna or the common setting
static double path_doppler(const options_t *opt, int antenna, int path) {
  if (opt->path_doppler[antenna][path] >= 0) return opt->path_doppler[antenna][path];
  if (opt->antenna_doppler[antenna] >= 0) return opt->antenna_doppler[antenna];
  return opt->doppler;
}

// Static gain, fade and schedules of one path at one instant
static cplx path_gain(const options_t *opt, cplx gain, const hfs_fading_t *fade, int antenna,
                      int path, double seconds, double frame) {
  if (path_doppler(opt, antenna, path) > 0) gain *= hfs_fading_at(fade, seconds);
  double db = 0;
  for (int k = 0; k < opt->schedules; k++)
    if (opt->schedule[k].path < 0 || opt->schedule[k].path == path)
      db += schedule_db(&opt->schedule[k], frame);
  return db == 0 ? gain : gain * pow(10.0, db / 20.0);
}

static void parse_args(int argc, char **argv, options_t *opt, hfs_pn_t *pn) {
  *opt = (options_t){.seed = 1,
                     .frames = 4,
                     .antennas = 1,
                     .bits = 0,
                     .rms = 0,
                     .snr_db = 1e9,
                     .snr1_db = -1e9,
                     .rolloff = 0.05,
                     .span = 64,
                     .normalize = 1,
                     .phase_count = 16,
                     .paths = {1, 1}};
  for (int a = 0; a < MAX_ANTENNAS; a++) {
    opt->antenna_doppler[a] = -1;
    for (int p = 0; p < MAX_PATHS; p++) opt->path_doppler[a][p] = -1;
  }
  memset(pn, 0, sizeof *pn);
  pn->degree = 8;
  pn->pre_len = 82;
  pn->post_len = 83;
  pn->base = 1;
  int taps_given = 0;

  for (int i = 1; i < argc; i++) {
    const char *key = argv[i];
    if (strcmp(key, "--no-normalize") == 0) {
      opt->normalize = 0;
      continue;
    }
    if (i + 1 >= argc) usage();
    const char *value = argv[++i];
    if (strcmp(key, "--out") == 0) {
      opt->out = value;
    } else if (strcmp(key, "--seed") == 0) {
      opt->seed = strtoull(value, NULL, 0);
    } else if (strcmp(key, "--frames") == 0) {
      opt->frames = atoi(value);
    } else if (strcmp(key, "--head") == 0) {
      if (strcmp(value, "420") == 0) {
        pn->degree = 8;
        pn->pre_len = 82;
        pn->post_len = 83;
      } else if (strcmp(value, "945") == 0) {
        pn->degree = 9;
        pn->pre_len = 217;
        pn->post_len = 217;
      } else {
        usage();
      }
    } else if (strcmp(key, "--degree") == 0) {
      pn->degree = atoi(value);
    } else if (strcmp(key, "--taps") == 0) {
      pn->taps = (uint32_t)strtoul(value, NULL, 0);
      taps_given = 1;
    } else if (strcmp(key, "--base") == 0) {
      pn->base = (uint32_t)strtoul(value, NULL, 0);
    } else if (strcmp(key, "--pre") == 0) {
      pn->pre_len = atoi(value);
    } else if (strcmp(key, "--post") == 0) {
      pn->post_len = atoi(value);
    } else if (strcmp(key, "--phases") == 0) {
      if (strcmp(value, "const") == 0)
        opt->rotate = 0;
      else if (strcmp(value, "rotate") == 0)
        opt->rotate = 1;
      else
        usage();
    } else if (strcmp(key, "--phase-count") == 0) {
      opt->phase_count = atoi(value);
    } else if (strcmp(key, "--phase-first") == 0) {
      opt->phase_first = atoi(value);
    } else if (strcmp(key, "--shift") == 0) {
      opt->const_shift = atoi(value);
    } else if (strcmp(key, "--phase-file") == 0) {
      opt->phase_file = value;
    } else if (strcmp(key, "--rate") == 0) {
      if (strcmp(value, "adc") == 0)
        opt->sym_rate = 0;
      else if (strcmp(value, "sym") == 0)
        opt->sym_rate = 1;
      else
        usage();
    } else if (strcmp(key, "--antennas") == 0) {
      opt->antennas = atoi(value);
    } else if (strcmp(key, "--bits") == 0) {
      opt->bits = atoi(value);
    } else if (strcmp(key, "--rms") == 0) {
      opt->rms = atof(value);
    } else if (strcmp(key, "--snr") == 0) {
      opt->snr_db = strcmp(value, "inf") == 0 ? 1e9 : atof(value);
    } else if (strcmp(key, "--snr1") == 0) {
      opt->snr1_db = strcmp(value, "inf") == 0 ? 1e9 : atof(value);
    } else if (strcmp(key, "--cfo") == 0) {
      opt->cfo = atof(value);
    } else if (strcmp(key, "--sco") == 0) {
      opt->sco_ppm = atof(value);
    } else if (strcmp(key, "--timing") == 0) {
      opt->timing = atof(value);
    } else if (strcmp(key, "--lead") == 0) {
      opt->lead = atoi(value);
    } else if (strcmp(key, "--paths") == 0) {
      parse_paths(opt, value, 0);
    } else if (strcmp(key, "--paths1") == 0) {
      parse_paths(opt, value, 1);
      opt->own_paths1 = 1;
    } else if (strcmp(key, "--doppler0") == 0) {
      opt->antenna_doppler[0] = atof(value);
    } else if (strcmp(key, "--doppler1") == 0) {
      opt->antenna_doppler[1] = atof(value);
    } else if (strcmp(key, "--schedule") == 0) {
      parse_schedule(opt, value);
    } else if (strcmp(key, "--doppler") == 0) {
      opt->doppler = atof(value);
    } else if (strcmp(key, "--head-gain") == 0) {
      opt->head_gain_db = atof(value);
    } else if (strcmp(key, "--rolloff") == 0) {
      opt->rolloff = atof(value);
    } else if (strcmp(key, "--span") == 0) {
      opt->span = atoi(value);
    } else {
      usage();
    }
  }

  if (!opt->out || opt->frames < 1 || opt->antennas < 1 || opt->antennas > MAX_ANTENNAS ||
      opt->lead < 0 || opt->span < 4 || opt->rolloff <= 0 || opt->rolloff > 1)
    usage();
  if (!taps_given) pn->taps = pn->degree == 9 ? TAPS_DEG9 : TAPS_DEG8;
  if (opt->bits == 0) opt->bits = opt->sym_rate ? 16 : 12;
  if (opt->rms == 0) opt->rms = (double)(1 << (opt->bits - 1)) / 4.0;
  if (opt->phase_count < 1 || opt->phase_count > HFS_PHASE_MAX) usage();
  if (!opt->rotate && !opt->phase_file) opt->phase_count = 1;

  // Without its own list the second antenna takes the delays and gains of the first
  if (!opt->own_paths1) {
    opt->paths[1] = opt->paths[0];
    for (int p = 0; p < MAX_PATHS; p++) {
      opt->delay[1][p] = opt->delay[0][p];
      opt->gain_db[1][p] = opt->gain_db[0][p];
      opt->phase_deg[1][p] = opt->phase_deg[0][p];
      opt->path_doppler[1][p] = opt->path_doppler[0][p];
    }
  }
  for (int k = 0; k < opt->schedules; k++)
    for (int a = 0; a < opt->antennas; a++)
      if (opt->schedule[k].path >= opt->paths[a]) usage();
}

// Table of shifts from a file, one per line, in table order
static int read_phase_file(const char *path, int len, int *shift) {
  FILE *file = fopen(path, "r");
  char line[256];
  int count = 0;
  if (!file) {
    fprintf(stderr, "hfs_gen: cannot read %s\n", path);
    exit(2);
  }
  while (fgets(line, sizeof line, file)) {
    int value;
    if (line[0] == '#' || sscanf(line, "%d", &value) != 1) continue;
    if (count == HFS_PHASE_MAX || value < 0 || value >= len) {
      fprintf(stderr, "hfs_gen: %s entry %d (shift %d) out of range\n", path, count, value);
      exit(2);
    }
    shift[count++] = value;
  }
  fclose(file);
  if (count == 0) {
    fprintf(stderr, "hfs_gen: %s holds no shift\n", path);
    exit(2);
  }
  return count;
}

// Rotating table with distinct differences. A table longer than the sequence cannot have them,
// so its entries past the last distinct one step by a random 1 to L - 1.
static void build_phase_table(hfs_pn_t *pn, const options_t *opt, hfs_rng_t *rng) {
  int len = hfs_pn_len(pn);
  int count = opt->phase_count;
  int shift[HFS_PHASE_MAX];

  if (opt->phase_file) {
    count = read_phase_file(opt->phase_file, len, shift);
  } else if (!opt->rotate) {
    shift[0] = ((opt->const_shift % len) + len) % len;
  } else {
    for (int attempt = 0;; attempt++) {
      if (attempt == 100000) {
        fprintf(stderr, "hfs_gen: no table with distinct differences found\n");
        exit(2);
      }
      int diff[HFS_PN_MAX_LEN];
      for (int i = 0; i < len - 1; i++) diff[i] = i + 1;
      for (int i = len - 2; i > 0; i--) {
        int j = (int)(hfs_rng_next(rng) % (uint64_t)(i + 1));
        int t = diff[i];
        diff[i] = diff[j];
        diff[j] = t;
      }
      shift[0] = (int)(hfs_rng_next(rng) % (uint64_t)len);
      int sum = 0;
      for (int k = 1; k < count; k++) {
        int step = k < len ? diff[k - 1] : 1 + (int)(hfs_rng_next(rng) % (uint64_t)(len - 1));
        shift[k] = (shift[k - 1] + step) % len;
        sum += step;
      }
      int wrap = ((-sum) % len + len) % len;
      int ok = count == 1 || wrap != 0;
      for (int k = 0; k < count - 1 && k < len - 1 && count < len && ok; k++) ok = diff[k] != wrap;
      if (ok) break;
    }
  }

  pn->phase_count = count;
  for (int k = 0; k < count; k++) pn->phase_state[k] = hfs_pn_state_at(pn, shift[k]);
}

static FILE *open_out(const char *dir, const char *name) {
  char path[1024];
  snprintf(path, sizeof path, "%s/%s", dir, name);
  FILE *f = fopen(path, "w");
  if (!f) {
    fprintf(stderr, "hfs_gen: cannot write %s\n", path);
    exit(1);
  }
  return f;
}

static long quantize(double v, int bits, long *saturated) {
  long top = (1L << (bits - 1)) - 1;
  long q = lround(v);
  if (q > top) {
    (*saturated)++;
    return top;
  }
  if (q < -top - 1) {
    (*saturated)++;
    return -top - 1;
  }
  return q;
}

// Noise-free received sample of one antenna at symbol time t, carrier offset included
typedef struct {
  const options_t *opt;
  const cplx *tx;
  long tx_len;
  const hfs_pulse_t *pulse;
  cplx (*gain)[MAX_PATHS];
  hfs_fading_t (*fade)[MAX_PATHS];
  double carrier_phase;
  int frame_len;
} channel_t;

static cplx channel_at(const channel_t *ch, int a, double t) {
  const options_t *opt = ch->opt;
  double seconds = t / HFS_SYMBOL_RATE;
  double frame = (t - opt->lead) / ch->frame_len;
  double ca = 2.0 * HFS_PI * opt->cfo * seconds + ch->carrier_phase;
  cplx y = 0;
  for (int p = 0; p < opt->paths[a]; p++) {
    double tp = t - opt->delay[a][p];
    long first = (long)ceil(tp - opt->span);
    long last = (long)floor(tp + opt->span);
    if (first < 0) first = 0;
    if (last > ch->tx_len - 1) last = ch->tx_len - 1;
    cplx acc = 0;
    for (long n = first; n <= last; n++) acc += ch->tx[n] * hfs_pulse_at(ch->pulse, tp - (double)n);
    y += path_gain(opt, ch->gain[a][p], &ch->fade[a][p], a, p, seconds, frame) * acc;
  }
  return y * (cos(ca) + I * sin(ca));
}

int main(int argc, char **argv) {
  options_t opt;
  hfs_pn_t pn;
  parse_args(argc, argv, &opt, &pn);

  hfs_rng_t rng_table, rng_data, rng_channel, rng_noise;
  hfs_rng_seed(&rng_table, opt.seed * 4 + 0);
  hfs_rng_seed(&rng_data, opt.seed * 4 + 1);
  hfs_rng_seed(&rng_channel, opt.seed * 4 + 2);
  hfs_rng_seed(&rng_noise, opt.seed * 4 + 3);

  // Generator and phase table
  pn.phase_count = 1;
  pn.phase_state[0] = pn.base;
  if (hfs_pn_init(&pn) != 0) {
    fprintf(stderr, "hfs_gen: taps 0x%x base 0x%x give no m-sequence of degree %d\n", pn.taps,
            pn.base, pn.degree);
    return 2;
  }
  build_phase_table(&pn, &opt, &rng_table);
  if (hfs_pn_init(&pn) != 0) return 2;

  int len = hfs_pn_len(&pn);
  int head = hfs_head_len(&pn);
  int frame_len = head + HFS_BODY_LEN;
  long tx_len = opt.lead + (long)opt.frames * frame_len;
  cplx *tx = calloc((size_t)tx_len, sizeof(cplx));
  double head_amp = pow(10.0, opt.head_gain_db / 20.0);

  // Transmitted symbols
  FILE *carriers = open_out(opt.out, "carriers.txt");
  FILE *frames = open_out(opt.out, "frames.txt");
  fprintf(carriers, "# frame carrier i q\n");
  fprintf(frames, "# frame phase shift t0\n");
  for (long n = 0; n < opt.lead; n++) {
    int bits = (int)(hfs_rng_next(&rng_data) & 63);
    tx[n] = (hfs_qam64_level(bits >> 3) + I * hfs_qam64_level(bits)) * hfs_qam64_norm();
  }

  int chips[HFS_HEAD_MAX_LEN];
  cplx spectrum[HFS_BODY_LEN], body[HFS_BODY_LEN];
  for (int f = 0; f < opt.frames; f++) {
    long t0 = opt.lead + (long)f * frame_len;
    int phase = (opt.phase_first + f) % pn.phase_count;
    hfs_head_chips(&pn, phase, chips);
    for (int i = 0; i < head; i++) tx[t0 + i] = chips[i] * head_amp;
    fprintf(frames, "%d %d %d %ld\n", f, phase, pn.phase_shift[phase], t0);

    for (int k = 0; k < HFS_BODY_LEN; k++) {
      int bits = (int)(hfs_rng_next(&rng_data) & 63);
      int ci = hfs_qam64_level(bits >> 3);
      int cq = hfs_qam64_level(bits);
      spectrum[k] = (ci + I * cq) * hfs_qam64_norm();
      fprintf(carriers, "%d %d %d %d\n", f, k, ci, cq);
    }
    hfs_fft(spectrum, body, HFS_BODY_LEN, +1);
    for (int n = 0; n < HFS_BODY_LEN; n++)
      tx[t0 + head + n] = body[n] / sqrt((double)HFS_BODY_LEN);
  }
  fclose(carriers);
  fclose(frames);

  // Channel per antenna
  cplx gain[MAX_ANTENNAS][MAX_PATHS];
  hfs_fading_t fade[MAX_ANTENNAS][MAX_PATHS];
  for (int a = 0; a < opt.antennas; a++) {
    double power = 0;
    for (int p = 0; p < opt.paths[a]; p++) power += pow(10.0, opt.gain_db[a][p] / 10.0);
    double norm = opt.normalize ? 1.0 / sqrt(power) : 1.0;
    for (int p = 0; p < opt.paths[a]; p++) {
      double deg = a == 0 || opt.own_paths1 ? opt.phase_deg[a][p]
                                            : 360.0 * hfs_rng_uniform(&rng_channel);
      double r = HFS_PI * deg / 180.0;
      gain[a][p] = pow(10.0, opt.gain_db[a][p] / 20.0) * norm * (cos(r) + I * sin(r));
      hfs_fading_init(&fade[a][p], path_doppler(&opt, a, p), &rng_channel);
    }
  }
  double carrier_phase = 2.0 * HFS_PI * hfs_rng_uniform(&rng_channel);

  // Sampling grid
  double per_symbol = opt.sym_rate ? 1.0 : HFS_ADC_RATE / HFS_SYMBOL_RATE;
  double step = 1.0 / (per_symbol * (1.0 + opt.sco_ppm * 1e-6));
  double reach = 8;
  for (int a = 0; a < opt.antennas; a++)
    for (int p = 0; p < opt.paths[a]; p++)
      if (opt.delay[a][p] + 8 > reach) reach = opt.delay[a][p] + 8;
  long samples = (long)floor((tx_len + reach - opt.timing) / step);
  if (opt.snr1_db < -1e8) opt.snr1_db = opt.snr_db;
  double noise_sd[MAX_ANTENNAS];
  noise_sd[0] = sqrt(per_symbol / pow(10.0, opt.snr_db / 10.0) / 2.0);
  noise_sd[1] = sqrt(per_symbol / pow(10.0, opt.snr1_db / 10.0) / 2.0);

  hfs_pulse_t pulse;
  hfs_pulse_build(&pulse, opt.span, opt.rolloff, opt.sym_rate);

  FILE *out = open_out(opt.out, opt.sym_rate ? "sym.txt" : "adc.txt");
  fprintf(out, "#");
  for (int a = 0; a < opt.antennas; a++) fprintf(out, " re%d im%d", a, a);
  fprintf(out, "\n");

  // At the symbol rate, half.txt holds the off-time sample half a step before each on-time one,
  // with noise from a stream of its own, so that sym.txt does not depend on it
  FILE *half = NULL;
  hfs_rng_t rng_half;
  if (opt.sym_rate) {
    half = open_out(opt.out, "half.txt");
    fprintf(half, "#");
    for (int a = 0; a < opt.antennas; a++) fprintf(half, " hre%d him%d", a, a);
    fprintf(half, "\n");
    hfs_rng_seed(&rng_half, (opt.seed * 4 + 3) ^ 0x48414c4600000000ull);
  }

  channel_t link = {&opt, tx, tx_len, &pulse, gain, fade, carrier_phase, frame_len};
  long saturated = 0, half_saturated = 0;
  for (long m = 0; m < samples; m++) {
    double t = opt.timing + m * step;
    for (int a = 0; a < opt.antennas; a++) {
      cplx y = channel_at(&link, a, t) +
               noise_sd[a] * (hfs_rng_gauss(&rng_noise) + I * hfs_rng_gauss(&rng_noise));
      long re = quantize(creal(y) * opt.rms, opt.bits, &saturated);
      long im = quantize(cimag(y) * opt.rms, opt.bits, &saturated);
      fprintf(out, "%s%ld %ld", a ? " " : "", re, im);
    }
    fprintf(out, "\n");
    if (!half) continue;
    for (int a = 0; a < opt.antennas; a++) {
      cplx y = channel_at(&link, a, t - step / 2.0) +
               noise_sd[a] * (hfs_rng_gauss(&rng_half) + I * hfs_rng_gauss(&rng_half));
      long re = quantize(creal(y) * opt.rms, opt.bits, &half_saturated);
      long im = quantize(cimag(y) * opt.rms, opt.bits, &half_saturated);
      fprintf(half, "%s%ld %ld", a ? " " : "", re, im);
    }
    fprintf(half, "\n");
  }
  fclose(out);
  if (half) fclose(half);
  if (half_saturated) fprintf(stderr, "hfs_gen: %ld off-time values saturated\n", half_saturated);

  // Configuration files
  FILE *config = open_out(opt.out, "config.txt");
  fprintf(config, "# degree taps base pre_len post_len phase_count phase_first\n");
  fprintf(config, "%d %u %u %d %d %d %d\n", pn.degree, pn.taps, pn.base, pn.pre_len, pn.post_len,
          pn.phase_count, opt.phase_first);
  fclose(config);

  // Matched filter at 2 sps for the resampler, unit DC gain
  double fir_sum = 0;
  for (int d = 0; d <= 64; d++) fir_sum += (d ? 2.0 : 1.0) * hfs_srrc_at(d / 2.0, opt.rolloff);
  FILE *fir = open_out(opt.out, "fir.txt");
  fprintf(fir, "# d coef\n");
  for (int d = 0; d <= 64; d++)
    fprintf(fir, "%d %ld\n", d, (long)floor(32768.0 * hfs_srrc_at(d / 2.0, opt.rolloff) / fir_sum + 0.5));
  fclose(fir);

  // Channel of every frame at the head and body centres, in 1e-9 units
  FILE *channel = open_out(opt.out, "channel.txt");
  fprintf(channel, "# frame antenna path head_re head_im body_re body_im\n");
  for (int f = 0; f < opt.frames; f++) {
    double head_at = opt.lead + (double)f * frame_len + head / 2.0;
    double body_at = opt.lead + (double)f * frame_len + head + HFS_BODY_LEN / 2.0;
    for (int a = 0; a < opt.antennas; a++)
      for (int p = 0; p < opt.paths[a]; p++) {
        cplx gh = path_gain(&opt, gain[a][p], &fade[a][p], a, p, head_at / HFS_SYMBOL_RATE,
                            (head_at - opt.lead) / frame_len);
        cplx gb = path_gain(&opt, gain[a][p], &fade[a][p], a, p, body_at / HFS_SYMBOL_RATE,
                            (body_at - opt.lead) / frame_len);
        fprintf(channel, "%d %d %d %ld %ld %ld %ld\n", f, a, p, lround(1e9 * creal(gh)),
                lround(1e9 * cimag(gh)), lround(1e9 * creal(gb)), lround(1e9 * cimag(gb)));
      }
  }
  fclose(channel);

  FILE *table = open_out(opt.out, "phases.txt");
  fprintf(table, "# index state shift\n");
  for (int k = 0; k < pn.phase_count; k++)
    fprintf(table, "%d %u %d\n", k, pn.phase_state[k], pn.phase_shift[k]);
  fclose(table);

  FILE *params = open_out(opt.out, "params.txt");
  fprintf(params, "seed %llu\nframes %d\nlead %d\nrate %s\nantennas %d\nbits %d\nrms %.6f\n",
          (unsigned long long)opt.seed, opt.frames, opt.lead, opt.sym_rate ? "sym" : "adc",
          opt.antennas, opt.bits, opt.rms);
  fprintf(params, "snr_db %.3f\nsnr1_db %.3f\ncfo_hz %.6f\n", opt.snr_db, opt.snr1_db, opt.cfo);
  fprintf(params, "sco_ppm %.6f\ntiming %.6f\ndoppler_hz %.3f\n", opt.sco_ppm, opt.timing,
          opt.doppler);
  fprintf(params, "head_gain_db %.3f\nrolloff %.4f\nspan %d\ncarrier_phase %.9f\n",
          opt.head_gain_db, opt.rolloff, opt.span, carrier_phase);
  fprintf(params, "samples %ld\nsaturated %ld\npn_len %d\nhead_len %d\n", samples, saturated, len,
          head);
  for (int a = 0; a < opt.antennas; a++)
    for (int p = 0; p < opt.paths[a]; p++)
      fprintf(params, "path %d %d %.6f %.9f %.9f\n", a, p, opt.delay[a][p], creal(gain[a][p]),
              cimag(gain[a][p]));
  fclose(params);

  free(tx);
  free(pulse.value);
  if (saturated) fprintf(stderr, "hfs_gen: %ld values saturated\n", saturated);
  return 0;
}
