// Register-table checker
#include <stdlib.h>
#include <string.h>

#include "hfs_check.h"

#define ENTRIES_MAX 512

typedef struct {
  int rejected, err_length, err_poly, err_entry, err_count, no_unique, amb_run;
  int shift[ENTRIES_MAX];
  int hit[HFS_PN_MAX_LEN], ambiguous[HFS_PN_MAX_LEN], index[HFS_PN_MAX_LEN];
} verdict_t;

static void commit(int degree, uint32_t taps, uint32_t base, int count, int pre, int post,
                   int margin, const uint32_t *entry, verdict_t *v) {
  memset(v, 0, sizeof *v);
  int n = degree == 8 ? 8 : 9;
  int len = (1 << n) - 1;

  // Static checks
  v->err_length = (degree != 8 && degree != 9) || pre > len || post > len ||
                  pre + len + post > HFS_HEAD_MAX_LEN || margin > pre + post;
  if (!v->err_length) {
    v->err_count = count == 0 || count > 256;
    v->err_entry = base == 0 || (degree == 8 && base >= 256);
    for (int k = 0; k < count && k < 256; k++)
      if (entry[k] == 0 || (degree == 8 && entry[k] >= 256)) v->err_entry = 1;
  }

  // Walk and reverse map
  static int rev[ENTRIES_MAX];
  if (!v->err_length && !v->err_count && !v->err_entry) {
    uint32_t mask = (1u << n) - 1, x = base & mask;
    int ok = 1;
    for (int j = 0; j < len; j++) {
      if (x == 0 || (j > 0 && x == (base & mask))) ok = 0;
      rev[x] = j;
      x = hfs_lfsr_step(n, taps & mask, x, NULL);
    }
    if (x != (base & mask)) ok = 0;
    v->err_poly = !ok;
  }
  v->rejected = v->err_length || v->err_count || v->err_entry || v->err_poly;
  if (v->rejected) return;

  // Shifts, slip map and runs
  for (int k = 0; k < count; k++) v->shift[k] = rev[entry[k]];
  int diff[256];
  for (int i = 0; i < count; i++) {
    int next = i + 1 < count ? v->shift[i + 1] : v->shift[0];
    int d = ((next - v->shift[i]) % len + len) % len;
    diff[i] = d;
    if (!v->hit[d]) {
      v->hit[d] = 1;
      v->index[d] = (i + 1) % count;
    } else {
      v->ambiguous[d] = 1;
    }
  }
  int all = 1, best = 0, run = 0;
  for (int i = 0; i < count; i++) all &= v->ambiguous[diff[i]];
  if (all) {
    best = count;
  } else {
    for (int i = 0; i < 2 * count; i++) {
      run = v->ambiguous[diff[i % count]] ? run + 1 : 0;
      if (run > best) best = run;
    }
  }
  v->amb_run = best;
  v->no_unique = all;
}

int hfs_check_regs(const char *dir) {
  hfs_report_t report;
  hfs_report_init(&report, "regs");
  hfs_vec_t commits, entries, slip;
  int cf[15], ef[4], sf[5];
  if (hfs_load(&report, &commits, dir, "commits.txt",
               "case degree taps base count pre post margin rejected err_length err_poly err_entry "
               "err_count no_unique amb_run",
               cf) ||
      hfs_load(&report, &entries, dir, "entries.txt", "case index state shift", ef) ||
      hfs_load(&report, &slip, dir, "slip.txt", "case diff hit ambiguous index", sf))
    return hfs_report_finish(&report);
  if (commits.records == 0) hfs_error(&report, "commits.txt holds no case");

  static verdict_t v;
  static uint32_t entry[ENTRIES_MAX];
  long entry_row = 0, slip_row = 0;
  for (long c = 0; c < commits.records; c++) {
    int64_t id = hfs_vec_at(&commits, c, cf[0]);
    int degree = (int)hfs_vec_at(&commits, c, cf[1]);
    int count = (int)hfs_vec_at(&commits, c, cf[4]);
    if (count < 0 || count > ENTRIES_MAX) {
      hfs_error(&report, "case %lld: count %d", (long long)id, count);
      break;
    }

    long first_entry = entry_row;
    int programmed = count < 256 ? count : 256;
    for (int k = 0; k < programmed; k++, entry_row++) {
      if (entry_row >= entries.records || hfs_vec_at(&entries, entry_row, ef[0]) != id ||
          hfs_vec_at(&entries, entry_row, ef[1]) != k) {
        hfs_error(&report, "case %lld: entries.txt lacks entry %d", (long long)id, k);
        goto done;
      }
      entry[k] = (uint32_t)hfs_vec_at(&entries, entry_row, ef[2]);
    }

    commit(degree, (uint32_t)hfs_vec_at(&commits, c, cf[2]), (uint32_t)hfs_vec_at(&commits, c,
                                                                                  cf[3]),
           count, (int)hfs_vec_at(&commits, c, cf[5]), (int)hfs_vec_at(&commits, c, cf[6]),
           (int)hfs_vec_at(&commits, c, cf[7]), entry, &v);

    int64_t want[7] = {v.rejected, v.err_length, v.err_poly, v.err_entry, v.err_count,
                       v.rejected ? -1 : v.no_unique, v.rejected ? -1 : v.amb_run};
    static const char *name[7] = {"rejected", "err_length", "err_poly", "err_entry", "err_count",
                                  "no_unique", "amb_run"};
    for (int f = 0; f < 7; f++) {
      report.compared++;
      if (hfs_vec_at(&commits, c, cf[8 + f]) != want[f])
        hfs_mismatch(&report, c, name[f], want[f], hfs_vec_at(&commits, c, cf[8 + f]));
    }
    for (int k = 0; k < programmed; k++) {
      int64_t shift = v.rejected ? -1 : v.shift[k];
      report.compared++;
      if (hfs_vec_at(&entries, first_entry + k, ef[3]) != shift)
        hfs_mismatch(&report, first_entry + k, "shift", shift,
                     hfs_vec_at(&entries, first_entry + k, ef[3]));
    }

    if (!v.rejected) {
      int len = (1 << (degree == 8 ? 8 : 9)) - 1;
      for (int d = 0; d < len; d++, slip_row++) {
        if (slip_row >= slip.records || hfs_vec_at(&slip, slip_row, sf[0]) != id ||
            hfs_vec_at(&slip, slip_row, sf[1]) != d) {
          hfs_error(&report, "case %lld: slip.txt lacks difference %d", (long long)id, d);
          goto done;
        }
        int64_t s[3] = {v.hit[d], v.ambiguous[d], v.index[d]};
        static const char *slip_name[3] = {"slip hit", "slip ambiguous", "slip index"};
        for (int f = 0; f < 3; f++) {
          report.compared++;
          if (hfs_vec_at(&slip, slip_row, sf[2 + f]) != s[f])
            hfs_mismatch(&report, slip_row, slip_name[f], s[f], hfs_vec_at(&slip, slip_row,
                                                                           sf[2 + f]));
        }
      }
    }
    printf("  case %lld: %s, amb_run %d\n", (long long)id, v.rejected ? "rejected" : "accepted",
           v.rejected ? -1 : v.amb_run);
  }
  if (entry_row != entries.records || slip_row != slip.records)
    hfs_error(&report, "entries.txt or slip.txt holds records of no case");
done:
  hfs_vec_free(&commits);
  hfs_vec_free(&entries);
  hfs_vec_free(&slip);
  return hfs_report_finish(&report);
}
