// Both ends of every connection in hfs_top, compared record by record
#include <stdlib.h>
#include <string.h>

#include "hfs_check.h"

#define MAX_ENDS 4
#define RECORD_MAX 4096

typedef struct {
  const char *name;
  const char *producer;
  const char *consumer[MAX_ENDS];
} link_t;

static const link_t links[] = {
    {"sym", "rsmp", {"corr", "sched"}},
    {"sym_meta", "rsmp", {"acq", "trk"}},
    {"tnco", "trk", {"rsmp"}},
    {"cnco", "trk", {"rsmp"}},
    {"corr_req", "acq", {"corr"}},
    {"corr_hs", "acq", {"corr"}},
    {"corr_rsp", "corr", {"acq", "chest"}},
    {"coarse", "acq", {"trk"}},
    {"coarse_result", "trk", {"acq"}},
    {"peak", "acq", {"trk"}},
    {"frame", "acq", {"chest", "sched", "regs"}},
    {"tap", "chest", {"sched", "regs"}},
    {"cir_done", "chest", {"sched"}},
    {"pnr_req", "sched", {"pnr"}},
    {"pnr_rsp", "pnr", {"sched"}},
    {"pnr_mem", "pnr", {"sched"}},
    {"pnr_rdata", "sched", {"pnr"}},
    {"tap_rd", "pnr", {"sched"}},
    {"tap_rd_data", "sched", {"pnr"}},
    {"tbl_pnr_rd", "pnr", {"regs"}},
    {"tbl_pnr_rsp", "regs", {"pnr"}},
    {"tbl_acq_rd", "acq", {"regs"}},
    {"tbl_acq_rsp", "regs", {"acq"}},
    {"fft_req", "sched", {"fft"}},
    {"fft_rsp", "fft", {"sched"}},
    {"fft_op_mem", "fft", {"sched"}},
    {"fft_op_rdata", "sched", {"fft"}},
    {"fft_scr_mem", "fft", {"sched"}},
    {"fft_scr_rdata", "sched", {"fft"}},
    {"eq_req", "sched", {"eq"}},
    {"eq_rsp", "eq", {"sched"}},
    {"eq_y_mem", "eq", {"sched"}},
    {"eq_y_rdata", "sched", {"eq"}},
    {"eq_h_mem", "eq", {"sched"}},
    {"eq_h_rdata", "sched", {"eq"}},
    {"eq_out", "eq", {"sched"}},
    {"mer", "eq", {"regs"}},
    {"axis", "sched", {"top"}},
    {"axis_hs", "sched", {"top"}},
    {"cfg_fe", "regs", {"fe0"}},
    {"cfg_rsmp", "regs", {"rsmp"}},
    {"tnco_nominal", "regs", {"trk"}},
    {"cfg_acq", "regs", {"acq", "corr"}},
    {"margin", "regs", {"chest"}},
    {"cfg_trk", "regs", {"trk"}},
    {"cfg_chest", "regs", {"chest"}},
    {"cfg", "regs", {"sched"}},
    {"frame_cfg_acq", "sched", {"pnr"}},
    {"frame_cfg_eq", "sched", {"eq"}},
    {"acq_status", "acq", {"regs"}},
    {"trk_status", "trk", {"regs"}},
    {"mer_acq", "eq", {"acq"}},
    {"slip_rd", "acq", {"regs"}},
    {"slip_rsp", "regs", {"acq"}},
    {"mode_commit", "regs", {"acq"}},
    {"echo", "acq", {"chest"}},
    {"echo_far", "acq", {"chest"}},
};

typedef struct {
  long count;
  char **line;
} lines_t;

static int read_lines(const char *path, lines_t *out) {
  memset(out, 0, sizeof *out);
  FILE *f = fopen(path, "r");
  if (!f) return -1;
  char buffer[RECORD_MAX];
  long capacity = 0;
  while (fgets(buffer, sizeof buffer, f)) {
    if (buffer[0] == '#') continue;
    if (out->count == capacity) {
      capacity = capacity ? 2 * capacity : 1024;
      out->line = realloc(out->line, sizeof *out->line * capacity);
    }
    out->line[out->count++] = strdup(buffer);
  }
  fclose(f);
  return 0;
}

static void free_lines(lines_t *lines) {
  for (long n = 0; n < lines->count; n++) free(lines->line[n]);
  free(lines->line);
}

