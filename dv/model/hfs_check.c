// Unit checkers
#include <stdarg.h>
#include <stdlib.h>
#include <string.h>

#include "hfs_check.h"

void hfs_report_init(hfs_report_t *report, const char *unit) {
  memset(report, 0, sizeof *report);
  report->unit = unit;
}

void hfs_mismatch(hfs_report_t *report, long index, const char *what, int64_t expected,
                  int64_t seen) {
  report->mismatches++;
  if (report->mismatches <= HFS_SHOW_MISMATCHES)
    printf("  mismatch at %ld %s: expected %lld, seen %lld\n", index, what, (long long)expected,
           (long long)seen);
}

void hfs_error(hfs_report_t *report, const char *format, ...) {
  va_list args;
  report->errors++;
  printf("  error: ");
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
}

int hfs_report_finish(hfs_report_t *report) {
  int pass = report->errors == 0 && report->mismatches == 0 && report->compared > 0;
  printf("%s: %ld values compared, %ld mismatches, %ld errors\n", report->unit, report->compared,
         report->mismatches, report->errors);
  if (report->compared == 0 && report->errors == 0) printf("  error: nothing was compared\n");
  printf("RESULT: %s\n", pass ? "PASS" : "FAIL");
  return pass ? 0 : 1;
}

int hfs_load(hfs_report_t *report, hfs_vec_t *vec, const char *dir, const char *name,
             const char *fields, int *index) {
  char path[1024];
  snprintf(path, sizeof path, "%s/%s", dir, name);
  if (hfs_vec_read(vec, path) != 0) {
    hfs_error(report, "%s is missing or unparsable", path);
    return -1;
  }

  char list[512];
  snprintf(list, sizeof list, "%s", fields);
  int count = 0;
  char *save = NULL;
  for (char *field = strtok_r(list, " ", &save); field; field = strtok_r(NULL, " ", &save)) {
    index[count] = hfs_vec_field(vec, field);
    if (index[count] < 0) {
      hfs_error(report, "%s has no field '%s'", path, field);
      return -1;
    }
    count++;
  }
  return 0;
}

typedef struct {
  const char *unit;
  int (*check)(const char *dir);
} unit_t;

static const unit_t units[] = {
    {"lfsr", hfs_check_lfsr},
    {"cordic", hfs_check_cordic},
    {"corr", hfs_check_corr},
    {"echo", hfs_check_echo},
    {"rsmp", hfs_check_rsmp},
    {"fft", hfs_check_fft},
    {"chest", hfs_check_chest},
    {"drift", hfs_check_drift},
    {"eq", hfs_check_eq},
    {"pnr", hfs_check_pnr},
    {"trk", hfs_check_trk},
    {"ted", hfs_check_ted},
    {"ted_vectors", hfs_ted_vectors},
    {"fe", hfs_check_fe},
    {"sched", hfs_check_sched},
    {"regs", hfs_check_regs},
    {"acq", hfs_check_acq},
    {"top_fe", hfs_check_top_fe},
    {"stream", hfs_check_stream},
    {"links", hfs_check_links},
};

int main(int argc, char **argv) {
  if (argc != 3) {
    fprintf(stderr, "usage: hfs_check UNIT DIR\n");
    return 2;
  }
  for (unsigned i = 0; i < sizeof units / sizeof units[0]; i++)
    if (strcmp(argv[1], units[i].unit) == 0) return units[i].check(argv[2]) ? 1 : 0;
  printf("hfs_check: no checker for unit '%s'\nRESULT: FAIL\n", argv[1]);
  return 1;
}
