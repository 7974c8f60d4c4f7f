// Frame-to-frame correlation of one lane and the unit phasor that aligns the old average.
//
// In the correlation pass the lane reads each raw lag and the re-indexed old average in turn.
// We multiply their 16-bit tops in one slot and add the rounded products into z in the
// other, then normalize z once the pass ends.
module hfs_chest_align
  import hfs_pkg::*;
#(
    parameter int unsigned Z_W = 33
) (
    input logic clk,
    input logic rst_n,

    input logic                    setup,
    input logic                    clear,
    input logic                    active,
    input logic                    second,
    input logic                    summing,
    input logic                    norm_start,
    input logic                    norm_done,
    input logic                    restart,
    input logic signed [CIR_W-1:0] sample_re,
    input logic signed [CIR_W-1:0] sample_im,

    output logic signed [   15:0] w_re,
    output logic signed [   15:0] w_im,
    output logic                  phase_valid,
    output logic                  z_valid,
    output logic signed [Z_W-1:0] z_re,
    output logic signed [Z_W-1:0] z_im
);

  typedef logic signed [15:0] top_t;

  // Products of the new lag and the old average, then their rounded sums
  logic signed [15:0] phase_new_re;
  logic signed [15:0] phase_new_im;
  logic signed [15:0] phase_old_re;
  logic signed [15:0] phase_old_im;
  logic signed [31:0] phase_rr;
  logic signed [31:0] phase_ii;
  logic signed [31:0] phase_ir;
  logic signed [31:0] phase_ri;
  logic signed [32:0] phase_sum_re;
  logic signed [32:0] phase_sum_im;

  always_ff @(posedge clk) begin
    if (active) begin
      if (second) begin
        phase_new_re <= top_t'(sample_re >>> 2);
        phase_new_im <= top_t'(sample_im >>> 2);
        phase_rr     <= 32'(phase_new_re) * 32'(phase_old_re);
        phase_ii     <= 32'(phase_new_im) * 32'(phase_old_im);
        phase_ir     <= 32'(phase_new_im) * 32'(phase_old_re);
        phase_ri     <= 32'(phase_new_re) * 32'(phase_old_im);
      end else begin
        phase_old_re <= top_t'(sample_re >>> 2);
        phase_old_im <= top_t'(sample_im >>> 2);
        phase_sum_re <= 33'(phase_rr) + 33'(phase_ii) + 33'sd512;
        phase_sum_im <= 33'(phase_ir) - 33'(phase_ri) + 33'sd512;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      z_re <= '0;
      z_im <= '0;
    end else if (active && second && summing) begin
      z_re <= z_re + Z_W'(phase_sum_re >>> 10);
      z_im <= z_im + Z_W'(phase_sum_im >>> 10);
    end
  end

  // A head whose average restarts sends no z, even when it is aligned for the far slots
  assign z_valid = norm_start && !restart;

  // Unit phasor
  hfs_chest_phasor #(
      .Z_W(Z_W)
  ) u_phasor (
      .clk  (clk),
      .rst_n(rst_n),
      .start(norm_start),
      .z_re (z_re),
      .z_im (z_im),
      .w_re (w_re),
      .w_im (w_im)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_valid <= 1'b0;
    end else if (setup) begin
      phase_valid <= 1'b0;
    end else if (norm_done) begin
      phase_valid <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  logic signed [Z_W:0] z_next_re;
  logic signed [Z_W:0] z_next_im;
  logic        [ 31:0] w_word;

  assign z_next_re = (Z_W + 1)'(z_re) + (Z_W + 1)'(phase_sum_re >>> 10);
  assign z_next_im = (Z_W + 1)'(z_im) + (Z_W + 1)'(phase_sum_im >>> 10);
  assign w_word    = {w_re, w_im};

  a_z_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
                   active && second && summing && !clear
                   |-> z_next_re[Z_W] == z_next_re[Z_W-1] && z_next_im[Z_W] == z_next_im[Z_W-1]);

  a_norm_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n) norm_start |-> !active);

  // The average and the far slots read w once phase_valid is set
  a_phasor_held :
  assert property (@(posedge clk) disable iff (!rst_n) phase_valid |=> !phase_valid || $stable(
      w_word
  ));
`endif

endmodule
