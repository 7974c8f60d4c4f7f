// Block floating point step, rounding a kernel output half up to a 16-bit word
module hfs_fft_scale
  import hfs_pkg::*;
  import hfs_fft_pkg::*;
(
    input  logic                          clk,
    input  logic                          valid,
    input  hfs_fft_y_t                    y,
    input  logic signed [FFT_SHIFT_W-1:0] shift,
    output hfs_cplx_t                     z
);

  localparam int unsigned WIDE_W = FFT_Y_W + 16;

  logic signed [    FFT_Y_W-1:0] bias;
  logic signed [    FFT_Y_W-1:0] biased_re;
  logic signed [    FFT_Y_W-1:0] biased_im;
  logic signed [     WIDE_W-1:0] shifted_re;
  logic signed [     WIDE_W-1:0] shifted_im;
  logic        [FFT_SHIFT_W-1:0] right;
  logic        [FFT_SHIFT_W-1:0] left;

  // The shift changes only between passes, so its decode is registered ahead of the data
  always_ff @(posedge clk) begin
    right <= shift > 0 ? FFT_SHIFT_W'(shift) : '0;
    left  <= shift < 0 ? FFT_SHIFT_W'(-shift) : '0;
    bias  <= shift > 0 ? FFT_Y_W'(1) <<< (shift - 1'b1) : '0;
  end

  // Rounding bias
  always_ff @(posedge clk) begin
    biased_re <= y.re + bias;
    biased_im <= y.im + bias;
  end

  // Shift
  assign shifted_re = (WIDE_W'(biased_re) >>> right) <<< left;
  assign shifted_im = (WIDE_W'(biased_im) >>> right) <<< left;

  always_ff @(posedge clk) begin
    z.re <= IQ_W'(shifted_re);
    z.im <= IQ_W'(shifted_im);
  end

`ifndef SYNTHESIS
  // The headroom rule keeps every word inside 16 bits, so nothing saturates
  a_word_range :
  assert property (@(posedge clk)
    valid |->
      shifted_re == WIDE_W'(IQ_W'(shifted_re)) && shifted_im == WIDE_W'(IQ_W'(shifted_im)));
`endif

endmodule
