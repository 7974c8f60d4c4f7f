// PN generator, m-sequence and head chips
#include "hfs_model.h"

int hfs_pn_len(const hfs_pn_t *pn) { return (1 << pn->degree) - 1; }

int hfs_head_len(const hfs_pn_t *pn) { return pn->pre_len + hfs_pn_len(pn) + pn->post_len; }

static int parity(uint32_t x) {
  x ^= x >> 16;
  x ^= x >> 8;
  x ^= x >> 4;
  x ^= x >> 2;
  x ^= x >> 1;
  return (int)(x & 1u);
}

// Fibonacci LFSR step
uint32_t hfs_lfsr_step(int degree, uint32_t taps, uint32_t state, int *bit) {
  uint32_t mask = (1u << degree) - 1u;
  int feedback = parity(state & taps & mask);
  if (bit) *bit = (int)(state & 1u);
  return ((state >> 1) | ((uint32_t)feedback << (degree - 1))) & mask;
}

// LFSR period
int hfs_lfsr_period(int degree, uint32_t taps, uint32_t state) {
  uint32_t s = state;
  for (int n = 1; n <= (1 << degree); n++) {
    s = hfs_lfsr_step(degree, taps, s, NULL);
    if (s == state) return n;
  }
  return 0;
}

int hfs_chip_value(int bit) { return bit ? -1 : 1; }

uint32_t hfs_pn_state_at(const hfs_pn_t *pn, int shift) {
  uint32_t s = pn->base;
  int len = hfs_pn_len(pn);
  shift %= len;
  if (shift < 0) shift += len;
  for (int i = 0; i < shift; i++) s = hfs_lfsr_step(pn->degree, pn->taps, s, NULL);
  return s;
}

int hfs_pn_shift_of(const hfs_pn_t *pn, uint32_t state) {
  uint32_t s = pn->base;
  int len = hfs_pn_len(pn);
  for (int i = 0; i < len; i++) {
    if (s == state) return i;
    s = hfs_lfsr_step(pn->degree, pn->taps, s, NULL);
  }
  return -1;
}

// m-sequence and entry shifts
int hfs_pn_init(hfs_pn_t *pn) {
  if (pn->degree < 2 || pn->degree > 9) return -1;
  int len = hfs_pn_len(pn);
  if (pn->base == 0 || pn->base > (uint32_t)len) return -1;
  if (hfs_lfsr_period(pn->degree, pn->taps, pn->base) != len) return -1;

  uint32_t s = pn->base;
  for (int i = 0; i < len; i++) {
    int bit;
    s = hfs_lfsr_step(pn->degree, pn->taps, s, &bit);
    pn->mseq[i] = (uint8_t)bit;
  }

  for (int k = 0; k < pn->phase_count; k++) {
    pn->phase_shift[k] = hfs_pn_shift_of(pn, pn->phase_state[k]);
    if (pn->phase_shift[k] < 0) return -1;
  }
  return 0;
}

// Head chips
void hfs_head_chips(const hfs_pn_t *pn, int phase, int *chips) {
  int len = hfs_pn_len(pn);
  int shift = pn->phase_shift[phase % pn->phase_count];
  int g = hfs_head_len(pn);
  for (int i = 0; i < g; i++) chips[i] = hfs_chip_value(pn->mseq[(i + shift) % len]);
}
