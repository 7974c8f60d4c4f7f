// Five-point Winograd kernel with five constant products.
// A new butterfly can enter every cycle, and the outputs leave together seven cycles later.
// The pre-additions run on two fraction bits, everything from the product rounding on
// carries four.
module hfs_fft_kernel5
  import hfs_pkg::*;
  import hfs_fft_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  hfs_fft_u_t [4:0] u,
    output logic             out_valid,
    output hfs_fft_y_t [4:0] y
);

  localparam int unsigned LATENCY = 7;

  localparam logic signed [FFT_CONST_W-1:0] C1 = -18'sd16384;
  localparam logic signed [FFT_CONST_W-1:0] C2 = 18'sd36636;
  localparam logic signed [FFT_CONST_W-1:0] C3 = 18'sd38521;
  localparam logic signed [FFT_CONST_W-1:0] C4 = -18'sd100850;
  localparam logic signed [FFT_CONST_W-1:0] C5 = 18'sd23807;

  logic [LATENCY-1:0] valid_pipe;

  hfs_fft_k_t x0_1, s1_1, s2_1, s3_1, s4_1;
  hfs_fft_k_t x0_2, s2_2, s4_2, s5_2, s6_2, s7_2;
  hfs_fft_k_t x0_3, y0_3;
  hfs_fft_p_t p1_3, p2_3, p3_3, p4_3, p5_3;
  hfs_fft_k_t x0_4, y0_4, m1_4, m2_4, m3_4, m4_4, m5_4;
  hfs_fft_k_t y0_5, s8_5, m2_5, s11_5, s12_5;
  hfs_fft_k_t y0_6, s9_6, s10_6, s11_6, s12_6;
  hfs_fft_k_t [4:0] out_7;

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
    s1_1 <= fft_add(fft_widen(u[1]), fft_widen(u[4]));
    s2_1 <= fft_sub(fft_widen(u[1]), fft_widen(u[4]));
    s3_1 <= fft_add(fft_widen(u[2]), fft_widen(u[3]));
    s4_1 <= fft_sub(fft_widen(u[2]), fft_widen(u[3]));
  end

  always_ff @(posedge clk) begin
    x0_2 <= x0_1;
    s2_2 <= s2_1;
    s4_2 <= s4_1;
    s5_2 <= fft_add(s1_1, s3_1);
    s6_2 <= fft_sub(s1_1, s3_1);
    s7_2 <= fft_add(s2_1, s4_1);
  end

  // Constant products
  always_ff @(posedge clk) begin
    x0_3 <= x0_2;
    y0_3 <= fft_add(x0_2, s5_2);
    p1_3 <= fft_mul(s5_2, C1);
    p2_3 <= fft_mul(s6_2, C2);
    p3_3 <= fft_mul_j(s7_2, C3);
    p4_3 <= fft_mul_j(s4_2, C4);
    p5_3 <= fft_mul_j(s2_2, C5);
  end

  // Product rounding
  always_ff @(posedge clk) begin
    x0_4 <= x0_3;
    y0_4 <= y0_3;
    m1_4 <= fft_round(p1_3);
    m2_4 <= fft_round(p2_3);
    m3_4 <= fft_round(p3_3);
    m4_4 <= fft_round(p4_3);
    m5_4 <= fft_round(p5_3);
  end

  // Post-additions
  always_ff @(posedge clk) begin
    y0_5  <= y0_4;
    s8_5  <= fft_add(fft_times4(x0_4), m1_4);
    m2_5  <= m2_4;
    s11_5 <= fft_add(m3_4, m4_4);
    s12_5 <= fft_add(m3_4, m5_4);
  end

  always_ff @(posedge clk) begin
    y0_6  <= y0_5;
    s9_6  <= fft_add(s8_5, m2_5);
    s10_6 <= fft_sub(s8_5, m2_5);
    s11_6 <= s11_5;
    s12_6 <= s12_5;
  end

  // Outputs
  always_ff @(posedge clk) begin
    out_7[0] <= fft_times4(y0_6);
    out_7[1] <= fft_add(s9_6, s12_6);
    out_7[2] <= fft_add(s10_6, s11_6);
    out_7[3] <= fft_sub(s10_6, s11_6);
    out_7[4] <= fft_sub(s9_6, s12_6);
  end

  assign out_valid = valid_pipe[LATENCY-1];

  for (genvar k = 0; k < 5; k++) begin : g_out
    assign y[k] = fft_narrow(out_7[k]);
  end

`ifndef SYNTHESIS
  for (genvar k = 0; k < 5; k++) begin : g_check
    a_out_range :
    assert property (@(posedge clk) out_valid |-> fft_fits_y(out_7[k]));
  end

  a_s5_2_range :
  assert property (@(posedge clk) valid_pipe[1] |-> fft_fits_mul(s5_2));

  a_s6_2_range :
  assert property (@(posedge clk) valid_pipe[1] |-> fft_fits_mul(s6_2));

  a_s7_2_range :
  assert property (@(posedge clk) valid_pipe[1] |-> fft_fits_mul(s7_2));

  a_s4_2_range :
  assert property (@(posedge clk) valid_pipe[1] |-> fft_fits_mul(s4_2));

  a_s2_2_range :
  assert property (@(posedge clk) valid_pipe[1] |-> fft_fits_mul(s2_2));
`endif

endmodule
