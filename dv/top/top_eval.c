// Figures of the top-level tests, from the files the testbench and the model wrote
#include <stdlib.h>
#include <string.h>

#include "hfs_model.h"

#define MAX_FRAMES 64
#define TNCO_NOMINAL 2158845995u

static int load(hfs_vec_t *vec, const char *dir, const char *name) {
  char path[1024];
  snprintf(path, sizeof path, "%s/%s", dir, name);
  if (hfs_vec_read(vec, path) != 0) {
    printf("top_eval: cannot read %s\n", path);
    return -1;
  }
  return 0;
}

static int verdict(int pass, const char *what) {
  printf("RESULT: %s %s\n", pass ? "PASS" : "FAIL", what);
  return pass ? 0 : 1;
}

// Delivered frames in the order the sink took them
typedef struct {
  int count;
  int index[MAX_FRAMES];
  int exponent[MAX_FRAMES];
  long first_row[MAX_FRAMES];
} delivered_t;

static int delivered_frames(const hfs_vec_t *carriers, delivered_t *out) {
  int fk = hfs_vec_field(carriers, "k"), ff = hfs_vec_field(carriers, "frame");
  int fe = hfs_vec_field(carriers, "exponent");
  out->count = 0;
  for (long row = 0; row < carriers->records && out->count < MAX_FRAMES; row++) {
    if (hfs_vec_at(carriers, row, fk) != 0) continue;
    if (row + HFS_BODY_LEN > carriers->records) break;
    out->index[out->count] = (int)hfs_vec_at(carriers, row, ff);
    out->exponent[out->count] = (int)hfs_vec_at(carriers, row, fe);
    out->first_row[out->count] = row;
    out->count++;
  }
  return out->count;
}

// Error and signal power of one delivered frame against one generated frame
static void frame_error(const hfs_vec_t *carriers, long row, int exponent, const hfs_vec_t *sent,
                        int frame, double *signal, double *error) {
  int fi = hfs_vec_field(carriers, "i"), fq = hfs_vec_field(carriers, "q");
  double scale = hfs_qam64_norm() * sqrt((double)HFS_BODY_LEN) * ldexp(1.0, -exponent);
  *signal = 0;
  *error = 0;
  for (int k = 0; k < HFS_BODY_LEN; k++) {
    long ref_row = (long)frame * HFS_BODY_LEN + k;
    double rr = hfs_vec_at(sent, ref_row, 2) * scale, ri = hfs_vec_at(sent, ref_row, 3) * scale;
    double er = hfs_vec_at(carriers, row + k, fi) - rr, ei = hfs_vec_at(carriers, row + k, fq) - ri;
    *signal += rr * rr + ri * ri;
    *error += er * er + ei * ei;
  }
}

// The first delivered frame is matched to the generated frame it fits best
static int align(const hfs_vec_t *carriers, const delivered_t *got, const hfs_vec_t *sent) {
  int frames = (int)(sent->records / HFS_BODY_LEN), best = -1;
  double best_mer = -1e9;
  for (int g = 0; g < frames; g++) {
    double s, e;
    frame_error(carriers, got->first_row[0], got->exponent[0], sent, g, &s, &e);
    double mer = 10.0 * log10(s / (e > 0 ? e : 1e-30));
    if (mer > best_mer) {
      best_mer = mer;
      best = g;
    }
  }
  printf("first delivered frame %d matches generated frame %d at %.2f dB\n", got->index[0], best,
         best_mer);
  return best;
}

