// Radix-4 butterfly, exact, two cycles of latency
module hfs_fft_kernel4
  import hfs_pkg::*;
  import hfs_fft_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  hfs_fft_u_t [3:0] u,
    output logic             out_valid,
    output hfs_fft_y_t [3:0] y
);

  localparam int unsigned LATENCY = 2;

  logic [LATENCY-1:0] valid_pipe;

  hfs_fft_k_t t0_1, t1_1, t2_1, t3_1;
  hfs_fft_k_t [3:0] out_2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    t0_1 <= fft_add(fft_widen(u[0]), fft_widen(u[2]));
    t1_1 <= fft_sub(fft_widen(u[0]), fft_widen(u[2]));
    t2_1 <= fft_add(fft_widen(u[1]), fft_widen(u[3]));
    t3_1 <= fft_sub(fft_widen(u[1]), fft_widen(u[3]));
  end

  // Y1 = t1 - j t3 and Y3 = t1 + j t3, written out so that each part is a single add
  always_ff @(posedge clk) begin
    out_2[0]    <= fft_times4(fft_add(t0_1, t2_1));
    out_2[1].re <= (t1_1.re + t3_1.im) <<< 2;
    out_2[1].im <= (t1_1.im - t3_1.re) <<< 2;
    out_2[2]    <= fft_times4(fft_sub(t0_1, t2_1));
    out_2[3].re <= (t1_1.re - t3_1.im) <<< 2;
    out_2[3].im <= (t1_1.im + t3_1.re) <<< 2;
  end

  assign out_valid = valid_pipe[LATENCY-1];

  for (genvar k = 0; k < 4; k++) begin : g_out
    assign y[k] = fft_narrow(out_2[k]);
  end

`ifndef SYNTHESIS
  for (genvar k = 0; k < 4; k++) begin : g_check
    a_out_range :
    assert property (@(posedge clk) out_valid |-> fft_fits_y(out_2[k]));
  end
`endif

endmodule
