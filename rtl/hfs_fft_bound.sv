// Magnitude bound max(|re|, |im|) + min(|re|, |im|) / 2 of a written word
module hfs_fft_bound
  import hfs_pkg::*;
  import hfs_fft_pkg::*;
(
    input  logic                        clk,
    input  hfs_cplx_t                   z,
    output logic      [FFT_BOUND_W-1:0] bound
);

  logic [IQ_W-1:0] abs_re;
  logic [IQ_W-1:0] abs_im;
  logic [IQ_W-1:0] larger;
  logic [IQ_W-1:0] smaller;

  // -32768 maps to 32768, which still fits the unsigned part
  always_ff @(posedge clk) begin
    abs_re <= z.re[IQ_W-1] ? IQ_W'(-z.re) : IQ_W'(z.re);
    abs_im <= z.im[IQ_W-1] ? IQ_W'(-z.im) : IQ_W'(z.im);
  end

  always_ff @(posedge clk) begin
    larger  <= abs_re > abs_im ? abs_re : abs_im;
    smaller <= abs_re > abs_im ? abs_im : abs_re;
  end

  always_ff @(posedge clk) begin
    bound <= FFT_BOUND_W'(larger) + FFT_BOUND_W'(smaller >> 1);
  end

`ifndef SYNTHESIS
  // Assertions
  function automatic longint power(input hfs_cplx_t value);
    return longint'(value.re) * longint'(value.re) + longint'(value.im) * longint'(value.im);
  endfunction

  longint above_square;
  longint bound_square;

  assign above_square = (longint'(bound) + 1) * (longint'(bound) + 1);
  assign bound_square = longint'(bound) * longint'(bound);

  // The headroom rule needs |z| < v + 1, and v stays within 1 dB of |z|
  a_covers_magnitude :
  assert property (@(posedge clk) 1'b1 |-> ##3 power($past(z, 3)) < above_square);

  a_tight :
  assert property (@(posedge clk) 1'b1 |-> ##3 4 * bound_square <= 5 * power($past(z, 3)));
`endif

endmodule