static void compare_link(hfs_report_t *report, const char *dir, const link_t *link) {
  char path[1024];
  lines_t source;
  snprintf(path, sizeof path, "%s/links/%s.%s.txt", dir, link->name, link->producer);
  if (read_lines(path, &source) != 0) {
    hfs_error(report, "%s is missing", path);
    return;
  }
  if (source.count == 0) hfs_error(report, "%s: no traffic at %s", link->name, link->producer);
  for (int c = 0; c < MAX_ENDS && link->consumer[c]; c++) {
    lines_t sink;
    snprintf(path, sizeof path, "%s/links/%s.%s.txt", dir, link->name, link->consumer[c]);
    if (read_lines(path, &sink) != 0) {
      hfs_error(report, "%s is missing", path);
      continue;
    }
    long shown = 0;
    long common = source.count < sink.count ? source.count : sink.count;
    for (long n = 0; n < common; n++) {
      report->compared++;
      if (strcmp(source.line[n], sink.line[n]) != 0) {
        report->mismatches++;
        if (shown++ < 3)
          printf("  %s record %ld: %s at %s, %s at %s", link->name, n, link->producer,
                 source.line[n], link->consumer[c], sink.line[n]);
      }
    }
    if (source.count != sink.count)
      hfs_error(report, "%s: %ld records at %s, %ld at %s", link->name, source.count,
                link->producer, sink.count, link->consumer[c]);
    printf("links: %-14s %s -> %-6s %ld records, %ld differ\n", link->name, link->producer,
           link->consumer[c], common, shown);
    free_lines(&sink);
  }
  free_lines(&source);
}

// Front-end FIFO words as popped by the resampler
static void compare_fifo(hfs_report_t *report, const char *dir, int antenna) {
  char fe[1024], rsmp[1024];
  snprintf(fe, sizeof fe, "%s/fe%d", dir, antenna);
  snprintf(rsmp, sizeof rsmp, "%s/rsmp", dir);
  hfs_vec_t pop, in;
  int pf[3], nf[4];
  if (hfs_load(report, &pop, fe, "fe_pop.txt", "re im brk", pf) ||
      hfs_load(report, &in, rsmp, "rsmp_in.txt", "antenna re im brk", nf))
    return;
  long row = 0, differ = 0;
  for (long r = 0; r < in.records; r++) {
    if (hfs_vec_at(&in, r, nf[0]) != antenna) continue;
    if (row >= pop.records) {
      hfs_error(report, "fifo: rsmp_in.txt has more words than the front end popped");
      break;
    }
    for (int c = 0; c < 3; c++) {
      report->compared++;
      if (hfs_vec_at(&pop, row, pf[c]) != hfs_vec_at(&in, r, nf[1 + c])) {
        differ++;
        hfs_mismatch(report, row, "fifo word", hfs_vec_at(&pop, row, pf[c]),
                     hfs_vec_at(&in, r, nf[1 + c]));
      }
    }
    row++;
  }
  if (row == 0) hfs_error(report, "fifo: no word of antenna %d reached the resampler", antenna);
  printf("links: %-14s fe%d -> rsmp  %ld records, %ld differ\n", "fifo", antenna, row, differ);
  hfs_vec_free(&pop);
  hfs_vec_free(&in);
}

// Both transform kinds must have run
static void check_fft_kinds(hfs_report_t *report, const char *dir) {
  char fft[1024];
  snprintf(fft, sizeof fft, "%s/fft", dir);
  hfs_vec_t jobs;
  int jf[1];
  if (hfs_load(report, &jobs, fft, "fft_jobs.txt", "kind", jf)) return;
  long kinds[2] = {0, 0};
  for (long j = 0; j < jobs.records; j++) {
    int64_t kind = hfs_vec_at(&jobs, j, jf[0]);
    if (kind == 0 || kind == 1) kinds[kind]++;
  }
  printf("links: fft jobs %ld body, %ld channel\n", kinds[0], kinds[1]);
  if (kinds[0] == 0 || kinds[1] == 0) hfs_error(report, "fft: a transform kind never ran");
  hfs_vec_free(&jobs);
}

// Buffer contents along the chain. Every row PN removal reads must be the row the writer put
// into that frame's store, and every point of the body transform's input must be the store row
// after PN removal: the row the job wrote, or the writer's row where the job never touched it.
// The PN-removal probe writes rows the job never touched as 0 before and after, and a touched
// row whose input and output are both 0 holds the writer's 0, so such a row is taken from the
// writer as well.

#define STORE_ROWS_MAX (HFS_BODY_LEN + 2 * HFS_HEAD_MAX_LEN - 511)

static long find_job(const hfs_vec_t *frames, const int *ff, const hfs_vec_t *fft_jobs,
                     const int *jf, int kind, int64_t frame, int antenna) {
  long found = -1;
  for (long j = 0; j < frames->records && j < fft_jobs->records; j++)
    if (hfs_vec_at(fft_jobs, j, jf[1]) == kind && hfs_vec_at(frames, j, ff[1]) == frame &&
        hfs_vec_at(frames, j, ff[2]) == antenna)
      found = j;
  return found;
}

