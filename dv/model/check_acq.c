// Acquisition checker, locked state
#include <stdlib.h>
#include <string.h>

#include "hfs_check.h"

#define WINDOW_MAX 8192
#define NO_PATH (1 << 20)

enum { PASS_SEARCH = 1, PASS_TRACK = 2, PASS_CIR = 3, STATE_LOCKED = 6 };

// Alias windows repeat at least this many chips; a coarse peak must reach 1/256 of its
// window's power sum
#define ALIAS_MIN_REPEAT 32
#define QUIET_SHIFT 8

typedef struct {
  int bsw, fsw, switch_margin, switch_frames, path_thr, thr_floor, thr_avg_shift, loss_count;
  int coarse_avg, search_eta, search_adapt_shift, phase_count, alias_heads, alias_exit;
} acq_cfg_t;

// Phase table and the slip map that hfs_regs derives from it
typedef struct {
  int count;
  int state[HFS_PHASE_MAX], shift[HFS_PHASE_MAX];
  int hit[HFS_PN_MAX_LEN], ambiguous[HFS_PN_MAX_LEN], index[HFS_PN_MAX_LEN];
} phase_table_t;

static void build_slip_map(phase_table_t *table, int len) {
  memset(table->hit, 0, sizeof table->hit);
  memset(table->ambiguous, 0, sizeof table->ambiguous);
  memset(table->index, 0, sizeof table->index);
  for (int i = 0; i < table->count; i++) {
    int next = (i + 1) % table->count;
    int d = ((table->shift[next] - table->shift[i]) % len + len) % len;
    if (table->hit[d]) {
      table->ambiguous[d] = 1;
    } else {
      table->hit[d] = 1;
      table->index[d] = next;
    }
  }
}

// Fractional peak position in quarter symbols from the powers around the peak
static int peak_quarter(int64_t early, int64_t power, int64_t late) {
  int64_t slope = late - early, curve = 2 * power - early - late;
  int64_t a = 4 * (slope < 0 ? -slope : slope);
  int m = (a >= curve) + (a >= 3 * curve);
  return slope > 0 ? m : slope < 0 ? -m : 0;
}

// Identification state of the sliding search
typedef struct {
  int quarter, drift;
  long confirm_after;
  uint32_t confirm_first;
  int confirm_state;
} ident_t;

typedef struct {
  int lags;
  int lag_first;
  int64_t power[WINDOW_MAX];
  int64_t energy[WINDOW_MAX];
  int64_t re[WINDOW_MAX][2], im[WINDOW_MAX][2];
  int64_t hre[WINDOW_MAX][2], him[WINDOW_MAX][2];
} window_t;

static int64_t beat_power(const int64_t *re, const int64_t *im, int antennas) {
  int64_t p = 0;
  for (int a = 0; a < antennas; a++) p += (re[a] >> 8) * (re[a] >> 8) + (im[a] >> 8) * (im[a] >> 8);
  return p;
}

// Beats of one request
static int load_window(const hfs_vec_t *rsp, const int *rf, int antennas, long seq, window_t *w) {
  int count = 0;
  for (long r = 0; r < rsp->records && count < WINDOW_MAX; r++) {
    if (hfs_vec_at(rsp, r, rf[0]) != seq) continue;
    for (int a = 0; a < antennas; a++) {
      w->re[count][a] = hfs_vec_at(rsp, r, rf[6 + 2 * a]);
      w->im[count][a] = hfs_vec_at(rsp, r, rf[7 + 2 * a]);
      w->hre[count][a] = hfs_vec_at(rsp, r, rf[6 + 2 * antennas + 2 * a]);
      w->him[count][a] = hfs_vec_at(rsp, r, rf[7 + 2 * antennas + 2 * a]);
    }
    w->energy[count] = hfs_vec_at(rsp, r, rf[5]);
    w->power[count] = beat_power(w->re[count], w->im[count], antennas);
    count++;
  }
  return count == w->lags ? 0 : -1;
}

static long find_track(const hfs_vec_t *req, const int *qf, uint32_t first, long from) {
  for (long r = from; r < req->records; r++)
    if (hfs_vec_at(req, r, qf[1]) == PASS_TRACK && (uint32_t)hfs_vec_at(req, r, qf[2]) == first)
      return r;
  return -1;
}

static int significant(const acq_cfg_t *cfg, int degree, int64_t pm, int64_t power,
                       int64_t energy) {
  int64_t eq = energy >> 16;
  return power * 256 >= (int64_t)cfg->path_thr * pm &&
         power * 256 >= (int64_t)cfg->thr_floor * ((eq << degree) - eq);
}

static int64_t at_lag(const window_t *w, const int64_t *v, int lag) {
  int i = lag - w->lag_first;
  return i >= 0 && i < w->lags ? v[i] : 0;
}


typedef struct {
  const hfs_vec_t *req, *rsp, *trk;
  const int *qf, *rf, *tf;
  int antennas, degree, len, frame_len, pre;
  const acq_cfg_t *cfg;
  const phase_table_t *table;
} acq_files_t;

// Window of frame_len lags from consecutive 24-lag requests; beats in lag order
static int load_search_window(const acq_files_t *in, long first_req, long count, window_t *w) {
  w->lags = 0;
  w->lag_first = 0;
  for (long q = first_req; q < first_req + count; q++) {
    static window_t part;
    part.lags = (int)hfs_vec_at(in->req, q, in->qf[4]);
    part.lag_first = 0;
    if (part.lags > WINDOW_MAX ||
        load_window(in->rsp, in->rf, in->antennas, hfs_vec_at(in->req, q, in->qf[0]), &part))
      return -1;
    for (int i = 0; i < part.lags; i++) {
      if (w->lags >= WINDOW_MAX) return -1;
      w->power[w->lags] = part.power[i];
      w->energy[w->lags] = part.energy[i];
      for (int a = 0; a < in->antennas; a++) {
        w->re[w->lags][a] = part.re[i][a];
        w->im[w->lags][a] = part.im[i][a];
        w->hre[w->lags][a] = part.hre[i][a];
        w->him[w->lags][a] = part.him[i][a];
      }
      w->lags++;
    }
  }
  return 0;
}

static long next_report(const acq_files_t *in, long row, int kind) {
  while (row < in->trk->records && hfs_vec_at(in->trk, row, in->tf[1]) != kind) row++;
  return row;
}

