// Resampler checker
#include <stdlib.h>
#include <string.h>

#include "hfs_bittrue.h"
#include "hfs_check.h"

typedef struct {
  int kind;
  uint32_t apply_at;
  int64_t value;
  int64_t step;
} update_t;

typedef struct {
  int antennas;
  long samples;
  int32_t *re[2];
  int32_t *im[2];
  uint8_t *brk;
  uint32_t nominal;
  int fir_taps;
  int32_t coef[65];
  int timing_count;
  int carrier_count;
  update_t *timing;
  update_t *carrier;
} rsmp_in_t;

typedef struct {
  long halves;
  int32_t *re[2];
  int32_t *im[2];
  uint8_t *marked;
} rsmp_out_t;

// Index distance modulo 2^32
static int32_t index_diff(uint32_t a, uint32_t b) { return (int32_t)(a - b); }

// An update is replaced if a later one of its kind applies no later than it does.
static int keep_updates(update_t *list, int count) {
  int kept = 0;
  for (int i = 0; i < count; i++) {
    int replaced = 0;
    for (int j = i + 1; j < count && !replaced; j++)
      replaced = index_diff(list[j].apply_at, list[i].apply_at) <= 0;
    if (!replaced) list[kept++] = list[i];
  }
  return kept;
}

static int load_inputs(hfs_report_t *report, const char *dir, rsmp_in_t *in) {
  hfs_vec_t cfg, coef, samples, upd;
  int cf[3], kf[2], sf[5], uf[5];
  memset(in, 0, sizeof *in);
  if (hfs_load(report, &cfg, dir, "rsmp_cfg.txt", "antennas tnco_nominal fir_taps", cf) ||
      hfs_load(report, &coef, dir, "rsmp_coef.txt", "d coef", kf) ||
      hfs_load(report, &samples, dir, "rsmp_in.txt", "i antenna re im brk", sf) ||
      hfs_load(report, &upd, dir, "rsmp_upd.txt", "kind apply_at value step late", uf))
    return -1;
  if (cfg.records != 1 || coef.records != 65) {
    hfs_error(report, "rsmp_cfg.txt needs 1 record and rsmp_coef.txt 65");
    return -1;
  }

  in->antennas = (int)hfs_vec_at(&cfg, 0, cf[0]);
  in->nominal = (uint32_t)hfs_vec_at(&cfg, 0, cf[1]);
  in->fir_taps = (int)hfs_vec_at(&cfg, 0, cf[2]);
  if (in->antennas < 1 || in->antennas > 2) {
    hfs_error(report, "rsmp_cfg.txt: %d antennas", in->antennas);
    return -1;
  }
  for (long r = 0; r < 65; r++) {
    int d = (int)hfs_vec_at(&coef, r, kf[0]);
    if (d < 0 || d > 64) {
      hfs_error(report, "rsmp_coef.txt: distance %d", d);
      return -1;
    }
    int64_t value = hfs_vec_at(&coef, r, kf[1]);
    if (value < -32768 || value > 32767) {
      hfs_error(report, "rsmp_coef.txt record %ld: coefficient %lld is not 16-bit signed", r,
                (long long)value);
      return -1;
    }
    in->coef[d] = (int32_t)value;
  }

  // Samples in pop order
  if (samples.records % in->antennas) {
    hfs_error(report, "rsmp_in.txt: %ld records for %d antennas", samples.records, in->antennas);
    return -1;
  }
  in->samples = samples.records / in->antennas;
  in->brk = calloc((size_t)in->samples + 1, 1);
  for (int a = 0; a < in->antennas; a++) {
    in->re[a] = calloc((size_t)in->samples + 1, sizeof(int32_t));
    in->im[a] = calloc((size_t)in->samples + 1, sizeof(int32_t));
  }
  uint8_t *seen = calloc((size_t)in->samples * 2 + 2, 1);
  for (long r = 0; r < samples.records; r++) {
    long i = (long)hfs_vec_at(&samples, r, sf[0]);
    int a = (int)hfs_vec_at(&samples, r, sf[1]);
    if (i < 0 || i >= in->samples || a < 0 || a >= in->antennas || seen[i * 2 + a]) {
      hfs_error(report, "rsmp_in.txt record %ld: sample %ld antenna %d out of order", r, i, a);
      free(seen);
      return -1;
    }
    seen[i * 2 + a] = 1;
    int64_t re = hfs_vec_at(&samples, r, sf[2]), im = hfs_vec_at(&samples, r, sf[3]);
    if (re < -2048 || re > 2047 || im < -2048 || im > 2047) {
      hfs_error(report, "rsmp_in.txt record %ld: sample (%lld, %lld) is not 12-bit signed", r,
                (long long)re, (long long)im);
      free(seen);
      return -1;
    }
    in->re[a][i] = (int32_t)re;
    in->im[a][i] = (int32_t)im;
    if (hfs_vec_at(&samples, r, sf[4])) in->brk[i] = 1;
  }
  free(seen);

  in->timing = calloc((size_t)upd.records + 1, sizeof(update_t));
  in->carrier = calloc((size_t)upd.records + 1, sizeof(update_t));
  for (long r = 0; r < upd.records; r++) {
    update_t u = {(int)hfs_vec_at(&upd, r, uf[0]), (uint32_t)hfs_vec_at(&upd, r, uf[1]),
                  hfs_vec_at(&upd, r, uf[2]), hfs_vec_at(&upd, r, uf[3])};
    if (hfs_vec_at(&upd, r, uf[4])) continue;
    if (u.kind == 0)
      in->timing[in->timing_count++] = u;
    else
      in->carrier[in->carrier_count++] = u;
  }
  in->timing_count = keep_updates(in->timing, in->timing_count);
  in->carrier_count = keep_updates(in->carrier, in->carrier_count);

  hfs_vec_free(&cfg);
  hfs_vec_free(&coef);
  hfs_vec_free(&samples);
  hfs_vec_free(&upd);
  return 0;
}