// MER of the first N delivered frames against hfs_ref on the same generated frames
static int eval_mer(const char *run, int wanted) {
  char gen[1024];
  hfs_vec_t carriers, sent, ref;
  delivered_t got;
  snprintf(gen, sizeof gen, "%s/gen", run);
  if (load(&carriers, run, "top_carriers.txt") || load(&sent, gen, "carriers.txt") ||
      load(&ref, run, "ref.txt"))
    return verdict(0, "top_mer: missing files");
  if (delivered_frames(&carriers, &got) < wanted) {
    printf("top_mer: %d frames delivered, %d needed\n", got.count, wanted);
    return verdict(0, "top_mer");
  }
  int base = align(&carriers, &got, &sent);
  double signal = 0, error = 0, ref_error = 0;
  int ref_frames = 0, frames_sent = (int)(sent.records / HFS_BODY_LEN);
  for (int n = 0; n < wanted; n++) {
    int g = base + (int)(uint16_t)(got.index[n] - got.index[0]);
    if (g >= frames_sent) return verdict(0, "top_mer: delivered frame beyond the stimulus");
    double s, e;
    frame_error(&carriers, got.first_row[n], got.exponent[n], &sent, g, &s, &e);
    signal += s;
    error += e;
    printf("frame %d (generated %d): MER %.3f dB\n", got.index[n], g, 10.0 * log10(s / e));
    for (long r = 0; r < ref.records; r++)
      if (hfs_vec_at(&ref, r, 0) == g) {
        ref_error += pow(10.0, -hfs_vec_at(&ref, r, 1) / 10000.0);
        ref_frames++;
      }
  }
  if (ref_frames != wanted) {
    printf("top_mer: the double model covers %d of the %d frames\n", ref_frames, wanted);
    return verdict(0, "top_mer");
  }
  double mer = 10.0 * log10(signal / error);
  double ref_mer = -10.0 * log10(ref_error / ref_frames);
  printf("top_mer: MER %.3f dB, double model %.3f dB, loss %.3f dB over %d frames (limit 0.25)\n",
         mer, ref_mer, ref_mer - mer, wanted);
  return verdict(ref_mer - mer <= 0.25, "top_mer");
}

// Residual carrier offset over the first N locked heads
static int eval_cfo(const char *run, int wanted) {
  char gen[1024];
  hfs_vec_t cfo;
  hfs_params_t params;
  snprintf(gen, sizeof gen, "%s/gen", run);
  if (load(&cfo, run, "top_cfo.txt") || hfs_params_read(gen, &params) != 0)
    return verdict(0, "top_cfo: missing files");
  int fc = hfs_vec_field(&cfo, "cfo"), fs = hfs_vec_field(&cfo, "sco");
  if (cfo.records < wanted) {
    printf("top_cfo: %ld locked heads, %d needed\n", cfo.records, wanted);
    return verdict(0, "top_cfo");
  }
  double sum = 0, worst = 0;
  for (int n = 0; n < wanted; n++) {
    // The NCO word counts per 2-sps sample of the receiver, whose rate follows the timing NCO
    double rate = (double)(uint32_t)(TNCO_NOMINAL + (uint32_t)hfs_vec_at(&cfo, n, fs));
    double half_rate = HFS_ADC_RATE * (1.0 + params.sco_ppm * 1e-6) * 1073741824.0 / rate;
    double removed = (double)hfs_vec_at(&cfo, n, fc) * half_rate / 4294967296.0;
    double residual = params.cfo_hz - removed;
    printf("locked head %d: residual %.3f Hz\n", n + 1, residual);
    sum += residual * residual;
    if (fabs(residual) > worst) worst = fabs(residual);
  }
  double rms = sqrt(sum / wanted);
  printf("top_cfo: residual CFO %.3f Hz RMS (worst %.3f Hz) over %d locked frames (limit 3)\n",
         rms, worst, wanted);
  return verdict(rms <= 3.0, "top_cfo");
}

// First valid frame of every seed
static int eval_acq(const char *dir, int seeds, char **names) {
  int within = 0;
  double frames = 213333.0;
  for (int s = 0; s < seeds; s++) {
    char path[1024], line[512];
    long cycles = -2;
    int passed = 0, errors = 0;
    snprintf(path, sizeof path, "%s/seed%s.log", dir, names[s]);
    FILE *log = fopen(path, "r");
    if (log) {
      while (fgets(line, sizeof line, log)) {
        long seed, value;
        if (sscanf(line, "TOP-ACQ %ld %ld", &seed, &value) == 2) cycles = value;
        if (strstr(line, "RESULT: PASS")) passed = 1;
        if (strstr(line, "RESULT: FAIL") || strstr(line, "%Error") ||
            strstr(line, "Assertion failed"))
          errors = 1;
      }
      fclose(log);
    }
    if (cycles >= 0)
      printf("seed %s: first valid frame after %.3f frames\n", names[s], cycles / frames);
    else
      printf("seed %s: %s\n", names[s], cycles == -1 ? "no valid frame" : "run did not report");
    if (!passed || errors) printf("seed %s: the run failed its own checks\n", names[s]);
    if (cycles >= 0 && cycles <= 12 * frames && passed && !errors) within++;
  }
  printf("top_acq: first valid frame within 12 frames in %d of %d seeds (limit 19 of 20)\n", within,
         seeds);
  return verdict(seeds == 20 && within >= 19, "top_acq");
}