static void compare_report(hfs_report_t *report, const acq_files_t *in, long row,
                           const int64_t *want, const int *field, const char **name, int count) {
  for (int k = 0; k < count; k++) {
    int64_t seen = hfs_vec_at(in->trk, row, in->tf[field[k]]);
    report->compared++;
    if (seen != want[k]) {
      char what[48];
      snprintf(what, sizeof what, "trk_in %s", name[k]);
      hfs_mismatch(report, row, what, want[k], seen);
    }
  }
}

// Peak report of a tracking window measured at lag ref, with next the reference of the following
// head and distance the nominal one from the previous peak report. A negative pair leaves the
// pair bit uncompared. Without timing the report carries no timing reading: its neighbour
// powers, on-time power and half-symbol values read 0.
static void compare_peak(hfs_report_t *report, const acq_files_t *in, long row, const window_t *w,
                         uint32_t origin, int ref, int next, int pair, int timing,
                         int64_t distance, const char *what) {
  int64_t want[23] = {pair,
                      (uint32_t)(origin + (uint32_t)ref),
                      (uint32_t)(origin + (uint32_t)next),
                      timing ? at_lag(w, w->power, ref - 1) : 0,
                      timing ? at_lag(w, w->power, ref) : 0,
                      timing ? at_lag(w, w->power, ref + 1) : 0};
  want[22] = distance;

  // Early and late values are the half-symbol sums of the beats at ref and ref + 1
  for (int a = 0; a < 2; a++) {
    int lag[4] = {ref, next, ref, ref + 1};
    for (int n = 0; n < 4; n++) {
      int i = lag[n] - w->lag_first;
      int ok = a < in->antennas && i >= 0 && i < w->lags && (n < 2 || timing);
      want[6 + 4 * n + 2 * a] = ok ? (n < 2 ? w->re[i][a] : w->hre[i][a]) : 0;
      want[7 + 4 * n + 2 * a] = ok ? (n < 2 ? w->im[i][a] : w->him[i][a]) : 0;
    }
  }

  static const int field[23] = {3,  4,  5,  6,  7,  8,  11, 12, 13, 14, 15, 16,
                                17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 9};
  static const char *name[23] = {"pair", "pos",  "pos_next", "early", "on_time", "late",
                                 "re0",  "im0",  "re1",      "im1",   "nre0",    "nim0",
                                 "nre1", "nim1", "ere0",     "eim0",  "ere1",    "eim1",
                                 "lre0", "lim0", "lre1",     "lim1",  "distance"};
  for (int k = pair < 0 ? 1 : 0; k < 23; k++) {
    int64_t seen = hfs_vec_at(in->trk, row, in->tf[field[k]]);
    if (k == 1 || k == 2) seen = (uint32_t)seen;
    report->compared++;
    if (seen != want[k]) {
      char label[48];
      snprintf(label, sizeof label, "%s %s", what, name[k]);
      hfs_mismatch(report, row, label, want[k], seen);
    }
  }
}

// Spans of a set of alias heads, summed as 2L - S, S - L and S
typedef struct {
  uint64_t a, b, t;
  int m;
} alias_set_t;

static void alias_set_add(alias_set_t *set, int len, int span) {
  set->a += (uint64_t)(2 * len - span);
  set->b += (uint64_t)(span - len);
  set->t += (uint64_t)span;
  set->m++;
}

// The summed reading is no coarser than one head with b = 0 at FH420
static int alias_set_sure(const alias_set_t *set, int frame_len) {
  uint64_t f = (uint64_t)frame_len, m = (uint64_t)set->m;
  return 3 * f * f * set->a * m * m <= set->b * set->b * set->t * set->t;
}

// A set that reaches 15 heads ends whatever its spans, so the 4-bit count of hfs_trk holds it
#define ALIAS_SET_MAX 15

static int alias_set_done(const alias_set_t *set, int needed, int frame_len) {
  return (set->m >= needed && alias_set_sure(set, frame_len)) || set->m >= ALIAS_SET_MAX;
}

// Alias check progress over the heads of one lock, and the run of alias readings
typedef struct {
  int open;
  long row, reports;
  int readings, exits, check_sent, exit_sent;
  alias_set_t check, run;
} alias_state_t;

// Alias reading of one head: the phase of sum conj(first) second against half a frame rate
// over the span, with the normalization and the 804/256 stand-in for pi of the RTL
static int alias_reading(const int64_t *re1, const int64_t *im1, const int64_t *re2,
                         const int64_t *im2, int antennas, int frame_len, int span) {
  int64_t xr = 0, xi = 0;
  for (int a = 0; a < antennas; a++) {
    int64_t r1 = re1[a] >> 8, i1 = im1[a] >> 8, r2 = re2[a] >> 8, i2 = im2[a] >> 8;
    xr += r1 * r2 + i1 * i2;
    xi += r1 * i2 - i1 * r2;
  }
  if (xr <= 0) return 1;
  uint64_t mi = (uint64_t)(xi < 0 ? -xi : xi), mr = (uint64_t)xr;
  int shift = 0;
  for (int b = 16; b < 34; b++)
    if ((mi | mr) >> b & 1) shift = b - 15;
  uint64_t ni = (mi >> shift) & 0xFFFF, nr = (mr >> shift) & 0xFFFF;
  return (ni * (uint64_t)frame_len << 9) > nr * (uint64_t)span * 804;
}