// One frame of one antenna as the writer left it; a frame written again starts a new copy
typedef struct {
  int64_t frame;
  int antenna;
  int32_t re[STORE_ROWS_MAX], im[STORE_ROWS_MAX];
  unsigned char have[STORE_ROWS_MAX];
} written_t;

typedef struct {
  written_t **item;
  long count;
} written_list_t;

static written_t *find_written(const written_list_t *list, int64_t frame, int antenna) {
  for (long i = list->count - 1; i >= 0; i--)
    if (list->item[i]->frame == frame && list->item[i]->antenna == antenna) return list->item[i];
  return NULL;
}

static int load_written(hfs_report_t *report, const char *dir, written_list_t *list) {
  hfs_vec_t rows;
  int wf[5];
  list->item = NULL;
  list->count = 0;
  if (hfs_load(report, &rows, dir, "store_rows.txt", "frame antenna row re im", wf)) return -1;
  for (long r = 0; r < rows.records; r++) {
    int64_t frame = hfs_vec_at(&rows, r, wf[0]);
    int antenna = (int)hfs_vec_at(&rows, r, wf[1]);
    long row = (long)hfs_vec_at(&rows, r, wf[2]);
    if (row < 0 || row >= STORE_ROWS_MAX) {
      hfs_error(report, "store_rows.txt record %ld has row %ld", r, row);
      continue;
    }
    written_t *w = find_written(list, frame, antenna);
    if (w == NULL || row == 0) {
      w = calloc(1, sizeof *w);
      list->item = realloc(list->item, (size_t)(list->count + 1) * sizeof *list->item);
      if (w == NULL || list->item == NULL) {
        hfs_error(report, "out of memory for the writer rows");
        hfs_vec_free(&rows);
        return -1;
      }
      w->frame = frame;
      w->antenna = antenna;
      list->item[list->count++] = w;
    }
    w->re[row] = (int32_t)hfs_vec_at(&rows, r, wf[3]);
    w->im[row] = (int32_t)hfs_vec_at(&rows, r, wf[4]);
    w->have[row] = 1;
  }
  hfs_vec_free(&rows);
  return 0;
}

static void free_written(written_list_t *list) {
  for (long i = 0; i < list->count; i++) free(list->item[i]);
  free(list->item);
}

