// Seven-point Winograd kernel with eight constant products.
// A new butterfly can enter every cycle, and the outputs leave together eight cycles later.
// The pre-additions run on two fraction bits, everything from the product rounding on
// carries four.
module hfs_fft_kernel7
  import hfs_pkg::*;
  import hfs_fft_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  hfs_fft_u_t [6:0] u,
    output logic             out_valid,
    output hfs_fft_y_t [6:0] y
);

  localparam int unsigned LATENCY = 8;

  localparam logic signed [FFT_CONST_W-1:0] C1 = -18'sd10923;
  localparam logic signed [FFT_CONST_W-1:0] C2 = 18'sd51784;
  localparam logic signed [FFT_CONST_W-1:0] C3 = 18'sd3660;
  localparam logic signed [FFT_CONST_W-1:0] C4 = 18'sd48123;
  localparam logic signed [FFT_CONST_W-1:0] C5 = 18'sd28899;
  localparam logic signed [FFT_CONST_W-1:0] C6 = 18'sd22339;
  localparam logic signed [FFT_CONST_W-1:0] C7 = -18'sd34994;
  localparam logic signed [FFT_CONST_W-1:0] C8 = 18'sd57334;

  logic [LATENCY-1:0] valid_pipe;

  hfs_fft_k_t x0_1, s1_1, s2_1, s3_1, s4_1, s5_1, s6_1;
  hfs_fft_k_t x0_2, s5_2, s6_2, s7_2, s10_2, s11_2, s12_2, s13_2, s15_2, s16_2, s17_2;
  hfs_fft_k_t x0_3, s8_3, s10_3, s11_3, s12_3, s14_3, s15_3, s16_3, s17_3;
  hfs_fft_k_t x0_4, y0_4;
  hfs_fft_p_t p1_4, p2_4, p3_4, p4_4, p5_4, p6_4, p7_4, p8_4;
  hfs_fft_k_t x0_5, y0_5, m1_5, m2_5, m3_5, m4_5, m5_5, m6_5, m7_5, m8_5;
  hfs_fft_k_t y0_6, s18_6, a1_6, a2_6, a3_6, m5_6, b1_6, b2_6, b3_6;
  hfs_fft_k_t y0_7, s19_7, s20_7, s21_7, s22_7, s23_7, s24_7;
  hfs_fft_k_t [6:0] out_8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
    end
  end

  // Symmetric pairs
  always_ff @(posedge clk) begin
    x0_1 <= fft_widen(u[0]);
    s1_1 <= fft_add(fft_widen(u[1]), fft_widen(u[6]));
    s2_1 <= fft_sub(fft_widen(u[1]), fft_widen(u[6]));
    s3_1 <= fft_add(fft_widen(u[4]), fft_widen(u[3]));
    s4_1 <= fft_sub(fft_widen(u[4]), fft_widen(u[3]));
    s5_1 <= fft_add(fft_widen(u[2]), fft_widen(u[5]));
    s6_1 <= fft_sub(fft_widen(u[2]), fft_widen(u[5]));
  end

  // Cyclic differences
  always_ff @(posedge clk) begin
    x0_2  <= x0_1;
    s5_2  <= s5_1;
    s6_2  <= s6_1;
    s7_2  <= fft_add(s1_1, s3_1);
    s10_2 <= fft_sub(s1_1, s3_1);
    s11_2 <= fft_sub(s3_1, s5_1);
    s12_2 <= fft_sub(s5_1, s1_1);
    s13_2 <= fft_add(s2_1, s4_1);
    s15_2 <= fft_sub(s2_1, s4_1);
    s16_2 <= fft_sub(s4_1, s6_1);
    s17_2 <= fft_sub(s6_1, s2_1);
  end

  // Full sums
  always_ff @(posedge clk) begin
    x0_3  <= x0_2;
    s8_3  <= fft_add(s7_2, s5_2);
    s14_3 <= fft_add(s13_2, s6_2);
    s10_3 <= s10_2;
    s11_3 <= s11_2;
    s12_3 <= s12_2;
    s15_3 <= s15_2;
    s16_3 <= s16_2;
    s17_3 <= s17_2;
  end

  // Constant products
  always_ff @(posedge clk) begin
    x0_4 <= x0_3;
    y0_4 <= fft_add(x0_3, s8_3);
    p1_4 <= fft_mul(s8_3, C1);
    p2_4 <= fft_mul(s10_3, C2);
    p3_4 <= fft_mul(s11_3, C3);
    p4_4 <= fft_mul(s12_3, C4);
    p5_4 <= fft_mul_j(s14_3, C5);
    p6_4 <= fft_mul_j(s15_3, C6);
    p7_4 <= fft_mul_j(s16_3, C7);
    p8_4 <= fft_mul_j(s17_3, C8);
  end

  // Product rounding
  always_ff @(posedge clk) begin
    x0_5 <= x0_4;
    y0_5 <= y0_4;
    m1_5 <= fft_round(p1_4);
    m2_5 <= fft_round(p2_4);
    m3_5 <= fft_round(p3_4);
    m4_5 <= fft_round(p4_4);
    m5_5 <= fft_round(p5_4);
    m6_5 <= fft_round(p6_4);
    m7_5 <= fft_round(p7_4);
    m8_5 <= fft_round(p8_4);
  end

  // Post-additions
  always_ff @(posedge clk) begin
    y0_6  <= y0_5;
    s18_6 <= fft_add(fft_times4(x0_5), m1_5);
    a1_6  <= fft_add(m2_5, m3_5);
    a2_6  <= fft_add(m2_5, m4_5);
    a3_6  <= fft_sub(m3_5, m4_5);
    m5_6  <= m5_5;
    b1_6  <= fft_add(m6_5, m7_5);
    b2_6  <= fft_add(m6_5, m8_5);
    b3_6  <= fft_sub(m7_5, m8_5);
  end

  always_ff @(posedge clk) begin
    y0_7  <= y0_6;
    s19_7 <= fft_add(s18_6, a1_6);
    s20_7 <= fft_sub(s18_6, a2_6);
    s21_7 <= fft_sub(s18_6, a3_6);
    s22_7 <= fft_add(m5_6, b1_6);
    s23_7 <= fft_sub(m5_6, b2_6);
    s24_7 <= fft_sub(m5_6, b3_6);
  end

  // Outputs
  always_ff @(posedge clk) begin
    out_8[0] <= fft_times4(y0_7);
    out_8[1] <= fft_add(s19_7, s22_7);
    out_8[2] <= fft_add(s20_7, s23_7);
    out_8[3] <= fft_sub(s21_7, s24_7);
    out_8[4] <= fft_add(s21_7, s24_7);
    out_8[5] <= fft_sub(s20_7, s23_7);
    out_8[6] <= fft_sub(s19_7, s22_7);
  end

  assign out_valid = valid_pipe[LATENCY-1];

  for (genvar k = 0; k < 7; k++) begin : g_out
    assign y[k] = fft_narrow(out_8[k]);
  end

`ifndef SYNTHESIS
  for (genvar k = 0; k < 7; k++) begin : g_check
    a_out_range :
    assert property (@(posedge clk) out_valid |-> fft_fits_y(out_8[k]));
  end

  a_s8_3_range :
  assert property (@(posedge clk) valid_pipe[2] |-> fft_fits_mul(s8_3));

  a_s10_3_range :
  assert property (@(posedge clk) valid_pipe[2] |-> fft_fits_mul(s10_3));

  a_s11_3_range :
  assert property (@(posedge clk) valid_pipe[2] |-> fft_fits_mul(s11_3));

  a_s12_3_range :
  assert property (@(posedge clk) valid_pipe[2] |-> fft_fits_mul(s12_3));

  a_s14_3_range :
  assert property (@(posedge clk) valid_pipe[2] |-> fft_fits_mul(s14_3));

  a_s15_3_range :
  assert property (@(posedge clk) valid_pipe[2] |-> fft_fits_mul(s15_3));

  a_s16_3_range :
  assert property (@(posedge clk) valid_pipe[2] |-> fft_fits_mul(s16_3));

  a_s17_3_range :
  assert property (@(posedge clk) valid_pipe[2] |-> fft_fits_mul(s17_3));
`endif

endmodule
