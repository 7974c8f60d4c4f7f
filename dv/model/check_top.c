// Checks on the recorded traffic of the running chain
#include <stdlib.h>
#include <string.h>

#include "hfs_check.h"

#define FE_PIPE 4

// Front end: ADC-side records and the words the core popped, joined per ADC cycle
#define FE_START_MAX 8
#define FE_WORD_MAX 16
#define FE_ALIGN_WORDS 200

// DC removal alone over the first cycles, where the gain is still the initial word
static void fe_prefix(const hfs_vec_t *adc, const int *af, long start, int64_t z[][2], long count) {
  int64_t acc[2] = {0, 0}, e_prev[2] = {0, 0};
  for (long n = 0; n < count; n++)
    for (int c = 0; c < 2; c++) {
      int k = (int)hfs_vec_at(adc, start + n + 1, af[4]);
      int64_t x = hfs_vec_at(adc, start + n, af[1 + c]);
      int64_t e = k > 0 ? x - (acc[c] >> k) : x;
      z[n][c] = e > 2047 ? 2047 : e < -2048 ? -2048 : e;
      acc[c] = k > 0 ? acc[c] + e_prev[c] : 0;
      e_prev[c] = e;
    }
}

int hfs_check_top_fe(const char *dir) {
  hfs_report_t report;
  hfs_report_init(&report, "top_fe");
  hfs_vec_t adc, pop;
  int af[13], pf[4];
  if (hfs_load(&report, &adc, dir, "fe_adc.txt",
               "n adc_re adc_im gain_before dc_shift_before agc_enable_before agc_target_before "
               "agc_attack_before agc_settle_before agc_init_before iq_enable_before "
               "iq_step_before iq_hold_before",
               af) ||
      hfs_load(&report, &pop, dir, "fe_pop.txt", "p re im brk", pf))
    return hfs_report_finish(&report);
  long need = FE_START_MAX + FE_WORD_MAX + FE_ALIGN_WORDS + 1;
  if (adc.records < need || pop.records < FE_ALIGN_WORDS) {
    hfs_error(&report, "%ld ADC cycles and %ld popped words recorded", adc.records, pop.records);
    return hfs_report_finish(&report);
  }

  // Which edge is x(0) and which z(n) was popped first. The FIFO may drop the
  // first words while its flush completes, but x(0) must be the edge right
  // after the release of rst_n.
  static int64_t z[FE_WORD_MAX + FE_ALIGN_WORDS][2];
  long start = -1, first = -1;
  for (long d = 0; d < FE_START_MAX && start < 0; d++) {
    fe_prefix(&adc, af, d, z, FE_WORD_MAX + FE_ALIGN_WORDS);
    for (long s = 0; s < FE_WORD_MAX && start < 0; s++) {
      long w = 0;
      while (w < FE_ALIGN_WORDS && z[s + w][0] == hfs_vec_at(&pop, w, pf[1]) &&
             z[s + w][1] == hfs_vec_at(&pop, w, pf[2]))
        w++;
      if (w == FE_ALIGN_WORDS) {
        start = d;
        first = s;
      }
    }
  }
  if (start < 0) {
    hfs_error(&report, "the popped words match no start within %d edges of the release",
              FE_START_MAX);
    start = first = 0;
  } else {
    printf("top_fe: x(0) is the sample of edge %ld after the release, the first popped word z(%ld)\n",
           start, first);
    if (start != 0)
      hfs_error(&report, "x(0) taken %ld edges after the release of rst_n, expected at once",
                start);
  }

  // The word of cycle n is z(n - 4). The gain and the configuration in force
  // in cycle n show on edge n + 1.
  long cycles = adc.records - start - 1;
  if (cycles > pop.records + first + FE_PIPE) cycles = pop.records + first + FE_PIPE;
  char path[1024];
  snprintf(path, sizeof path, "%s/fe_vectors.txt", dir);
  FILE *out = fopen(path, "w");
  if (!out) {
    hfs_error(&report, "cannot write %s", path);
    return hfs_report_finish(&report);
  }
  fprintf(out, "# n adc_re adc_im dc_shift agc_enable agc_target agc_attack agc_settle agc_init "
               "iq_enable iq_step iq_hold gain out_re out_im written\n");
  for (long n = 0; n < cycles; n++) {
    long r = start + n;
    fprintf(out, "%ld", n);
    for (int f = 1; f < 3; f++) fprintf(out, " %lld", (long long)hfs_vec_at(&adc, r, af[f]));
    for (int f = 4; f < 13; f++) fprintf(out, " %lld", (long long)hfs_vec_at(&adc, r + 1, af[f]));
    fprintf(out, " %lld", (long long)hfs_vec_at(&adc, r + 1, af[3]));
    long word = n - FE_PIPE - first;
    if (word >= 0)
      fprintf(out, " %lld %lld 1\n", (long long)hfs_vec_at(&pop, word, pf[1]),
              (long long)hfs_vec_at(&pop, word, pf[2]));
    else if (n >= FE_PIPE)
      fprintf(out, " %lld %lld 0\n", (long long)z[n - FE_PIPE][0], (long long)z[n - FE_PIPE][1]);
    else
      fprintf(out, " 0 0 0\n");
  }
  fclose(out);
  hfs_vec_free(&adc);
  hfs_vec_free(&pop);
  printf("top_fe: %ld ADC cycles joined with the popped words\n", cycles);

  // Words the flush kept out of the FIFO never reach the port, so they are
  // filled in from the prefix above and are not a result of the check.
  if (first > 0) printf("top_fe: %ld words before the first pop filled in from the model\n", first);
  int verdict = hfs_check_fe(dir);
  return report.errors ? hfs_report_finish(&report) || 1 : verdict;
}