// Every delivered carrier equals the equalizer's word for its frame
static int eval_stream(const char *run) {
  char eq[1024];
  hfs_vec_t carriers, jobs, words, rsp;
  delivered_t got;
  snprintf(eq, sizeof eq, "%s/eq", run);
  if (load(&carriers, run, "top_carriers.txt") || load(&jobs, eq, "eq_job.txt") ||
      load(&words, eq, "eq_out.txt") || load(&rsp, eq, "eq_rsp.txt"))
    return verdict(0, "stream: missing files");
  delivered_frames(&carriers, &got);
  int fi = hfs_vec_field(&carriers, "i"), fq = hfs_vec_field(&carriers, "q");
  int fcsi = hfs_vec_field(&carriers, "csi");
  long compared = 0, mismatches = 0;
  for (int n = 0; n < got.count; n++) {
    long job = -1;
    for (long j = 0; j < jobs.records; j++)
      if (hfs_vec_at(&jobs, j, hfs_vec_field(&jobs, "frame")) == got.index[n]) job = j;
    if (job < 0) {
      printf("frame %d: no equalizer job\n", got.index[n]);
      mismatches++;
      continue;
    }
    int seq = (int)hfs_vec_at(&jobs, job, hfs_vec_field(&jobs, "seq"));
    for (long r = 0; r < rsp.records; r++)
      if (hfs_vec_at(&rsp, r, 0) == seq && hfs_vec_at(&rsp, r, 2) != got.exponent[n]) {
        printf("frame %d: exponent %d on the stream, %ld from the equalizer\n", got.index[n],
               got.exponent[n], (long)hfs_vec_at(&rsp, r, 2));
        mismatches++;
      }
    long seen = 0;
    for (long w = 0; w < words.records; w++) {
      if (hfs_vec_at(&words, w, 0) != seq) continue;
      long k = hfs_vec_at(&words, w, 1), row = got.first_row[n] + k;
      seen++;
      compared++;
      if (hfs_vec_at(&words, w, 2) != hfs_vec_at(&carriers, row, fi) ||
          hfs_vec_at(&words, w, 3) != hfs_vec_at(&carriers, row, fq) ||
          hfs_vec_at(&words, w, 4) != hfs_vec_at(&carriers, row, fcsi)) {
        if (mismatches < 10)
          printf("frame %d carrier %ld: equalizer %ld %ld %ld, stream %ld %ld %ld\n", got.index[n],
                 k, (long)hfs_vec_at(&words, w, 2), (long)hfs_vec_at(&words, w, 3),
                 (long)hfs_vec_at(&words, w, 4), (long)hfs_vec_at(&carriers, row, fi),
                 (long)hfs_vec_at(&carriers, row, fq), (long)hfs_vec_at(&carriers, row, fcsi));
        mismatches++;
      }
    }
    if (seen != HFS_BODY_LEN) {
      printf("frame %d: %ld equalizer words\n", got.index[n], seen);
      mismatches++;
    }
  }
  printf("stream: %ld delivered carriers of %d frames compared with the equalizer words, "
         "%ld mismatches\n",
         compared, got.count, mismatches);
  return verdict(got.count > 0 && compared > 0 && mismatches == 0, "stream");
}

int main(int argc, char **argv) {
  if (argc >= 4 && strcmp(argv[1], "mer") == 0) return eval_mer(argv[2], atoi(argv[3]));
  if (argc >= 4 && strcmp(argv[1], "cfo") == 0) return eval_cfo(argv[2], atoi(argv[3]));
  if (argc >= 4 && strcmp(argv[1], "acq") == 0) return eval_acq(argv[2], argc - 3, argv + 3);
  if (argc >= 3 && strcmp(argv[1], "stream") == 0) return eval_stream(argv[2]);
  fprintf(stderr, "usage: top_eval mer|cfo RUN N | acq DIR SEED... | stream RUN\n");
  return 2;
}
