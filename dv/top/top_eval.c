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

// Generated frame that delivered frame n fits best, with its MER
static int best_frame(const hfs_vec_t *carriers, const delivered_t *got, int n,
                      const hfs_vec_t *sent, double *best_mer) {
  int frames = (int)(sent->records / HFS_BODY_LEN), best = -1;
  *best_mer = -1e9;
  for (int g = 0; g < frames; g++) {
    double s, e;
    frame_error(carriers, got->first_row[n], got->exponent[n], sent, g, &s, &e);
    double mer = 10.0 * log10(s / (e > 0 ? e : 1e-30));
    if (mer > *best_mer) {
      *best_mer = mer;
      best = g;
    }
  }
  return best;
}

// The first delivered frame is matched to the generated frame it fits best
static int align(const hfs_vec_t *carriers, const delivered_t *got, const hfs_vec_t *sent) {
  double best_mer;
  int best = best_frame(carriers, got, 0, sent, &best_mer);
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
    return verdict(0, "top_mer: too few frames");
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
    return verdict(0, "top_mer: double model short");
  }
  double mer = 10.0 * log10(signal / error);
  double ref_mer = -10.0 * log10(ref_error / ref_frames);
  printf("top_mer: MER %.3f dB, double model %.3f dB, loss %.3f dB over %d frames (limit 0.25)\n",
         mer, ref_mer, ref_mer - mer, wanted);
  return verdict(ref_mer - mer <= 0.25, "mer_loss");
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