// Output stream: every accepted beat against the equalizer's word, job and response
int hfs_check_stream(const char *dir) {
  hfs_report_t report;
  hfs_report_init(&report, "stream");
  char sched[1024], eq[1024];
  snprintf(sched, sizeof sched, "%s/sched", dir);
  snprintf(eq, sizeof eq, "%s/eq", dir);
  hfs_vec_t axis, jobs, words, rsp;
  int xf[9], jf[3], wf[5], rf[3];
  if (hfs_load(&report, &axis, sched, "sched_axis.txt",
               "cycle frame phase start last exponent csi q i", xf) ||
      hfs_load(&report, &jobs, eq, "eq_job.txt", "seq frame phase", jf) ||
      hfs_load(&report, &words, eq, "eq_out.txt", "seq k i q csi", wf) ||
      hfs_load(&report, &rsp, eq, "eq_rsp.txt", "seq frame exponent", rf))
    return hfs_report_finish(&report);
  if (axis.records == 0) hfs_error(&report, "sched_axis.txt holds no beat");
  if (jobs.records == 0) hfs_error(&report, "eq_job.txt holds no job");
  if (report.errors) return hfs_report_finish(&report);

  // Words by job and carrier, -1 where the equalizer wrote none
  long count = jobs.records;
  long *word_row = malloc(sizeof *word_row * count * HFS_BODY_LEN);
  long *rsp_row = malloc(sizeof *rsp_row * count);
  for (long n = 0; n < count * HFS_BODY_LEN; n++) word_row[n] = -1;
  for (long j = 0; j < count; j++) rsp_row[j] = -1;
  for (long w = 0; w < words.records; w++) {
    int64_t seq = hfs_vec_at(&words, w, wf[0]), k = hfs_vec_at(&words, w, wf[1]);
    if (seq < 0 || seq >= count || k < 0 || k >= HFS_BODY_LEN)
      hfs_error(&report, "eq_out.txt record %ld: job %lld carrier %lld", w, (long long)seq,
                (long long)k);
    else
      word_row[seq * HFS_BODY_LEN + k] = w;
  }
  for (long r = 0; r < rsp.records; r++) {
    int64_t seq = hfs_vec_at(&rsp, r, rf[0]);
    if (seq >= 0 && seq < count) rsp_row[seq] = r;
  }

  long frames = 0, k = 0, job = -1;
  for (long b = 0; b < axis.records; b++) {
    int64_t frame = hfs_vec_at(&axis, b, xf[1]);
    int start = (int)hfs_vec_at(&axis, b, xf[3]), last = (int)hfs_vec_at(&axis, b, xf[4]);
    if (start || b == 0) {
      if (b > 0 && k != HFS_BODY_LEN)
        hfs_error(&report, "frame before beat %ld ended after %ld carriers", b, k);
      k = 0;
      frames++;

      // The latest job of the frame that has a response is the one delivered
      job = -1;
      for (long j = 0; j < count; j++)
        if (hfs_vec_at(&jobs, j, jf[1]) == frame && rsp_row[hfs_vec_at(&jobs, j, jf[0])] >= 0)
          job = (long)hfs_vec_at(&jobs, j, jf[0]);
      if (job < 0) hfs_error(&report, "frame %lld: no finished equalizer job", (long long)frame);
    }
    if (job < 0 || k >= HFS_BODY_LEN) {
      if (k == HFS_BODY_LEN) hfs_error(&report, "beat %ld past the last carrier", b);
      k++;
      continue;
    }

    // The frame index picked the job, so a wrong index shows in the words
    report.compared += 7;
    if (hfs_vec_at(&jobs, job, jf[2]) != hfs_vec_at(&axis, b, xf[2]))
      hfs_mismatch(&report, b, "phase", hfs_vec_at(&jobs, job, jf[2]), hfs_vec_at(&axis, b, xf[2]));
    if (start != (k == 0)) hfs_mismatch(&report, b, "start", k == 0, start);
    if (last != (k == HFS_BODY_LEN - 1)) hfs_mismatch(&report, b, "last", k == HFS_BODY_LEN - 1, last);
    if (hfs_vec_at(&rsp, rsp_row[job], rf[2]) != hfs_vec_at(&axis, b, xf[5]))
      hfs_mismatch(&report, b, "exponent", hfs_vec_at(&rsp, rsp_row[job], rf[2]),
                   hfs_vec_at(&axis, b, xf[5]));
    long w = word_row[job * HFS_BODY_LEN + k];
    if (w < 0) {
      hfs_error(&report, "frame %lld carrier %ld: no equalizer word", (long long)frame, k);
    } else {
      static const char *what[3] = {"i", "q", "csi"};
      static const int axis_field[3] = {8, 7, 6};
      for (int c = 0; c < 3; c++)
        if (hfs_vec_at(&words, w, wf[2 + c]) != hfs_vec_at(&axis, b, xf[axis_field[c]]))
          hfs_mismatch(&report, b, what[c], hfs_vec_at(&words, w, wf[2 + c]),
                       hfs_vec_at(&axis, b, xf[axis_field[c]]));
    }
    k++;
  }
  printf("stream: %ld beats of %ld frames\n", axis.records, frames);
  free(word_row);
  free(rsp_row);
  hfs_vec_free(&axis);
  hfs_vec_free(&jobs);
  hfs_vec_free(&words);
  hfs_vec_free(&rsp);
  return hfs_report_finish(&report);
}
