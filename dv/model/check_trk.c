// Tracking-loop checker
#include <stdlib.h>

#include "hfs_bittrue.h"
#include "hfs_check.h"

#define LEAD_SYMS 4

enum { MEAS_COARSE, MEAS_WRAP, MEAS_PEAK, MEAS_ALIAS };

typedef struct {
  int fine_enable, timing_enable, dpll_shift, kp_shift, ki_shift, nco_hold, apply_offset;
  int64_t hold_freq;
  uint32_t nominal;
} trk_cfg_t;

static int32_t vector_angle(int64_t x, int64_t y) {
  static const hfs_cordic_t cfg = {24, 16};
  while (x < -(1 << 20) || x > (1 << 20) - 1 || y < -(1 << 20) || y > (1 << 20) - 1) {
    x >>= 1;
    y >>= 1;
  }
  int32_t ox, oy, angle;
  hfs_bt_cordic(&cfg, 1, (int32_t)x, (int32_t)y, 0, &ox, &oy, &angle);
  return angle;
}

static int64_t wrap38(int64_t v) {
  uint64_t u = (uint64_t)v & ((1ull << 38) - 1);
  return (u >> 37) ? (int64_t)u - (int64_t)(1ull << 38) : (int64_t)u;
}

static int bit_length(uint64_t v) {
  int n = 0;
  while (v) {
    n++;
    v >>= 1;
  }
  return n;
}

static int64_t clip(int64_t v, int64_t lo, int64_t hi) { return v < lo ? lo : v > hi ? hi : v; }

typedef struct {
  hfs_report_t *report;
  const hfs_vec_t *cnco, *tnco, *miss;
  const int *cf, *tf, *mf;
  long cnco_row, tnco_row, miss_row;
} streams_t;

// A skip must be recorded and late
static int take_update(streams_t *s, int64_t seq, int kind, uint32_t apply_at, int64_t value,
                       int64_t step) {
  const hfs_vec_t *vec = kind == 0 ? s->cnco : s->tnco;
  long *row = kind == 0 ? &s->cnco_row : &s->tnco_row;
  const int *f = kind == 0 ? s->cf : s->tf;
  s->report->compared++;

  long m = s->miss_row;
  if (m < s->miss->records && hfs_vec_at(s->miss, m, s->mf[0]) == seq &&
      hfs_vec_at(s->miss, m, s->mf[1]) == kind) {
    uint32_t n = (uint32_t)hfs_vec_at(s->miss, m, s->mf[2]);
    s->miss_row = m + 1;
    if ((int32_t)(apply_at - n - 1) >= LEAD_SYMS)
      hfs_error(s->report, "measurement %lld: skipped at n = %u although apply_at %u is in time",
                (long long)seq, n, apply_at);
    return 0;
  }

  const char *name = kind == 0 ? "cnco.txt" : "tnco.txt";
  if (*row < vec->records && (uint32_t)hfs_vec_at(vec, *row, f[0]) == apply_at &&
      hfs_vec_at(vec, *row, f[1]) == value && (kind == 0 || hfs_vec_at(vec, *row, f[2]) == step)) {
    (*row)++;
    return 1;
  }
  if (*row >= vec->records) {
    hfs_error(s->report, "%s ends, expected an update at %u with value %lld", name, apply_at,
              (long long)value);
    return -1;
  }
  char what[64];
  snprintf(what, sizeof what, "%s apply_at", name);
  if ((uint32_t)hfs_vec_at(vec, *row, f[0]) != apply_at)
    hfs_mismatch(s->report, *row, what, apply_at, (uint32_t)hfs_vec_at(vec, *row, f[0]));
  snprintf(what, sizeof what, "%s %s", name, kind == 0 ? "freq" : "rate");
  if (hfs_vec_at(vec, *row, f[1]) != value)
    hfs_mismatch(s->report, *row, what, value, hfs_vec_at(vec, *row, f[1]));
  if (kind == 1 && hfs_vec_at(vec, *row, f[2]) != step)
    hfs_mismatch(s->report, *row, "tnco.txt phase_step", step, hfs_vec_at(vec, *row, f[2]));
  (*row)++;
  return 1;
}