// Alias windows on the longer side of the base window at t0 + b, t0 being the start of
// the head on its reference path, the reading of the exit rule and, while the check
// measures, their report. Returns -1 when a window is missing.
static int check_alias_head(hfs_report_t *report, const acq_files_t *in, alias_state_t *alias,
                            uint32_t t0, int phase, long from) {
  int len = in->len, frame_len = in->frame_len;
  int head_len = frame_len - HFS_BODY_LEN;
  int shift = in->table->shift[in->cfg->phase_count > 1 ? phase : 0];
  int b = shift == 0 ? 0 : len - shift;
  int late_repeat = head_len - len - b;
  if (late_repeat > len) late_repeat = len;
  // Only the side with the longer repeat is used
  int early = b > late_repeat && b >= ALIAS_MIN_REPEAT;
  int late = b <= late_repeat && late_repeat >= ALIAS_MIN_REPEAT;
  int spans[2] = {len + b, len + late_repeat};
  uint32_t first[3];
  int count = 0;
  if (early) first[count++] = t0 + (uint32_t)(b - len);
  if (early || late) first[count++] = t0 + (uint32_t)b;
  if (late) first[count++] = t0 + (uint32_t)(b + len);
  if (count == 0) return 0;
  static window_t beat[3];
  for (int k = 0; k < count; k++) {
    long r = from;
    while (r < in->req->records &&
           !(hfs_vec_at(in->req, r, in->qf[1]) == PASS_SEARCH &&
             hfs_vec_at(in->req, r, in->qf[4]) == 1 &&
             (uint32_t)hfs_vec_at(in->req, r, in->qf[2]) == first[k]))
      r++;
    beat[k].lags = 1;
    beat[k].lag_first = 0;
    if (r >= in->req->records ||
        load_window(in->rsp, in->rf, in->antennas, hfs_vec_at(in->req, r, in->qf[0]), &beat[k]))
      return -1;
    from = r + 1;
  }
  int span = early ? spans[0] : spans[1];
  int reads = 0, completes = 0;
  if (in->cfg->alias_exit > 0) {
    reads = alias_reading(beat[0].re[0], beat[0].im[0], beat[1].re[0], beat[1].im[0],
                          in->antennas, frame_len, span);
    alias->readings++;
    if (reads) {
      alias_set_add(&alias->run, len, span);
    } else {
      alias->run = (alias_set_t){0};
      alias->exit_sent = 0;
    }
    completes = reads && alias_set_done(&alias->run, in->cfg->alias_exit, frame_len);
    if (completes) alias->exits++;
  }

  // A head past the check reports only an alias it reads for the exit rule. Those reports form
  // a check of their own, which the head completing the run closes.
  int check = alias->open;
  if (!check && !reads) return 1;
  if (check) {
    alias_set_add(&alias->check, len, span);
    if (alias_set_done(&alias->check, in->cfg->alias_heads, frame_len)) alias->open = 0;
  }
  int pair = check ? alias->check_sent == 0 : alias->exit_sent == 0;
  int closes = check ? !alias->open || completes : completes;
  for (int k = 1; k < count; k++) {
    alias->row = next_report(in, alias->row, 3);
    if (alias->row >= in->trk->records) {
      hfs_error(report, "head at %u: no alias report %d", t0, k);
      return 0;
    }
    int64_t want[15] = {(uint32_t)(t0 + (uint32_t)(b + 2 * len - 1)),
                        pair,
                        t0,
                        t0,
                        frame_len,
                        early && k == 1 ? spans[0] : spans[1],
                        closes && k == count - 1};
    for (int a = 0; a < 2; a++) {
      int ok = a < in->antennas;
      want[7 + 2 * a] = ok ? beat[k].re[0][a] : 0;
      want[8 + 2 * a] = ok ? beat[k].im[0][a] : 0;
      want[11 + 2 * a] = ok ? beat[k - 1].re[0][a] : 0;
      want[12 + 2 * a] = ok ? beat[k - 1].im[0][a] : 0;
    }
    static const int field[15] = {2, 3, 4, 5, 6, 8, 10, 11, 12, 13, 14, 15, 16, 17, 18};
    static const char *name[15] = {"last_idx", "pair", "pos",  "pos_next", "frame_len",
                                   "head_len", "last", "re0",  "im0",      "re1",
                                   "im1",      "nre0", "nim0", "nre1",     "nim1"};
    for (int n = 0; n < 15; n++) {
      int64_t seen = hfs_vec_at(in->trk, alias->row, in->tf[field[n]]);
      if (n == 0 || n == 2 || n == 3) seen = (uint32_t)seen;
      report->compared++;
      if (seen != want[n]) {
        char what[48];
        snprintf(what, sizeof what, "alias report %s", name[n]);
        hfs_mismatch(report, alias->row, what, want[n], seen);
      }
    }
    alias->reports++;
    alias->row++;
  }
  if (check)
    alias->check_sent++;
  else
    alias->exit_sent++;
  return 1;
}

// Long-echo scan of the locked heads, as far as frame delivery waits for it
#define SCAN_CHUNK HFS_SCAN_CHUNK
#define SCAN_LIST 8
#define SCAN_SLOTS 4
#define SCAN_FAR_HALF 6
#define SCAN_FAR_LAGS (2 * SCAN_FAR_HALF + 1)
#define SCAN_FAR_SETTLE 4

typedef struct {
  int enabled, chunk, settled, pending, measuring_heads;
  int valid[SCAN_SLOTS], delay[SCAN_SLOTS];
  hfs_scan_found_t found;
  long scanned, measures;
} scan_state_t;

HFS_PAIR_SCAN(scan, int64_t, SCAN_LIST)

