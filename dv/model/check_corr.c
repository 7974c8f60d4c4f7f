// Correlator checker
#include <stdlib.h>
#include <string.h>

#include "hfs_check.h"
#include "hfs_fixed.h"

#define ENERGY_MAX ((1ll << 40) - 1)

enum { PASS_COARSE, PASS_SEARCH, PASS_TRACK, PASS_CIR };

// Every symbol n carries the off-time sample x(n - 1/2) when the run recorded it
typedef struct {
  uint32_t first;
  uint32_t size;
  int antennas;
  int has_half;
  uint8_t *present;
  int32_t *re[2];
  int32_t *im[2];
  int32_t *half_re[2];
  int32_t *half_im[2];
} symbols_t;

static int symbol_at(const symbols_t *sym, uint32_t index, int antenna, int32_t *re, int32_t *im) {
  uint32_t offset = index - sym->first;
  if (offset >= sym->size || !sym->present[offset]) return -1;
  *re = sym->re[antenna][offset];
  *im = sym->im[antenna][offset];
  return 0;
}

static int half_at(const symbols_t *sym, uint32_t index, int antenna, int32_t *re, int32_t *im) {
  uint32_t offset = index - sym->first;
  if (!sym->has_half || offset >= sym->size || !sym->present[offset]) return -1;
  *re = sym->half_re[antenna][offset];
  *im = sym->half_im[antenna][offset];
  return 0;
}

static int is_16bit(int64_t v) { return v >= -32768 && v <= 32767; }

// Columns hre<a> and him<a> of every antenna; 1 when all of them are there
static int find_half_fields(const hfs_vec_t *vec, int antennas, int field[4]) {
  int found = 1;
  for (int a = 0; a < antennas; a++) {
    char name[16];
    snprintf(name, sizeof name, "hre%d", a);
    field[2 * a] = hfs_vec_find(vec, name);
    snprintf(name, sizeof name, "him%d", a);
    field[2 * a + 1] = hfs_vec_find(vec, name);
    if (field[2 * a] < 0 || field[2 * a + 1] < 0) found = 0;
  }
  return found;
}

static int load_symbols(hfs_report_t *report, const char *dir, int antennas, symbols_t *sym) {
  hfs_vec_t vec;
  int field[6];
  const char *names = antennas == 2 ? "idx brk re0 im0 re1 im1" : "idx brk re0 im0";
  if (hfs_load(report, &vec, dir, "sym.txt", names, field) != 0) return -1;
  if (vec.records == 0) {
    hfs_error(report, "sym.txt holds no symbol");
    hfs_vec_free(&vec);
    return -1;
  }

  memset(sym, 0, sizeof *sym);
  sym->antennas = antennas;
  int half_field[4];
  sym->has_half = find_half_fields(&vec, antennas, half_field);
  sym->first = (uint32_t)hfs_vec_at(&vec, 0, field[0]);
  uint32_t last = 0;
  for (long r = 0; r < vec.records; r++) {
    uint32_t offset = (uint32_t)hfs_vec_at(&vec, r, field[0]) - sym->first;
    if (offset > last) last = offset;
  }
  if (last >= (1u << 24)) {
    hfs_error(report, "sym.txt indices span more than 2^24 symbols");
    hfs_vec_free(&vec);
    return -1;
  }

  sym->size = last + 1;
  sym->present = calloc(sym->size, 1);
  for (int a = 0; a < antennas; a++) {
    sym->re[a] = calloc(sym->size, sizeof(int32_t));
    sym->im[a] = calloc(sym->size, sizeof(int32_t));
    sym->half_re[a] = calloc(sym->size, sizeof(int32_t));
    sym->half_im[a] = calloc(sym->size, sizeof(int32_t));
  }
  for (long r = 0; r < vec.records; r++) {
    uint32_t offset = (uint32_t)hfs_vec_at(&vec, r, field[0]) - sym->first;
    if (sym->present[offset]) hfs_error(report, "sym.txt record %ld repeats index %u", r, offset);
    sym->present[offset] = 1;
    for (int a = 0; a < antennas; a++) {
      int64_t re = hfs_vec_at(&vec, r, field[2 + 2 * a]);
      int64_t im = hfs_vec_at(&vec, r, field[3 + 2 * a]);
      int64_t hre = sym->has_half ? hfs_vec_at(&vec, r, half_field[2 * a]) : 0;
      int64_t him = sym->has_half ? hfs_vec_at(&vec, r, half_field[2 * a + 1]) : 0;
      if (!is_16bit(re) || !is_16bit(im) || !is_16bit(hre) || !is_16bit(him)) {
        hfs_error(report, "sym.txt record %ld: a sample is not 16-bit signed", r);
        hfs_vec_free(&vec);
        return -1;
      }
      sym->re[a][offset] = (int32_t)re;
      sym->im[a][offset] = (int32_t)im;
      sym->half_re[a][offset] = (int32_t)hre;
      sym->half_im[a][offset] = (int32_t)him;
    }
  }
  hfs_vec_free(&vec);
  return 0;
}

