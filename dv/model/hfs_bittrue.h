// Bit-true unit functions
#ifndef HFS_BITTRUE_H
#define HFS_BITTRUE_H

#include <stdint.h>

typedef void (*hfs_expect_fn)(int ok, const char *what);

typedef struct {
  int width;
  int angle_w;
} hfs_cordic_t;

int hfs_bt_cordic_kinv(int width);
int hfs_bt_cordic(const hfs_cordic_t *cfg, int vector, int32_t in_x, int32_t in_y, int32_t in_angle,
                  int32_t *out_x, int32_t *out_y, int32_t *out_angle);
int hfs_bt_cordic_rotate(int32_t x, int32_t y, int angle, int32_t *out_x, int32_t *out_y);
extern int hfs_bt_fft_overflows;
int hfs_bt_fft(int32_t *re, int32_t *im, int headroom, int *exponent, int *pass_shift);

// Resampler, fed one pop and one update at a time from the release of the core reset, and
// asked for one half sample at a time
#define HFS_BT_RSMP_AA_TAPS 11
#define HFS_BT_RSMP_FIR_LEN 129
#define HFS_BT_RSMP_RING 256

// Return values. An update is behind when its half sample has already been computed, and the
// ring is full when the pops run more than a ring ahead of the oldest tap still needed.
enum {
  HFS_BT_RSMP_OK,
  HFS_BT_RSMP_NEED_INPUT,
  HFS_BT_RSMP_REPLACED,
  HFS_BT_RSMP_BEHIND,
  HFS_BT_RSMP_RING_FULL,
  HFS_BT_RSMP_NO_CORDIC
};

typedef struct {
  uint32_t apply_at;
  int64_t value, step;
} hfs_bt_rsmp_upd_t;

typedef struct {
  int antennas;
  uint32_t nominal;
  int half_span;
  int64_t coef[65];

  long samples;
  int32_t history[2][2][HFS_BT_RSMP_AA_TAPS];
  int32_t y[2][2][HFS_BT_RSMP_RING];
  long latest_break;
  long last_break[HFS_BT_RSMP_RING];

  int pending[2];
  hfs_bt_rsmp_upd_t next[2];

  long h;
  uint64_t position;
  uint32_t rate, psi;
  int32_t freq;
  long previous_top, last_mark;
  int32_t u[2][2][HFS_BT_RSMP_FIR_LEN];
} hfs_bt_rsmp_t;

// Half sample h of every antenna, whether it is marked, and for even h the break mark of
// symbol h / 2
typedef struct {
  long h;
  int marked, sym_brk;
  int32_t re[2], im[2];
} hfs_bt_rsmp_out_t;

void hfs_bt_rsmp_reset(hfs_bt_rsmp_t *rsmp, int antennas, uint32_t nominal, int fir_taps,
                       const int32_t *coef);
void hfs_bt_rsmp_push(hfs_bt_rsmp_t *rsmp, const int32_t *re, const int32_t *im, int brk);
int hfs_bt_rsmp_update(hfs_bt_rsmp_t *rsmp, int kind, uint32_t apply_at, int64_t value,
                       int64_t step);
int hfs_bt_rsmp_half(hfs_bt_rsmp_t *rsmp, hfs_bt_rsmp_out_t *out);
typedef struct {
  int antennas;
  int ey[2], eh[2];
  int64_t noise_var[2];
  int csi_scale;
  int r[2], sn[2], sd[2];
  int en, ed;
  int64_t one;
} hfs_bt_eq_t;

typedef struct {
  int constellation;
  int64_t grid_step;
  int64_t err, lev;
} hfs_bt_mer_t;

int hfs_bt_recip_seed(int index);
int hfs_bt_recip(int qv);
void hfs_bt_eq_setup(hfs_bt_eq_t *eq);
void hfs_bt_eq_carrier(const hfs_bt_eq_t *eq, const int32_t *yr, const int32_t *yi,
                       const int32_t *hr, const int32_t *hi, int32_t *out_i, int32_t *out_q,
                       int *csi);
