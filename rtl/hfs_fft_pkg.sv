// Datapath types and pass constants of hfs_fft
package hfs_fft_pkg;

  import hfs_pkg::*;

  localparam int unsigned FFT_POINTS = BODY_LEN;
  localparam int unsigned FFT_PASSES = 6;
  localparam int unsigned FFT_RADIX_MAX = 7;
  localparam int unsigned FFT_QUARTER = FFT_POINTS / 4;

  localparam int unsigned FFT_EXP_IDX_W = 12;
  localparam int unsigned FFT_ROM_IDX_W = 10;
  localparam int unsigned FFT_PASS_W = 3;
  localparam int unsigned FFT_DIGIT_W = 3;
  localparam int unsigned FFT_COUNT_W = 12;

  // Kernel input has two fraction bits, kernel output four
  localparam int unsigned FFT_U_W = 19;
  localparam int unsigned FFT_Y_W = 24;
  localparam int unsigned FFT_KERNEL_W = 27;
  localparam int unsigned FFT_CONST_W = 18;
  localparam int unsigned FFT_PROD_SHIFT = 14;

  localparam int unsigned FFT_SHIFT_W = 5;
  localparam int unsigned FFT_HEADROOM_SW = 5;
  localparam int unsigned FFT_BOUND_W = 16;

  localparam int unsigned TWIDDLE_LAT = 4;
  localparam int unsigned CMUL_LAT = 3;
  localparam int unsigned BOUND_LAT = 3;

  typedef struct packed {
    logic signed [FFT_U_W-1:0] im;
    logic signed [FFT_U_W-1:0] re;
  } hfs_fft_u_t;

  typedef struct packed {
    logic signed [FFT_Y_W-1:0] im;
    logic signed [FFT_Y_W-1:0] re;
  } hfs_fft_y_t;

  typedef struct packed {
    logic signed [FFT_KERNEL_W-1:0] im;
    logic signed [FFT_KERNEL_W-1:0] re;
  } hfs_fft_k_t;

  typedef struct packed {
    logic signed [TWIDDLE_W-1:0] im;
    logic signed [TWIDDLE_W-1:0] re;
  } hfs_fft_w_t;

  // One row per pass, in execution order
  typedef struct packed {
    logic [FFT_DIGIT_W-1:0] radix;
    logic [FFT_COUNT_W-1:0] stride;
    logic [FFT_COUNT_W-1:0] group_step;
    logic [FFT_COUNT_W-1:0] groups;
    logic [FFT_COUNT_W-1:0] butterflies;
    logic [1:0] growth;
  } hfs_fft_pass_t;

  function automatic hfs_fft_pass_t fft_pass(input logic [FFT_PASS_W-1:0] pass);
    case (pass)
      3'd0:
      fft_pass = '{
          radix: 3'd4,
          stride: 12'd945,
          group_step: 12'd3780,
          groups: 12'd1,
          butterflies: 12'd945,
          growth: 2'd3
      };
      3'd1:
      fft_pass = '{
          radix: 3'd3,
          stride: 12'd315,
          group_step: 12'd945,
          groups: 12'd4,
          butterflies: 12'd1260,
          growth: 2'd2
      };
      3'd2:
      fft_pass = '{
          radix: 3'd3,
          stride: 12'd105,
          group_step: 12'd315,
          groups: 12'd12,
          butterflies: 12'd1260,
          growth: 2'd2
      };
      3'd3:
      fft_pass = '{
          radix: 3'd3,
          stride: 12'd35,
          group_step: 12'd105,
          groups: 12'd36,
          butterflies: 12'd1260,
          growth: 2'd2
      };
      3'd4:
      fft_pass = '{
          radix: 3'd5,
          stride: 12'd7,
          group_step: 12'd35,
          groups: 12'd108,
          butterflies: 12'd756,
          growth: 2'd3
      };
      default:
      fft_pass = '{
          radix: 3'd7,
          stride: 12'd1,
          group_step: 12'd7,
          groups: 12'd540,
          butterflies: 12'd540,
          growth: 2'd3
      };
    endcase
  endfunction

  // Kernel arithmetic, exact except for the product rounding
  localparam int unsigned FFT_MUL_IN_W = 22;
  localparam int unsigned FFT_PROD_W = FFT_MUL_IN_W + FFT_CONST_W;

  typedef struct packed {
    logic signed [FFT_PROD_W-1:0] im;
    logic signed [FFT_PROD_W-1:0] re;
  } hfs_fft_p_t;

  // Range checks for the assertions
  function automatic logic fft_fits_y(input hfs_fft_k_t a);
    fft_fits_y = a.re == FFT_KERNEL_W'(FFT_Y_W'(a.re)) && a.im == FFT_KERNEL_W'(FFT_Y_W'(a.im));
  endfunction

  function automatic logic fft_fits_mul(input hfs_fft_k_t a);
    fft_fits_mul = a.re == FFT_KERNEL_W'(FFT_MUL_IN_W'(a.re)) &&
        a.im == FFT_KERNEL_W'(FFT_MUL_IN_W'(a.im));
  endfunction

  // Constant products, rounded half up by FFT_PROD_SHIFT bits
  function automatic logic signed [FFT_KERNEL_W-1:0] fft_round_product(
      input logic signed [FFT_PROD_W-1:0] product);
    logic signed [FFT_PROD_W-1:0] rounded;
    rounded           = product + FFT_PROD_W'(1 << (FFT_PROD_SHIFT - 1));
    fft_round_product = FFT_KERNEL_W'(rounded >>> FFT_PROD_SHIFT);
  endfunction

  function automatic hfs_fft_k_t fft_add(input hfs_fft_k_t a, input hfs_fft_k_t b);
    fft_add.re = a.re + b.re;
    fft_add.im = a.im + b.im;
  endfunction

  function automatic hfs_fft_k_t fft_sub(input hfs_fft_k_t a, input hfs_fft_k_t b);
    fft_sub.re = a.re - b.re;
    fft_sub.im = a.im - b.im;
  endfunction

  function automatic hfs_fft_k_t fft_times4(input hfs_fft_k_t a);
    fft_times4.re = a.re <<< 2;
    fft_times4.im = a.im <<< 2;
  endfunction

  function automatic hfs_fft_k_t fft_times_j(input hfs_fft_k_t a);
    fft_times_j.re = -a.im;
    fft_times_j.im = a.re;
  endfunction

  function automatic hfs_fft_k_t fft_widen(input hfs_fft_u_t a);
    fft_widen.re = FFT_KERNEL_W'(a.re);
    fft_widen.im = FFT_KERNEL_W'(a.im);
  endfunction

  function automatic hfs_fft_y_t fft_narrow(input hfs_fft_k_t a);
    fft_narrow.re = FFT_Y_W'(a.re);
    fft_narrow.im = FFT_Y_W'(a.im);
  endfunction

  // Real constant times v
  function automatic hfs_fft_p_t fft_mul(input hfs_fft_k_t v,
                                         input logic signed [FFT_CONST_W-1:0] c);
    logic signed [FFT_MUL_IN_W-1:0] v_re;
    logic signed [FFT_MUL_IN_W-1:0] v_im;
    v_re       = FFT_MUL_IN_W'(v.re);
    v_im       = FFT_MUL_IN_W'(v.im);
    fft_mul.re = v_re * c;
    fft_mul.im = v_im * c;
  endfunction

  // -j times constant times v, with the imaginary part formed as (-c) times re(v)
  function automatic hfs_fft_p_t fft_mul_j(input hfs_fft_k_t v,
                                           input logic signed [FFT_CONST_W-1:0] c);
    logic signed [FFT_MUL_IN_W-1:0] v_re;
    logic signed [FFT_MUL_IN_W-1:0] v_im;
    logic signed [ FFT_CONST_W-1:0] c_neg;
    v_re         = FFT_MUL_IN_W'(v.re);
    v_im         = FFT_MUL_IN_W'(v.im);
    c_neg        = -c;
    fft_mul_j.re = v_im * c;
    fft_mul_j.im = v_re * c_neg;
  endfunction

  function automatic hfs_fft_k_t fft_round(input hfs_fft_p_t p);
    fft_round.re = fft_round_product(p.re);
    fft_round.im = fft_round_product(p.im);
  endfunction


endpackage