// Scan requests of one locked head follow its CIR request, at first = t0 + pre_len: the ranks
// of the chunk, then one request of SCAN_FAR_LAGS lags around each delay published when the head
// was accepted.
// Returns -1 when the head's requests or beats are missing.
static int scan_head(hfs_report_t *report, const acq_files_t *in, scan_state_t *scan, uint32_t t0,
                     long track, int64_t level, int post, int margin) {
  int len = in->len, head = in->frame_len - HFS_BODY_LEN;
  int chunks = len > SCAN_CHUNK ? 2 : 1, ranks = chunks == 1 ? 3 : 2;
  uint32_t cir_first = t0 + (uint32_t)(in->pre + post - margin), first = t0 + (uint32_t)in->pre;
  long cir = -1, rank_row[3], measure_row[SCAN_SLOTS + 1];
  int rank_count = 0, measure_count = 0;
  for (long r = track + 1; r < in->req->records; r++) {
    int pass = (int)hfs_vec_at(in->req, r, in->qf[1]);
    uint32_t at = (uint32_t)hfs_vec_at(in->req, r, in->qf[2]);
    if (cir < 0) {
      if (pass == PASS_CIR && at == cir_first) cir = r;
      continue;
    }
    if (pass != PASS_TRACK) continue;
    if (at != first) break;
    if (hfs_vec_at(in->req, r, in->qf[4]) == SCAN_FAR_LAGS) {
      if (measure_count <= SCAN_SLOTS) measure_row[measure_count++] = r;
    } else if (rank_count < 3 && measure_count == 0) {
      rank_row[rank_count++] = r;
    }
  }
  if (cir < 0) return -1;
  if (!scan->enabled) {
    report->compared++;
    if (rank_count || measure_count)
      hfs_error(report, "head at %u: scan request while the scan is off", t0);
    return 0;
  }

  // A head without its ranks was not scanned and measures nothing
  if (rank_count == 0) {
    report->compared++;
    if (measure_count)
      hfs_error(report, "head at %u: scan measurements without the scan ranks", t0);
    return 0;
  }

  // One measurement request per published delay, in slot order
  int want_measures = 0, last_issued = 0;
  for (int j = 0; j < SCAN_SLOTS; j++) {
    if (!scan->valid[j]) continue;
    report->compared++;
    int lag_first = scan->delay[j] - SCAN_FAR_HALF;
    if (want_measures < measure_count &&
        hfs_vec_at(in->req, measure_row[want_measures], in->qf[3]) != lag_first)
      hfs_mismatch(report, measure_row[want_measures], "scan measurement lag_first", lag_first,
                   hfs_vec_at(in->req, measure_row[want_measures], in->qf[3]));
    last_issued = want_measures < measure_count;
    want_measures++;
  }
  report->compared++;
  if (measure_count != want_measures)
    hfs_error(report, "head at %u: %d scan measurements for %d published delays", t0,
              measure_count, want_measures);
  scan->measures += measure_count;

  // A scanned head counts towards settling when it asks for its last published delay, or at once
  // when it finds no delay published
  int counts = want_measures > 0 ? last_issued : 1;
  if (scan->pending && counts && ++scan->measuring_heads >= SCAN_FAR_SETTLE) {
    scan->settled = 1;
    scan->pending = 0;
  }

  if (rank_count != ranks) return -1;
  int first_lag = -margin + SCAN_CHUNK * scan->chunk;
  int lags = len - SCAN_CHUNK * scan->chunk < SCAN_CHUNK ? len - SCAN_CHUNK * scan->chunk
                                                          : SCAN_CHUNK;
  static window_t beats[3];
  for (int k = 0; k < ranks; k++) {
    long r = rank_row[k];
    int lead = hfs_scan_lead(len, scan->chunk, k);
    report->compared += 2;
    if (hfs_vec_at(in->req, r, in->qf[3]) != first_lag + k * len - lead)
      hfs_mismatch(report, r, "scan lag_first", first_lag + k * len - lead,
                   hfs_vec_at(in->req, r, in->qf[3]));
    if (hfs_vec_at(in->req, r, in->qf[4]) != lags + lead)
      hfs_mismatch(report, r, "scan lags", lags + lead, hfs_vec_at(in->req, r, in->qf[4]));
    beats[k].lags = lags + lead;
    beats[k].lag_first = first_lag + k * len - lead;
    if (load_window(in->rsp, in->rf, in->antennas, hfs_vec_at(in->req, r, in->qf[0]), &beats[k]))
      return -1;
  }

  // The pair rule on the ranks' powers
  if (scan->chunk == 0) memset(&scan->found, 0, sizeof scan->found);
  static int64_t power[3][HFS_SCAN_CHUNK + 1];
  for (int k = 0; k < ranks; k++) {
    int lead = hfs_scan_lead(len, scan->chunk, k);
    power[k][0] = lead ? beats[k].power[0] : 0;
    for (int i = 0; i < lags; i++) power[k][1 + i] = beats[k].power[lead + i];
  }
  hfs_scan_chunk_t geometry = {ranks, lags, first_lag, len, head, margin, scan->valid, scan->delay};
  scan_chunk(&geometry, power, (int64_t)in->cfg->path_thr * level, &scan->found);
  scan->scanned++;
  if (++scan->chunk < chunks) return 0;

  // Publication; delivery waits for SCAN_FAR_SETTLE more scanned heads
  scan->chunk = 0;
  int any = 0;
  for (int j = 0; j < SCAN_SLOTS; j++) {
    scan->valid[j] = scan->found.valid[j];
    scan->delay[j] = scan->found.delay[j];
    any |= scan->valid[j];
  }
  if (!scan->settled && !scan->pending) {
    scan->settled = !any;
    scan->pending = any;
  }
  return 0;
}

// Peak offset of a phase-table entry from the head start
static int peak_offset(const acq_files_t *in, int entry) {
  int shift = in->table->shift[entry];
  int b = shift == 0 ? 0 : in->len - shift;
  return 2 * b > in->frame_len - HFS_BODY_LEN ? b - in->len : b;
}

