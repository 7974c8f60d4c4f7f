// Shared definitions of hornfels-demod
package hfs_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned antennas;
    int unsigned cir_taps;
  } hfs_cfg_t;

  localparam hfs_cfg_t HFS_CFG_SMALL = '{antennas: 1, cir_taps: 32};
  localparam hfs_cfg_t HFS_CFG_LARGE = '{antennas: 2, cir_taps: 64};

  // The build's file list selects the default configuration of hfs_top.
`ifdef HFS_BUILD_LARGE
  localparam hfs_cfg_t HFS_CFG_BUILD = HFS_CFG_LARGE;
`else
  localparam hfs_cfg_t HFS_CFG_BUILD = HFS_CFG_SMALL;
`endif

  localparam int unsigned MAX_ANTENNAS = 2;
  localparam int unsigned MAX_CIR_TAPS = 64;

  // Port widths
  localparam int unsigned ADC_W = 12;
  localparam int unsigned AGC_W = 12;
  localparam logic [AGC_W-1:0] AGC_RESET_CODE = 12'd2048;
  localparam int unsigned APB_AW = 16;
  localparam int unsigned APB_DW = 32;

  // Core sample and symbol widths
  localparam int unsigned IQ_W = 16;
  localparam int unsigned SYM_IDX_W = 32;
  localparam int unsigned FRAME_IDX_W = 16;
  localparam int unsigned PHASE_IDX_W = 8;
  localparam int unsigned PHASE_COUNT_W = 9;

  // Frame geometry
  localparam int unsigned BODY_LEN = 3780;
  localparam int unsigned CARRIER_W = 12;
  localparam int unsigned PN_DEG_W = 4;
  localparam int unsigned PN_MAX_DEG = 9;
  localparam int unsigned PN_MAX_LEN = 511;
  localparam int unsigned PN_LEN_W = 9;
  localparam int unsigned AMBLE_W = 10;
  localparam int unsigned HEAD_MAX_LEN = 945;
  localparam int unsigned HEAD_LEN_W = 10;
  localparam int unsigned MARGIN_W = 8;
  localparam int unsigned LAG_W = 11;

  // NCO words
  localparam int unsigned CNCO_W = 32;
  localparam int unsigned TNCO_W = 32;
  localparam int unsigned TNCO_FRAC_W = 30;
  localparam int unsigned UPD_LEAD_SYMS = 4;

  // Matched filter
  localparam int unsigned FIR_MAX_TAPS = 129;
  localparam int unsigned FIR_HALF_TAPS = (FIR_MAX_TAPS + 1) / 2;
  localparam int unsigned FIR_COEF_W = 16;
  localparam int unsigned FIR_LEN_W = 8;

  // Correlator
  localparam int unsigned CORR_LANES = 24;
  localparam int unsigned CORR_ACC_W = 24;
  localparam int unsigned ENERGY_W = 40;
  localparam int unsigned DELAY_W = 6;
  localparam int unsigned RING_DEPTH = 2048;

  // Channel estimate
  localparam int unsigned CIR_W = 18;
  localparam int unsigned TAP_IDX_W = 6;
  localparam int unsigned NOISE_W = 24;

  // Buffers
  // Body, the longest head and the largest margin the commit allows (pre_len + post_len), so
  // the whole spill of an echo at G is kept
  localparam int unsigned STORE_ROWS = BODY_LEN + 2 * HEAD_MAX_LEN - PN_MAX_LEN;
  localparam int unsigned MEM_AW = 13;
  localparam int unsigned MEM_DW = 32;
  localparam int unsigned JOB_RD_LAT = 2;
  localparam int unsigned TAP_RD_LAT = 2;
  localparam int unsigned CHAN_LOAD_SHIFT = 3;

  // FFT, equalizer and output
  localparam int unsigned FFT_W = 16;
  localparam int unsigned FFT_HEADROOM_W = 4;
  localparam int unsigned TWIDDLE_W = 18;
  localparam int unsigned EXP_W = 8;
  localparam int unsigned CSI_W = 8;
  localparam int unsigned MER_W = 16;
  localparam int unsigned AXIS_DW = 48;
  localparam int unsigned AXIS_UW = 25;

  // Complex values
  typedef struct packed {
    logic signed [ADC_W-1:0] im;
    logic signed [ADC_W-1:0] re;
  } hfs_adc_t;

  typedef struct packed {
    logic signed [IQ_W-1:0] im;
    logic signed [IQ_W-1:0] re;
  } hfs_cplx_t;

  typedef struct packed {
    logic signed [CORR_ACC_W-1:0] im;
    logic signed [CORR_ACC_W-1:0] re;
  } hfs_acc_t;

  typedef struct packed {
    logic signed [CIR_W-1:0] im;
    logic signed [CIR_W-1:0] re;
  } hfs_cir_t;

  // ADC-to-core FIFO word; brk marks the first sample after a flush
  typedef struct packed {
    logic brk;
    hfs_adc_t iq;
  } hfs_fifo_word_t;

  // Symbol stream metadata, one beat per on-time 1-sps symbol
  typedef struct packed {
    logic [SYM_IDX_W-1:0] idx;
    logic brk;
  } hfs_sym_meta_t;

  // Head mode
  typedef struct packed {
    logic [PN_DEG_W-1:0] degree;
    logic [AMBLE_W-1:0]  pre_len;
    logic [AMBLE_W-1:0]  post_len;
  } hfs_head_mode_t;

  // Frame event: head k starts at symbol index t0
  typedef enum logic [1:0] {
    HFS_MOVE_NONE  = 2'd0,
    HFS_MOVE_EARLY = 2'd1,
    HFS_MOVE_LATE  = 2'd2
  } hfs_move_e;

  typedef struct packed {
    logic [SYM_IDX_W-1:0] t0;
    logic [FRAME_IDX_W-1:0] frame;
    logic [PHASE_IDX_W-1:0] phase;
    hfs_head_mode_t mode;
    logic locked;
    hfs_move_e move;
    logic discard;
  } hfs_frame_event_t;

  // NCO updates, each applied at symbol index apply_at
  typedef struct packed {
    logic [CNCO_W-1:0] freq;
    logic [SYM_IDX_W-1:0] apply_at;
  } hfs_cnco_upd_t;

  typedef struct packed {
    logic [TNCO_W-1:0] rate;
    logic signed [TNCO_FRAC_W:0] phase_step;
    logic [SYM_IDX_W-1:0] apply_at;
  } hfs_tnco_upd_t;

  // Correlator job interface
  typedef enum logic [1:0] {
    HFS_PASS_COARSE = 2'd0,
    HFS_PASS_SEARCH = 2'd1,
    HFS_PASS_TRACK = 2'd2,
    HFS_PASS_CIR = 2'd3
  } hfs_pass_e;

  typedef struct packed {
    hfs_pass_e pass;
    logic [SYM_IDX_W-1:0] first;
    logic signed [LAG_W-1:0] lag_first;
    logic [LAG_W-1:0] lags;
    logic [DELAY_W-1:0] delay;
    logic [PHASE_IDX_W-1:0] phase;
    logic [PN_MAX_DEG-1:0] state;
    logic [FRAME_IDX_W-1:0] frame;
  } hfs_corr_req_t;

  typedef struct packed {
    hfs_pass_e pass;
    logic signed [LAG_W-1:0] lag;
    logic [ENERGY_W-1:0] energy;
    logic [FRAME_IDX_W-1:0] frame;
    logic last;
    hfs_acc_t [MAX_ANTENNAS-1:0] half;
  } hfs_corr_rsp_t;

  // Measurements from acquisition to the tracking loops
  localparam int unsigned COARSE_SUM_W = 32;
  localparam int unsigned PEAK_POWER_W = 34;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned FRAME_LEN_W = 13;

  typedef struct packed {
    logic wrap;
    logic down;
    logic [DELAY_W-1:0] delay;
    logic signed [COARSE_SUM_W-1:0] re;
    logic signed [COARSE_SUM_W-1:0] im;
    logic [SYM_IDX_W-1:0] last_idx;
  } hfs_coarse_meas_t;

  typedef struct packed {
    logic signed [ANGLE_W-1:0] angle;
    logic [SYM_IDX_W-1:0] apply_at;
    logic skipped;
  } hfs_coarse_result_t;

  // Frame-to-frame phase over every path and antenna, from the channel estimate
  localparam int unsigned DRIFT_SUM_W = 34;

  typedef struct packed {
    logic locked;
    logic [SYM_IDX_W-1:0] pos;
    logic [SYM_IDX_W-1:0] last_idx;
    logic signed [DRIFT_SUM_W-1:0] re;
    logic signed [DRIFT_SUM_W-1:0] im;
  } hfs_drift_t;

  typedef struct packed {
    logic alias_pair;
    logic alias_last;
    logic [FRAME_LEN_W-1:0] frame_len;
    logic [HEAD_LEN_W:0] head_len;
    logic [FRAME_LEN_W:0] distance;
    logic pair;
    logic [SYM_IDX_W-1:0] pos;
    logic [SYM_IDX_W-1:0] pos_next;
    logic [SYM_IDX_W-1:0] last_idx;
    logic [PEAK_POWER_W-1:0] early;
    logic [PEAK_POWER_W-1:0] on_time;
    logic [PEAK_POWER_W-1:0] late;
    hfs_acc_t [MAX_ANTENNAS-1:0] value;
    hfs_acc_t [MAX_ANTENNAS-1:0] value_next;
    hfs_acc_t [MAX_ANTENNAS-1:0] value_early;
    hfs_acc_t [MAX_ANTENNAS-1:0] value_late;
  } hfs_peak_t;

  // Sparse channel estimate, one beat per retained tap
  typedef struct packed {
    logic signed [LAG_W-1:0] pos;
    hfs_cir_t value;
  } hfs_tap_t;

  typedef struct packed {
    logic [FRAME_IDX_W-1:0] frame;
    logic antenna;
    logic [TAP_IDX_W-1:0] index;
    hfs_tap_t tap;
    logic last;
  } hfs_tap_beat_t;

  typedef struct packed {
    logic [FRAME_IDX_W-1:0] frame;
    logic antenna;
    logic [NOISE_W-1:0] noise_var;
    logic [TAP_IDX_W:0] taps;
    logic span_warn;
    logic long_echo;
  } hfs_cir_done_t;

  // True delays of the paths that the long-echo scan found past L - m
  localparam int unsigned ECHO_FAR_SLOTS = 4;

  // Lags measured around each published delay, FAR_HALF either side
  localparam int unsigned FAR_HALF = 6;
  localparam int unsigned FAR_LAGS = 2 * FAR_HALF + 1;

  // Lags a fitted far slot sends, FAR_SENT_HALF either side of its delay, so the
  // pulse tails reach past the measured block
  localparam int unsigned FAR_SENT_HALF = 11;
  localparam int unsigned FAR_SENT = 2 * FAR_SENT_HALF + 1;

  // Heads that measure the published delays before frames are delivered
  localparam int unsigned FAR_SETTLE = 4;

  typedef struct packed {
    logic [ECHO_FAR_SLOTS-1:0] valid;
    logic [ECHO_FAR_SLOTS-1:0][LAG_W-1:0] delay;
  } hfs_echo_far_t;

  // Buffer port seen by the frame jobs; read data follows after JOB_RD_LAT cycles
  typedef struct packed {
    logic en;
    logic we;
    logic [MEM_AW-1:0] addr;
    logic [MEM_DW-1:0] wdata;
  } hfs_mem_req_t;

  // Buffer owners inside the scheduler
  typedef enum logic [2:0] {
    HFS_OWN_NONE   = 3'd0,
    HFS_OWN_WRITER = 3'd1,
    HFS_OWN_PNR    = 3'd2,
    HFS_OWN_FFT    = 3'd3,
    HFS_OWN_EQ     = 3'd4,
    HFS_OWN_LOAD   = 3'd5,
    HFS_OWN_READ   = 3'd6
  } hfs_owner_e;

  // Frame jobs
  typedef enum logic {
    HFS_FFT_BODY = 1'b0,
    HFS_FFT_CHANNEL = 1'b1
  } hfs_fft_kind_e;

  typedef struct packed {
    hfs_fft_kind_e kind;
    logic [FRAME_IDX_W-1:0] frame;
    logic antenna;
    logic [FFT_HEADROOM_W-1:0] headroom;
  } hfs_fft_req_t;

  typedef struct packed {
    logic signed [EXP_W-1:0] exponent;
    logic [FRAME_IDX_W-1:0] frame;
    logic antenna;
  } hfs_fft_rsp_t;

  typedef struct packed {
    logic [FRAME_IDX_W-1:0] frame;
    logic antenna;
    hfs_head_mode_t mode;
    logic [PHASE_IDX_W-1:0] phase_this;
    logic [PHASE_IDX_W-1:0] phase_next;
    logic [MARGIN_W-1:0] margin;
  } hfs_pnr_req_t;

  typedef struct packed {
    logic [FRAME_IDX_W-1:0] frame;
    logic antenna;
  } hfs_pnr_rsp_t;

  typedef struct packed {
    logic next;
    logic antenna;
    logic [TAP_IDX_W-1:0] index;
  } hfs_tap_rd_t;

  typedef struct packed {
    logic signed [EXP_W-1:0] exponent_y;
    logic signed [EXP_W-1:0] exponent_h;
    logic [NOISE_W-1:0] noise_var;
  } hfs_eq_ant_t;

  typedef struct packed {
    logic [FRAME_IDX_W-1:0] frame;
    logic [PHASE_IDX_W-1:0] phase;
  } hfs_eq_req_t;

  typedef struct packed {
    logic [FRAME_IDX_W-1:0] frame;
    logic signed [EXP_W-1:0] exponent;
    logic [MER_W-1:0] mer;
  } hfs_eq_rsp_t;

  // Output buffer word written by the equalizer
  typedef struct packed {
    logic [CSI_W-1:0] csi;
    logic signed [IQ_W-1:0] q;
    logic signed [IQ_W-1:0] i;
  } hfs_out_word_t;

  // Output stream
  typedef struct packed {
    logic [PHASE_IDX_W-1:0] phase;
    logic [FRAME_IDX_W-1:0] frame;
    logic start;
  } hfs_axis_user_t;

  typedef struct packed {
    logic signed [EXP_W-1:0] exponent;
    logic [CSI_W-1:0] csi;
    logic signed [IQ_W-1:0] q;
    logic signed [IQ_W-1:0] i;
  } hfs_axis_data_t;

  // Phase table and derived table reads, answered TBL_RD_LAT cycles after the request
  localparam int unsigned TBL_RD_LAT = 1;

  typedef struct packed {logic [PHASE_IDX_W-1:0] index;} hfs_tbl_rd_t;

  typedef struct packed {
    logic [PN_MAX_DEG-1:0] state;
    logic [PN_LEN_W-1:0]   shift;
  } hfs_tbl_rsp_t;

  typedef struct packed {logic [PN_LEN_W-1:0] diff;} hfs_slip_rd_t;

  typedef struct packed {
    logic hit;
    logic ambiguous;
    logic [PHASE_IDX_W-1:0] index;
  } hfs_slip_rsp_t;

  // Commit verdict and table state inside hfs_regs
  typedef struct packed {
    logic rejected;
    logic err_length;
    logic err_poly;
    logic err_entry;
    logic err_count;
    logic [PHASE_COUNT_W-1:0] amb_run;
    logic no_unique;
    logic tables_valid;
    logic active_bank;
    logic dirty;
  } hfs_regs_commit_status_t;

  // Active configuration, one sub-struct per consumer
  typedef struct packed {
    logic [3:0] dc_shift;
    logic agc_enable;
    logic [15:0] agc_target;
    logic [3:0] agc_attack_shift;
    logic [3:0] agc_settle_shift;
    logic [AGC_W-1:0] agc_init;
    logic iq_enable;
    logic [3:0] iq_step_shift;
  } hfs_fe_cfg_t;

  typedef struct packed {
    logic [TNCO_W-1:0] tnco_nominal;
    logic [FIR_LEN_W-1:0] fir_taps;
    logic [FIR_HALF_TAPS-1:0][FIR_COEF_W-1:0] fir_coef;
  } hfs_rsmp_cfg_t;

  typedef struct packed {
    hfs_head_mode_t mode;
    logic [PN_MAX_DEG-1:0] pn_taps;
    logic [PN_MAX_DEG-1:0] pn_base;
    logic [PHASE_COUNT_W-1:0] phase_count;
    logic [MARGIN_W-1:0] margin;
    logic [15:0] settle_syms;
    logic coarse_bypass;
    logic [DELAY_W-1:0] coarse_d1;
    logic [DELAY_W-1:0] coarse_d2;
    logic [3:0] coarse_avg;
    logic [CNCO_W-1:0] wrap_dist;
    logic [7:0] search_eta;
    logic [3:0] search_adapt_shift;
    logic [7:0] search_timeout;
    logic [3:0] confirm_count;
    logic [HEAD_LEN_W-1:0] bsw;
    logic [HEAD_LEN_W-1:0] fsw;
    logic [7:0] switch_margin;
    logic [3:0] switch_frames;
    logic [7:0] path_thr;
    logic [7:0] thr_floor;
    logic [3:0] thr_avg_shift;
    logic [7:0] loss_count;
    logic [3:0] reacq_limit;
    logic scan_enable;
    logic [2:0] alias_heads;
    logic [3:0] alias_exit;
    logic [MER_W-1:0] mer_floor;
    logic [7:0] mer_frames;
    logic [3:0] ident_retries;
  } hfs_acq_cfg_t;

  typedef struct packed {
    logic fine_enable;
    logic timing_enable;
    logic [4:0] dpll_shift;
    logic [4:0] kp_shift;
    logic [4:0] ki_shift;
    logic nco_hold;
    logic [CNCO_W-1:0] nco_hold_freq;
    logic [9:0] apply_offset;
    logic [4:0] narrow_shift;
    logic [3:0] narrow_after;
    logic drift_enable;
  } hfs_trk_cfg_t;

  typedef struct packed {
    logic [3:0] avg_shift;
    logic [7:0] thr_factor;
    logic [TAP_IDX_W:0] taps;
  } hfs_chest_cfg_t;

  typedef struct packed {
    logic [1:0]  constellation;
    logic [15:0] const_power;
    logic [7:0]  csi_scale;
    logic [15:0] grid_step;
  } hfs_eq_cfg_t;

  typedef struct packed {logic enable;} hfs_out_cfg_t;

  typedef struct packed {
    hfs_fe_cfg_t fe;
    hfs_rsmp_cfg_t rsmp;
    hfs_acq_cfg_t acq;
    hfs_trk_cfg_t trk;
    hfs_chest_cfg_t chest;
    hfs_eq_cfg_t eq;
    hfs_out_cfg_t out;
  } hfs_regset_t;

  // Configuration copy that the frame jobs of one frame use, taken at its head
  typedef struct packed {
    hfs_acq_cfg_t acq;
    hfs_eq_cfg_t  eq;
    hfs_out_cfg_t out;
  } hfs_frame_cfg_t;

  // Status, per antenna and per block
  typedef struct packed {
    logic [AGC_W-1:0] agc_gain;
    logic [15:0] sat_count;
    logic [15:0] power;
  } hfs_fe_status_t;

  typedef enum logic [2:0] {
    HFS_ACQ_SETTLE  = 3'd0,
    HFS_ACQ_COARSE1 = 3'd1,
    HFS_ACQ_COARSE2 = 3'd2,
    HFS_ACQ_SEARCH  = 3'd3,
    HFS_ACQ_IDENT   = 3'd4,
    HFS_ACQ_CONFIRM = 3'd5,
    HFS_ACQ_LOCKED  = 3'd6
  } hfs_acq_state_e;

  typedef struct packed {
    hfs_acq_state_e state;
    logic [ENERGY_W-1:0] peak_r2;
    logic [ENERGY_W-1:0] window_energy;
    logic [PHASE_IDX_W-1:0] phase;
    logic signed [LAG_W-1:0] main_path;
  } hfs_acq_status_t;

  typedef struct packed {
    logic signed [CNCO_W-1:0] cfo;
    logic signed [TNCO_W-1:0] sco;
  } hfs_trk_status_t;

  // Pulses into the counters and interrupt status
  typedef struct packed {
    logic lock_gained;
    logic lock_lost;
    logic frame_done;
    logic frame_drop;
    logic fifo_flush;
    logic fifo_overflow;
    logic deadline_miss;
    logic span_warn;
    logic long_echo;
    logic boundary_move;
    logic false_lock;
    logic ident_retry;
    logic ident_fail;
    logic mode_discard;
    logic report_lost;
  } hfs_event_t;

  // Bits of a signed value without its sign; callers sign-extend narrower values
  function automatic logic [5:0] bit_length(input logic signed [63:0] value);
    logic [63:0] magnitude;
    logic [ 5:0] count_bits;
    magnitude  = value[63] ? ~value : value;
    count_bits = '0;
    for (int b = 0; b < 64; b++) begin
      if (magnitude[b]) begin
        count_bits = 6'(b + 1);
      end
    end
    return count_bits;
  endfunction

endpackage
