// Engine steps and shared widths of hfs_trk and its loops
package hfs_trk_pkg;

  import hfs_pkg::*;

  localparam int unsigned TRK_CROSS_W = 2 * IQ_W + 6;
  localparam int unsigned TRK_DIVIDEND_W = 37;
  localparam int unsigned TRK_DIVISOR_W = 19;
  localparam int unsigned TRK_ANTENNA_W = $clog2(MAX_ANTENNAS + 1);

  // Old word's share of a pair: span times word change, added to the pair phase
  localparam int unsigned TRK_SPAN_W = 13;
  localparam int unsigned TRK_CHANGE_W = 24;
  localparam int unsigned TRK_FINE_NUM_W = TRK_SPAN_W + TRK_CHANGE_W + 2;

  // Frame-rate alias: multiple of the frame rate, heads in one check and their summed spans
  localparam int unsigned TRK_ALIAS_K_W = 5;
  localparam int unsigned TRK_ALIAS_COUNT_W = 4;
  localparam int unsigned TRK_ALIAS_SPAN_W = HEAD_LEN_W + 1 + TRK_ALIAS_COUNT_W;

  // A loop measures a peak only this many symbols after its own latest update, the span of the
  // matched filter
  localparam int unsigned TRK_SETTLE_SYMS = 64;

  typedef enum logic [5:0] {
    ENG_IDLE,
    ENG_PRODUCT,
    ENG_ACCUMULATE,
    ENG_NORMALIZE,
    ENG_VECTOR,
    ENG_DIVIDE,
    ENG_CARRIER,
    ENG_TIMING,
    ENG_TIMING_APPLY,
    ENG_FINISH,
    ENG_ALIAS_K,
    ENG_ALIAS_APPLY,
    ENG_TIMING_PRODUCT,
    ENG_TIMING_SUM,
    ENG_TIMING_SETUP,
    ENG_TIMING_CLIP,
    ENG_TIMING_GAIN,
    ENG_FRESH_LEAD,
    ENG_FRESH_NEED,
    ENG_FRESH_TEST,
    ENG_SPAN_PRODUCT,
    ENG_SPAN_SUM,
    ENG_SPAN_ADD,
    ENG_SPAN_ABS,
    ENG_ALIAS_SCALE,
    ENG_DRIFT_DONE,
    ENG_TIMING_DRIFT,
    ENG_TIMING_RATE,
    ENG_TIMING_LEAD,
    ENG_TIMING_SCALE,
    ENG_TIMING_SQUARE,
    ENG_TIMING_CUBE,
    ENG_TIMING_FIFTH,
    ENG_TIMING_LINEAR,
    ENG_TIMING_MAGNITUDE,
    ENG_TIMING_DIVIDEND
  } hfs_trk_engine_e;

  typedef enum logic [2:0] {
    WORK_COARSE,
    WORK_WRAP,
    WORK_PEAK,
    WORK_ALIAS,
    WORK_DRIFT
  } hfs_trk_work_e;

  // Top 16 bits of a correlation value
  function automatic logic signed [IQ_W-1:0] trk_short(logic signed [CORR_ACC_W-1:0] value);
    return IQ_W'(value >>> (CORR_ACC_W - IQ_W));
  endfunction

endpackage