// First valid frame of one seed in cycles (-1 never, -2 not reported), and whether the run
// passed its own checks
static long seed_log(const char *dir, const char *seed, int *clean) {
  char path[1024], line[512];
  long cycles = -2;
  int passed = 0, errors = 0;
  snprintf(path, sizeof path, "%s/seed%s.log", dir, seed);
  FILE *log = fopen(path, "r");
  if (log) {
    while (fgets(line, sizeof line, log)) {
      long number, value;
      if (sscanf(line, "TOP-ACQ %ld %ld", &number, &value) == 2) cycles = value;
      if (strstr(line, "RESULT: PASS")) passed = 1;
      if (strstr(line, "RESULT: FAIL") || strstr(line, "%Error") ||
          strstr(line, "Assertion failed"))
        errors = 1;
    }
    fclose(log);
  }
  *clean = passed && !errors;
  return cycles;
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

// Head phases of the delivered frames against the generated segments
#define MAX_SEGMENTS 4
#define MAX_MARKS 16
#define MARK_LOSS 5
#define MARK_RELOCK 6
#define MATCH_DB 3.0

typedef struct {
  hfs_vec_t carriers, frames;
  int frame_count;
  double frame_cycles;
} segment_t;

typedef struct {
  int count;
  int kind[MAX_MARKS];
  long cycle[MAX_MARKS];
} marks_t;

typedef struct {
  int delivered, unmatched, wrong_phase, wrong_order, checked, skipped;
  double first_cycle, first_mer;
} heads_result_t;

static int load_segment(segment_t *seg, const char *dir) {
  hfs_pn_t pn;
  int phase_first;
  if (load(&seg->carriers, dir, "carriers.txt") || load(&seg->frames, dir, "frames.txt")) return -1;
  if (hfs_pn_read(dir, &pn, &phase_first) != 0) {
    printf("top_eval: cannot read the generator configuration in %s\n", dir);
    return -1;
  }
  seg->frame_count = (int)(seg->carriers.records / HFS_BODY_LEN);
  seg->frame_cycles = 213333.0 * (hfs_head_len(&pn) + HFS_BODY_LEN) / 4200.0;
  return 0;
}

static void read_marks(const char *run, marks_t *marks) {
  char path[1024], line[256];
  marks->count = 0;
  snprintf(path, sizeof path, "%s/top_marks.txt", run);
  FILE *file = fopen(path, "r");
  if (!file) return;
  while (fgets(line, sizeof line, file) && marks->count < MAX_MARKS) {
    int kind;
    long cycle;
    if (sscanf(line, "%d %ld", &kind, &cycle) != 2) continue;
    marks->kind[marks->count] = kind;
    marks->cycle[marks->count] = cycle;
    marks->count++;
  }
  fclose(file);
}

// A frame that starts between a loss mark and the next relock mark may hold the fade itself
static int in_loss(const marks_t *marks, long cycle) {
  for (int m = 0; m < marks->count; m++) {
    if (marks->kind[m] != MARK_LOSS || cycle < marks->cycle[m]) continue;
    int closed = 0;
    for (int r = m + 1; r < marks->count && !closed; r++)
      if (marks->kind[r] == MARK_RELOCK && marks->cycle[r] <= cycle) closed = 1;
    if (!closed) return 1;
  }
  return 0;
}

// Every delivered frame after `from_cycle` must match one generated frame, carry its phase and
// follow the frames before it in stimulus order
static int check_heads(const char *run, segment_t *segs, int seg_count, long from_cycle,
                       const marks_t *marks, int verbose, heads_result_t *res) {
  hfs_vec_t carriers, frames;
  delivered_t got;
  memset(res, 0, sizeof *res);
  res->first_cycle = -1;
  if (load(&carriers, run, "top_carriers.txt") || load(&frames, run, "top_frames.txt")) return -1;
  delivered_frames(&carriers, &got);
  res->delivered = got.count;
  int fphase = hfs_vec_field(&frames, "phase"), fcycle = hfs_vec_field(&frames, "first_cycle");
  int last_seg = -1, last_gen = -1, last_index = -1;
  int mode_marks = 0;
  long mode_cycle[MAX_MARKS];
  for (int m = 0; m < marks->count; m++)
    if (marks->kind[m] == 1) mode_cycle[mode_marks++] = marks->cycle[m];
  long first_of_seg[MAX_SEGMENTS];
  for (int s = 0; s < MAX_SEGMENTS; s++) first_of_seg[s] = -1;

  for (int n = 0; n < got.count && n < frames.records; n++) {
    int phase = (int)hfs_vec_at(&frames, n, fphase);
    long start = (long)hfs_vec_at(&frames, n, fcycle);
    int best_seg = -1, best_gen = -1;
    double best_mer = -1e9;
    for (int s = 0; s < seg_count; s++) {
      double mer;
      int g = best_frame(&carriers, &got, n, &segs[s].carriers, &mer);
      if (mer > best_mer) {
        best_mer = mer;
        best_seg = s;
        best_gen = g;
      }
    }
    if (in_loss(marks, start)) {
      if (verbose)
        printf("frame %d phase %d at cycle %ld: between a loss and the relock (best %.2f dB)\n",
               got.index[n], phase, start, best_mer);
      res->skipped++;
      continue;
    }
    if (start < from_cycle) {
      if (verbose)
        printf("frame %d phase %d at cycle %ld: before the check window (best %.2f dB)\n",
               got.index[n], phase, start, best_mer);
      continue;
    }
    res->checked++;
    if (res->first_cycle < 0) {
      res->first_cycle = (double)start;
      res->first_mer = best_mer;
    }
    if (best_mer < MATCH_DB) {
      printf("frame %d phase %d at cycle %ld: matches no generated frame (best %.2f dB)\n",
             got.index[n], phase, start, best_mer);
      res->unmatched++;
      continue;
    }
    int sent_phase = (int)hfs_vec_at(&segs[best_seg].frames, best_gen, 1);
    if (verbose || phase != sent_phase)
      printf("frame %d phase %d at cycle %ld: segment %d frame %d phase %d, %.2f dB\n",
             got.index[n], phase, start, best_seg, best_gen, sent_phase, best_mer);
    if (phase != sent_phase) res->wrong_phase++;
    if (last_seg >= 0) {
      int forward = best_seg > last_seg || (best_seg == last_seg && best_gen > last_gen);
      int index_step = (int)(uint16_t)(got.index[n] - last_index);
      if (!forward || (index_step == 1 && (best_seg != last_seg || best_gen != last_gen + 1))) {
        printf("frame %d follows frame %d but carries segment %d frame %d after %d frame %d\n",
               got.index[n], last_index, best_seg, best_gen, last_seg, last_gen);
        res->wrong_order++;
      }
    }
    if (first_of_seg[best_seg] < 0) first_of_seg[best_seg] = start;
    last_seg = best_seg;
    last_gen = best_gen;
    last_index = got.index[n];
  }

  // Each mode commit is followed by a frame of the next segment within 12 of its frames
  for (int m = 0; m < mode_marks && m + 1 < seg_count; m++) {
    double limit = 12.0 * segs[m + 1].frame_cycles;
    long first = first_of_seg[m + 1];
    if (first < 0) {
      printf("commit %d at cycle %ld: no frame of segment %d delivered\n", m, mode_cycle[m],
             m + 1);
      res->wrong_order++;
    } else {
      printf("commit %d at cycle %ld: first frame of segment %d after %.2f frames (limit 12)\n",
             m, mode_cycle[m], m + 1, (first - mode_cycle[m]) / segs[m + 1].frame_cycles);
      if (first - mode_cycle[m] > limit) res->wrong_order++;
    }
  }
  return 0;
}

// Stimulus segments given on the command line, in the order they were sent
static int heads_run(const char *name, const char *run, int seg_count, char **seg_names,
                     int exempt_kind) {
  segment_t segs[MAX_SEGMENTS];
  marks_t marks;
  heads_result_t res;
  char dir[1024];
  long from_cycle = 0;
  if (seg_count < 1 || seg_count > MAX_SEGMENTS) return verdict(0, name);
  for (int s = 0; s < seg_count; s++) {
    snprintf(dir, sizeof dir, "%s/%s", run, seg_names[s]);
    if (load_segment(&segs[s], dir)) return verdict(0, name);
  }
  read_marks(run, &marks);
  if (exempt_kind) {
    from_cycle = -1;
    for (int m = 0; m < marks.count; m++)
      if (marks.kind[m] == exempt_kind) from_cycle = marks.cycle[m];
    if (from_cycle < 0) {
      printf("%s: no relock was marked\n", name);
      return verdict(0, name);
    }
  }
  if (check_heads(run, segs, seg_count, from_cycle, &marks, 1, &res)) return verdict(0, name);
  printf("%s: %d frames delivered, %d checked, %d unmatched, %d with a wrong phase, %d out of "
         "order or late, %d between a loss and its relock\n",
         name, res.delivered, res.checked, res.unmatched, res.wrong_phase, res.wrong_order,
         res.skipped);
  return verdict(res.checked >= 2 && res.unmatched == 0 && res.wrong_phase == 0 &&
                     res.wrong_order == 0,
                 name);
}

// One seed of a multi-seed run: its first delivered frame in frames of its head mode, and every
// delivered frame against the generated ones. Returns 0 when the run files are missing.
static int seed_frames(const char *dir, const char *seed, long *cycles, double *frames,
                       int *clean, heads_result_t *res) {
  segment_t seg;
  marks_t marks = {0};
  char path[1024], gen[1100];
  memset(res, 0, sizeof *res);
  *cycles = seed_log(dir, seed, clean);
  snprintf(path, sizeof path, "%s/seed%s", dir, seed);
  snprintf(gen, sizeof gen, "%s/gen", path);
  int loaded = load_segment(&seg, gen) == 0 && check_heads(path, &seg, 1, 0, &marks, 0, res) == 0;
  *frames = loaded ? *cycles / seg.frame_cycles : -1;
  if (!loaded) printf("seed %s: run files missing\n", seed);
  if (*cycles >= 0)
    printf("seed %s: first frame after %.3f frames (%.2f dB), %d frames delivered, %d unmatched, "
           "%d with a wrong phase, %d out of order\n",
           seed, *frames, res->first_mer, res->delivered, res->unmatched, res->wrong_phase,
           res->wrong_order);
  else
    printf("seed %s: %s\n", seed, *cycles == -1 ? "no frame delivered" : "run did not report");
  if (!*clean) printf("seed %s: the run failed its own checks\n", seed);
  return loaded;
}

// A seed's delivered frames against their limits: the first frame, the frame with the least
// decision margin and the largest MER loss against the double model
typedef struct {
  int frames, first_index, first_wrong, worst_index, worst_wrong, loss_index;
  double first_mer, first_model, first_limit, worst_limit, loss;
} frames_margin_t;

static int seed_check(int pass, const char *check, const char *seed);
static int channel_frames_check(const char *run, int wanted, int last_lock_only,
                                frames_margin_t *margin);
static int prelock_sco(const char *run);

// Rotating heads over many seeds: first valid frame and the phase of every delivered frame, then
// per seed every delivered frame within its decision limit and TRK_SCO at the first locked head
static int eval_rotating(const char *name, const char *dir, int seeds, char **names) {
  int within = 0, bad_frames = 0, delivered = 0, status = 0;
  for (int s = 0; s < seeds; s++) {
    int clean;
    long cycles;
    double frames;
    heads_result_t res;
    char run[900];
    int loaded = seed_frames(dir, names[s], &cycles, &frames, &clean, &res);
    bad_frames += res.unmatched + res.wrong_phase + res.wrong_order + (loaded ? 0 : 1);
    delivered += res.delivered;
    if (loaded && cycles >= 0 && frames <= 12.0 && clean) within++;

    // A seed that delivered no frame is judged by the first-frame rule above alone
    if (loaded && res.delivered == 0) {
      printf("seed %s: no frame delivered, frames and TRK_SCO not measured\n", names[s]);
      continue;
    }
    snprintf(run, sizeof run, "%s/seed%s", dir, names[s]);
    status |= !seed_check(loaded && channel_frames_check(run, 0, 0, NULL), "frames", names[s]);
    status |= !seed_check(loaded && prelock_sco(run), "sco", names[s]);
  }
  printf("%s: first valid frame within 12 frames in %d of %d seeds (limit 95%%, %d), %d of %d "
         "delivered frames wrong\n",
         name, within, seeds, (19 * seeds + 19) / 20, bad_frames, delivered);
  return verdict(seeds >= 20 && 20 * within >= 19 * seeds && bad_frames == 0, name) | status;
}

// A move of the carrier word by a frame rate lies far outside this while locked
#define LOCKED_CARRIER_HZ 10.0
#define ACQ_LOCKED 6

// Carrier word on every poll while locked against the generated offset, and the locks left
static int locked_carrier(const char *path, const char *seed) {
  char gen[1100];
  hfs_vec_t polls;
  hfs_params_t params;
  snprintf(gen, sizeof gen, "%s/gen", path);
  if (load(&polls, path, "top_polls.txt") || hfs_params_read(gen, &params) != 0) return 0;
  int fc = hfs_vec_field(&polls, "cycle"), fs = hfs_vec_field(&polls, "state");
  int fw = hfs_vec_field(&polls, "cfo");
  if (fc < 0 || fs < 0 || fw < 0) return 0;

  // Word per 2-sps sample at the nominal timing word
  double hz_per_lsb = HFS_ADC_RATE * 1073741824.0 / TNCO_NOMINAL / 4294967296.0;
  int locks = 0, exits = 0, was_locked = 0, beyond = 0;
  double worst = 0;
  long previous = 0;
  for (long r = 0; r < polls.records; r++) {
    long cycle = (long)hfs_vec_at(&polls, r, fc), word = (long)hfs_vec_at(&polls, r, fw);
    int locked = hfs_vec_at(&polls, r, fs) == ACQ_LOCKED;
    if (locked && !was_locked) {
      locks++;
      printf("seed %s: locked at cycle %ld, word %ld (%.1f Hz)\n", seed, cycle, word,
             word * hz_per_lsb);
    }
    if (!locked && was_locked) {
      exits++;
      printf("seed %s: lock left at cycle %ld, word %ld (%.1f Hz)\n", seed, cycle, word,
             word * hz_per_lsb);
    }
    if (locked) {
      double residual = params.cfo_hz - word * hz_per_lsb;
      if (fabs(residual) > worst) worst = fabs(residual);
      if (fabs(residual) > LOCKED_CARRIER_HZ && beyond++ == 0)
        printf("seed %s: word %ld (%.1f Hz) at cycle %ld while locked, %ld (%.1f Hz) on the poll "
               "before, offset %.1f Hz\n",
               seed, word, word * hz_per_lsb, cycle, previous, previous * hz_per_lsb,
               params.cfo_hz);
    }
    previous = word;
    was_locked = locked;
  }
  printf("seed %s: %d locks, %d left, worst locked residual %.1f Hz on %ld polls (limit %.0f), "
         "%d polls beyond it\n",
         seed, locks, exits, worst, polls.records, LOCKED_CARRIER_HZ, beyond);
  return locks >= 1 && exits == 0 && beyond == 0;
}

// Rotating heads with the alias check on: every delivered frame right on every seed, and the
// carrier word of every lock where the generator put it
static int eval_alias(const char *name, const char *dir, int seeds, char **names) {
  int passed = 0, bad_frames = 0, delivered = 0;
  for (int s = 0; s < seeds; s++) {
    int clean;
    long cycles;
    double frames;
    heads_result_t res;
    char path[1000];
    int loaded = seed_frames(dir, names[s], &cycles, &frames, &clean, &res);
    snprintf(path, sizeof path, "%s/seed%s", dir, names[s]);
    int carrier = locked_carrier(path, names[s]);
    int wrong = res.unmatched + res.wrong_phase + res.wrong_order;
    bad_frames += wrong;
    delivered += res.delivered;
    int ok = seed_check(loaded && clean, "run", names[s]);
    ok = seed_check(loaded && res.checked >= 1 && wrong == 0, "frames", names[s]) && ok;
    ok = seed_check(carrier, "carrier", names[s]) && ok;
    if (ok) passed++;
  }
  printf("%s: %d of %d seeds with every frame right and the carrier word held, %d of %d "
         "delivered frames wrong\n",
         name, passed, seeds, bad_frames, delivered);
  return verdict(seeds >= 1 && passed == seeds, name);
}

// Summed MER of delivered frames mapped to generated frames, optionally only those that
// started after a given cycle; map[g] receives 1 for every generated frame used
static int frame_mer(const char *run, long after_cycle, const int *only, int *map, double *mer,
                     int *used) {
  char gen[1024];
  hfs_vec_t carriers, sent, frames;
  delivered_t got;
  snprintf(gen, sizeof gen, "%s/gen", run);
  if (load(&carriers, run, "top_carriers.txt") || load(&sent, gen, "carriers.txt") ||
      load(&frames, run, "top_frames.txt"))
    return -1;
  if (delivered_frames(&carriers, &got) == 0) return -1;
  int base = align(&carriers, &got, &sent), frames_sent = (int)(sent.records / HFS_BODY_LEN);
  int ff = hfs_vec_field(&frames, "frame"), fc = hfs_vec_field(&frames, "first_cycle");
  double signal = 0, error = 0;
  *used = 0;
  for (int n = 0; n < got.count; n++) {
    int g = base + (int)(uint16_t)(got.index[n] - got.index[0]);
    long first = -1;
    for (long r = 0; r < frames.records; r++)
      if (hfs_vec_at(&frames, r, ff) == got.index[n]) first = (long)hfs_vec_at(&frames, r, fc);
    if (g >= frames_sent || first <= after_cycle || (only && !only[g])) continue;
    double s, e;
    frame_error(&carriers, got.first_row[n], got.exponent[n], &sent, g, &s, &e);
    signal += s;
    error += e;
    if (map) map[g] = 1;
    (*used)++;
  }
  *mer = *used ? 10.0 * log10(signal / error) : 0;
  return 0;
}

// Double-model MER over the generated frames of a map, from one hfs_ref output
static int ref_mer(const char *run, const char *name, const int *map, int frames, double *mer) {
  hfs_vec_t ref;
  double error = 0;
  int count = 0;
  if (load(&ref, run, name)) return -1;
  for (int g = 0; g < frames; g++)
    for (long r = 0; map[g] && r < ref.records; r++)
      if (hfs_vec_at(&ref, r, 0) == g) {
        error += pow(10.0, -hfs_vec_at(&ref, r, 1) / 10000.0);
        count++;
      }
  *mer = count ? -10.0 * log10(error / count) : 0;
  return count;
}

// Two antennas: the combined MER against the double model, and against the better antenna alone
static int eval_combined(const char *name, const char *run, int wanted, double loss_max,
                         double better_margin) {
  int map[4 * MAX_FRAMES] = {0}, used;
  double mer, combined, better;
  if (frame_mer(run, -1, NULL, map, &mer, &used) != 0) return verdict(0, name);
  int frames = 4 * MAX_FRAMES;
  int covered = ref_mer(run, "ref.txt", map, frames, &combined);
  int covered_better = ref_mer(run, "ref_better.txt", map, frames, &better);
  printf("%s: MER %.3f dB over %d frames, double model %.3f dB combined (%d frames) and %.3f dB "
         "for the better antenna alone (%d frames)\n",
         name, mer, used, combined, covered, better, covered_better);
  int pass = used >= wanted && covered == used && covered_better == used;
  if (loss_max >= 0) {
    printf("%s: loss %.3f dB against the combined double model (limit %.2f)\n", name,
           combined - mer, loss_max);
    pass = pass && combined - mer <= loss_max;
  }
  printf("%s: %.3f dB against the better antenna alone (limit -%.2f)\n", name, mer - better,
         better_margin);
  pass = pass && mer >= better - better_margin;
  return verdict(pass, name);
}

// Front-end impairments: MER after the corrections settled against the unimpaired run
static int eval_frontend(const char *name, const char *impaired, const char *clean, int wanted) {
  char path[1024];
  long settled = -1;
  int map[4 * MAX_FRAMES] = {0}, common[4 * MAX_FRAMES] = {0}, used_impaired, used_clean;
  double mer_impaired, mer_clean;
  snprintf(path, sizeof path, "%s/top_settled.txt", impaired);
  FILE *file = fopen(path, "r");
  if (!file || fscanf(file, "%*[^\n] %ld", &settled) != 1) {
    printf("%s: no settling cycle in %s\n", name, path);
    if (file) fclose(file);
    return verdict(0, name);
  }
  fclose(file);
  if (frame_mer(impaired, settled, NULL, map, &mer_impaired, &used_impaired) != 0 ||
      frame_mer(clean, -1, map, common, &mer_clean, &used_clean) != 0)
    return verdict(0, name);
  if (frame_mer(impaired, settled, common, NULL, &mer_impaired, &used_impaired) != 0)
    return verdict(0, name);
  printf("%s: MER %.3f dB with the impairments, %.3f dB without, over the same %d frames after "
         "cycle %ld (limit 0.25 dB)\n",
         name, mer_impaired, mer_clean, used_impaired, settled);
  return verdict(used_impaired >= wanted && used_clean == used_impaired &&
                     mer_clean - mer_impaired <= 0.25,
                 name);
}

// Channel tests: the verdict of every seed's own run first, then the figures of its kind
#define CHANNEL_MARGIN 20
#define CHANNEL_SWITCH_MARGIN 64
#define CHANNEL_SWITCH_FRAMES 3
#define CHANNEL_HEADS 128

static int channel_seed_passed(const char *dir, const char *seed) {
  char path[1024], line[512];
  int passed = 0, errors = 0;
  snprintf(path, sizeof path, "%s/seed%s.log", dir, seed);
  FILE *log = fopen(path, "r");
  if (!log) {
    printf("seed %s: no run log\n", seed);
    return 0;
  }
  while (fgets(line, sizeof line, log)) {
    if (strstr(line, "RESULT: PASS")) passed = 1;
    if (strstr(line, "RESULT: FAIL") || strstr(line, "%Error") || strstr(line, "%Fatal") ||
        strstr(line, "Assertion failed"))
      errors = 1;
    if (strncmp(line, "top_", 4) == 0 || strncmp(line, "TOP-CHECK", 9) == 0 ||
        strncmp(line, "TOP: locked", 11) == 0)
      printf("seed %s: %s", seed, line);
  }
  fclose(log);
  if (!passed || errors) printf("seed %s: the run failed its own checks\n", seed);
  return passed && !errors;
}

// Delivered frame n against the generated frame its index points to; a frame whose carriers fit
// another one better is printed and counted
static int misplaced(const hfs_vec_t *carriers, const delivered_t *got, int n,
                     const hfs_vec_t *sent, int g) {
  double fit;
  int best = best_frame(carriers, got, n, sent, &fit);
  if (best == g) return 0;
  printf("frame %d: index points to generated frame %d, carriers match frame %d\n", got->index[n],
         g, best);
  return 1;
}

// MER against the double model on the same generated frames, over the first N delivered frames,
// or over every delivered frame with each one also placed by its carriers
static int channel_mer(const char *run, int wanted, int every, double *loss) {
  char gen[960];
  hfs_vec_t carriers, sent, ref;
  delivered_t got;
  snprintf(gen, sizeof gen, "%s/gen", run);
  if (load(&carriers, run, "top_carriers.txt") || load(&sent, gen, "carriers.txt") ||
      load(&ref, run, "ref.txt"))
    return 0;
  if (delivered_frames(&carriers, &got) < wanted) {
    printf("%s: %d frames delivered, %d needed\n", run, got.count, wanted);
    return 0;
  }
  int base = align(&carriers, &got, &sent), frames_sent = (int)(sent.records / HFS_BODY_LEN);
  int frames = every ? got.count : wanted, ref_frames = 0, wrong = 0;
  double signal = 0, error = 0, ref_error = 0;
  for (int n = 0; n < frames; n++) {
    int g = base + (int)(uint16_t)(got.index[n] - got.index[0]);
    if (g >= frames_sent) {
      printf("%s: delivered frame %d beyond the stimulus\n", run, got.index[n]);
      return 0;
    }
    if (every) wrong += misplaced(&carriers, &got, n, &sent, g);
    double s, e;
    frame_error(&carriers, got.first_row[n], got.exponent[n], &sent, g, &s, &e);
    signal += s;
    error += e;
    double frame_ref = 0;
    for (long r = 0; r < ref.records; r++)
      if (hfs_vec_at(&ref, r, 0) == g) {
        frame_ref = hfs_vec_at(&ref, r, 1) / 1000.0;
        ref_error += pow(10.0, -frame_ref / 10.0);
        ref_frames++;
      }
    printf("frame %d (generated %d): MER %.3f dB, double model %.3f dB\n", got.index[n], g,
           10.0 * log10(s / e), frame_ref);
  }
  if (ref_frames != frames) {
    printf("%s: the double model covers %d of the %d %s\n", run, ref_frames, frames,
           every ? "delivered frames" : "frames");
    return 0;
  }
  double mer = 10.0 * log10(signal / error), ref_mer = -10.0 * log10(ref_error / ref_frames);
  *loss = ref_mer - mer;
  if (every)
    printf("%s: MER %.3f dB, double model %.3f dB, loss %.3f dB over all %d delivered frames "
           "(limit 0.25), %d at a wrong index\n",
           run, mer, ref_mer, *loss, frames, wrong);
  else
    printf("%s: MER %.3f dB, double model %.3f dB, loss %.3f dB over %d frames (limit 0.25)\n",
           run, mer, ref_mer, *loss, frames);
  return wrong == 0;
}

// One numeric setting of the generator's params.txt
static double gen_setting(const char *gen, const char *name, double fallback) {
  char path[1024], key[64], value[64];
  snprintf(path, sizeof path, "%s/params.txt", gen);
  FILE *file = fopen(path, "r");
  if (!file) return fallback;
  double result = fallback;
  while (fscanf(file, "%63s %63s", key, value) == 2)
    if (strcmp(key, name) == 0) result = atof(value);
  fclose(file);
  return result;
}

// Per-frame MER of one hfs_ref output, -1000 where it has no record
static double ref_frame(const hfs_vec_t *ref, int frame) {
  for (long r = 0; r < ref->records; r++)
    if (hfs_vec_at(ref, r, 0) == frame) return hfs_vec_at(ref, r, 1) / 1000.0;
  return -1000;
}

// Noise variance the equalizer took for a frame against the true one. The true noise is the
// stimulus SNR applied to the body power, which is measured on the job's own body transform:
// mean |Y|^2 = 3780 P (1 + 10^(-SNR/10)) for a body power P per sample, and noise_var is a
// sixteenth of the sample noise.
static int noise_ratio(const hfs_vec_t *jobs, const hfs_vec_t *body, int frame, int antenna,
                       double snr_db, double *ratio) {
  char name[16];
  snprintf(name, sizeof name, "nv%d", antenna);
  int jf = hfs_vec_field(jobs, "frame"), js = hfs_vec_field(jobs, "seq");
  int jn = hfs_vec_find(jobs, name);
  snprintf(name, sizeof name, "ey%d", antenna);
  int je = hfs_vec_find(jobs, name);
  snprintf(name, sizeof name, "yr%d", antenna);
  int yr = hfs_vec_find(body, name);
  snprintf(name, sizeof name, "yi%d", antenna);
  int yi = hfs_vec_find(body, name);
  if (jn < 0 || je < 0 || yr < 0 || yi < 0) return -1;
  long job = -1;
  for (long j = 0; j < jobs->records; j++)
    if (hfs_vec_at(jobs, j, jf) == (frame & 0xFFFF)) job = j;
  if (job < 0) return -1;
  int64_t seq = hfs_vec_at(jobs, job, js);
  double scale = ldexp(1.0, (int)hfs_vec_at(jobs, job, je)), power = 0;
  long carriers = 0;
  for (long r = 0; r < body->records; r++) {
    if (hfs_vec_at(body, r, 0) != seq) continue;
    double re = hfs_vec_at(body, r, yr) * scale, im = hfs_vec_at(body, r, yi) * scale;
    power += re * re + im * im;
    carriers++;
  }
  if (carriers != HFS_BODY_LEN) return -1;
  double n0 = pow(10.0, -snr_db / 10.0);
  double true_var = n0 * power / ((double)HFS_BODY_LEN * HFS_BODY_LEN) / (1.0 + n0) / 16.0;
  *ratio = (double)hfs_vec_at(jobs, job, jn) / true_var;
  return 0;
}

// Echo runs: every delivered frame against the double model with the long-echo path (ref.txt),
// the noise variance of every delivered frame at most twice the true one, and the loss against
// the true channel (ref_true.txt) printed beside them
#define ECHO_NOISE_FACTOR 2.0
#define ECHO_TRUE_NOTE 1.0

static int channel_echo(const char *run, int wanted, int from_a, int to_a, int from_b, int to_b,
                        double *loss, int *noise_over) {
  char gen[960], eq[960];
  hfs_vec_t carriers, sent, ref, ref_true, jobs, body;
  delivered_t got;
  snprintf(gen, sizeof gen, "%s/gen", run);
  snprintf(eq, sizeof eq, "%s/eq", run);
  if (load(&carriers, run, "top_carriers.txt") || load(&sent, gen, "carriers.txt") ||
      load(&ref, run, "ref.txt") || load(&ref_true, run, "ref_true.txt") ||
      load(&jobs, eq, "eq_job.txt") || load(&body, eq, "eq_in.txt"))
    return 0;
  if (delivered_frames(&carriers, &got) < wanted) {
    printf("%s: %d frames delivered, %d needed\n", run, got.count, wanted);
    return 0;
  }
  int antennas = hfs_vec_find(&jobs, "nv1") >= 0 ? 2 : 1;
  double snr[2] = {gen_setting(gen, "snr_db", 1e9), gen_setting(gen, "snr1_db", 1e9)};
  int base = align(&carriers, &got, &sent), frames_sent = (int)(sent.records / HFS_BODY_LEN);
  double signal = 0, error = 0, ref_error = 0, true_error = 0, worst_ratio = 0, lowest_ratio = 1e9;
  double part_signal[2] = {0}, part_error[2] = {0}, part_true[2] = {0};
  int covered = 0, wrong = 0, noise_bad = 0, unknown = 0, part_frames[2] = {0};
  for (int n = 0; n < got.count; n++) {
    int g = base + (int)(uint16_t)(got.index[n] - got.index[0]);
    if (g >= frames_sent) {
      printf("%s: delivered frame %d beyond the stimulus\n", run, got.index[n]);
      return 0;
    }
    wrong += misplaced(&carriers, &got, n, &sent, g);
    double s, e;
    frame_error(&carriers, got.first_row[n], got.exponent[n], &sent, g, &s, &e);
    double with_scan = ref_frame(&ref, g), with_truth = ref_frame(&ref_true, g);
    if (with_scan > -1000 && with_truth > -1000) covered++;
    signal += s;
    error += e;
    ref_error += pow(10.0, -with_scan / 10.0);
    true_error += pow(10.0, -with_truth / 10.0);
    for (int k = 0; k < 2; k++)
      if (n + 1 >= (k ? from_b : from_a) && n + 1 <= (k ? to_b : to_a)) {
        part_signal[k] += s;
        part_error[k] += e;
        part_true[k] += pow(10.0, -with_truth / 10.0);
        part_frames[k]++;
      }
    printf("frame %d (generated %d): MER %.3f dB, double model %.3f dB, true channel %.3f dB",
           got.index[n], g, 10.0 * log10(s / e), with_scan, with_truth);
    for (int a = 0; a < antennas; a++) {
      double ratio = 0;
      if (noise_ratio(&jobs, &body, got.index[n], a, snr[a], &ratio)) {
        printf(", antenna %d noise unknown", a);
        unknown++;
        continue;
      }
      printf(", noise %.2f of true", ratio);
      if (ratio > ECHO_NOISE_FACTOR) noise_bad++;
      if (ratio > worst_ratio) worst_ratio = ratio;
      if (ratio < lowest_ratio) lowest_ratio = ratio;
    }
    printf("\n");
  }
  if (covered != got.count) {
    printf("%s: the double models cover %d of the %d delivered frames\n", run, covered,
           got.count);
    return 0;
  }
  double mer = 10.0 * log10(signal / error);
  double ref_mer = -10.0 * log10(ref_error / got.count);
  double true_mer = -10.0 * log10(true_error / got.count);
  printf("%s: MER %.3f dB, double model %.3f dB, loss %.3f dB over all %d delivered frames "
         "(limit 0.25), %d at a wrong index\n",
         run, mer, ref_mer, ref_mer - mer, got.count, wrong);
  printf("%s: true-channel double model %.3f dB, loss %.3f dB against it%s\n", run, true_mer,
         true_mer - mer, true_mer - mer > ECHO_TRUE_NOTE ? " (above 1 dB)" : "");
  for (int k = 0; k < 2; k++)
    if (part_frames[k] > 0)
      printf("%s: delivered frames %d to %d: MER %.3f dB, true-channel loss %.3f dB\n", run,
             k ? from_b : from_a, k ? to_b : to_a,
             10.0 * log10(part_signal[k] / part_error[k]),
             -10.0 * log10(part_true[k] / part_frames[k]) -
                 10.0 * log10(part_signal[k] / part_error[k]));
  printf("%s: noise variance %.2f to %.2f of the true one, %d frames above %.0f times\n", run,
         lowest_ratio, worst_ratio, noise_bad, ECHO_NOISE_FACTOR);
  *loss = ref_mer - mer;
  *noise_over = noise_bad;
  return wrong == 0 && unknown == 0;
}

// Generated frame of the first head of the lock that delivered the first frame, which is where
// the double model starts its long-echo scan
static int echo_lock_frame(const char *run, const char *out) {
  char gen[1024];
  hfs_vec_t carriers, sent, events;
  delivered_t got;
  snprintf(gen, sizeof gen, "%s/gen", run);
  if (load(&carriers, run, "top_carriers.txt") || load(&sent, gen, "carriers.txt") ||
      load(&events, run, "top_events.txt") || delivered_frames(&carriers, &got) == 0) {
    fprintf(stderr, "%s: no delivered frame\n", run);
    return 1;
  }
  int base = align(&carriers, &got, &sent);
  int ff = hfs_vec_field(&events, "frame"), fl = hfs_vec_field(&events, "locked");
  long at = -1;
  for (long r = 0; r < events.records && at < 0; r++)
    if (hfs_vec_at(&events, r, ff) == got.index[0] && hfs_vec_at(&events, r, fl)) at = r;
  if (at < 0) {
    fprintf(stderr, "%s: no event of frame %d\n", run, got.index[0]);
    return 1;
  }

  // Held events of the same lock come right before it, with consecutive frame indices
  while (at > 0 && !hfs_vec_at(&events, at - 1, fl) &&
         (uint16_t)(hfs_vec_at(&events, at, ff) - hfs_vec_at(&events, at - 1, ff)) == 1)
    at--;
  int lock = base - (int)(uint16_t)(got.index[0] - hfs_vec_at(&events, at, ff));
  if (lock < 0) {
    fprintf(stderr, "%s: the lock starts before the stimulus\n", run);
    return 1;
  }
  FILE *file = fopen(out, "w");
  if (!file) return 1;
  fprintf(file, "%d\n", lock);
  printf("%s: the lock starts at generated frame %d\n", run, lock);

  // Heads whose events carry discard restart the channel estimate, the first delivered one too
  int fd = hfs_vec_field(&events, "discard");
  for (long r = at; r < events.records; r++) {
    if (!hfs_vec_at(&events, r, fd)) continue;
    int g = lock + (int)(uint16_t)(hfs_vec_at(&events, r, ff) - hfs_vec_at(&events, at, ff));
    fprintf(file, "%d\n", g);
    printf("%s: discard on generated frame %d\n", run, g);
  }
  fclose(file);
  return 0;
}

// Boundary displacement since lock, in symbols, from the frame events
typedef struct {
  int count;
  long cycle[CHANNEL_HEADS * 2];
  int frame[CHANNEL_HEADS * 2];
  int move[CHANNEL_HEADS * 2];
} channel_events_t;

static int channel_events(const char *run, channel_events_t *ev) {
  hfs_vec_t events;
  if (load(&events, run, "top_events.txt")) return -1;
  int fc = hfs_vec_field(&events, "cycle"), ff = hfs_vec_field(&events, "frame");
  int fl = hfs_vec_field(&events, "locked"), fm = hfs_vec_field(&events, "move");
  ev->count = 0;
  for (long r = 0; r < events.records && ev->count < CHANNEL_HEADS * 2; r++) {
    if (!hfs_vec_at(&events, r, fl)) continue;
    ev->cycle[ev->count] = (long)hfs_vec_at(&events, r, fc);
    ev->frame[ev->count] = (int)hfs_vec_at(&events, r, ff);
    ev->move[ev->count] = (int)hfs_vec_at(&events, r, fm);
    ev->count++;
  }
  hfs_vec_free(&events);
  return 0;
}

// Path A fades and returns: the boundary slews by half the margin toward B and comes back
static int channel_prepath(const char *run, int wanted) {
  channel_events_t ev;
  if (channel_events(run, &ev)) return 0;
  int shift = 0, latest = 0, earliest = 0;
  for (int n = 0; n < ev.count; n++) {
    shift += ev.move[n];
    if (shift > latest) latest = shift;
    if (shift < earliest) earliest = shift;
  }
  printf("%s: boundary at most %d late and %d early, %d at the end (%d locked heads)\n", run,
         latest, -earliest, shift, ev.count);
  int pass = latest == CHANNEL_MARGIN / 2 && earliest >= -1 && abs(shift) <= 1;
  if (!pass)
    printf("%s: the boundary must slew exactly %d late and return\n", run, CHANNEL_MARGIN / 2);
  double loss = 0;
  return channel_mer(run, wanted, 0, &loss) && loss <= 0.25 && pass;
}

// A pre-echo grows past the main path: moves, their log, and the hysteresis of the switch
static int channel_switch(const char *run, int pre) {
  char gen[960];
  channel_events_t ev;
  hfs_vec_t moves, polls, channel, carriers, sent;
  delivered_t got;
  snprintf(gen, sizeof gen, "%s/gen", run);
  if (channel_events(run, &ev) || load(&moves, run, "top_moves.txt") ||
      load(&polls, run, "top_channel.txt") || load(&channel, gen, "channel.txt") ||
      load(&carriers, run, "top_carriers.txt") || load(&sent, gen, "carriers.txt"))
    return 0;

  // Every move early, as many as the pre-echo is early, and each one in the log
  int early = 0, late = 0, logged = 0, pass = 1;
  int mf = hfs_vec_field(&moves, "frame"), md = hfs_vec_field(&moves, "direction");
  for (int n = 0; n < ev.count; n++) {
    if (ev.move[n] == 0) continue;
    early += ev.move[n] < 0;
    late += ev.move[n] > 0;
    int direction = ev.move[n] < 0 ? 1 : 2;
    if (logged >= moves.records || hfs_vec_at(&moves, logged, mf) != (ev.frame[n] & 0xFFFF) ||
        hfs_vec_at(&moves, logged, md) != direction) {
      printf("%s: move of frame %d not the next log entry\n", run, ev.frame[n]);
      pass = 0;
    }
    logged++;
  }
  if (moves.records != logged) pass = 0;
  printf("%s: %d early and %d late moves, %ld log entries\n", run, early, late, moves.records);
  if (early != pre || late != 0) pass = 0;

  // Main path after every head, as path A (lag -shift) or the pre-echo P (lag -pre - shift)
  int fc = hfs_vec_field(&polls, "cycle"), fs = hfs_vec_field(&polls, "state");
  int fp = hfs_vec_field(&polls, "main_path");
  int switch_frame = -1, others = 0, back = 0;
  for (long r = 0; r < polls.records; r++) {
    if (hfs_vec_at(&polls, r, fs) != 6) continue;
    long at = (long)hfs_vec_at(&polls, r, fc);
    int shift = 0, frame = -1;
    for (int n = 0; n < ev.count && ev.cycle[n] <= at; n++) {
      shift += ev.move[n];
      frame = ev.frame[n];
    }
    int main_path = (int)hfs_vec_at(&polls, r, fp);
    int on_a = abs(main_path + shift) <= 1, on_p = abs(main_path + pre + shift) <= 1;
    if (on_p && switch_frame < 0) switch_frame = frame;
    if (!on_a && !on_p) others++;
    if (on_a && switch_frame >= 0) back++;
  }
  if (switch_frame < 0 || others || back) {
    printf("%s: main path never on the pre-echo, %d polls on neither path, %d back on A\n", run,
           others, back);
    return 0;
  }

  // Generated head of the switch against three heads in a row past the switch margin
  if (delivered_frames(&carriers, &got) < 1) return 0;
  int generated = align(&carriers, &got, &sent) + (int)(uint16_t)(switch_frame - got.index[0]);
  double ratio[CHANNEL_HEADS] = {0};
  int ff = hfs_vec_field(&channel, "frame"), fa = hfs_vec_field(&channel, "antenna");
  int fpath = hfs_vec_field(&channel, "path"), fre = hfs_vec_field(&channel, "head_re");
  int fim = hfs_vec_field(&channel, "head_im"), heads = 0;
  double power[CHANNEL_HEADS][2] = {{0}};
  for (long r = 0; r < channel.records; r++) {
    int k = (int)hfs_vec_at(&channel, r, ff), path = (int)hfs_vec_at(&channel, r, fpath);
    if (k >= CHANNEL_HEADS || hfs_vec_at(&channel, r, fa) != 0 || path > 1) continue;
    double re = hfs_vec_at(&channel, r, fre) * 1e-9, im = hfs_vec_at(&channel, r, fim) * 1e-9;
    power[k][path] = re * re + im * im;
    if (k + 1 > heads) heads = k + 1;
  }
  double margin_db = 10.0 * log10((256.0 + CHANNEL_SWITCH_MARGIN) / 256.0);
  int expected = -1, first_above = -1, run_length = 0;
  for (int k = 0; k < heads; k++) {
    ratio[k] = 10.0 * log10(power[k][1] / power[k][0]);
    if (ratio[k] > 0 && first_above < 0) first_above = k;
    run_length = ratio[k] > margin_db ? run_length + 1 : 0;
    if (run_length == CHANNEL_SWITCH_FRAMES && expected < 0) expected = k;
  }
  printf("%s: pre-echo above the main path from head %d, %d heads past %.2f dB at head %d, "
         "switch seen at head %d\n",
         run, first_above, CHANNEL_SWITCH_FRAMES, margin_db, expected, generated);
  if (expected < 0 || generated < expected || generated > expected + 2) {
    printf("%s: the switch must follow head %d by at most two heads\n", run, expected);
    pass = 0;
  }
  return pass;
}

// Cycle of the last entry into the locked state, from the polls of the acquisition state
static long last_lock_cycle(const char *run) {
  hfs_vec_t polls;
  if (load(&polls, run, "top_polls.txt")) return -1;
  int fc = hfs_vec_field(&polls, "cycle"), fs = hfs_vec_field(&polls, "state");
  long entry = -1;
  for (long r = 0; r < polls.records; r++)
    if (hfs_vec_at(&polls, r, fs) == 6 && (r == 0 || hfs_vec_at(&polls, r - 1, fs) != 6))
      entry = (long)hfs_vec_at(&polls, r, fc);
  hfs_vec_free(&polls);
  return entry;
}

// Every locked carrier estimate from a cycle on within 450 Hz of the stimulus, so no lock a frame
// rate off passes
static int channel_cfo(const char *run, long from_cycle) {
  char gen[960];
  hfs_vec_t cfo;
  hfs_params_t params;
  snprintf(gen, sizeof gen, "%s/gen", run);
  if (load(&cfo, run, "top_cfo.txt") || hfs_params_read(gen, &params) != 0) return 0;
  int fc = hfs_vec_field(&cfo, "cfo"), fs = hfs_vec_field(&cfo, "sco");
  int fy = hfs_vec_field(&cfo, "cycle");
  double worst = 0;
  long counted = 0;
  for (long n = 0; n < cfo.records; n++) {
    if ((long)hfs_vec_at(&cfo, n, fy) < from_cycle) continue;
    counted++;
    double rate = (double)(uint32_t)(TNCO_NOMINAL + (uint32_t)hfs_vec_at(&cfo, n, fs));
    double half_rate = HFS_ADC_RATE * (1.0 + params.sco_ppm * 1e-6) * 1073741824.0 / rate;
    double residual = params.cfo_hz - (double)hfs_vec_at(&cfo, n, fc) * half_rate / 4294967296.0;
    if (fabs(residual) > fabs(worst)) worst = residual;
  }
  printf("%s: worst residual carrier offset %.1f Hz over %ld locked heads%s (limit 450)\n", run,
         worst, counted, from_cycle > 0 ? " of the last lock" : "");
  return counted > 0 && fabs(worst) <= 450.0;
}

// One check of one seed, named check/seed so that a known failure can name it alone
// Every delivered frame against its generated frame. Each lock is placed by its best-fitting
// frame, so a relock that renumbers the frames is still followed. A frame may lose at most
// FRAME_LOSS_MAX against the double model of the same generated frame, and its wrong 64QAM
// decisions may not exceed what the double model's MER predicts for Gaussian noise by more than
// six standard deviations and a constant.
#define FRAME_LOSS_MAX 0.5
#define WRONG_SIGMAS 6.0
#define WRONG_SLACK 6.0
#define SCO_SHORT_MAX 0.15
#define LOCKS_MAX 8

static double wrong_limit(double mer_db, double *expected) {
  double sigma = sqrt(21.0 * pow(10.0, -mer_db / 10.0));
  double p = 1.75 * 0.5 * erfc(1.0 / (sigma * sqrt(2.0)));
  *expected = HFS_BODY_LEN * (1.0 - (1.0 - p) * (1.0 - p));
  return *expected + WRONG_SIGMAS * sqrt(*expected) + WRONG_SLACK;
}

static int decide(double v) {
  int level = 2 * (int)floor(v / 2.0) + 1;
  return level > 7 ? 7 : level < -7 ? -7 : level;
}

// Wrong decisions and the least-squares gain of one delivered frame against one generated frame
static int frame_decisions(const hfs_vec_t *carriers, long row, int exponent, const hfs_vec_t *sent,
                           int frame, double *gain) {
  int fi = hfs_vec_field(carriers, "i"), fq = hfs_vec_field(carriers, "q"), wrong = 0;
  double scale = hfs_qam64_norm() * sqrt((double)HFS_BODY_LEN) * ldexp(1.0, -exponent);
  double cross = 0, power = 0;
  for (int k = 0; k < HFS_BODY_LEN; k++) {
    long ref_row = (long)frame * HFS_BODY_LEN + k;
    int si = (int)hfs_vec_at(sent, ref_row, 2), sq = (int)hfs_vec_at(sent, ref_row, 3);
    double vi = hfs_vec_at(carriers, row + k, fi) / scale;
    double vq = hfs_vec_at(carriers, row + k, fq) / scale;
    cross += vi * si + vq * sq;
    power += (double)si * si + (double)sq * sq;
    if (decide(vi) != si || decide(vq) != sq) wrong++;
  }
  *gain = cross / power;
  return wrong;
}

// MER of one delivered frame against one generated frame after one least-squares complex gain
static double frame_gain_mer(const hfs_vec_t *carriers, long row, int exponent,
                             const hfs_vec_t *sent, int frame) {
  int fi = hfs_vec_field(carriers, "i"), fq = hfs_vec_field(carriers, "q");
  double scale = hfs_qam64_norm() * sqrt((double)HFS_BODY_LEN) * ldexp(1.0, -exponent);
  cplx cross = 0;
  double power = 0;
  for (int k = 0; k < HFS_BODY_LEN; k++) {
    long ref_row = (long)frame * HFS_BODY_LEN + k;
    cplx s = hfs_vec_at(sent, ref_row, 2) + I * hfs_vec_at(sent, ref_row, 3);
    cplx v = (hfs_vec_at(carriers, row + k, fi) + I * hfs_vec_at(carriers, row + k, fq)) / scale;
    cross += v * conj(s);
    power += creal(s * conj(s));
  }
  cplx gain = cross / power;
  double error = 0;
  for (int k = 0; k < HFS_BODY_LEN; k++) {
    long ref_row = (long)frame * HFS_BODY_LEN + k;
    cplx s = hfs_vec_at(sent, ref_row, 2) + I * hfs_vec_at(sent, ref_row, 3);
    cplx v = (hfs_vec_at(carriers, row + k, fi) + I * hfs_vec_at(carriers, row + k, fq)) / scale;
    error += pow(cabs(v - gain * s), 2);
  }
  double signal = pow(cabs(gain), 2) * power;
  return 10.0 * log10(signal / (error > 0 ? error : 1e-30));
}

// TRK_SCO at the first locked head against the integral the stimulus needs
static int prelock_sco(const char *run) {
  char gen[960];
  hfs_vec_t cfo;
  hfs_params_t params;
  snprintf(gen, sizeof gen, "%s/gen", run);
  if (load(&cfo, run, "top_cfo.txt") || hfs_params_read(gen, &params) != 0) return 0;
  if (cfo.records == 0) {
    printf("%s: no locked head\n", run);
    return 0;
  }
  int fs = hfs_vec_field(&cfo, "sco");
  double needed = TNCO_NOMINAL * params.sco_ppm * 1e-6;
  double at_lock = (double)hfs_vec_at(&cfo, 0, fs), settled = 0;
  long last = cfo.records < 8 ? cfo.records : 8;
  for (long n = cfo.records - last; n < cfo.records; n++) settled += hfs_vec_at(&cfo, n, fs);
  settled /= (double)last;
  double short_by = needed != 0 ? (needed - at_lock) / needed : 0;
  printf("%s: TRK_SCO %.0f at lock, %.0f over the last %ld locked heads, %.0f needed for %.3f "
         "ppm: %.1f %% short at lock (limit %.0f %%)\n",
         run, at_lock, settled, last, needed, params.sco_ppm, 100.0 * short_by,
         100.0 * SCO_SHORT_MAX);
  hfs_vec_free(&cfo);
  return fabs(short_by) <= SCO_SHORT_MAX;
}

// Lock entries from the state polls, the lock that delivered each frame, and the generated frame
// of each delivered frame, with each lock placed by the frame that fits its generated frame best
typedef struct {
  int locks;
  int lock_of[MAX_FRAMES];
  int placed[MAX_FRAMES];
  int generated[MAX_FRAMES];
} locks_t;

static void place_locks(const hfs_vec_t *carriers, const delivered_t *got, const hfs_vec_t *sent,
                        const hfs_vec_t *frames, const hfs_vec_t *polls, locks_t *out) {
  int ff = hfs_vec_field(frames, "frame"), fc = hfs_vec_field(frames, "first_cycle");
  int pc = hfs_vec_field(polls, "cycle"), ps = hfs_vec_field(polls, "state");
  long entry[LOCKS_MAX];
  out->locks = 0;
  for (long r = 0; r < polls->records && out->locks < LOCKS_MAX; r++)
    if (hfs_vec_at(polls, r, ps) == 6 && (r == 0 || hfs_vec_at(polls, r - 1, ps) != 6))
      entry[out->locks++] = (long)hfs_vec_at(polls, r, pc);
  for (int n = 0; n < got->count; n++) {
    long first = -1;
    for (long r = 0; r < frames->records; r++)
      if (hfs_vec_at(frames, r, ff) == got->index[n]) first = (long)hfs_vec_at(frames, r, fc);
    out->lock_of[n] = 0;
    for (int l = 1; l < out->locks; l++)
      if (first > entry[l]) out->lock_of[n] = l;
  }

  int base_n[LOCKS_MAX], base_g[LOCKS_MAX];
  for (int l = 0; l < out->locks; l++) {
    double best = -1e9;
    base_n[l] = -1;
    for (int n = 0; n < got->count; n++) {
      if (out->lock_of[n] != l) continue;
      double fit;
      int g = best_frame(carriers, got, n, sent, &fit);
      if (fit > best) {
        best = fit;
        base_n[l] = n;
        base_g[l] = g;
      }
    }
  }
  for (int n = 0; n < got->count; n++) {
    int l = out->lock_of[n];
    out->placed[n] = l < out->locks && base_n[l] >= 0;
    out->generated[n] = -1;
    if (out->placed[n])
      out->generated[n] = base_g[l] + (int16_t)(uint16_t)(got->index[n] - got->index[base_n[l]]);
  }
}

static int channel_frames_check(const char *run, int wanted, int last_lock_only,
                                frames_margin_t *margin) {
  char gen[960];
  hfs_vec_t carriers, sent, ref, frames, polls;
  delivered_t got;
  locks_t placing;
  snprintf(gen, sizeof gen, "%s/gen", run);
  if (load(&carriers, run, "top_carriers.txt") || load(&sent, gen, "carriers.txt") ||
      load(&ref, run, "ref.txt") || load(&frames, run, "top_frames.txt") ||
      load(&polls, run, "top_polls.txt"))
    return 0;
  delivered_frames(&carriers, &got);
  int frames_sent = (int)(sent.records / HFS_BODY_LEN);
  place_locks(&carriers, &got, &sent, &frames, &polls, &placing);
  int locks = placing.locks;

  int checked = 0, failed = 0, in_last = 0, first_counted = 0, first_covered = 0;
  double signal = 0, error = 0, ref_error = 0;
  for (int n = 0; n < got.count; n++) {
    int l = placing.lock_of[n];
    if (last_lock_only && l != locks - 1) continue;
    if (!placing.placed[n]) continue;
    int g = placing.generated[n];
    if (g < 0 || g >= frames_sent) {
      printf("frame %d of lock %d: generated frame %d outside the stimulus\n", got.index[n], l + 1,
             g);
      failed++;
      continue;
    }
    double s, e, gain, expected, model = ref_frame(&ref, g);
    frame_error(&carriers, got.first_row[n], got.exponent[n], &sent, g, &s, &e);
    int wrong = frame_decisions(&carriers, got.first_row[n], got.exponent[n], &sent, g, &gain);
    double mer = 10.0 * log10(s / e), limit = wrong_limit(model, &expected);
    int ok = model > -999 && mer >= model - FRAME_LOSS_MAX && wrong <= limit;
    printf("frame %d of lock %d (generated %d): MER %.3f dB, double model %.3f dB, gain %.4f, "
           "%d wrong decisions (%.1f expected, limit %.0f)%s\n",
           got.index[n], l + 1, g, mer, model, gain, wrong, expected, limit, ok ? "" : " FAIL");
    checked++;
    failed += !ok;
    if (l == locks - 1) in_last++;
    if (margin) {
      if (margin->frames == 0) {
        margin->first_index = got.index[n];
        margin->first_mer = mer;
        margin->first_model = model;
        margin->first_wrong = wrong;
        margin->first_limit = limit;
      }
      if (margin->frames == 0 || wrong - limit > margin->worst_wrong - margin->worst_limit) {
        margin->worst_index = got.index[n];
        margin->worst_wrong = wrong;
        margin->worst_limit = limit;
      }
      if (margin->frames == 0 || model - mer > margin->loss) {
        margin->loss_index = got.index[n];
        margin->loss = model - mer;
      }
      margin->frames++;
    }
    if (l == 0 && first_counted < wanted) {
      signal += s;
      error += e;
      if (model > -999) {
        ref_error += pow(10.0, -model / 10.0);
        first_covered++;
      }
      first_counted++;
    }
  }
  int pass = checked > 0 && failed == 0;
  printf("%s: %d locks, %d frames checked, %d outside the limits (MER at most %.2f dB below the "
         "double model, wrong decisions within its prediction), %d in the last lock\n",
         run, locks, checked, failed, FRAME_LOSS_MAX, in_last);
  if (last_lock_only) {
    if (in_last < wanted) printf("%s: %d frames in the last lock, %d wanted\n", run, in_last, wanted);
    pass = pass && locks >= 2 && in_last >= wanted;
  } else if (wanted > 0) {
    double loss = first_covered == wanted
                      ? -10.0 * log10(ref_error / wanted) - 10.0 * log10(signal / error)
                      : 99;
    printf("%s: loss %.3f dB over the first %d frames of the first lock (limit 0.25)\n", run, loss,
           wanted);
    pass = pass && loss <= 0.25;
  }
  hfs_vec_free(&carriers);
  hfs_vec_free(&sent);
  hfs_vec_free(&ref);
  hfs_vec_free(&frames);
  hfs_vec_free(&polls);
  return pass;
}

// The block marks every frame it delivers as valid, so a seed's first delivered frame is its first
// valid frame only if it and every frame after it keep their phase and order and meet the frame
// limits of the rotating seeds
static int eval_acq(const char *dir, int seeds, char **names) {
  int within = 0;
  for (int s = 0; s < seeds; s++) {
    int clean;
    long cycles;
    double frames;
    heads_result_t res;
    frames_margin_t margin = {0};
    char run[900];
    int loaded = seed_frames(dir, names[s], &cycles, &frames, &clean, &res);
    int placed = loaded && res.checked >= 1 &&
                 res.unmatched + res.wrong_phase + res.wrong_order == 0;
    snprintf(run, sizeof run, "%s/seed%s", dir, names[s]);
    int measured = loaded && res.delivered > 0;
    int limits = measured && channel_frames_check(run, 0, 0, &margin);
    if (margin.frames > 0)
      printf("seed %s: first frame %d at %.3f dB (double model %.3f dB) with %d wrong decisions "
             "(limit %.0f), least margin at frame %d with %d (limit %.0f), largest loss %.3f dB "
             "at frame %d (limit %.2f dB)\n",
             names[s], margin.first_index, margin.first_mer, margin.first_model,
             margin.first_wrong, margin.first_limit, margin.worst_index, margin.worst_wrong,
             margin.worst_limit, margin.loss, margin.loss_index, FRAME_LOSS_MAX);
    if (loaded && !placed)
      printf("seed %s: a delivered frame is misplaced, no valid frame\n", names[s]);
    if (measured && !limits)
      printf("seed %s: a delivered frame is outside its limits, no valid frame\n", names[s]);
    if (placed && limits && cycles >= 0 && frames <= 12.0 && clean) within++;
  }
  printf("top_acq: first valid frame within 12 frames in %d of %d seeds (limit 19 of 20)\n", within,
         seeds);
  return verdict(seeds == 20 && within >= 19, "top_acq");
}

// Every delivered frame against a fixed count of wrong decisions, which the double model of the
// true channel must meet on the same generated frame with a margin. The count applies only where
// the channel holds still from the frame's head to the next head, because every receiver that
// takes the body's channel from its two heads misses a step between them. The MER of both double
// models is printed beside it.
#define WRONG_MODEL_MARGIN 2.0

static int channel_still(const hfs_vec_t *channel, int frame) {
  int ff = hfs_vec_field(channel, "frame"), fa = hfs_vec_field(channel, "antenna");
  int fp = hfs_vec_field(channel, "path"), hr = hfs_vec_field(channel, "head_re");
  int hi = hfs_vec_field(channel, "head_im"), br = hfs_vec_field(channel, "body_re");
  int bi = hfs_vec_field(channel, "body_im");
  int found = 0;
  for (long r = 0; r < channel->records; r++) {
    if (hfs_vec_at(channel, r, ff) != frame) continue;
    for (long q = 0; q < channel->records; q++)
      if (hfs_vec_at(channel, q, ff) == frame + 1 &&
          hfs_vec_at(channel, q, fa) == hfs_vec_at(channel, r, fa) &&
          hfs_vec_at(channel, q, fp) == hfs_vec_at(channel, r, fp)) {
        cplx head = hfs_vec_at(channel, r, hr) + I * hfs_vec_at(channel, r, hi);
        cplx body = hfs_vec_at(channel, r, br) + I * hfs_vec_at(channel, r, bi);
        cplx next = hfs_vec_at(channel, q, hr) + I * hfs_vec_at(channel, q, hi);
        if (cabs(body - head) > 1e-3 * cabs(head) || cabs(next - head) > 1e-3 * cabs(head))
          return 0;
        found++;
      }
  }
  return found > 0;
}

static int channel_decisions(const char *run, int limit) {
  char gen[960];
  hfs_vec_t carriers, sent, ref, ref_true, frames, polls, channel;
  delivered_t got;
  locks_t placing;
  snprintf(gen, sizeof gen, "%s/gen", run);
  if (load(&carriers, run, "top_carriers.txt") || load(&sent, gen, "carriers.txt") ||
      load(&ref, run, "ref.txt") || load(&ref_true, run, "ref_true.txt") ||
      load(&frames, run, "top_frames.txt") || load(&polls, run, "top_polls.txt") ||
      load(&channel, gen, "channel.txt"))
    return 0;
  int ref_wrong = hfs_vec_find(&ref, "wrong"), true_wrong = hfs_vec_find(&ref_true, "wrong");
  if (ref_wrong < 0 || true_wrong < 0) {
    printf("%s: a double model gives no count of wrong decisions\n", run);
    return 0;
  }
  delivered_frames(&carriers, &got);
  place_locks(&carriers, &got, &sent, &frames, &polls, &placing);
  int frames_sent = (int)(sent.records / HFS_BODY_LEN);

  int checked = 0, failed = 0, counted = 0, most = 0, model_most = 0;
  double gain_mer_lowest = 1e9, gain_mer_sum = 0;
  for (int n = 0; n < got.count; n++) {
    int g = placing.generated[n];
    if (!placing.placed[n] || g < 0 || g >= frames_sent) {
      printf("frame %d of lock %d: no generated frame\n", got.index[n], placing.lock_of[n] + 1);
      failed++;
      continue;
    }
    double s, e, gain;
    frame_error(&carriers, got.first_row[n], got.exponent[n], &sent, g, &s, &e);
    int wrong = frame_decisions(&carriers, got.first_row[n], got.exponent[n], &sent, g, &gain);

    double gain_mer = frame_gain_mer(&carriers, got.first_row[n], got.exponent[n], &sent, g);
    if (gain_mer < gain_mer_lowest) gain_mer_lowest = gain_mer;
    gain_mer_sum += pow(10.0, -gain_mer / 10.0);
    double mer = 10.0 * log10(s / e), model = ref_frame(&ref, g), truth = ref_frame(&ref_true, g);
    int model_wrong = -1, truth_wrong = -1;
    for (long r = 0; r < ref.records; r++)
      if (hfs_vec_at(&ref, r, 0) == g) model_wrong = (int)hfs_vec_at(&ref, r, ref_wrong);
    for (long r = 0; r < ref_true.records; r++)
      if (hfs_vec_at(&ref_true, r, 0) == g)
        truth_wrong = (int)hfs_vec_at(&ref_true, r, true_wrong);
    int still = channel_still(&channel, g);
    int basis = !still || (truth_wrong >= 0 && truth_wrong * WRONG_MODEL_MARGIN <= limit);
    int ok = basis && (!still || wrong <= limit);
    printf("frame %d of lock %d (generated %d): MER %.3f dB (%.3f dB after one complex gain), "
           "double model %.3f dB, true channel %.3f dB, gain %.4f, %d wrong decisions (double "
           "model %d, true channel %d, limit %d)%s%s%s\n",
           got.index[n], placing.lock_of[n] + 1, g, mer, gain_mer, model, truth, gain, wrong,
           model_wrong, truth_wrong, limit, still ? "" : ", channel steps, no count limit",
           basis ? "" : ", limit not met by the true-channel model", ok ? "" : " FAIL");
    checked++;
    failed += !ok;
    if (!still) continue;
    counted++;
    if (wrong > most) most = wrong;
    if (truth_wrong > model_most) model_most = truth_wrong;
  }
  printf("%s: %d locks, %d frames checked, %d of them on a still channel, %d outside the limit "
         "(at most %d wrong decisions, at least %.1f times the true-channel model's), most wrong "
         "decisions %d, true-channel model at most %d\n",
         run, placing.locks, checked, counted, failed, limit, WRONG_MODEL_MARGIN, most, model_most);
  if (checked > 0)
    printf("%s: MER after one complex gain per frame %.3f dB over the %d frames checked, lowest "
           "%.3f dB (figures only)\n",
           run, -10.0 * log10(gain_mer_sum / checked), checked, gain_mer_lowest);
  hfs_vec_free(&carriers);
  hfs_vec_free(&sent);
  hfs_vec_free(&ref);
  hfs_vec_free(&ref_true);
  hfs_vec_free(&frames);
  hfs_vec_free(&polls);
  hfs_vec_free(&channel);
  return counted > 0 && failed == 0;
}

// Far paths of the stimulus against the delays that the scan publishes. Every path past L - m
// must be published within one symbol, and nothing else, at the heads of every delivered frame
// and of the frame after it. Between the publication that the first delivered frame relies on
// and that frame's head, FAR_SETTLE heads must measure the far slots. A path between the last
// near lag and the first far lag counts as past L - m too, because half of its pulse lies on
// the far lag and wraps in the circular estimate. It may be published at either of the two.
#define ECHO_MARGIN 20
#define FAR_SETTLE 4
#define FAR_REACH 1.0

static int pn_length(const char *gen) {
  char path[1024], key[64];
  double value;
  int length = 0;
  snprintf(path, sizeof path, "%s/params.txt", gen);
  FILE *file = fopen(path, "r");
  if (!file) return 0;
  while (fscanf(file, "%63s", key) == 1)
    if (strcmp(key, "pn_len") == 0 && fscanf(file, "%lf", &value) == 1) length = (int)value;
  fclose(file);
  return length;
}

static int far_covered(const hfs_vec_t *far, long row, const double *wanted, int count) {
  if (row < 0) return 0;
  int fv = hfs_vec_field(far, "valid");
  int valid = (int)hfs_vec_at(far, row, fv);
  for (int w = 0; w < count; w++) {
    int found = 0;
    for (int j = 0; j < 4; j++) {
      double delay = (double)hfs_vec_at(far, row, fv + 1 + j);
      if ((valid >> j & 1) && fabs(delay - wanted[w]) <= FAR_REACH) found = 1;
    }
    if (!found) return 0;
  }
  for (int j = 0; j < 4; j++) {
    if (!(valid >> j & 1)) continue;
    int near = 0;
    double delay = (double)hfs_vec_at(far, row, fv + 1 + j);
    for (int w = 0; w < count; w++)
      if (fabs(delay - wanted[w]) <= FAR_REACH) near = 1;
    if (!near) return 0;
  }
  return 1;
}

// Last change of the published list at or before a cycle
static long far_row_at(const hfs_vec_t *far, long cycle) {
  int fc = hfs_vec_field(far, "cycle");
  long row = -1;
  for (long r = 0; r < far->records && hfs_vec_at(far, r, fc) <= cycle; r++) row = r;
  return row;
}

static long event_cycle(const hfs_vec_t *events, int frame) {
  int fc = hfs_vec_field(events, "cycle"), ff = hfs_vec_field(events, "frame");
  for (long r = 0; r < events->records; r++)
    if ((uint16_t)hfs_vec_at(events, r, ff) == (uint16_t)frame) return (long)hfs_vec_at(events, r, fc);
  return -1;
}

static int channel_far_placed(const char *run) {
  char gen[960];
  hfs_vec_t carriers, events, far;
  hfs_params_t params;
  delivered_t got;
  snprintf(gen, sizeof gen, "%s/gen", run);
  if (load(&carriers, run, "top_carriers.txt") || load(&events, run, "top_events.txt") ||
      load(&far, run, "top_far.txt"))
    return 0;
  int length = pn_length(gen);
  if (hfs_params_read(gen, &params) != 0 || length == 0) {
    printf("%s: no generator parameters\n", run);
    return 0;
  }
  double wanted[8];
  int count = 0;
  for (int p = 0; p < params.antenna_paths[0]; p++)
    if (params.delay[0][p] > length - ECHO_MARGIN - 1) wanted[count++] = params.delay[0][p];
  if (count == 0 || count > 4) {
    printf("%s: %d paths past L - m in the stimulus, 1 to 4 wanted\n", run, count);
    return 0;
  }
  if (delivered_frames(&carriers, &got) == 0) {
    printf("%s: no delivered frame\n", run);
    return 0;
  }

  int failed = 0;
  for (int n = 0; n < got.count; n++)
    for (int next = 0; next < 2; next++) {
      long at = event_cycle(&events, got.index[n] + next);
      if (at < 0) {
        printf("frame %d: no event of frame %d\n", got.index[n], got.index[n] + next);
        failed++;
      } else if (!far_covered(&far, far_row_at(&far, at), wanted, count)) {
        printf("frame %d: the far paths are not published at the head of frame %d FAIL\n",
               got.index[n], got.index[n] + next);
        failed++;
      }
    }

  // Heads between the publication and the first delivered head
  int fc = hfs_vec_field(&far, "cycle"), ec = hfs_vec_field(&events, "cycle");
  long first = event_cycle(&events, got.index[0]), since = -1;
  long row = first >= 0 ? far_row_at(&far, first) : -1;
  if (far_covered(&far, row, wanted, count)) {
    while (row > 0 && far_covered(&far, row - 1, wanted, count)) row--;
    since = (long)hfs_vec_at(&far, row, fc);
  }
  int heads = 0, lock_heads = 0;
  for (long r = 0; r < events.records; r++) {
    long cycle = (long)hfs_vec_at(&events, r, ec);
    if (cycle >= first) break;
    lock_heads++;
    if (since >= 0 && cycle > since) heads++;
  }
  int settled = since >= 0 && heads >= FAR_SETTLE;
  printf("%s: first delivered frame %d after %d frame events; ", run, got.index[0], lock_heads);
  if (since >= 0)
    printf("far paths published at cycle %ld, %d heads before the first delivered head (at least "
           "%d)%s\n",
           since, heads, FAR_SETTLE, settled ? "" : " FAIL");
  else
    printf("far paths not published at its head FAIL\n");
  printf("%s: %d delivered frames, %d heads without every far path of", run, got.count, failed);
  for (int w = 0; w < count; w++) printf(" %.2f", wanted[w]);
  printf(" published within %.0f symbol\n", FAR_REACH);
  hfs_vec_free(&carriers);
  hfs_vec_free(&events);
  hfs_vec_free(&far);
  return settled && failed == 0;
}

static int seed_check(int pass, const char *check, const char *seed) {
  char what[96];
  snprintf(what, sizeof what, "%s/%s", check, seed);
  return verdict(pass, what) == 0;
}

static int eval_channel(const char *dir, const char *kind, int wanted, int seeds, char **names) {
  int passed = 0;
  for (int s = 0; s < seeds; s++) {
    char run[900];
    const char *seed = names[s];
    snprintf(run, sizeof run, "%s/seed%s", dir, seed);
    int ok = seed_check(channel_seed_passed(dir, seed), "run", seed);

    // A clean span run may leave one false lock by the alias rule, so only its last lock counts
    long from_cycle = 0;
    if (strcmp(kind, "span") == 0 && (from_cycle = last_lock_cycle(run)) < 0) {
      printf("seed %s: no entry into lock in top_polls.txt\n", seed);
      ok = seed_check(0, "lock", seed) && ok;
    }
    ok = seed_check(channel_cfo(run, from_cycle), "cfo", seed) && ok;

    // Figures of the kind, each with its own verdict
    double loss = 1e9;
    int noise_over = 1, placed;
    int echo = strcmp(kind, "echo") == 0, echo_long = strcmp(kind, "echolong") == 0;
    if (strcmp(kind, "mer") == 0 || strcmp(kind, "every") == 0) {
      placed = channel_mer(run, wanted, strcmp(kind, "every") == 0, &loss);
      ok = seed_check(placed, "frames", seed) && ok;
      ok = seed_check(placed && loss <= 0.25, "mer_loss", seed) && ok;
    }
    if (strcmp(kind, "prepath") == 0)
      ok = seed_check(channel_prepath(run, wanted), "prepath", seed) && ok;
    if (strcmp(kind, "switch") == 0)
      ok = seed_check(channel_switch(run, wanted), "switch", seed) && ok;
    if (strcmp(kind, "frames") == 0 || strcmp(kind, "prelock") == 0)
      ok = seed_check(channel_frames_check(run, wanted, 0, NULL), "frames", seed) && ok;
    if (strcmp(kind, "prelock") == 0) ok = seed_check(prelock_sco(run), "sco", seed) && ok;
    if (strcmp(kind, "relock") == 0)
      ok = seed_check(channel_frames_check(run, wanted, 1, NULL), "frames", seed) && ok;
    if (strcmp(kind, "decisions") == 0 || strcmp(kind, "placed") == 0)
      ok = seed_check(channel_decisions(run, wanted), "frames", seed) && ok;
    if (strcmp(kind, "placed") == 0)
      ok = seed_check(channel_far_placed(run), "placed", seed) && ok;
    if (echo || echo_long) {
      placed = channel_echo(run, wanted, 1, 8, echo_long ? 17 : 0, echo_long ? 24 : -1, &loss,
                            &noise_over);
      ok = seed_check(placed, "frames", seed) && ok;
      ok = seed_check(placed && loss <= 0.25, "mer_loss", seed) && ok;
      ok = seed_check(placed && noise_over == 0, "noise_var", seed) && ok;
    }
    printf("seed %s: %s\n", seed, ok ? "passed" : "failed");
    passed += ok;
  }
  printf("%s: %d of %d seeds passed\n", dir, passed, seeds);
  if (seeds == 0) return verdict(0, kind);
  return passed == seeds ? 0 : 1;
}

// CIR snapshot read over APB against the channel-estimate beats of the same head
static int eval_snapshot(const char *run) {
  char chest[1024];
  hfs_vec_t snap, pass, out;
  snprintf(chest, sizeof chest, "%s/chest", run);
  if (load(&snap, run, "top_snapshot.txt") || load(&pass, chest, "chest_pass.txt") ||
      load(&out, chest, "chest_out.txt"))
    return verdict(0, "top_snapshot: missing files");
  int sf = hfs_vec_field(&snap, "frame"), sa = hfs_vec_field(&snap, "antenna");
  int si = hfs_vec_field(&snap, "index"), sp = hfs_vec_field(&snap, "pos");
  int sr = hfs_vec_field(&snap, "re"), sm = hfs_vec_field(&snap, "im");
  int pseq = hfs_vec_field(&pass, "seq"), pframe = hfs_vec_field(&pass, "frame");
  int oseq = hfs_vec_field(&out, "seq"), okind = hfs_vec_field(&out, "kind");
  int oant = hfs_vec_field(&out, "antenna"), oidx = hfs_vec_field(&out, "index");
  int opos = hfs_vec_field(&out, "pos"), ore = hfs_vec_field(&out, "re");
  int oim = hfs_vec_field(&out, "im");
  long compared = 0, mismatches = 0;
  int snapshots = 0;
  for (long row = 0; row < snap.records; row++) {
    if (hfs_vec_at(&snap, row, si) != 0) continue;
    long frame = (long)hfs_vec_at(&snap, row, sf), antenna = (long)hfs_vec_at(&snap, row, sa);
    long seq = -1, taps = 0, held = 0;
    snapshots++;
    for (long p = 0; p < pass.records; p++)
      if (hfs_vec_at(&pass, p, pframe) == frame) seq = (long)hfs_vec_at(&pass, p, pseq);
    for (long r = row; r < snap.records && hfs_vec_at(&snap, r, sf) == frame &&
                       hfs_vec_at(&snap, r, sa) == antenna;
         r++)
      held++;
    for (long o = 0; seq >= 0 && o < out.records; o++) {
      if (hfs_vec_at(&out, o, oseq) != seq || hfs_vec_at(&out, o, okind) != 0 ||
          hfs_vec_at(&out, o, oant) != antenna)
        continue;
      long k = (long)hfs_vec_at(&out, o, oidx), r = row + k;
      taps++;
      compared++;
      if (k >= held || hfs_vec_at(&snap, r, sp) != hfs_vec_at(&out, o, opos) ||
          hfs_vec_at(&snap, r, sr) != hfs_vec_at(&out, o, ore) ||
          hfs_vec_at(&snap, r, sm) != hfs_vec_at(&out, o, oim)) {
        printf("frame %ld antenna %ld tap %ld differs from the channel estimate\n", frame, antenna,
               k);
        mismatches++;
      }
    }
    printf("frame %ld antenna %ld: %ld taps in the snapshot, %ld from the channel estimate (pass "
           "%ld)\n",
           frame, antenna, held, taps, seq);
    if (seq < 0 || taps != held) mismatches++;
  }
  printf("top_snapshot: %d snapshots, %ld taps compared, %ld mismatches\n", snapshots, compared,
         mismatches);
  return verdict(snapshots > 0 && compared > 0 && mismatches == 0, "top_snapshot");
}

// Reset of one domain in mid-traffic
#define RESET_SLACK 64
#define RESET_LOSS_MAX 0.25
#define RESET_AFTER_MIN 4
#define POP_RUN 16
#define FLUSH_EDGE_FIRST 3
#define FLUSH_EDGE_LAST 20
#define FLUSH_DC_OFFSET 2

typedef struct {
  int count, partial;
  int index[MAX_FRAMES], exponent[MAX_FRAMES];
  long first_row[MAX_FRAMES];
} whole_t;

// Whole frames only: a frame cut by a core reset leaves a run of carriers without its end
static void whole_frames(const hfs_vec_t *carriers, whole_t *out) {
  int fk = hfs_vec_field(carriers, "k"), ff = hfs_vec_field(carriers, "frame");
  int fe = hfs_vec_field(carriers, "exponent");
  out->count = out->partial = 0;
  long row = 0;
  while (row < carriers->records) {
    if (hfs_vec_at(carriers, row, fk) != 0) {
      row++;
      continue;
    }
    int64_t frame = hfs_vec_at(carriers, row, ff);
    long k = 1;
    while (row + k < carriers->records && k < HFS_BODY_LEN &&
           hfs_vec_at(carriers, row + k, fk) == k && hfs_vec_at(carriers, row + k, ff) == frame)
      k++;
    if (k == HFS_BODY_LEN && out->count < MAX_FRAMES) {
      out->index[out->count] = (int)frame;
      out->exponent[out->count] = (int)hfs_vec_at(carriers, row, fe);
      out->first_row[out->count] = row;
      out->count++;
    } else if (k < HFS_BODY_LEN) {
      out->partial++;
    }
    row += k;
  }
}

// Pop position whose next POP_RUN words are ADC samples from `edge` on, each within one LSB
// of a DC offset that may step by one LSB per sample. Unless `first_offset` is negative, the
// offset of the first word may be at most that many LSB.
static int run_matches(const int64_t *pre, const int64_t *pim, long j, const int64_t *xre,
                       const int64_t *xim, long e, int first_offset) {
  int64_t dre = pre[j] - xre[e], dim = pim[j] - xim[e];
  if (first_offset >= 0 && (llabs(dre) > first_offset || llabs(dim) > first_offset)) return 0;
  for (int m = 1; m < POP_RUN; m++) {
    int64_t nre = pre[j + m] - xre[e + m], nim = pim[j + m] - xim[e + m];
    if (llabs(nre - dre) > 1 || llabs(nim - dim) > 1) return 0;
    dre = nre;
    dim = nim;
  }
  return 1;
}

static long find_run(const int64_t *pre, const int64_t *pim, long from, long pops,
                     const int64_t *xre, const int64_t *xim, long e) {
  for (long j = from; j + POP_RUN <= pops; j++)
    if (run_matches(pre, pim, j, xre, xim, e, -1)) return j;
  return -1;
}

typedef struct {
  long count;
  int64_t *re[2], *im[2];
  long brk_count[2], brk_at[2][4];
} pops_t;

static int load_pops(const char *run, int antennas, pops_t *pops) {
  char dir[1024];
  hfs_vec_t in;
  snprintf(dir, sizeof dir, "%s/rsmp", run);
  memset(pops, 0, sizeof *pops);
  if (load(&in, dir, "rsmp_in.txt")) return -1;
  int fi = hfs_vec_field(&in, "i"), fa = hfs_vec_field(&in, "antenna");
  int fr = hfs_vec_field(&in, "re"), fm = hfs_vec_field(&in, "im"), fb = hfs_vec_field(&in, "brk");
  for (int a = 0; a < antennas; a++) {
    pops->re[a] = calloc((size_t)in.records + 1, sizeof(int64_t));
    pops->im[a] = calloc((size_t)in.records + 1, sizeof(int64_t));
  }
  long n[2] = {0, 0};
  int64_t last_i = -1;
  for (long r = 0; r < in.records; r++) {
    int a = (int)hfs_vec_at(&in, r, fa);
    if (a < 0 || a >= antennas) continue;
    if (a == 0 && hfs_vec_at(&in, r, fi) < last_i) {
      printf("top_eval: the pop numbering restarts at record %ld\n", r);
      hfs_vec_free(&in);
      return -1;
    }
    if (a == 0) last_i = hfs_vec_at(&in, r, fi);
    pops->re[a][n[a]] = hfs_vec_at(&in, r, fr);
    pops->im[a][n[a]] = hfs_vec_at(&in, r, fm);
    if (hfs_vec_at(&in, r, fb)) {
      if (pops->brk_count[a] < 4) pops->brk_at[a][pops->brk_count[a]] = n[a];
      pops->brk_count[a]++;
    }
    n[a]++;
  }
  pops->count = n[0];
  for (int a = 1; a < antennas; a++)
    if (n[a] != n[0]) {
      printf("top_eval: %ld pops of antenna %d against %ld of antenna 0\n", n[a], a, n[0]);
      hfs_vec_free(&in);
      return -1;
    }
  hfs_vec_free(&in);
  return 0;
}

// ADC samples of one logged window, indexed by edge (edge 0 unused)
static long load_window(const char *run, int window, int antennas, int64_t *re[2],
                        int64_t *im[2]) {
  hfs_vec_t adc;
  if (load(&adc, run, "top_adc.txt")) return -1;
  int fw = hfs_vec_field(&adc, "window"), fe = hfs_vec_field(&adc, "edge");
  long edges = 0;
  for (long r = 0; r < adc.records; r++)
    if (hfs_vec_at(&adc, r, fw) == window && hfs_vec_at(&adc, r, fe) > edges)
      edges = (long)hfs_vec_at(&adc, r, fe);
  for (int a = 0; a < antennas; a++) {
    char name[16];
    re[a] = calloc((size_t)edges + POP_RUN + 1, sizeof(int64_t));
    im[a] = calloc((size_t)edges + POP_RUN + 1, sizeof(int64_t));
    snprintf(name, sizeof name, "re%d", a);
    int fr = hfs_vec_field(&adc, name);
    snprintf(name, sizeof name, "im%d", a);
    int fm = hfs_vec_field(&adc, name);
    for (long r = 0; r < adc.records; r++)
      if (hfs_vec_at(&adc, r, fw) == window) {
        long e = (long)hfs_vec_at(&adc, r, fe);
        re[a][e] = hfs_vec_at(&adc, r, fr);
        im[a][e] = hfs_vec_at(&adc, r, fm);
      }
  }
  hfs_vec_free(&adc);
  return edges;
}

// The first word popped after the ADC reset carries the break mark and is a sample taken after
// the front end left reset (edge 3 on), before the flush handshake could have ended, and no
// word is lost after it. The DC loop restarts from 0 at the reset, but it runs as soon as the
// configuration word arrives, which can be before the flush ends. Over the at most 17 samples
// until then its offset (acc >> 15) stays within -2 to 1, so the first word may differ from
// its sample by up to 2 LSB.
static int check_first_word(const char *run, int antennas) {
  pops_t pops;
  int64_t *xre[2], *xim[2];
  int ok = 1;
  if (load_pops(run, antennas, &pops)) return 0;
  long edges = load_window(run, 1, antennas, xre, xim);
  if (edges < 64) {
    printf("top_reset: %ld ADC samples logged after the release\n", edges);
    return 0;
  }
  long first_edge[2] = {-1, -1};
  for (int a = 0; a < antennas; a++) {
    if (pops.brk_count[a] != 2) {
      printf("top_reset: antenna %d: %ld words with the break mark, 2 expected (power-on and the "
             "reset)\n",
             a, pops.brk_count[a]);
      ok = 0;
      continue;
    }
    long j = pops.brk_at[a][1];
    if (j + POP_RUN > pops.count) {
      printf("top_reset: antenna %d: too few words after the break\n", a);
      ok = 0;
      continue;
    }
    for (long e = 1; e + POP_RUN <= edges && first_edge[a] < 0; e++)
      if (run_matches(pops.re[a], pops.im[a], j, xre[a], xim[a], e, FLUSH_DC_OFFSET))
        first_edge[a] = e;
    if (first_edge[a] < 0) {
      printf("top_reset: antenna %d: the first word after the break (%lld %lld) is no sample of "
             "the %ld edges after the release\n",
             a, (long long)pops.re[a][j], (long long)pops.im[a][j], edges);
      ok = 0;
      continue;
    }
    printf("top_reset: antenna %d: the first word after the break is the sample of ADC edge %ld "
           "after the release (limits %d to %d), %lld %lld LSB off it, the next %d follow "
           "without a gap\n",
           a, first_edge[a], FLUSH_EDGE_FIRST, FLUSH_EDGE_LAST,
           (long long)(pops.re[a][j] - xre[a][first_edge[a]]),
           (long long)(pops.im[a][j] - xim[a][first_edge[a]]), POP_RUN - 1);
    if (first_edge[a] < FLUSH_EDGE_FIRST || first_edge[a] > FLUSH_EDGE_LAST) ok = 0;
  }
  if (antennas == 2 && first_edge[0] != first_edge[1]) {
    printf("top_reset: the antennas start at edges %ld and %ld\n", first_edge[0], first_edge[1]);
    ok = 0;
  }
  return ok;
}

// Summed MER of some delivered frames against their generated frames and the double model
static int segment_loss(const char *name, const hfs_vec_t *carriers, const whole_t *got,
                        const int *gen_of, int from, int to, const hfs_vec_t *sent,
                        const hfs_vec_t *ref, int limited, double *loss) {
  double signal = 0, error = 0, ref_error = 0;
  int covered = 0;
  for (int n = from; n < to; n++) {
    double s, e;
    frame_error(carriers, got->first_row[n], got->exponent[n], sent, gen_of[n], &s, &e);
    signal += s;
    error += e;
    for (long r = 0; r < ref->records; r++)
      if (hfs_vec_at(ref, r, 0) == gen_of[n]) {
        ref_error += pow(10.0, -hfs_vec_at(ref, r, 1) / 10000.0);
        covered++;
      }
  }
  if (covered != to - from || to <= from) {
    printf("top_reset: the double model covers %d of the %d frames %s the reset\n", covered,
           to - from, name);
    return 0;
  }
  double mer = 10.0 * log10(signal / error), ref_mer = -10.0 * log10(ref_error / covered);
  *loss = ref_mer - mer;
  printf("top_reset: %d frames %s the reset: MER %.3f dB, double model %.3f dB, loss %.3f dB",
         to - from, name, mer, ref_mer, *loss);
  printf(limited ? " (limit %.2f)\n" : " (figure only)\n", RESET_LOSS_MAX);
  return !limited || *loss <= RESET_LOSS_MAX;
}

static int eval_reset(const char *run) {
  char gen[1024];
  hfs_vec_t carriers, frames, resets, sent, gen_frames, ref;
  hfs_pn_t pn;
  hfs_params_t params;
  int phase_first;
  whole_t got;
  snprintf(gen, sizeof gen, "%s/gen", run);
  if (load(&carriers, run, "top_carriers.txt") || load(&frames, run, "top_frames.txt") ||
      load(&resets, run, "top_resets.txt") || load(&sent, gen, "carriers.txt") ||
      load(&gen_frames, gen, "frames.txt") || load(&ref, run, "ref.txt") ||
      hfs_pn_read(gen, &pn, &phase_first) != 0 || hfs_params_read(gen, &params) != 0)
    return verdict(0, "top_reset: missing files");
  if (resets.records != 1) return verdict(0, "top_reset: one reset record expected");
  int core = (int)hfs_vec_at(&resets, 0, hfs_vec_field(&resets, "core"));
  long assert_cycle = (long)hfs_vec_at(&resets, 0, hfs_vec_field(&resets, "assert_cycle"));
  long release_cycle = (long)hfs_vec_at(&resets, 0, hfs_vec_field(&resets, "release_cycle"));
  double lost_from = hfs_vec_at(&resets, 0, hfs_vec_field(&resets, "assert_sample")) *
                     HFS_SYMBOL_RATE / HFS_ADC_RATE;
  double lost_to = hfs_vec_at(&resets, 0, hfs_vec_field(&resets, "release_sample")) *
                   HFS_SYMBOL_RATE / HFS_ADC_RATE;
  const char *kind = core ? "core" : "ADC";
  int head = hfs_head_len(&pn), ft0 = hfs_vec_field(&gen_frames, "t0");
  int fcycle = hfs_vec_field(&frames, "first_cycle");
  int ok = 1;

  whole_frames(&carriers, &got);
  if (got.count != frames.records) {
    printf("top_reset: %d whole frames among the carriers, %ld in the frame list\n", got.count,
           frames.records);
    return verdict(0, "top_reset");
  }
  printf("top_reset: %s reset, samples %.0f to %.0f symbols lost, %d whole frames, %d cut\n",
         kind, lost_from, lost_to, got.count, got.partial);
  if (got.partial > core) {
    printf("top_reset: %d frames without their end, at most %d allowed\n", got.partial, core);
    ok = 0;
  }

  // Which generated frame each delivered frame carries, and which side of the reset it is on
  int gen_of[MAX_FRAMES], before = 0, after_first = -1;
  for (int n = 0; n < got.count; n++) {
    double mer;
    long start = (long)hfs_vec_at(&frames, n, fcycle);
    delivered_t one = {.count = 1};
    one.index[0] = got.index[n];
    one.exponent[0] = got.exponent[n];
    one.first_row[0] = got.first_row[n];
    gen_of[n] = best_frame(&carriers, &one, 0, &sent, &mer);
    long t0 = (long)hfs_vec_at(&gen_frames, gen_of[n], ft0);
    double span_from = t0 - RESET_SLACK, span_to = t0 + 2 * head + HFS_BODY_LEN + RESET_SLACK;
    const char *side = start < (long)assert_cycle ? "before" : "after";
    printf("frame %d at cycle %ld (%s): generated frame %d at %.2f dB, symbols %.0f to %.0f\n",
           got.index[n], start, side, gen_of[n], mer, span_from, span_to);
    if (mer < MATCH_DB) {
      printf("top_reset: frame %d matches no generated frame\n", got.index[n]);
      ok = 0;
    }
    if (start < (long)assert_cycle) {
      before = n + 1;
      if (span_to > lost_from) {
        printf("top_reset: frame %d was sent after the reset began but reaches past it\n",
               got.index[n]);
        ok = 0;
      }
    } else {
      if (after_first < 0) after_first = n;
      if (start < release_cycle) {
        printf("top_reset: frame %d started while the %s domain was in reset\n", got.index[n],
               kind);
        ok = 0;
      }
      if (span_from < lost_to) {
        printf("top_reset: frame %d spans the samples lost to the reset\n", got.index[n]);
        ok = 0;
      }
    }
  }
  if (before < 2 || after_first < 0 || got.count - after_first < RESET_AFTER_MIN) {
    printf("top_reset: %d frames before and %d after the reset, at least 2 and %d needed\n",
           before, after_first < 0 ? 0 : got.count - after_first, RESET_AFTER_MIN);
    return verdict(0, "top_reset");
  }

  // One lock on either side: indices and generated frames step together
  for (int n = 1; n < got.count; n++) {
    if (n == after_first) continue;
    int step = (int)(uint16_t)(got.index[n] - got.index[n - 1]);
    if (gen_of[n] - gen_of[n - 1] != step) {
      printf("top_reset: frame %d follows frame %d, generated frames %d and %d\n", got.index[n],
             got.index[n - 1], gen_of[n], gen_of[n - 1]);
      ok = 0;
    }
  }

  // Across the reset
  int last = after_first - 1;
  int index_step = (int)(uint16_t)(got.index[after_first] - got.index[last]);
  int gen_step = gen_of[after_first] - gen_of[last];
  if (core) {
    // The count of frame events restarts, so the first frame of the new lock takes the index
    // that the first frame after power-on took
    printf("top_reset: first frame after the core reset %d, after power-on %d\n",
           got.index[after_first], got.index[0]);
    if (got.index[after_first] != got.index[0]) ok = 0;
  } else {
    // Heads received whole before the break had their events, and their frames were discarded
    int heads = 0;
    for (int h = gen_of[last] + 1; h < gen_frames.records; h++)
      if (hfs_vec_at(&gen_frames, h, ft0) + head + RESET_SLACK <= lost_from) heads++;
    printf("top_reset: index step %d across the break over %d generated frames, %d heads "
           "received before it (step at least %d and at most %d)\n",
           index_step, gen_step, heads, heads + 1, gen_step - 1);
    if (index_step < heads + 1 || index_step > gen_step - 1) ok = 0;
  }

  // The limit holds for the frames after the reset. The two or three first locked frames before
  // it give a figure only, because the target is set over 8 locked frames, which top_mer
  // measures in the same setting.
  double loss;
  ok = segment_loss("before", &carriers, &got, gen_of, 0, before, &sent, &ref, 0, &loss) && ok;
  ok = segment_loss("after", &carriers, &got, gen_of, after_first, got.count, &sent, &ref, 1,
                    &loss) &&
       ok;
  if (!core) ok = check_first_word(run, params.antennas) && ok;
  return verdict(ok, core ? "top_reset_core frames" : "top_reset_adc frames");
}

// OVERFLOW_COUNT counts the core cycles in which an overflow pulse of any antenna arrives. Both
// ends of the logged window run at the nominal clock, so the drops of an antenna are the
// samples offered between two aligned points less the words popped between them. With one
// antenna the count equals its drops. Two antennas drop the same samples, and the two pulses of
// one sample may land in one core cycle or in two, so the count lies between N and 2N.
static int eval_overflow(const char *run, int antennas) {
  pops_t pops;
  int64_t *xre[2], *xim[2];
  hfs_vec_t counts;
  if (load(&counts, run, "top_overflow.txt") || load_pops(run, antennas, &pops))
    return verdict(0, "top_overflow: missing files");
  long edges = load_window(run, 2, antennas, xre, xim);
  long counted = (long)(hfs_vec_at(&counts, 0, 1) - hfs_vec_at(&counts, 0, 0));
  long first = 1, end = edges - 100 - POP_RUN, dropped[2] = {0, 0};
  int ok = edges > 4000;
  for (int a = 0; a < antennas && ok; a++) {
    long j_first = find_run(pops.re[a], pops.im[a], 0, pops.count, xre[a], xim[a], first);
    long j_end = j_first < 0 ? -1
                             : find_run(pops.re[a], pops.im[a], j_first, pops.count, xre[a],
                                        xim[a], end);
    if (j_first < 0 || j_end < 0) {
      printf("top_overflow: antenna %d: window edge %ld not found among the popped words\n", a,
             j_first < 0 ? first : end);
      ok = 0;
      continue;
    }
    long lost = (end - first) - (j_end - j_first);
    printf("top_overflow: antenna %d: %ld samples offered, %ld popped, %ld dropped\n", a,
           end - first, j_end - j_first, lost);
    if (lost < 0) ok = 0;
    dropped[a] = lost;
  }
  long least = dropped[0], most = antennas * dropped[0];
  if (antennas == 2 && dropped[1] != dropped[0]) {
    printf("top_overflow: the antennas dropped %ld and %ld samples\n", dropped[0], dropped[1]);
    ok = 0;
  }
  printf("top_overflow: %ld samples dropped per antenna, OVERFLOW_COUNT rose by %ld (allowed %ld "
         "to %ld)\n",
         dropped[0], counted, least, most);
  return verdict(ok && dropped[0] > 0 && counted >= least && counted <= most, "top_overflow");
}

// IQ hold against the generated heads. The loop is held from the start until the lock, runs
// for a while after it, and is held over every head from then on. Every head before the end of
// the run must be held from `margin` symbols before its first symbol to `margin` symbols after
// its last, in one stretch, and the edges are reported for the heads after the release.
static int eval_iq_hold(const char *run, double margin, int heads_min) {
  char gen[1024];
  hfs_vec_t log;
  hfs_params_t params;
  snprintf(gen, sizeof gen, "%s/gen", run);
  if (load(&log, run, "top_iq_hold.txt") || hfs_params_read(gen, &params) != 0)
    return verdict(0, "top_iq_hold: missing files");
  int fs = hfs_vec_field(&log, "sample"), fh = hfs_vec_field(&log, "held");
  if (fs < 0 || fh < 0 || log.records < 2) return verdict(0, "top_iq_hold: no hold logged");
  if (strcmp(params.rate, "adc") != 0) return verdict(0, "top_iq_hold: stimulus not at the ADC rate");

  // Held stretches, and the release at the lock
  long held_samples = 0, release = -1;
  for (long r = 0; r + 1 < log.records; r++) {
    long a = (long)hfs_vec_at(&log, r, fs), b = (long)hfs_vec_at(&log, r + 1, fs);
    if (!hfs_vec_at(&log, r, fh) && release < 0) release = a;
    if (hfs_vec_at(&log, r, fh) && release >= 0) held_samples += b - a;
  }
  long end_sample = (long)hfs_vec_at(&log, log.records - 1, fs);
  if (hfs_vec_at(&log, 0, fh) != 1 || release < 0)
    return verdict(0, "top_iq_hold: the loop was not held from the start and then released");

  // Symbol time of stimulus sample m
  double step = 1.0 / (HFS_ADC_RATE / HFS_SYMBOL_RATE * (1.0 + params.sco_ppm * 1e-6));
  double frame_len = params.head_len + HFS_BODY_LEN;
  int checked = 0, missed = 0;
  double lead_min = 1e9, lag_min = 1e9;
  for (int k = 0; k < params.frames; k++) {
    double head_start = params.lead + k * frame_len, head_end = head_start + params.head_len;
    long lo = (long)ceil((head_start - margin - params.timing) / step);
    long hi = (long)floor((head_end - 1 + margin - params.timing) / step);
    if (hi >= end_sample) break;
    if (lo < 0) continue;
    long rise = -1, fall = -1;
    for (long r = 0; r + 1 < log.records; r++) {
      long a = (long)hfs_vec_at(&log, r, fs), b = (long)hfs_vec_at(&log, r + 1, fs);
      if (hfs_vec_at(&log, r, fh) && a <= lo && lo < b) {
        rise = a;
        fall = b;
      }
    }
    checked++;
    if (rise < 0 || fall <= hi) {
      missed++;
      printf("top_iq_hold: head %d (symbols %.0f to %.0f) not held from sample %ld to %ld\n", k,
             head_start, head_end - 1, lo, hi);
      continue;
    }
    if (lo <= release) continue;
    double lead = head_start - (params.timing + rise * step);
    double lag = params.timing + (fall - 1) * step - (head_end - 1);
    if (lead < lead_min) lead_min = lead;
    if (lag < lag_min) lag_min = lag;
  }
  printf("top_iq_hold: released at sample %ld, %d heads checked, %d not held, %.1f%% of the "
         "samples held after the release\n",
         release, checked, missed, 100.0 * held_samples / (end_sample - release));
  if (lead_min < 1e9)
    printf("top_iq_hold: heads after the release held from %.2f symbols before to %.2f after "
           "(margin %.1f)\n",
           lead_min, lag_min, margin);
  hfs_vec_free(&log);
  return verdict(checked >= heads_min && missed == 0 && lead_min < 1e9, "top_iq_hold");
}

int main(int argc, char **argv) {
  if (argc >= 4 && strcmp(argv[1], "mer") == 0) return eval_mer(argv[2], atoi(argv[3]));
  if (argc >= 4 && strcmp(argv[1], "cfo") == 0) return eval_cfo(argv[2], atoi(argv[3]));
  if (argc >= 4 && strcmp(argv[1], "acq") == 0) return eval_acq(argv[2], argc - 3, argv + 3);
  if (argc >= 3 && strcmp(argv[1], "stream") == 0) return eval_stream(argv[2]);
  if (argc >= 4 && strcmp(argv[1], "mrc") == 0)
    return eval_combined("top_large_mrc", argv[2], atoi(argv[3]), 0.25, 0.0);
  if (argc >= 4 && strcmp(argv[1], "fade") == 0)
    return eval_combined("top_large_fade", argv[2], atoi(argv[3]), -1.0, 0.5);
  if (argc >= 3 && strcmp(argv[1], "snapshot") == 0) return eval_snapshot(argv[2]);
  if (argc >= 6 && strcmp(argv[1], "frontend") == 0)
    return eval_frontend(argv[2], argv[3], argv[4], atoi(argv[5]));
  if (argc >= 5 && strcmp(argv[1], "heads") == 0)
    return heads_run(argv[2], argv[3], argc - 4, argv + 4, 0);
  if (argc >= 5 && strcmp(argv[1], "relock") == 0)
    return heads_run(argv[2], argv[3], argc - 4, argv + 4, 4);
  if (argc >= 5 && strcmp(argv[1], "rotating") == 0)
    return eval_rotating(argv[2], argv[3], argc - 4, argv + 4);
  if (argc >= 5 && strcmp(argv[1], "alias") == 0)
    return eval_alias(argv[2], argv[3], argc - 4, argv + 4);
  if (argc >= 4 && strcmp(argv[1], "lockframe") == 0) return echo_lock_frame(argv[2], argv[3]);
  if (argc >= 6 && strcmp(argv[1], "channel") == 0)
    return eval_channel(argv[2], argv[3], atoi(argv[4]), argc - 5, argv + 5);
  if (argc >= 3 && strcmp(argv[1], "reset") == 0) return eval_reset(argv[2]);
  if (argc >= 4 && strcmp(argv[1], "overflow") == 0)
    return eval_overflow(argv[2], atoi(argv[3]));
  if (argc >= 5 && strcmp(argv[1], "iqhold") == 0)
    return eval_iq_hold(argv[2], atof(argv[3]), atoi(argv[4]));
  fprintf(stderr, "usage: top_eval mer|cfo RUN N | acq DIR SEED... | stream RUN\n"
                  "       heads|relock NAME RUN SEGMENT... | rotating NAME DIR SEED...\n"
                  "       mrc|fade RUN N | frontend NAME IMPAIRED CLEAN N\n"
                  "       channel DIR mer|every|frames|prelock|relock|echo|echolong|prepath|switch|span|none\n"
                  "         N SEED... | channel DIR decisions|placed WRONG_MAX SEED...\n"
                  "       lockframe RUN FILE | reset RUN | overflow RUN ANTENNAS\n"
                  "       iqhold RUN MARGIN HEADS\n");
  return 2;
}