// Half samples within the input. The model takes the pops as it needs them, and each kept
// update once the one before it of its kind has applied.
static int run_model(hfs_report_t *report, const rsmp_in_t *in, rsmp_out_t *out) {
  long capacity = in->samples + 16;
  memset(out, 0, sizeof *out);
  out->marked = calloc((size_t)capacity, 1);
  for (int a = 0; a < in->antennas; a++) {
    out->re[a] = calloc((size_t)capacity, sizeof(int32_t));
    out->im[a] = calloc((size_t)capacity, sizeof(int32_t));
  }

  hfs_bt_rsmp_t *model = malloc(sizeof *model);
  hfs_bt_rsmp_reset(model, in->antennas, in->nominal, in->fir_taps, in->coef);
  int next_timing = 0, next_carrier = 0;
  long pushed = 0, h = 0;
  int status = HFS_BT_RSMP_OK;
  while (h < capacity) {
    if (!model->pending[0] && next_timing < in->timing_count) {
      const update_t *u = &in->timing[next_timing++];
      status = hfs_bt_rsmp_update(model, 0, u->apply_at, u->value, u->step);
    }
    if (status == HFS_BT_RSMP_OK && !model->pending[1] && next_carrier < in->carrier_count) {
      const update_t *u = &in->carrier[next_carrier++];
      status = hfs_bt_rsmp_update(model, 1, u->apply_at, u->value, u->step);
    }
    if (status != HFS_BT_RSMP_OK) {
      hfs_error(report, "update behind half sample %ld, which the model has placed", h);
      break;
    }

    hfs_bt_rsmp_out_t half;
    status = hfs_bt_rsmp_half(model, &half);
    if (status == HFS_BT_RSMP_NEED_INPUT) {
      if (pushed >= in->samples) {
        status = HFS_BT_RSMP_OK;
        break;
      }
      int32_t re[2], im[2];
      for (int a = 0; a < in->antennas; a++) {
        re[a] = in->re[a][pushed];
        im[a] = in->im[a][pushed];
      }
      hfs_bt_rsmp_push(model, re, im, in->brk[pushed]);
      pushed++;
      status = HFS_BT_RSMP_OK;
      continue;
    }
    if (status == HFS_BT_RSMP_NO_CORDIC) {
      hfs_error(report, "the CORDIC is not modelled, no resampler output can be checked");
      break;
    }
    if (status != HFS_BT_RSMP_OK) {
      hfs_error(report, "resampler model stopped at half sample %ld (status %d)", h, status);
      break;
    }
    out->marked[h] = (uint8_t)half.marked;
    for (int a = 0; a < in->antennas; a++) {
      out->re[a][h] = half.re[a];
      out->im[a][h] = half.im[a];
    }
    h++;
  }
  out->halves = h;
  free(model);
  return status == HFS_BT_RSMP_OK ? 0 : -1;
}

static void compare_file(hfs_report_t *report, const char *dir, const rsmp_in_t *in,
                         const rsmp_out_t *out, int symbols) {
  hfs_vec_t vec;
  int f[5];
  const char *name = symbols ? "rsmp_sym.txt" : "rsmp_half.txt";
  if (hfs_load(report, &vec, dir, name, symbols ? "s antenna re im brk" : "h antenna re im on_time",
               f))
    return;

  long available = symbols ? (out->halves + 1) / 2 : out->halves;
  if (vec.records % in->antennas) hfs_error(report, "%s: %ld records", name, vec.records);
  long beats = vec.records / in->antennas;
  if (beats > available) {
    hfs_error(report, "%s holds %ld beats, the input gives %ld", name, beats, available);
    beats = available;
  }
  for (long r = 0; r < beats * in->antennas; r++) {
    long beat = r / in->antennas;
    int a = (int)(r % in->antennas);
    long h = symbols ? 2 * beat : beat;
    int flag = symbols ? (out->marked[h] || (h > 0 && out->marked[h - 1])) : (h & 1) == 0;
    int64_t want[5] = {symbols ? (int64_t)(uint32_t)beat : beat, a, out->re[a][h], out->im[a][h],
                       flag};
    static const char *field[2][5] = {{"h", "antenna", "re", "im", "on_time"},
                                      {"s", "antenna", "re", "im", "brk"}};
    for (int k = 0; k < 5; k++) {
      int64_t seen = hfs_vec_at(&vec, r, f[k]);
      if (k == 0 && symbols) seen = (uint32_t)seen;
      report->compared++;
      if (seen != want[k]) {
        char what[64];
        snprintf(what, sizeof what, "%s %s", name, field[symbols][k]);
        hfs_mismatch(report, r, what, want[k], seen);
      }
    }
  }
  printf("  %s: %ld beats of %ld that the input gives\n", name, beats, available);
  hfs_vec_free(&vec);
}

int hfs_check_rsmp(const char *dir) {
  hfs_report_t report;
  hfs_report_init(&report, "rsmp");
  rsmp_in_t in;
  rsmp_out_t out;
  if (load_inputs(&report, dir, &in) == 0 && run_model(&report, &in, &out) == 0) {
    compare_file(&report, dir, &in, &out, 0);
    compare_file(&report, dir, &in, &out, 1);
  }
  return hfs_report_finish(&report);
}