// Coarse delayed product
static int delayed_product(const symbols_t *sym, uint32_t n, int delay, int antenna, int32_t *zr,
                           int32_t *zi) {
  int32_t ar, ai, br, bi;
  if (symbol_at(sym, n, antenna, &ar, &ai) ||
      symbol_at(sym, n + (uint32_t)delay, antenna, &br, &bi))
    return -1;
  int64_t re = (int64_t)ar * br + (int64_t)ai * bi;
  int64_t im = (int64_t)ar * bi - (int64_t)ai * br;
  *zr = hfs_sat((re + (1 << 13)) >> 14, 16);
  *zi = hfs_sat((im + (1 << 13)) >> 14, 16);
  return 0;
}

typedef struct {
  int64_t re[2];
  int64_t im[2];
  int64_t half_re[2];
  int64_t half_im[2];
  int64_t energy;
} beat_t;

// Expected beat of one lag
static int expected_beat(const symbols_t *sym, const hfs_pn_t *pn, int pass, uint32_t first,
                         int lag, int delay, int shift, int margin, beat_t *beat) {
  int len = hfs_pn_len(pn);
  int q = pn->pre_len + pn->post_len - margin;
  memset(beat, 0, sizeof *beat);
  for (int a = 0; a < sym->antennas; a++) {
    int64_t sr = 0, si = 0, hr = 0, hi = 0;
    for (int j = 0; j < len; j++) {
      int32_t xr, xi, yr, yi;
      int chip;
      uint32_t n = first + (uint32_t)lag + (uint32_t)j;
      if (pass == PASS_COARSE) {
        chip = hfs_chip_value(pn->mseq[j]) * hfs_chip_value(pn->mseq[(j + delay) % len]);
        if (delayed_product(sym, n, delay, a, &xr, &xi)) return -1;
      } else if (pass == PASS_SEARCH) {
        chip = hfs_chip_value(pn->mseq[j]);
        if (symbol_at(sym, n, a, &xr, &xi)) return -1;
      } else if (pass == PASS_TRACK) {
        chip = hfs_chip_value(pn->mseq[(pn->pre_len + j + shift) % len]);
        if (symbol_at(sym, n, a, &xr, &xi)) return -1;
      } else {
        int k = ((j + lag) % len + len) % len;
        chip = hfs_chip_value(pn->mseq[(q + j + shift) % len]);
        if (symbol_at(sym, first + (uint32_t)k, a, &xr, &xi)) return -1;
      }
      sr += chip * xr;
      si += chip * xi;
      if (pass == PASS_SEARCH || pass == PASS_TRACK) {
        beat->energy += (int64_t)xr * xr + (int64_t)xi * xi;
        if (sym->has_half) {
          if (half_at(sym, n, a, &yr, &yi)) return -1;
          hr += chip * yr;
          hi += chip * yi;
        }
      }
    }
    beat->re[a] = hfs_sat(sr, 24);
    beat->im[a] = hfs_sat(si, 24);
    beat->half_re[a] = hfs_sat(hr, 24);
    beat->half_im[a] = hfs_sat(hi, 24);
  }
  if (beat->energy > ENERGY_MAX) beat->energy = ENERGY_MAX;
  return 0;
}

