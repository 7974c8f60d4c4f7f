// Word times twiddle, rounded to the kernel input with two fraction bits
module hfs_fft_cmul
  import hfs_pkg::*;
  import hfs_fft_pkg::*;
(
    input  logic       clk,
    input  logic       valid,
    input  hfs_cplx_t  data,
    input  hfs_fft_w_t twiddle,
    output hfs_fft_u_t product
);

  localparam int unsigned MUL_W = IQ_W + TWIDDLE_W;
  localparam int unsigned SUM_W = MUL_W + 1;
  localparam int unsigned SHIFT = 14;

  logic signed [MUL_W-1:0] re_re;
  logic signed [MUL_W-1:0] im_im;
  logic signed [MUL_W-1:0] re_im;
  logic signed [MUL_W-1:0] im_re;
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;
  logic signed [SUM_W-1:0] rounded_re;
  logic signed [SUM_W-1:0] rounded_im;

  // Partial products
  always_ff @(posedge clk) begin
    re_re <= data.re * twiddle.re;
    im_im <= data.im * twiddle.im;
    re_im <= data.re * twiddle.im;
    im_re <= data.im * twiddle.re;
  end

  // Sums
  always_ff @(posedge clk) begin
    sum_re <= SUM_W'(re_re) - SUM_W'(im_im);
    sum_im <= SUM_W'(re_im) + SUM_W'(im_re);
  end

  // Round half up
  assign rounded_re = (sum_re + SUM_W'(1 << (SHIFT - 1))) >>> SHIFT;
  assign rounded_im = (sum_im + SUM_W'(1 << (SHIFT - 1))) >>> SHIFT;

  always_ff @(posedge clk) begin
    product.re <= FFT_U_W'(rounded_re);
    product.im <= FFT_U_W'(rounded_im);
  end

`ifndef SYNTHESIS
  a_product_range :
  assert property (@(posedge clk)
    valid |-> ##2
      rounded_re == SUM_W'(FFT_U_W'(rounded_re)) && rounded_im == SUM_W'(FFT_U_W'(rounded_im)));
`endif

endmodule