int hfs_check_trk(const char *dir) {
  hfs_report_t report;
  hfs_report_init(&report, "trk");
  hfs_vec_t cfgv, in, cnco, tnco, miss, sym;
  int gf[9], inf[27], cf[2], tf[3], mf[3], sf[1];
  if (hfs_load(&report, &cfgv, dir, "trk_cfg.txt",
               "fine_enable timing_enable dpll_shift kp_shift ki_shift nco_hold nco_hold_freq "
               "apply_offset tnco_nominal",
               gf) ||
      hfs_load(&report, &in, dir, "trk_in.txt",
               "seq kind last_idx pair pos pos_next early on_time late delay down re0 im0 re1 im1 "
               "nre0 nim0 nre1 nim1 ere0 eim0 ere1 eim1 lre0 lim0 lre1 lim1",
               inf) ||
      hfs_load(&report, &cnco, dir, "cnco.txt", "apply_at freq", cf) ||
      hfs_load(&report, &tnco, dir, "tnco.txt", "apply_at rate phase_step", tf) ||
      hfs_load(&report, &miss, dir, "trk_miss.txt", "seq kind n", mf) ||
      hfs_load(&report, &sym, dir, "sym.txt", "idx", sf))
    return hfs_report_finish(&report);
  if (cfgv.records != 1) {
    hfs_error(&report, "trk_cfg.txt must hold one record");
    return hfs_report_finish(&report);
  }

  trk_cfg_t cfg = {(int)hfs_vec_at(&cfgv, 0, gf[0]), (int)hfs_vec_at(&cfgv, 0, gf[1]),
                   (int)hfs_vec_at(&cfgv, 0, gf[2]), (int)hfs_vec_at(&cfgv, 0, gf[3]),
                   (int)hfs_vec_at(&cfgv, 0, gf[4]), (int)hfs_vec_at(&cfgv, 0, gf[5]),
                   (int)hfs_vec_at(&cfgv, 0, gf[7]), hfs_vec_at(&cfgv, 0, gf[6]),
                   (uint32_t)hfs_vec_at(&cfgv, 0, gf[8])};
  streams_t s = {&report, &cnco, &tnco, &miss, cf, tf, mf, 0, 0, 0};

  // Held NCO
  if (cfg.nco_hold) {
    if (sym.records == 0) {
      hfs_error(&report, "sym.txt holds no symbol");
    } else {
      uint32_t first = (uint32_t)hfs_vec_at(&sym, 0, sf[0]);
      take_update(&s, -1, 0, first + 1 + LEAD_SYMS, (int32_t)cfg.hold_freq, 0);
    }
  }

  uint32_t w = 0;
  int64_t integral = 0;
  int have_prev = 0;
  int64_t alias_r = 0, alias_i = 0;
  int64_t prev_re[2] = {0}, prev_im[2] = {0};
  uint32_t prev_pos = 0;
  for (long r = 0; r < in.records && !cfg.nco_hold; r++) {
    int64_t v[27];
    for (int k = 0; k < 27; k++) v[k] = hfs_vec_at(&in, r, inf[k]);
    int64_t seq = v[0];
    int kind = (int)v[1];
    uint32_t apply_at = (uint32_t)v[2] + (uint32_t)cfg.apply_offset;
    int64_t *value = v + 11, *value_next = v + 15, *early = v + 19, *late = v + 23;

    if (kind == MEAS_COARSE || kind == MEAS_WRAP) {
      int64_t d = v[9];
      if (d < 1) {
        hfs_error(&report, "trk_in.txt record %ld: delay %lld", r, (long long)d);
        continue;
      }
      int64_t dw;
      if (kind == MEAS_COARSE)
        dw = ((int64_t)vector_angle(value[0], value[1]) * 32768) / d;
      else
        dw = v[10] ? -((1ll << 31) / d) : (1ll << 31) / d;
      if (take_update(&s, seq, 0, apply_at, (int32_t)(w + (uint32_t)dw), 0) == 1) w += (uint32_t)dw;
      continue;
    }
    // Frame-rate alias: products summed over the alias heads, whole frame-rate steps at the last
    if (kind == MEAS_ALIAS) {
      if (v[3]) alias_r = alias_i = 0;
      for (int a = 0; a < 2; a++) {
        int64_t pr = value_next[2 * a] >> 8, pi = value_next[2 * a + 1] >> 8;
        int64_t cr = value[2 * a] >> 8, ci = value[2 * a + 1] >> 8;
        alias_r = wrap38(alias_r + pr * cr + pi * ci);
        alias_i = wrap38(alias_i + pr * ci - pi * cr);
      }
      if (v[10]) {
        int64_t frame_len = v[6], head_len = v[8];
        int32_t theta = vector_angle(alias_r, alias_i);
        alias_r = alias_i = 0;
        if (frame_len < 1 || head_len < 1) {
          hfs_error(&report, "trk_in.txt record %ld: alias report without frame or head length", r);
          continue;
        }
        int64_t k = (((2 * llabs(theta) * frame_len) / head_len + (1 << 15)) >> 16) & 31;
        int64_t dw = k * ((1ll << 31) / frame_len);
        if (theta < 0) dw = -dw;
        if (k != 0 && take_update(&s, seq, 0, apply_at, (int32_t)(w + (uint32_t)dw), 0) == 1)
          w += (uint32_t)dw;
      }
      continue;
    }
    if (kind != MEAS_PEAK) {
      hfs_error(&report, "trk_in.txt record %ld: kind %d", r, kind);
      continue;
    }

    // Fine offset
    int32_t distance = (int32_t)((uint32_t)v[4] - prev_pos);
    if (v[3] && have_prev && cfg.fine_enable && distance >= 1 && distance <= 8191) {
      int64_t xr = 0, xi = 0;
      for (int a = 0; a < 2; a++) {
        int64_t pr = prev_re[a] >> 8, pi = prev_im[a] >> 8;
        int64_t cr = value[2 * a] >> 8, ci = value[2 * a + 1] >> 8;
        xr += pr * cr + pi * ci;
        xi += pr * ci - pi * cr;
      }
      int64_t e = ((int64_t)vector_angle(xr, xi) * 32768) / distance;
      int64_t dw = e >> cfg.dpll_shift;
      if (take_update(&s, seq, 0, apply_at, (int32_t)(w + (uint32_t)dw), 0) == 1) w += (uint32_t)dw;
    }
    for (int a = 0; a < 2; a++) {
      prev_re[a] = value_next[2 * a];
      prev_im[a] = value_next[2 * a + 1];
    }
    prev_pos = (uint32_t)v[5];
    have_prev = 1;

    // Timing loop on the complex neighbours of the reference lag
    if (cfg.timing_enable) {
      int64_t num = 0;
      for (int k = 0; k < 4; k++) num += (value[k] >> 8) * ((late[k] >> 8) - (early[k] >> 8));
      int sh = bit_length((uint64_t)v[7]) - 16;
      if (sh < 0) sh = 0;
      int64_t numq = num >> sh, den = v[7] >> sh, delta = 0;
      if (den > 0) {
        int64_t q = clip((llabs(numq) * 32768) / den, 0, 32767);
        delta = numq < 0 ? -q : q;
      }
      int64_t next_integral = integral + ((delta * 16384) >> cfg.ki_shift);
      uint32_t rate = cfg.nominal + (uint32_t)next_integral;
      int64_t step = clip((delta * 32768) >> cfg.kp_shift, -(1ll << 30), (1ll << 30) - 1);
      if (take_update(&s, seq, 1, apply_at, rate, step) == 1) integral = next_integral;
    }
  }

  if (s.cnco_row != cnco.records || s.tnco_row != tnco.records || s.miss_row != miss.records)
    hfs_error(&report, "unexplained records: cnco %ld of %ld, tnco %ld of %ld, skips %ld of %ld",
              s.cnco_row, cnco.records, s.tnco_row, tnco.records, s.miss_row, miss.records);
  printf("trk: %ld measurements, %ld carrier and %ld timing updates, %ld skips\n", in.records,
         cnco.records, tnco.records, miss.records);
  return hfs_report_finish(&report);
}