static void compare_flow(hfs_report_t *report, const char *dir) {
  char fft[1024], pnr[1024], eq[1024], sched[1024];
  snprintf(fft, sizeof fft, "%s/fft", dir);
  snprintf(pnr, sizeof pnr, "%s/pnr", dir);
  snprintf(eq, sizeof eq, "%s/eq", dir);
  snprintf(sched, sizeof sched, "%s/sched", dir);
  hfs_vec_t vectors, jobs, frames, pnr_jobs, store, store_in, eq_jobs, eq_in;
  int vf[5], jf[3], ff[3], pf[4], sf[4], si[4], ef[4], qf[2];
  if (hfs_load(report, &vectors, fft, "fft_vectors.txt", "job point in_re in_im out_re", vf) ||
      hfs_load(report, &jobs, fft, "fft_jobs.txt", "job kind exponent", jf) ||
      hfs_load(report, &frames, fft, "fft_frames.txt", "job frame antenna", ff) ||
      hfs_load(report, &pnr_jobs, pnr, "pnr_job.txt", "seq frame antenna margin", pf) ||
      hfs_load(report, &store, pnr, "pnr_store_out.txt", "seq row re im", sf) ||
      hfs_load(report, &store_in, pnr, "pnr_store_in.txt", "seq row re im", si) ||
      hfs_load(report, &eq_jobs, eq, "eq_job.txt", "seq frame antennas ey0", ef) ||
      hfs_load(report, &eq_in, eq, "eq_in.txt", "seq k", qf))
    return;
  written_list_t written;
  if (load_written(report, sched, &written)) return;
  int out_im = hfs_vec_field(&vectors, "out_im");
  if (frames.records != jobs.records || vectors.records != jobs.records * HFS_BODY_LEN ||
      store.records != store_in.records) {
    hfs_error(report, "flow: %ld FFT jobs, %ld frame records, %ld points, %ld and %ld store rows",
              jobs.records, frames.records, vectors.records, store_in.records, store.records);
    free_written(&written);
    return;
  }

  // Writer into PN removal, and PN removal (or the writer) into the body transform
  long rows = 0, differ = 0, body_jobs = 0, read_rows = 0, read_differ = 0, direct = 0;
  long store_row = 0;
  static int32_t after_re[STORE_ROWS_MAX], after_im[STORE_ROWS_MAX];
  for (long p = 0; p < pnr_jobs.records; p++) {
    int64_t seq = hfs_vec_at(&pnr_jobs, p, pf[0]), frame = hfs_vec_at(&pnr_jobs, p, pf[1]);
    int antenna = (int)hfs_vec_at(&pnr_jobs, p, pf[2]);
    int margin = (int)hfs_vec_at(&pnr_jobs, p, pf[3]);
    const written_t *w = find_written(&written, frame, antenna);
    if (w == NULL) {
      hfs_error(report, "flow: PN-removal job %lld of frame %lld antenna %d has no writer rows",
                (long long)seq, (long long)frame, antenna);
      continue;
    }
    while (store_row < store.records && hfs_vec_at(&store, store_row, sf[0]) < seq) store_row++;
    memset(after_re, 0, sizeof after_re);
    memset(after_im, 0, sizeof after_im);
    unsigned char from_job[STORE_ROWS_MAX] = {0};
    for (; store_row < store.records && hfs_vec_at(&store, store_row, sf[0]) == seq; store_row++) {
      long row = (long)hfs_vec_at(&store, store_row, sf[1]);
      if (row < 0 || row >= STORE_ROWS_MAX || hfs_vec_at(&store_in, store_row, si[0]) != seq ||
          hfs_vec_at(&store_in, store_row, si[1]) != row) {
        hfs_error(report, "flow: store rows of job %lld out of step at record %ld", (long long)seq,
                  store_row);
        break;
      }
      int64_t in_re = hfs_vec_at(&store_in, store_row, si[2]);
      int64_t in_im = hfs_vec_at(&store_in, store_row, si[3]);
      int64_t re = hfs_vec_at(&store, store_row, sf[2]), im = hfs_vec_at(&store, store_row, sf[3]);
      if (in_re != 0 || in_im != 0) {
        read_rows++;
        report->compared += 2;
        if (!w->have[row] || w->re[row] != in_re || w->im[row] != in_im) {
          read_differ++;
          hfs_mismatch(report, store_row, "PN-removal input against the writer's store row",
                       w->re[row], in_re);
        }
      }
      if (in_re != 0 || in_im != 0 || re != 0 || im != 0) {
        after_re[row] = (int32_t)re;
        after_im[row] = (int32_t)im;
        from_job[row] = 1;
      }
    }
    long job = find_job(&frames, ff, &jobs, jf, 0, frame, antenna);
    if (job < 0) continue;
    body_jobs++;
    for (long point = 0; point < HFS_BODY_LEN; point++) {
      long row = point + margin;
      int64_t re, im;
      if (from_job[row]) {
        re = after_re[row];
        im = after_im[row];
      } else if (w->have[row]) {
        re = w->re[row];
        im = w->im[row];
        direct++;
      } else {
        hfs_error(report, "flow: frame %lld antenna %d: body row %ld never written",
                  (long long)frame, antenna, row);
        continue;
      }
      long r = job * HFS_BODY_LEN + point;
      rows++;
      report->compared += 2;
      if (hfs_vec_at(&vectors, r, vf[2]) != re || hfs_vec_at(&vectors, r, vf[3]) != im) {
        differ++;
        hfs_mismatch(report, r, "body transform input against the frame store", re,
                     hfs_vec_at(&vectors, r, vf[2]));
      }
    }
  }
  printf("links: writer -> pnr     %ld rows read, %ld differ\n", read_rows, read_differ);
  printf("links: store -> fft      %ld rows of %ld body jobs (%ld straight from the writer), "
         "%ld differ\n",
         rows, body_jobs, direct, differ);
  if (body_jobs == 0) hfs_error(report, "flow: no body transform follows a PN-removal job");
  if (read_rows == 0) hfs_error(report, "flow: no PN-removal job read a store row");

  // Both transforms into the equalizer
  long words = 0, eq_jobs_seen = 0;
  differ = 0;
  long in_row = 0;
  for (long e = 0; e < eq_jobs.records; e++) {
    int64_t seq = hfs_vec_at(&eq_jobs, e, ef[0]), frame = hfs_vec_at(&eq_jobs, e, ef[1]);
    int antennas = (int)hfs_vec_at(&eq_jobs, e, ef[2]);
    long body[2], channel[2];
    int fields[2][6], ok = antennas >= 1 && antennas <= 2;
    for (int a = 0; a < antennas && ok; a++) {
      char name[6][8];
      const char *base[6] = {"yr", "yi", "hr", "hi", "ey", "eh"};
      for (int f = 0; f < 6; f++) {
        snprintf(name[f], sizeof name[f], "%s%d", base[f], a);
        fields[a][f] = hfs_vec_field(f < 4 ? &eq_in : &eq_jobs, name[f]);
        ok &= fields[a][f] >= 0;
      }
      body[a] = find_job(&frames, ff, &jobs, jf, 0, frame, a);
      channel[a] = find_job(&frames, ff, &jobs, jf, 1, frame, a);
      ok &= body[a] >= 0 && channel[a] >= 0;
    }
    if (!ok) {
      hfs_error(report, "flow: equalizer job %lld of frame %lld has no transforms or fields",
                (long long)seq, (long long)frame);
      continue;
    }
    eq_jobs_seen++;
    for (int a = 0; a < antennas; a++) {
      report->compared += 2;
      if (hfs_vec_at(&eq_jobs, e, fields[a][4]) != hfs_vec_at(&jobs, body[a], jf[2]))
        hfs_mismatch(report, e, "equalizer exponent_y", hfs_vec_at(&jobs, body[a], jf[2]),
                     hfs_vec_at(&eq_jobs, e, fields[a][4]));
      if (hfs_vec_at(&eq_jobs, e, fields[a][5]) != hfs_vec_at(&jobs, channel[a], jf[2]))
        hfs_mismatch(report, e, "equalizer exponent_h", hfs_vec_at(&jobs, channel[a], jf[2]),
                     hfs_vec_at(&eq_jobs, e, fields[a][5]));
    }
    while (in_row < eq_in.records && hfs_vec_at(&eq_in, in_row, qf[0]) < seq) in_row++;
    for (; in_row < eq_in.records && hfs_vec_at(&eq_in, in_row, qf[0]) == seq; in_row++) {
      int64_t k = hfs_vec_at(&eq_in, in_row, qf[1]);
      if (k < 0 || k >= HFS_BODY_LEN) {
        hfs_error(report, "flow: eq_in.txt row %ld has carrier %lld", in_row, (long long)k);
        continue;
      }
      for (int a = 0; a < antennas; a++) {
        long y = body[a] * HFS_BODY_LEN + k, h = channel[a] * HFS_BODY_LEN + k;
        int64_t want[4] = {hfs_vec_at(&vectors, y, vf[4]), hfs_vec_at(&vectors, y, out_im),
                           hfs_vec_at(&vectors, h, vf[4]), hfs_vec_at(&vectors, h, out_im)};
        words++;
        for (int f = 0; f < 4; f++) {
          report->compared++;
          if (hfs_vec_at(&eq_in, in_row, fields[a][f]) != want[f]) {
            differ++;
            hfs_mismatch(report, in_row, f < 2 ? "equalizer Y against the body transform"
                                               : "equalizer H against the channel transform",
                         want[f], hfs_vec_at(&eq_in, in_row, fields[a][f]));
          }
        }
      }
    }
  }
  printf("links: fft -> eq         %ld words of %ld jobs, %ld values differ\n", words,
         eq_jobs_seen, differ);
  if (eq_jobs_seen == 0) hfs_error(report, "flow: no equalizer job");

  hfs_vec_free(&vectors);
  hfs_vec_free(&jobs);
  hfs_vec_free(&frames);
  hfs_vec_free(&pnr_jobs);
  hfs_vec_free(&store);
  hfs_vec_free(&store_in);
  hfs_vec_free(&eq_jobs);
  free_written(&written);
  hfs_vec_free(&eq_in);
}

int hfs_check_links(const char *dir) {
  hfs_report_t report;
  hfs_report_init(&report, "links");
  for (unsigned l = 0; l < sizeof links / sizeof links[0]; l++) compare_link(&report, dir, &links[l]);

  // One front end per antenna
  char rsmp[1024];
  snprintf(rsmp, sizeof rsmp, "%s/rsmp", dir);
  hfs_vec_t cfg;
  int cf[1];
  if (hfs_load(&report, &cfg, rsmp, "rsmp_cfg.txt", "antennas", cf) == 0 && cfg.records == 1) {
    int antennas = (int)hfs_vec_at(&cfg, 0, cf[0]);
    for (int a = 0; a < antennas && a < 2; a++) {
      compare_fifo(&report, dir, a);
      if (a > 0) {
        const link_t second = {"cfg_fe", "regs", {"fe1"}};
        compare_link(&report, dir, &second);
      }
    }
    hfs_vec_free(&cfg);
  }
  check_fft_kinds(&report, dir);
  compare_flow(&report, dir);
  return hfs_report_finish(&report);
}