// Sequence, margin and antenna count of the run, from its one cfg.txt record
static int load_setup(hfs_report_t *report, const char *dir, hfs_pn_t *pn, int *margin,
                      int *antennas) {
  hfs_vec_t cfg;
  int cf[7];
  if (hfs_load(report, &cfg, dir, "cfg.txt",
               "degree pre_len post_len pn_taps pn_base margin antennas", cf) != 0)
    return -1;
  if (cfg.records != 1) {
    hfs_error(report, "cfg.txt must hold one record, holds %ld", cfg.records);
    hfs_vec_free(&cfg);
    return -1;
  }

  memset(pn, 0, sizeof *pn);
  pn->degree = hfs_vec_at(&cfg, 0, cf[0]) == 8 ? 8 : 9;
  pn->pre_len = (int)hfs_vec_at(&cfg, 0, cf[1]);
  pn->post_len = (int)hfs_vec_at(&cfg, 0, cf[2]);
  pn->taps = (uint32_t)hfs_vec_at(&cfg, 0, cf[3]);
  pn->base = (uint32_t)hfs_vec_at(&cfg, 0, cf[4]);
  *margin = (int)hfs_vec_at(&cfg, 0, cf[5]);
  *antennas = (int)hfs_vec_at(&cfg, 0, cf[6]);
  hfs_vec_free(&cfg);
  if (*antennas < 1 || *antennas > 2 || hfs_pn_init(pn) != 0) {
    hfs_error(report, "cfg.txt: bad antenna count or no m-sequence from taps %u base %u", pn->taps,
              pn->base);
    return -1;
  }
  return 0;
}

int hfs_check_corr(const char *dir) {
  hfs_report_t report;
  hfs_report_init(&report, "corr");
  hfs_vec_t req, rsp;
  int qf[9], rf[10];
  symbols_t sym = {0};
  hfs_pn_t pn;
  int margin, antennas;

  if (load_setup(&report, dir, &pn, &margin, &antennas) != 0) return hfs_report_finish(&report);

  const char *rsp_names = antennas == 2 ? "seq pass lag frame last energy re0 im0 re1 im1"
                                        : "seq pass lag frame last energy re0 im0";
  if (load_symbols(&report, dir, antennas, &sym) != 0 ||
      hfs_load(&report, &req, dir, "corr_req.txt",
               "seq pass first lag_first lags delay state frame flushed",
               qf) != 0 ||
      hfs_load(&report, &rsp, dir, "corr_rsp.txt", rsp_names, rf) != 0)
    return hfs_report_finish(&report);

  // Half-symbol values are checked wherever the run recorded them, and both files must agree
  int hf[4];
  int rsp_half = find_half_fields(&rsp, antennas, hf);
  if (rsp_half != sym.has_half) {
    hfs_error(&report, "half-symbol values recorded in %s but not in %s",
              rsp_half ? "corr_rsp.txt" : "sym.txt", rsp_half ? "sym.txt" : "corr_rsp.txt");
    return hfs_report_finish(&report);
  }
  if (!rsp_half) printf("  half-symbol values not recorded in this run, not checked\n");

  // Beats in request order
  long beat_index = 0;
  for (long r = 0; r < req.records; r++) {
    int64_t seq = hfs_vec_at(&req, r, qf[0]);
    int pass = (int)hfs_vec_at(&req, r, qf[1]);
    uint32_t first = (uint32_t)hfs_vec_at(&req, r, qf[2]);
    int lag_first = (int)hfs_vec_at(&req, r, qf[3]);
    int lags = (int)hfs_vec_at(&req, r, qf[4]);
    int delay = (int)hfs_vec_at(&req, r, qf[5]);
    uint32_t state = (uint32_t)hfs_vec_at(&req, r, qf[6]);
    int64_t frame = hfs_vec_at(&req, r, qf[7]);
    int flushed = hfs_vec_at(&req, r, qf[8]) != 0;

    if (seq != r) hfs_error(&report, "corr_req.txt record %ld has seq %lld", r, (long long)seq);
    int shift = 0;
    if (pass == PASS_TRACK || pass == PASS_CIR) {
      shift = hfs_pn_shift_of(&pn, state);
      if (shift < 0) {
        hfs_error(&report, "request %ld: state %u is not on the sequence", r, state);
        continue;
      }
    }
    if (lag_first < -1024 || lag_first > 1023 || lags < 0 || lags > 2047 || pass < 0 || pass > 3) {
      hfs_error(&report, "request %ld: pass %d lag_first %d lags %d outside their fields", r, pass,
                lag_first, lags);
      goto done;
    }
    if (pass == PASS_COARSE && (delay < 1 || delay > 63)) {
      hfs_error(&report, "request %ld: coarse delay %d out of 1..63", r, delay);
      continue;
    }

    // A flushed request owns the beats that still carry its seq
    int missing = 0;
    for (int i = 0; i < lags; i++, beat_index++) {
      if (flushed && (beat_index >= rsp.records || hfs_vec_at(&rsp, beat_index, rf[0]) != r)) break;
      // One request runs and one waits, so the last two may be cut by the end of the run
      if (beat_index >= rsp.records) {
        if (r + 2 < req.records)
          hfs_error(&report, "request %ld: response ends after %d of %d beats", r, i, lags);
        else
          printf("  request %ld: %d of %d beats before the end of the run\n", r, i, lags);
        goto done;
      }
      int lag = lag_first + i;
      beat_t want;
      if (expected_beat(&sym, &pn, pass, first, lag, delay, shift, margin, &want) != 0) {
        if (!missing++)
          hfs_error(&report, "request %ld lag %d: sym.txt lacks a symbol it needs", r, lag);
        continue;
      }

      long b = beat_index;
      int64_t head[5] = {r, pass, lag, frame & 0xffff, i == lags - 1};
      static const char *head_name[5] = {"seq", "pass", "lag", "frame", "last"};
      for (int f = 0; f < 5; f++) {
        report.compared++;
        if (hfs_vec_at(&rsp, b, rf[f]) != head[f])
          hfs_mismatch(&report, b, head_name[f], head[f], hfs_vec_at(&rsp, b, rf[f]));
      }
      report.compared++;
      if (hfs_vec_at(&rsp, b, rf[5]) != want.energy)
        hfs_mismatch(&report, b, "energy", want.energy, hfs_vec_at(&rsp, b, rf[5]));
      for (int a = 0; a < antennas; a++) {
        char what[32];
        report.compared += 2;
        snprintf(what, sizeof what, "re%d", a);
        if (hfs_vec_at(&rsp, b, rf[6 + 2 * a]) != want.re[a])
          hfs_mismatch(&report, b, what, want.re[a], hfs_vec_at(&rsp, b, rf[6 + 2 * a]));
        snprintf(what, sizeof what, "im%d", a);
        if (hfs_vec_at(&rsp, b, rf[7 + 2 * a]) != want.im[a])
          hfs_mismatch(&report, b, what, want.im[a], hfs_vec_at(&rsp, b, rf[7 + 2 * a]));
        if (!rsp_half) continue;
        report.compared += 2;
        snprintf(what, sizeof what, "hre%d", a);
        if (hfs_vec_at(&rsp, b, hf[2 * a]) != want.half_re[a])
          hfs_mismatch(&report, b, what, want.half_re[a], hfs_vec_at(&rsp, b, hf[2 * a]));
        snprintf(what, sizeof what, "him%d", a);
        if (hfs_vec_at(&rsp, b, hf[2 * a + 1]) != want.half_im[a])
          hfs_mismatch(&report, b, what, want.half_im[a], hfs_vec_at(&rsp, b, hf[2 * a + 1]));
      }
    }
  }
  if (beat_index != rsp.records)
    hfs_error(&report, "corr_rsp.txt holds %ld beats, the requests ask for %ld", rsp.records,
              beat_index);
  if (req.records == 0) hfs_error(&report, "corr_req.txt holds no request");

done:
  printf("corr: %ld requests, %ld beats\n", req.records, rsp.records);
  return hfs_report_finish(&report);
}