// Coarse windows into coarse measurements, search windows into peak reports, up to lock_req.
// confirm_distance is the distance from the peak that moved to confirm to the origin of the
// confirmation's pos, -1 when no peak did, and search_end the last_idx of the last search report.
static void check_prelock(hfs_report_t *report, const acq_files_t *in, long lock_req, long *coarse,
                          long *search, int64_t *confirm_distance, int64_t *search_end) {
  long per_window = (in->frame_len + 23) / 24;
  long coarse_row = 0, peak_row = 0;
  int windows = 0;
  int64_t cr = 0, ci = 0;
  int have_avg = 0, previous_peak = 0;
  int64_t pavg = 0;
  uint32_t previous_u = 0, previous_end = 0;
  int previous_pass = -1;
  int rotating = in->cfg->phase_count > 1;
  ident_t ident = {0, 0, -1, 0, 0};
  static window_t w;
  *confirm_distance = -1;
  *search_end = -1;

  for (long q = 0; q + per_window <= lock_req;) {
    int pass = (int)hfs_vec_at(in->req, q, in->qf[1]);
    if (pass != 0 && pass != 1) {
      q++;
      continue;
    }

    // A run restarts at any break in the 24-lag stepping
    int run_ok = 1;
    uint32_t w0 = (uint32_t)hfs_vec_at(in->req, q, in->qf[2]);
    int delay = (int)hfs_vec_at(in->req, q, in->qf[5]);
    for (long k = 0; k < per_window && run_ok; k++)
      run_ok = hfs_vec_at(in->req, q + k, in->qf[1]) == pass &&
               (uint32_t)hfs_vec_at(in->req, q + k, in->qf[2]) == w0 + 24u * (uint32_t)k &&
               hfs_vec_at(in->req, q + k, in->qf[5]) == delay && !hfs_vec_at(in->req, q + k,
                                                                             in->qf[6]);
    if (!run_ok || load_search_window(in, q, per_window, &w) || w.lags != in->frame_len) {
      q++;
      continue;
    }
    if (pass != previous_pass) {
      windows = 0;
      cr = ci = 0;
      have_avg = 0;
      previous_peak = 0;
      ident.drift = 0;
    } else if (pass == 1 && w0 != previous_end + 1u - (uint32_t)(in->len - 1)) {
      have_avg = 0;
      previous_peak = 0;
      ident.drift = 0;
    }

    // The confirmation that follows an identification uses the predicted head's own state
    if (ident.confirm_after >= 0 && q > ident.confirm_after) {
      for (long r = ident.confirm_after + 1; r < in->req->records; r++) {
        if (hfs_vec_at(in->req, r, in->qf[1]) != PASS_TRACK) continue;
        report->compared += 2;
        if ((uint32_t)hfs_vec_at(in->req, r, in->qf[2]) != ident.confirm_first)
          hfs_mismatch(report, r, "confirm first", ident.confirm_first,
                       (uint32_t)hfs_vec_at(in->req, r, in->qf[2]));
        if (hfs_vec_at(in->req, r, in->qf[7]) != ident.confirm_state)
          hfs_mismatch(report, r, "confirm state", ident.confirm_state,
                       hfs_vec_at(in->req, r, in->qf[7]));
        break;
      }
      ident.confirm_after = -1;
    }
    previous_pass = pass;
    previous_end = w0 + (uint32_t)(in->frame_len - 1 + in->len - 1);

    if (pass == 0) {
      int best = 0;
      int64_t sum = w.power[0];
      for (int i = 1; i < w.lags; i++) {
        sum += w.power[i];
        if (w.power[i] > w.power[best]) best = i;
      }
      // A quiet window restarts the stage without a measurement
      if ((w.power[best] << QUIET_SHIFT) < sum) {
        windows = 0;
        cr = ci = 0;
        q += per_window;
        continue;
      }
      for (int a = 0; a < in->antennas; a++) {
        cr = (int32_t)(cr + w.re[best][a]);
        ci = (int32_t)(ci + w.im[best][a]);
      }
      int needed = in->cfg->coarse_avg > 0 ? in->cfg->coarse_avg : 1;
      if (++windows >= needed) {
        uint32_t end = w0 + (uint32_t)(in->frame_len - 1 + in->len - 1 + delay);
        coarse_row = next_report(in, coarse_row, 0);
        if (coarse_row >= in->trk->records) {
          hfs_error(report, "no coarse measurement for the window ending at %u", end);
        } else {
          int64_t want[4] = {end, delay, cr, ci};
          static const int field[4] = {2, 9, 11, 12};
          static const char *name[4] = {"last_idx", "delay", "re0", "im0"};
          compare_report(report, in, coarse_row, want, field, name, 4);
          coarse_row++;
          (*coarse)++;
        }
        windows = 0;
        cr = ci = 0;
      }
    } else {
      int best = -1;
      for (int i = 0; i < w.lags; i++) {
        int64_t eq = w.energy[i] >> 16;
        int64_t floor = (int64_t)in->cfg->search_eta * ((eq << in->degree) - eq);
        int candidate = w.power[i] * 256 >= floor && (!have_avg || w.power[i] * 4 >= pavg);
        if (candidate && (best < 0 || w.power[i] > w.power[best])) best = i;
      }
      if (best >= 0) {
        int64_t p0 = w.power[best];
        pavg = have_avg ? pavg + ((p0 - pavg) >> in->cfg->search_adapt_shift) : p0;
        have_avg = 1;
        uint32_t u = w0 + (uint32_t)best;
        int32_t slip = (int32_t)(u - previous_u - (uint32_t)in->frame_len);
        int pair = previous_peak && slip >= -2 && slip <= 2;
        *confirm_distance = pair ? in->frame_len + in->pre - peak_offset(in, 0) : -1;
        int64_t distance = in->frame_len;
        if (rotating) {
          distance = 0;
          *confirm_distance = -1;
          int64_t early = best > 0 ? w.power[best - 1] : 0;
          int64_t late = best + 1 < w.lags ? w.power[best + 1] : 0;
          int quarter = peak_quarter(early, p0, late);
          pair = 0;
          if (previous_peak && slip >= -in->len && slip <= in->len) {
            int measured = 4 * slip + quarter - ident.quarter;
            int rounded, diff, hit, edge;
            for (;;) {
              int t = measured - ident.drift + 2;
              rounded = t >= 0 ? t / 4 : -((-t + 3) / 4);
              diff = rounded <= 0 ? -rounded : in->len - rounded;

              // A reading halfway between two slips fails at once, with no retry at zero drift
              edge = t == 4 * rounded;
              hit = !edge && rounded > -in->len && rounded < in->len && in->table->hit[diff];
              if (hit || edge || ident.drift == 0) break;
              ident.drift = 0;
            }
            if (hit) {
              int residual = measured - 4 * rounded;
              ident.drift = residual > 7 ? 7 : residual < -8 ? -8 : residual;
              pair = 1;
              distance = in->frame_len + rounded;
              if (!in->table->ambiguous[diff]) {
                int k = in->table->index[diff];
                int shift = in->table->shift[k];
                int b = shift == 0 ? 0 : in->len - shift;
                int head = in->frame_len - HFS_BODY_LEN;
                uint32_t t0 = u - (uint32_t)(2 * b > head ? b - in->len : b);
                ident.confirm_after = q + per_window - 1;
                ident.confirm_first = t0 + (uint32_t)in->frame_len + (uint32_t)in->pre;
                ident.confirm_state = in->table->state[(k + 1) % in->table->count];
                *confirm_distance = (uint32_t)(ident.confirm_first - u);
              }
            }
          }
          ident.quarter = quarter;
        }
        uint32_t end = w0 + (uint32_t)(in->frame_len - 1 + in->len - 1);
        peak_row = next_report(in, peak_row, 2);
        if (peak_row >= in->trk->records) {
          hfs_error(report, "no peak report for the search window ending at %u", end);
        } else {
          // A peak on the last beat has no late half value, so it carries no timing reading.
          // Search peaks of rotating heads carry a distance only when their lookup hits.
          int timing = best + 1 < w.lags;
          int64_t want[20] = {end, pair, u, u, timing && best > 0 ? w.power[best - 1] : 0,
                              timing ? w.power[best] : 0, timing ? w.power[best + 1] : 0};
          want[19] = distance;
          for (int a = 0; a < 2; a++) {
            int in_range = a < in->antennas;
            want[7 + 2 * a] = in_range ? w.re[best][a] : 0;
            want[8 + 2 * a] = in_range ? w.im[best][a] : 0;
            want[11 + 2 * a] = in_range && timing ? w.hre[best][a] : 0;
            want[12 + 2 * a] = in_range && timing ? w.him[best][a] : 0;
            want[15 + 2 * a] = in_range && timing ? w.hre[best + 1][a] : 0;
            want[16 + 2 * a] = in_range && timing ? w.him[best + 1][a] : 0;
          }
          static const int field[20] = {2,  3,  4,  5,  6,  7,  8,  11, 12, 13,
                                        14, 19, 20, 21, 22, 23, 24, 25, 26, 9};
          static const char *name[20] = {"last_idx", "pair", "pos",  "pos_next", "early",
                                         "on_time",  "late", "re0",  "im0",      "re1",
                                         "im1",      "ere0", "eim0", "ere1",     "eim1",
                                         "lre0",     "lim0", "lre1", "lim1",     "distance"};
          compare_report(report, in, peak_row, want, field, name, 20);
          peak_row++;
          (*search)++;
        }
        *search_end = end;
        previous_u = u;
      }
      previous_peak = best >= 0;
    }
    q += per_window;
  }
}