void hfs_bt_mer_add(hfs_bt_mer_t *mer, int32_t i, int32_t q);
int hfs_bt_mer_value(const hfs_bt_mer_t *mer);

// Front end, one ADC cycle at a time from the release of its reset
#define HFS_BT_FE_HISTORY 8
#define HFS_BT_FE_IQ_SETTLE 16384

typedef struct {
  int dc_shift, agc_enable, agc_target, agc_attack, agc_settle, agc_init, iq_enable, iq_step;
  int iq_hold;  // synchronized hold in force in the cycle
} hfs_bt_fe_cfg_t;

typedef struct {
  long n;
  int64_t acc[2], e_prev[2];
  int64_t block_sum, block_power;
  int64_t gain;
  int64_t wr, wi;
  long iq_updates;
  int64_t y[HFS_BT_FE_HISTORY][2], w[HFS_BT_FE_HISTORY][2], z[HFS_BT_FE_HISTORY][2];
  int64_t target[HFS_BT_FE_HISTORY];
  int64_t step_pending;
  int mode, blocks;
  int64_t error_sum;
  long tracking_steps;
} hfs_bt_fe_t;

// Expected values of one cycle: the gain word in force during it and, from cycle 4 on, the
// FIFO word. Before cycle 4 fill is set and nothing may be written.
typedef struct {
  int gain;
  int fill;
  int32_t out_re, out_im;
} hfs_bt_fe_out_t;

void hfs_bt_fe_reset(hfs_bt_fe_t *fe);
void hfs_bt_fe_step(hfs_bt_fe_t *fe, const hfs_bt_fe_cfg_t *cfg, int32_t adc_re, int32_t adc_im,
                    hfs_bt_fe_out_t *out);

// Tracking loops, one measurement record at a time in the order the engine takes them. A
// record has the 27 fields of a trk_in.txt line. Each update it yields is committed only once
// the caller knows that the unit issued it.
#define HFS_BT_TRK_FIELDS 27
#define HFS_BT_TRK_LEAD_SYMS 4

enum { HFS_BT_TRK_CARRIER, HFS_BT_TRK_TIMING };
enum { HFS_BT_TRK_COARSE, HFS_BT_TRK_FINE, HFS_BT_TRK_DRIFT, HFS_BT_TRK_DRIFT_FIRST, HFS_BT_TRK_ALIAS };

typedef struct {
  int fine_enable, timing_enable, dpll_shift, kp_shift, ki_shift, apply_offset;
  uint32_t nominal;
  int narrow_shift, narrow_after, drift_enable;
} hfs_bt_trk_cfg_t;

typedef struct {
  int kind, source;
  int64_t seq;
  uint32_t apply_at;
  int64_t value, step, lead;
  int wide, counts;
  int64_t integral;
} hfs_bt_trk_upd_t;

typedef struct {
  hfs_bt_trk_cfg_t cfg;
  uint32_t w, w_before;
  int64_t carrier_at, timing_at;
  int fine_wide, settled, timing_wide;
  int64_t integral, timing_step, timing_lead;
  int ref_ok;
  uint32_t ref_pos, ref_span;
  int64_t ref_reading;
  int have_prev;
  int64_t prev_re[2], prev_im[2];
  uint32_t prev_pos;
  int64_t alias_r, alias_i, alias_span, alias_reports;
  int have_drift, drift_locked, drift_started;
  uint32_t drift_pos;
} hfs_bt_trk_t;

void hfs_bt_trk_reset(hfs_bt_trk_t *trk, const hfs_bt_trk_cfg_t *cfg);
int hfs_bt_trk_measure(hfs_bt_trk_t *trk, const int64_t *record, hfs_bt_trk_upd_t *updates,
                       const char **error);
void hfs_bt_trk_commit(hfs_bt_trk_t *trk, const hfs_bt_trk_upd_t *update, uint32_t applied_at);
uint32_t hfs_bt_trk_move_at(const hfs_bt_trk_t *trk, uint32_t asked, uint32_t n);

void hfs_bittrue_selftest(hfs_expect_fn expect);

#endif
