// Tap arithmetic shared by the channel-estimate lanes
package hfs_chest_pkg;

  import hfs_pkg::*;

  typedef logic signed [CIR_W-1:0] tap_t;

  // Far slot blocks: the measured lags, and the sent lags around them
  localparam int unsigned FAR_LAG_W = $clog2(FAR_LAGS);
  localparam int unsigned FAR_SENT_W = $clog2(FAR_SENT);
  localparam int unsigned FAR_OFFSET = FAR_SENT_HALF - FAR_HALF;

  typedef hfs_cir_t [FAR_LAGS-1:0] far_block_t;
  typedef hfs_cir_t [FAR_SENT-1:0] far_sent_t;

  // Place of a lag in a far slot's run of images, (index - first) mod length, for an index and
  // first image both below length
  function automatic logic [PN_LEN_W-1:0] image_offset(input logic [PN_LEN_W-1:0] index,
                                                       input logic [PN_LEN_W-1:0] first,
                                                       input logic [PN_LEN_W-1:0] length);
    logic [  PN_LEN_W:0] direct;
    logic [PN_LEN_W-1:0] wrapped;
    direct  = (PN_LEN_W + 1)'(index) - (PN_LEN_W + 1)'(first);
    wrapped = direct[PN_LEN_W-1:0] + length;
    return direct[PN_LEN_W] ? wrapped : direct[PN_LEN_W-1:0];
  endfunction

  localparam int signed TAP_MAX = 2 ** (CIR_W - 1) - 1;
  localparam int signed TAP_MIN = -(2 ** (CIR_W - 1));

  // Callers pass sums of up to 36 bits; narrower ones sign-extend
  function automatic tap_t sat_tap(input logic signed [35:0] value);
    tap_t result;
    result = tap_t'(value);
    if (value > 36'(TAP_MAX)) begin
      result = tap_t'(TAP_MAX);
    end else if (value < 36'(TAP_MIN)) begin
      result = tap_t'(TAP_MIN);
    end
    return result;
  endfunction

  // Q14 product rounded half up, then saturated
  function automatic tap_t round_tap(input logic signed [35:0] product);
    return sat_tap((product + 36'sd8192) >>> 14);
  endfunction

  // Averaging step rnd(fresh - old, shift)
  function automatic logic signed [CIR_W+1:0] average_step(input tap_t old, input tap_t fresh,
                                                           input logic [3:0] shift);
    logic signed [CIR_W+1:0] delta;
    logic signed [CIR_W+1:0] result;
    delta  = (CIR_W + 2)'(fresh) - (CIR_W + 2)'(old);
    result = delta;
    if (shift != '0) begin
      result = (delta + ((CIR_W + 2)'(1) <<< (shift - 4'd1))) >>> shift;
    end
    return result;
  endfunction

endpackage
