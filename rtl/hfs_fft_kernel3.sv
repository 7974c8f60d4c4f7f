// Three-point Winograd kernel with two constant products.
// A new butterfly can enter every cycle, and the outputs leave together five cycles later.
module hfs_fft_kernel3
  import hfs_pkg::*;
  import hfs_fft_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  hfs_fft_u_t [2:0] u,
    output logic             out_valid,
    output hfs_fft_y_t [2:0] y
);

  localparam int unsigned LATENCY = 5;

  localparam logic signed [FFT_CONST_W-1:0] C1 = -18'sd32768;
  localparam logic signed [FFT_CONST_W-1:0] C2 = 18'sd56756;

  logic [LATENCY-1:0] valid_pipe;

  hfs_fft_k_t x0_1, t1_1, t2_1;
  hfs_fft_k_t x0_2, y0_2;
  hfs_fft_p_t p1_2, p2_2;
  hfs_fft_k_t x0_3, y0_3, m1_3, m2_3;
  hfs_fft_k_t y0_4, s1_4, m2_4;
  hfs_fft_k_t [2:0] out_5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
    end
  end

  // Pair
  always_ff @(posedge clk) begin
    x0_1 <= fft_widen(u[0]);
    t1_1 <= fft_add(fft_widen(u[1]), fft_widen(u[2]));
    t2_1 <= fft_sub(fft_widen(u[1]), fft_widen(u[2]));
  end

  // Constant products
  always_ff @(posedge clk) begin
    x0_2 <= x0_1;
    y0_2 <= fft_add(x0_1, t1_1);
    p1_2 <= fft_mul(t1_1, C1);
    p2_2 <= fft_mul_j(t2_1, C2);
  end

  // Product rounding
  always_ff @(posedge clk) begin
    x0_3 <= x0_2;
    y0_3 <= y0_2;
    m1_3 <= fft_round(p1_2);
    m2_3 <= fft_round(p2_2);
  end

  always_ff @(posedge clk) begin
    y0_4 <= y0_3;
    s1_4 <= fft_add(fft_times4(x0_3), m1_3);
    m2_4 <= m2_3;
  end

  // Outputs
  always_ff @(posedge clk) begin
    out_5[0] <= fft_times4(y0_4);
    out_5[1] <= fft_add(s1_4, m2_4);
    out_5[2] <= fft_sub(s1_4, m2_4);
  end

  assign out_valid = valid_pipe[LATENCY-1];

  for (genvar k = 0; k < 3; k++) begin : g_out
    assign y[k] = fft_narrow(out_5[k]);
  end

`ifndef SYNTHESIS
  for (genvar k = 0; k < 3; k++) begin : g_check
    a_out_range :
    assert property (@(posedge clk) out_valid |-> fft_fits_y(out_5[k]));
  end

  a_t1_1_range :
  assert property (@(posedge clk) valid_pipe[0] |-> fft_fits_mul(t1_1));

  a_t2_1_range :
  assert property (@(posedge clk) valid_pipe[0] |-> fft_fits_mul(t2_1));
`endif

endmodule
