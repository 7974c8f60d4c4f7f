// Correlator beat to tap units: rnd(c, d - 2), saturated to 18 bits
module hfs_chest_scale
  import hfs_pkg::*;
  import hfs_chest_pkg::*;
(
    input  logic                         degree_nine,
    input  logic signed [CORR_ACC_W-1:0] beat_re,
    input  logic signed [CORR_ACC_W-1:0] beat_im,
    output logic signed [     CIR_W-1:0] tap_re,
    output logic signed [     CIR_W-1:0] tap_im
);

  function automatic tap_t scale(input logic signed [CORR_ACC_W-1:0] value,
                                 input logic long_sequence);
    logic signed [CORR_ACC_W:0] rounded;
    if (long_sequence) begin
      rounded = ((CORR_ACC_W + 1)'(value) + (CORR_ACC_W + 1)'(64)) >>> 7;
    end else begin
      rounded = ((CORR_ACC_W + 1)'(value) + (CORR_ACC_W + 1)'(32)) >>> 6;
    end
    return sat_tap(36'(rounded));
  endfunction

  assign tap_re = scale(beat_re, degree_nine);
  assign tap_im = scale(beat_im, degree_nine);

`ifndef SYNTHESIS
  // Assertions
  // A tap is the nearest step of 2^(d - 2) to its beat unless clipped, and clips only outward
  function automatic logic nearest(input logic signed [CORR_ACC_W-1:0] beat, input tap_t value,
                                   input logic long_sequence);
    longint half;
    longint error;
    half  = long_sequence ? 64 : 32;
    error = longint'(beat) - (longint'(value) <<< (long_sequence ? 7 : 6));
    return (value == tap_t'(TAP_MAX) || error < half)
        && (value == tap_t'(TAP_MIN) || error >= -half);
  endfunction

  always_comb begin
    a_nearest_re : assert final (nearest(beat_re, tap_re, degree_nine));
    a_nearest_im : assert final (nearest(beat_im, tap_im, degree_nine));
  end
`endif

endmodule