// The scan switch, from acq_cfg.txt where the record has it, -1 otherwise
static int scan_enable_field(const char *dir) {
  hfs_vec_t acfg;
  char path[1024];
  snprintf(path, sizeof path, "%s/acq_cfg.txt", dir);
  if (hfs_vec_read(&acfg, path) != 0) return -1;
  int field = hfs_vec_find(&acfg, "scan_enable");
  int value = field >= 0 && acfg.records == 1 ? (int)hfs_vec_at(&acfg, 0, field) != 0 : -1;
  hfs_vec_free(&acfg);
  return value;
}

// Records written before the alias exit rule lack its field, which then reads as 0 (off)
static int has_alias_exit(const char *dir) {
  char path[1024], line[1024];
  snprintf(path, sizeof path, "%s/acq_cfg.txt", dir);
  FILE *file = fopen(path, "r");
  if (!file) return 0;
  int found = fgets(line, sizeof line, file) && strstr(line, " alias_exit");
  fclose(file);
  return found;
}

int hfs_check_acq(const char *dir) {
  hfs_report_t report;
  hfs_report_init(&report, "acq");
  hfs_vec_t cfgv, acfg, req, rsp, frames, trk;
  int cf[7], af[14], qf[8], rf[14], ff[6], tf[27];
  if (hfs_load(&report, &cfgv, dir, "cfg.txt",
               "degree pre_len post_len pn_taps pn_base margin antennas",
               cf) ||
      hfs_load(&report, &acfg, dir, "acq_cfg.txt",
               has_alias_exit(dir)
                   ? "bsw fsw switch_margin switch_frames path_thr thr_floor thr_avg_shift "
                     "loss_count coarse_avg search_eta search_adapt_shift phase_count alias_heads "
                     "alias_exit"
                   : "bsw fsw switch_margin switch_frames path_thr thr_floor thr_avg_shift "
                     "loss_count coarse_avg search_eta search_adapt_shift phase_count alias_heads",
               af))
    return hfs_report_finish(&report);
  int antennas = (int)hfs_vec_at(&cfgv, 0, cf[6]);
  if (antennas < 1 || antennas > 2 || cfgv.records != 1 || acfg.records != 1) {
    hfs_error(&report, "cfg.txt or acq_cfg.txt must hold one record");
    return hfs_report_finish(&report);
  }
  if (hfs_load(&report, &req, dir, "corr_req.txt",
               "seq pass first lag_first lags delay flushed state", qf) ||
      hfs_load(&report, &rsp, dir, "corr_rsp.txt",
               antennas == 2 ? "seq pass lag frame last energy re0 im0 re1 im1 hre0 him0 hre1 him1"
                             : "seq pass lag frame last energy re0 im0 hre0 him0",
               rf) ||
      hfs_load(&report, &frames, dir, "frame.txt", "t0 frame phase locked move discard", ff) ||
      hfs_load(&report, &trk, dir, "trk_in.txt",
               "seq kind last_idx pair pos pos_next early on_time late delay down re0 im0 re1 im1 "
               "nre0 nim0 nre1 nim1 ere0 eim0 ere1 eim1 lre0 lim0 lre1 lim1",
               tf))
    return hfs_report_finish(&report);

  int degree = (int)hfs_vec_at(&cfgv, 0, cf[0]);
  int pre = (int)hfs_vec_at(&cfgv, 0, cf[1]), post = (int)hfs_vec_at(&cfgv, 0, cf[2]);
  int margin = (int)hfs_vec_at(&cfgv, 0, cf[5]);
  int len = (1 << (degree == 8 ? 8 : 9)) - 1;
  int frame_len = pre + len + post + HFS_BODY_LEN;
  int64_t v[14] = {0};
  for (int k = 0; k < (has_alias_exit(dir) ? 14 : 13); k++) v[k] = hfs_vec_at(&acfg, 0, af[k]);
  acq_cfg_t cfg = {(int)v[0], (int)v[1], (int)v[2],  (int)v[3],  (int)v[4],
                   (int)v[5], (int)v[6], (int)v[7],  (int)v[8],  (int)v[9],
                   (int)v[10], (int)v[11], (int)v[12], (int)v[13]};

  // Rotating heads need the phase table the run used
  static phase_table_t table;
  table.count = 1;
  table.state[0] = table.shift[0] = 0;
  if (cfg.phase_count > 1) {
    hfs_vec_t phases;
    int pf[3];
    if (hfs_load(&report, &phases, dir, "phases.txt", "index state shift", pf))
      return hfs_report_finish(&report);
    if (phases.records != cfg.phase_count || cfg.phase_count > HFS_PHASE_MAX) {
      hfs_error(&report, "phases.txt holds %ld entries, phase_count is %d", phases.records,
                cfg.phase_count);
      return hfs_report_finish(&report);
    }
    table.count = cfg.phase_count;
    for (long r = 0; r < phases.records; r++) {
      int k = (int)hfs_vec_at(&phases, r, pf[0]);
      if (k < 0 || k >= table.count) continue;
      table.state[k] = (int)hfs_vec_at(&phases, r, pf[1]);
      table.shift[k] = (int)hfs_vec_at(&phases, r, pf[2]);
    }
  }
  build_slip_map(&table, len);
  int switch_needed = cfg.switch_frames > 0 ? cfg.switch_frames : 1;
  int loss_needed = cfg.loss_count > 0 ? cfg.loss_count : 1;

  // Path level from the last confirmation
  // Events of a lock are delivered (locked) or held for the alias check (neither flag)
  long first_locked = -1;
  for (long r = 0; r < frames.records && first_locked < 0; r++)
    if (hfs_vec_at(&frames, r, ff[3]) || !hfs_vec_at(&frames, r, ff[5])) first_locked = r;
  if (first_locked < 0) {
    acq_files_t files = {&req, &rsp, &trk, qf, rf, tf, antennas, degree, len, frame_len, pre, &cfg, &table};
    long coarse_checked = 0, search_checked = 0;
    int64_t confirm_distance, search_end;
    check_prelock(&report, &files, req.records, &coarse_checked, &search_checked,
                  &confirm_distance, &search_end);
    printf("acq: %ld coarse measurements, %ld search peaks, no locked head\n", coarse_checked,
           search_checked);
    return hfs_report_finish(&report);
  }
  uint32_t t0 = (uint32_t)hfs_vec_at(&frames, first_locked, ff[0]);
  long track = find_track(&req, qf, t0 + (uint32_t)pre, 0);
  acq_files_t files = {&req, &rsp, &trk, qf, rf, tf, antennas, degree, len, frame_len, pre, &cfg, &table};
  long coarse_checked = 0, search_checked = 0;
  int64_t confirm_distance, search_end;
  check_prelock(&report, &files, track < 0 ? req.records : track, &coarse_checked, &search_checked,
                &confirm_distance, &search_end);
  long confirm = -1;
  for (long r = 0; r < (track < 0 ? req.records : track); r++)
    if (hfs_vec_at(&req, r, qf[1]) == PASS_TRACK) confirm = r;
  static window_t w;
  if (confirm < 0) {
    hfs_error(&report, "no confirmation window before the first locked head");
    return hfs_report_finish(&report);
  }
  w.lag_first = (int)hfs_vec_at(&req, confirm, qf[3]);
  w.lags = (int)hfs_vec_at(&req, confirm, qf[4]);
  long confirm_seq = hfs_vec_at(&req, confirm, qf[0]);
  if (w.lags > WINDOW_MAX || load_window(&rsp, rf, antennas, confirm_seq, &w)) {
    hfs_error(&report, "confirmation window %ld incomplete", confirm);
    return hfs_report_finish(&report);
  }
  int64_t pm = 0;
  int strongest = 0;
  for (int i = 0; i < w.lags; i++)
    if (w.power[i] > pm) {
      pm = w.power[i];
      strongest = i;
    }

  // Report of the last confirmation: the strongest lag and its two neighbours
  {
    // A confirmation that follows another one lies a frame after it
    int after_confirm = 0;
    for (long r = confirm - 1; r >= 0; r--) {
      int pass = (int)hfs_vec_at(&req, r, qf[1]);
      int window = pass == 0 || (pass == PASS_SEARCH && hfs_vec_at(&req, r, qf[4]) > 1);
      after_confirm = pass == PASS_TRACK;
      if (after_confirm || window) break;
    }

    // The first confirmation after code search counts its window from the close of the search
    // window when that comes later, because its data may already be in the ring
    uint32_t origin = (uint32_t)hfs_vec_at(&req, confirm, qf[2]);
    uint32_t end = origin + (uint32_t)(cfg.fsw + len - 1);
    if (!after_confirm && search_end >= 0) {
      uint32_t from_search = (uint32_t)search_end + (uint32_t)(cfg.bsw + cfg.fsw + len - 1);
      if ((int32_t)(from_search - end) > 0) end = from_search;
    }
    long row = 0;
    while (row < trk.records && !(hfs_vec_at(&trk, row, tf[1]) == 2 &&
                                  (uint32_t)hfs_vec_at(&trk, row, tf[2]) == end))
      row++;
    if (row >= trk.records) {
      hfs_error(&report, "no peak report for the confirmation ending at %u", end);
    } else {
      int64_t distance = after_confirm ? frame_len : confirm_distance;
      if (distance < 0)
        hfs_error(&report, "no search peak moved to the confirmation at %u", origin);
      int ls = w.lag_first + strongest;
      compare_peak(&report, &files, row, &w, origin, ls, ls, 1, strongest + 1 < w.lags, distance,
                   "confirmation report");
    }
  }

  // The reference lag at lock rests on the search peak level, so it is read from the first report
  int lr = 0, anchor = 0, early_run = 0, late_run = 0, switch_run = 0, misses = 0;
  int previous_hit = 0;
  {
    uint32_t end = t0 + (uint32_t)(pre + cfg.fsw + len - 1);
    for (long r = 0; r < trk.records; r++)
      if (hfs_vec_at(&trk, r, tf[1]) == 2 && (uint32_t)hfs_vec_at(&trk, r, tf[2]) == end) {
        lr = (int32_t)((uint32_t)hfs_vec_at(&trk, r, tf[4]) - t0 - (uint32_t)pre);
        break;
      }
  }

  // Frame delivery also waits for the long-echo scan, whose switch older records lack. Their
  // runs are taken to scan when a locked head asks for lags after its CIR request.
  scan_state_t scan = {0};
  scan.enabled = scan_enable_field(dir);
  for (long e = first_locked; scan.enabled < 0; e++) {
    if (e >= frames.records || (!hfs_vec_at(&frames, e, ff[3]) && hfs_vec_at(&frames, e, ff[5]))) {
      scan.enabled = 0;
      break;
    }
    uint32_t head_t0 = (uint32_t)hfs_vec_at(&frames, e, ff[0]);
    uint32_t cir_first = head_t0 + (uint32_t)(pre + post - margin);
    int after_cir = 0;
    for (long r = 0; r < req.records && scan.enabled < 0; r++) {
      int pass = (int)hfs_vec_at(&req, r, qf[1]);
      uint32_t at = (uint32_t)hfs_vec_at(&req, r, qf[2]);
      if (pass == PASS_CIR && at == cir_first) after_cir = 1;
      if (after_cir && pass == PASS_TRACK && at == head_t0 + (uint32_t)pre) scan.enabled = 1;
    }
  }
  scan.settled = !scan.enabled;

  // Locked heads in order
  long trk_row = 0, heads = 0, reports = 0;
  alias_state_t alias = {.open = cfg.alias_heads > 0};
  int alias_done = cfg.alias_heads == 0;

  // The head whose confirmation completed the lock is measured first, one frame earlier.
  // Alias windows sit at the reference path of their head.
  if (alias.open || cfg.alias_exit > 0) {
    int first_phase = (int)hfs_vec_at(&frames, first_locked, ff[2]);
    int confirm_phase = (first_phase + table.count - 1) % table.count;
    uint32_t confirm_t0 = t0 - (uint32_t)frame_len;
    if (check_alias_head(&report, &files, &alias, confirm_t0 + (uint32_t)lr, confirm_phase,
                         confirm) < 0)
      hfs_error(&report, "confirmed head at %u: alias windows missing", confirm_t0);
    if (!alias.open) alias_done = 1;
  }
  for (long e = first_locked; e < frames.records; e++) {
    if (!hfs_vec_at(&frames, e, ff[3]) && hfs_vec_at(&frames, e, ff[5])) break;
    t0 = (uint32_t)hfs_vec_at(&frames, e, ff[0]);
    report.compared++;
    if (hfs_vec_at(&frames, e, ff[3]) != (alias_done && scan.settled))
      hfs_mismatch(&report, e, "event locked (delivered after the alias check and the scan)",
                   alias_done && scan.settled, hfs_vec_at(&frames, e, ff[3]));
    track = find_track(&req, qf, t0 + (uint32_t)pre, track < 0 ? 0 : track);
    if (track < 0) {
      if (e + 1 < frames.records) hfs_error(&report, "head at %u has no TRACK request", t0);
      break;
    }
    w.lag_first = (int)hfs_vec_at(&req, track, qf[3]);
    w.lags = (int)hfs_vec_at(&req, track, qf[4]);
    int phase = (int)hfs_vec_at(&frames, e, ff[2]);
    report.compared += 2;
    if (cfg.phase_count > 1 && (report.compared++, phase < 0 || phase >= table.count ||
                                hfs_vec_at(&req, track, qf[7]) != table.state[phase]))
      hfs_mismatch(&report, track, "TRACK state of the event's phase",
                   phase >= 0 && phase < table.count ? table.state[phase] : -1,
                   hfs_vec_at(&req, track, qf[7]));
    if (w.lag_first != -cfg.bsw)
      hfs_mismatch(&report, track, "TRACK lag_first", -cfg.bsw, w.lag_first);
    if (w.lags != cfg.bsw + cfg.fsw + 1)
      hfs_mismatch(&report, track, "TRACK lags", cfg.bsw + cfg.fsw + 1, w.lags);
    if (w.lags > WINDOW_MAX || load_window(&rsp, rf, antennas, hfs_vec_at(&req, track, qf[0]), &w))
      break;
    heads++;

    // Frame-rate alias windows of this head
    if (alias.open || cfg.alias_exit > 0) {
      int status = check_alias_head(&report, &files, &alias, t0 + (uint32_t)lr, phase, track);
      if (status < 0) {
        if (e + 1 < frames.records)
          hfs_error(&report, "head at %u: alias windows missing", t0);
        break;
      }
      if (!alias.open) alias_done = 1;
    }

    // Strongest lag and earliest path, a path being a significant local peak
    int ls = w.lag_first, le = NO_PATH;
    int64_t best = -1;
    for (int i = 0; i < w.lags; i++) {
      int lag = w.lag_first + i;
      int64_t left = i > 0 ? w.power[i - 1] : 0, right = i + 1 < w.lags ? w.power[i + 1] : 0;
      int path = significant(&cfg, degree, pm, w.power[i], w.energy[i]) && w.power[i] >= left &&
                 w.power[i] >= right;
      if (path && le == NO_PATH) le = lag;
      if (w.power[i] > best) {
        best = w.power[i];
        ls = lag;
      }
    }
    int64_t p_ls = at_lag(&w, w.power, ls), p_lr = at_lag(&w, w.power, lr);
    int hit = significant(&cfg, degree, pm, p_ls, at_lag(&w, w.energy, ls));

    // The timing reading needs a path at lr, with its late half value in the window
    int timing = lr + 1 >= w.lag_first && lr + 1 < w.lag_first + w.lags &&
                 significant(&cfg, degree, pm, p_lr, at_lag(&w, w.energy, lr));
    pm += (p_ls - pm) >> cfg.thr_avg_shift;

    // The scan tests its beats against the level as the CIR pass ends
    if (scan_head(&report, &files, &scan, t0, track, pm, post, margin) < 0 && e + 1 < frames.records)
      hfs_error(&report, "head at %u: scan requests or beats missing", t0);

    // Reference switch and boundary move
    int lr_next = lr;
    switch_run = hit && p_ls * 256 > p_lr * (256 + cfg.switch_margin) ? switch_run + 1 : 0;
    if (switch_run >= switch_needed) {
      lr_next = ls;
      switch_run = 0;
    }
    early_run = hit && le != NO_PATH && le < 0 ? early_run + 1 : 0;
    late_run = hit && le != NO_PATH && le > 0 ? late_run + 1 : 0;
    int move = 0;
    if (early_run >= switch_needed)
      move = -1;
    else if (late_run >= switch_needed && anchor > -(margin >> 1))
      move = 1;
    if (hit && le != NO_PATH) anchor = (le < anchor ? le : anchor) - move;

    // Peak report of a hit
    if (hit) {
      uint32_t end = t0 + (uint32_t)(pre + cfg.fsw + len - 1);
      while (trk_row < trk.records && !(hfs_vec_at(&trk, trk_row, tf[1]) == 2 &&
                                        (uint32_t)hfs_vec_at(&trk, trk_row, tf[2]) == end))
        trk_row++;
      if (trk_row >= trk.records) {
        hfs_error(&report, "head at %u: no peak report ending at %u", t0, end);
        trk_row = 0;
      } else {
        compare_peak(&report, &files, trk_row, &w, t0 + (uint32_t)pre, lr, lr_next,
                     heads == 1 ? -1 : previous_hit, timing && lr_next == lr, frame_len,
                     "peak report");
        reports++;
        trk_row++;
      }
    }
    previous_hit = hit;
    misses = hit ? 0 : misses + 1;
    lr = lr_next - move;

    // Next event spacing, unless the lock ends here. After an exit by the alias rule no
    // event of this lock may follow.
    if (misses >= loss_needed) break;
    if (alias.exits > 0) {
      report.compared++;
      if (e + 1 < frames.records &&
          (uint32_t)hfs_vec_at(&frames, e + 1, ff[0]) - t0 == (uint32_t)frame_len + (uint32_t)move)
        hfs_error(&report, "head at %u: the alias rule did not drop the lock", t0);
      break;
    }
    if (e + 1 < frames.records &&
        (hfs_vec_at(&frames, e + 1, ff[3]) || !hfs_vec_at(&frames, e + 1, ff[5]))) {
      uint32_t t0_next = (uint32_t)hfs_vec_at(&frames, e + 1, ff[0]);
      report.compared += 2;
      if ((int32_t)(t0_next - t0 - (uint32_t)frame_len) != move)
        hfs_mismatch(&report, e + 1, "t0 - previous t0 - F", move,
                     (int32_t)(t0_next - t0 - (uint32_t)frame_len));
      if (hfs_vec_at(&frames, e + 1, ff[4]) != move)
        hfs_mismatch(&report, e + 1, "move", move, hfs_vec_at(&frames, e + 1, ff[4]));
    }
  }
  printf("acq: %ld coarse measurements, %ld search peaks, %ld locked heads, %ld locked reports, "
         "%ld alias reports, %d alias readings, %d alias exits\n",
         coarse_checked, search_checked, heads, reports, alias.reports, alias.readings,
         alias.exits);
  if (scan.enabled)
    printf("acq: long-echo scan on %ld heads, %ld measurements, settled %s\n", scan.scanned,
           scan.measures, scan.settled ? "within the lock" : "never");
  if (heads == 0) hfs_error(&report, "no locked head could be checked");
  return hfs_report_finish(&report);
}