// Long-echo scan of hfs_acq_echo
#define ECHO_CHUNK HFS_SCAN_CHUNK
#define ECHO_SLOTS 8
#define ECHO_FAR_SLOTS 4
#define ECHO_FAR_HALF 6

typedef struct {
  int64_t long_echo, span_echo;
  int valid[ECHO_FAR_SLOTS];
  int64_t delay[ECHO_FAR_SLOTS];
} echo_result_t;

HFS_PAIR_SCAN(echo, uint64_t, ECHO_SLOTS)

// Beat power as hfs_acq_metric forms it, from the top 16 bits of each part
static uint64_t echo_power(const beat_t *beat, int antennas) {
  uint64_t total = 0;
  for (int a = 0; a < antennas; a++) {
    int64_t re = beat->re[a] >> 8, im = beat->im[a] >> 8;
    total += (uint64_t)(re * re + im * im);
  }
  return total;
}

int hfs_check_echo(const char *dir) {
  hfs_report_t report;
  hfs_report_init(&report, "echo");
  hfs_vec_t ecfg, req, head, out;
  int ef[2], qf[9], hf[4], of[3 + 2 * ECHO_FAR_SLOTS];
  symbols_t sym = {0};
  hfs_pn_t pn;
  int margin, antennas;

  if (load_setup(&report, dir, &pn, &margin, &antennas) != 0 ||
      hfs_load(&report, &ecfg, dir, "echo_cfg.txt", "path_thr scan_enable", ef) != 0 ||
      hfs_load(&report, &req, dir, "corr_req.txt",
               "seq pass first lag_first lags delay state frame flushed", qf) != 0 ||
      hfs_load(&report, &head, dir, "echo_head.txt", "head t0 level enable", hf) != 0 ||
      hfs_load(&report, &out, dir, "echo_out.txt",
               "head long_echo span_echo valid0 delay0 valid1 delay1 valid2 delay2 valid3 delay3",
               of) != 0)
    return hfs_report_finish(&report);
  if (ecfg.records != 1) {
    hfs_error(&report, "echo_cfg.txt must hold one record");
    return hfs_report_finish(&report);
  }
  uint64_t path_thr = (uint64_t)hfs_vec_at(&ecfg, 0, ef[0]);
  int enable_any = hfs_vec_at(&ecfg, 0, ef[1]) != 0;
  if (load_symbols(&report, dir, antennas, &sym) != 0) return hfs_report_finish(&report);

  int len = hfs_pn_len(&pn);
  int head_len = pn.pre_len + len + pn.post_len;
  int chunks = len > ECHO_CHUNK ? 2 : 1;

  echo_result_t published = {0};
  hfs_scan_found_t found = {0};
  int chunk = 0;
  long next_out = 0;
  long scanned = 0;

  for (long h = 0; h <= head.records; h++) {
    // Published results seen as head h was announced
    int64_t index = h < head.records ? hfs_vec_at(&head, h, hf[0]) : -1;
    while (next_out < out.records) {
      int64_t at = hfs_vec_at(&out, next_out, of[0]);
      if (h < head.records && at > index) break;
      int64_t seen[3 + 2 * ECHO_FAR_SLOTS];
      for (int f = 0; f < 3 + 2 * ECHO_FAR_SLOTS; f++) seen[f] = hfs_vec_at(&out, next_out, of[f]);
      report.compared += 2;
      if (seen[1] != published.long_echo)
        hfs_mismatch(&report, next_out, "long_echo", published.long_echo, seen[1]);
      if (seen[2] != published.span_echo)
        hfs_mismatch(&report, next_out, "span_echo", published.span_echo, seen[2]);
      for (int f = 0; f < ECHO_FAR_SLOTS; f++) {
        report.compared++;
        if (seen[3 + 2 * f] != published.valid[f])
          hfs_mismatch(&report, next_out, "far valid", published.valid[f], seen[3 + 2 * f]);
        if (published.valid[f]) {
          report.compared++;
          if (seen[4 + 2 * f] != published.delay[f])
            hfs_mismatch(&report, next_out, "far delay", published.delay[f], seen[4 + 2 * f]);
        }
      }
      next_out++;
    }
    if (h == head.records) continue;
    int enable = hfs_vec_at(&head, h, hf[3]) != 0;

    // The head's scan requests follow its CIR request
    // At L = 255 a third rank follows the far rank
    int ranks = chunks == 1 ? 3 : 2;
    long cir = -1, near = -1, far = -1, third = -1, measure[ECHO_FAR_SLOTS + 1];
    int measures = 0;
    for (long r = 0; r < req.records; r++) {
      if (hfs_vec_at(&req, r, qf[7]) != (index & 0xffff)) continue;
      int pass = (int)hfs_vec_at(&req, r, qf[1]);
      if (pass == PASS_CIR && cir < 0)
        cir = r;
      else if (pass == PASS_TRACK && cir >= 0 && near < 0)
        near = r;
      else if (pass == PASS_TRACK && near >= 0 && far < 0)
        far = r;
      else if (pass == PASS_TRACK && far >= 0 && ranks == 3 && third < 0)
        third = r;
      else if (pass == PASS_TRACK && far >= 0 && measures <= ECHO_FAR_SLOTS)
        measure[measures++] = r;
    }
    if (!enable) {
      // A head without the scan clears the results and asks for nothing
      memset(&published, 0, sizeof published);
      chunk = 0;
      report.compared++;
      if (near >= 0) hfs_error(&report, "head %lld: scan request while the scan is off",
                               (long long)index);
      continue;
    }
    if (near < 0 || far < 0 || (ranks == 3 && third < 0)) {
      hfs_error(&report, "head %lld: no %d scan requests after its CIR request", (long long)index,
                ranks);
      continue;
    }

    int first_lag = -margin + chunk * ECHO_CHUNK;
    int lags = chunk == 0 ? (len > ECHO_CHUNK ? ECHO_CHUNK : len) : len - ECHO_CHUNK;
    uint32_t first = (uint32_t)(hfs_vec_at(&head, h, hf[1]) + pn.pre_len);
    int64_t want[3][3];
    for (int k = 0; k < 3; k++) {
      int lead = hfs_scan_lead(len, chunk, k);
      want[k][0] = first;
      want[k][1] = first_lag + k * len - lead;
      want[k][2] = lags + lead;
    }
    long rec[3] = {near, far, third};
    static const char *req_name[3] = {"first", "lag_first", "lags"};
    for (int k = 0; k < ranks; k++)
      for (int f = 0; f < 3; f++) {
        int64_t seen = hfs_vec_at(&req, rec[k], qf[2 + f]);
        if (f == 0) seen &= 0xffffffffll;
        report.compared++;
        if (seen != want[k][f]) hfs_mismatch(&report, rec[k], req_name[f], want[k][f], seen);
      }

    // One measurement request per published delay, in slot order, over the lags around it
    int want_measures = 0;
    for (int f = 0; f < ECHO_FAR_SLOTS; f++) {
      if (!published.valid[f]) continue;
      if (want_measures < measures) {
        int64_t want_m[3] = {first, published.delay[f] - ECHO_FAR_HALF, 2 * ECHO_FAR_HALF + 1};
        for (int k = 0; k < 3; k++) {
          int64_t seen = hfs_vec_at(&req, measure[want_measures], qf[2 + k]);
          if (k == 0) seen &= 0xffffffffll;
          report.compared++;
          if (seen != want_m[k])
            hfs_mismatch(&report, measure[want_measures], req_name[k], want_m[k], seen);
        }
      }
      want_measures++;
    }
    report.compared++;
    if (measures != want_measures)
      hfs_error(&report, "head %lld: %d measurement requests for %d published delays",
                (long long)index, measures, want_measures);

    uint64_t level = (uint64_t)hfs_vec_at(&head, h, hf[2]);
    int shift = hfs_pn_shift_of(&pn, (uint32_t)hfs_vec_at(&req, near, qf[6]));
    if (shift < 0) {
      hfs_error(&report, "head %lld: scan state is not on the sequence", (long long)index);
      continue;
    }
    if (chunk == 0) memset(&found, 0, sizeof found);

    // Beat powers of the ranks, then the pair rule on them
    static uint64_t power[3][HFS_SCAN_CHUNK + 1];
    int missing = 0;
    for (int rank = 0; rank < ranks && !missing; rank++) {
      int lead = hfs_scan_lead(len, chunk, rank);
      power[rank][0] = 0;
      for (int i = -lead; i < lags; i++) {
        int lag = first_lag + rank * len + i;
        beat_t beat;
        if (expected_beat(&sym, &pn, PASS_TRACK, first, lag, 0, shift, margin, &beat) != 0) {
          hfs_error(&report, "head %lld lag %d: sym.txt lacks a symbol", (long long)index, lag);
          missing = 1;
          break;
        }
        power[rank][1 + i] = echo_power(&beat, antennas);
      }
    }
    if (!missing) {
      int published_delay[ECHO_FAR_SLOTS];
      for (int f = 0; f < ECHO_FAR_SLOTS; f++) published_delay[f] = (int)published.delay[f];
      hfs_scan_chunk_t geometry = {ranks,      lags,          first_lag,      len,
                                   head_len,   margin,        published.valid, published_delay};
      echo_chunk(&geometry, power, path_thr * level, &found);
    }
    if (missing) continue;
    scanned++;
    if (++chunk == chunks) {
      published.long_echo = found.any && found.last - found.first > head_len;
      published.span_echo = found.span_found;
      for (int f = 0; f < ECHO_FAR_SLOTS; f++) {
        published.valid[f] = found.valid[f];
        published.delay[f] = found.delay[f];
        if (found.valid[f] && found.span[f]) published.span_echo = 1;
      }
      chunk = 0;
    }
  }

  if (next_out != out.records)
    hfs_error(&report, "echo_out.txt record %ld has a head beyond the last one", next_out);
  if (enable_any && scanned == 0) hfs_error(&report, "no head was scanned");
  printf("echo: %ld heads scanned, %ld result records\n", scanned, out.records);
  return hfs_report_finish(&report);
}
