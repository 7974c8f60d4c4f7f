// Bit-true tracking loops over DPI
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hfs_bittrue.h"
#include "hfs_dpi_trk.h"

#define QUEUE_LEN 64

static hfs_bt_trk_t loops;
static int started, holding;

// Measurements taken by the unit whose updates have not all come out yet. The model reads
// a record only when it needs the next update, so a lost report is still unread when its
// pulse comes.
static int64_t queue[QUEUE_LEN][HFS_BT_TRK_FIELDS];
static int queue_head, queue_count;
static hfs_bt_trk_upd_t expected[2];
static int expected_head, expected_count;

// A core reset starts the model again. While nco_hold is set the unit ignores every
// measurement and issues the hold value once, on the first symbol beat it sees.
int hfs_dpi_trk_start(int fine_enable, int timing_enable, int dpll_shift, int kp_shift,
                      int ki_shift, int nco_hold, long long nco_hold_freq, int apply_offset,
                      int nominal, int narrow_shift, int narrow_after, int drift_enable,
                      int first_symbol) {
  hfs_bt_trk_cfg_t cfg = {fine_enable,  timing_enable, dpll_shift,  kp_shift,
                          ki_shift,     apply_offset,  (uint32_t)nominal, narrow_shift,
                          narrow_after, drift_enable};
  hfs_bt_trk_reset(&loops, &cfg);
  queue_head = queue_count = 0;
  expected_head = expected_count = 0;
  holding = nco_hold != 0;
  if (holding) {
    expected[0] = (hfs_bt_trk_upd_t){
        .kind = HFS_BT_TRK_CARRIER,
        .source = HFS_BT_TRK_COARSE,
        .seq = -1,
        .apply_at = (uint32_t)first_symbol + 1 + HFS_BT_TRK_LEAD_SYMS,
        .value = (int32_t)nco_hold_freq};
    expected_count = 1;
  }
  started = 1;
  return 0;
}

// One measurement as the unit takes it, in the fields of a trk_in.txt record
int hfs_dpi_trk_offer(const char *record) {
  if (!started || queue_count == QUEUE_LEN) {
    printf("hfs_dpi_trk_offer: %s\n", started ? "more than 64 measurements wait" : "not started");
    return -1;
  }
  int64_t fields[HFS_BT_TRK_FIELDS];
  const char *text = record;
  for (int k = 0; k < HFS_BT_TRK_FIELDS; k++) {
    char *end;
    fields[k] = strtoll(text, &end, 10);
    if (end == text) {
      printf("hfs_dpi_trk_offer: field %d missing in \"%s\"\n", k, record);
      return -1;
    }
    text = end;
  }
  if (holding) return 0;
  memcpy(queue[(queue_head + queue_count) % QUEUE_LEN], fields, sizeof fields);
  queue_count++;
  return 0;
}

// The newest measurement was dropped by the unit
int hfs_dpi_trk_lost(void) {
  if (holding) return 0;
  if (queue_count == 0) {
    printf("hfs_dpi_trk_lost: no unread measurement to drop\n");
    return -1;
  }
  queue_count--;
  return 0;
}

// Next expected update, reading measurements until one yields it. Returns 0 when every
// measurement has been read without one, and -1 on a bad record.
static int next_expected(void) {
  while (expected_head == expected_count) {
    if (queue_count == 0 || holding) return 0;
    const char *error = "";
    int count = hfs_bt_trk_measure(&loops, queue[queue_head], expected, &error);
    if (count < 0) {
      printf("hfs_dpi_trk: measurement %lld: %s\n", (long long)queue[queue_head][0], error);
      return -1;
    }
    queue_head = (queue_head + 1) % QUEUE_LEN;
    queue_count--;
    expected_head = 0;
    expected_count = count;
  }
  return 1;
}

// An update the unit issued, with n the latest symbol index sent to it. Returns 0 when it is
// the expected one, 1 with the expected values when it is not, and -1 when none is expected.
// The index of an alias move depends on the symbol at which the unit decided it, and the
// testbench index can run up to two symbols ahead of that, so any index that a move decided
// at n - 2 to n would take is accepted.
int hfs_dpi_trk_update(int kind, int apply_at, long long value, long long step, int n,
                       int *want_kind, int *want_apply_at, long long *want_value,
                       long long *want_step) {
  if (next_expected() != 1) return -1;
  const hfs_bt_trk_upd_t *want = &expected[expected_head];
  *want_kind = want->kind;
  *want_apply_at = (int)want->apply_at;
  *want_value = want->value;
  *want_step = want->step;

  int at_ok = (uint32_t)apply_at == want->apply_at;
  if (want->source == HFS_BT_TRK_ALIAS) {
    uint32_t earliest = hfs_bt_trk_move_at(&loops, want->apply_at, (uint32_t)n - 2);
    uint32_t latest = hfs_bt_trk_move_at(&loops, want->apply_at, (uint32_t)n);
    *want_apply_at = (int)earliest;
    at_ok = (int32_t)((uint32_t)apply_at - earliest) >= 0 &&
            (int32_t)(latest - (uint32_t)apply_at) >= 0;
  }
  if (kind != want->kind || !at_ok || value != want->value ||
      (kind == HFS_BT_TRK_TIMING && step != want->step))
    return 1;
  hfs_bt_trk_commit(&loops, want, (uint32_t)apply_at);
  expected_head++;
  return 0;
}

// The unit skipped an update for its deadline, with n the latest symbol index seen. Returns 0
// when the next expected update could be skipped then, 1 with its kind and index when it is an
// alias move or in time, and -1 when none is expected.
int hfs_dpi_trk_miss(int n, int *want_kind, int *want_apply_at) {
  if (next_expected() != 1) return -1;
  const hfs_bt_trk_upd_t *want = &expected[expected_head];
  *want_kind = want->kind;
  *want_apply_at = (int)want->apply_at;
  if (want->source == HFS_BT_TRK_ALIAS ||
      (int32_t)(want->apply_at - (uint32_t)n - 1) >= HFS_BT_TRK_LEAD_SYMS)
    return 1;
  expected_head++;
  return 0;
}

// Expected updates that never came, once every measurement has been taken
int hfs_dpi_trk_finish(void) {
  int missing = 0;
  for (;;) {
    int status = next_expected();
    if (status < 0) return -1;
    if (status == 0) break;
    const hfs_bt_trk_upd_t *want = &expected[expected_head++];
    printf("hfs_dpi_trk_finish: measurement %lld: %s update for symbol %u never came\n",
           (long long)want->seq, want->kind == HFS_BT_TRK_CARRIER ? "carrier" : "timing",
           want->apply_at);
    missing++;
  }
  return missing;
}
