// Noise floors of the channel estimate, threshold and noise variance.
//
// Raw and averaged values of the first K off-window lags are summed as they
// pass. Four steps then form each floor as the mean power less the power of
// the mean, which removes the m-sequence bias, and from them the selection
// threshold and the noise variance for the equalizer. We work on K times the
// sums, so the mean is never rounded before it is squared.
module hfs_chest_floor
  import hfs_pkg::*;
(
    input logic clk,

    input logic               clear,
    input logic               sample,
    input logic               sample_raw,
    input logic signed [15:0] sample_re,
    input logic signed [15:0] sample_im,
    input logic        [31:0] sample_sq,

    input logic       compute,
    input logic [1:0] step,
    input logic [2:0] shift,
    input logic       enable,
    input logic       degree_nine,
    input logic [7:0] thr_factor,

    output logic signed [       15:0] mean_re,
    output logic signed [       15:0] mean_im,
    output logic        [       31:0] threshold,
    output logic        [NOISE_W-1:0] noise_var
);

  localparam int unsigned SP_W = 38;
  localparam int unsigned S1_W = 22;
  localparam int unsigned D_W = 44;

  // Sums
  logic        [SP_W-1:0] raw_sp;
  logic signed [S1_W-1:0] raw_s1_re;
  logic signed [S1_W-1:0] raw_s1_im;
  logic        [SP_W-1:0] avg_sp;
  logic signed [S1_W-1:0] avg_s1_re;
  logic signed [S1_W-1:0] avg_s1_im;

  always_ff @(posedge clk) begin
    if (clear) begin
      raw_sp    <= '0;
      raw_s1_re <= '0;
      raw_s1_im <= '0;
      avg_sp    <= '0;
      avg_s1_re <= '0;
      avg_s1_im <= '0;
    end else if (sample) begin
      if (sample_raw) begin
        raw_sp    <= raw_sp + SP_W'(sample_sq);
        raw_s1_re <= raw_s1_re + S1_W'(sample_re);
        raw_s1_im <= raw_s1_im + S1_W'(sample_im);
      end else begin
        avg_sp    <= avg_sp + SP_W'(sample_sq);
        avg_s1_re <= avg_s1_re + S1_W'(sample_re);
        avg_s1_im <= avg_s1_im + S1_W'(sample_im);
      end
    end
  end

  // Floors, F = (K Sp - |S|^2 + K^2 / 2) / K^2
  logic [D_W-1:0] raw_sq_re;
  logic [D_W-1:0] raw_sq_im;
  logic [D_W-1:0] avg_sq_re;
  logic [D_W-1:0] avg_sq_im;
  logic [D_W-1:0] raw_power;
  logic [D_W-1:0] avg_power;
  logic [D_W-1:0] raw_mean_sq;
  logic [D_W-1:0] avg_mean_sq;
  logic [   31:0] raw_floor;
  logic [   31:0] avg_floor;

  // A floored mean sits up to 1 LSB off on a noise power of a few LSB^2 and lets noise lags
  // through the selection, so the mean is rounded.
  function automatic logic signed [15:0] rounded_mean(input logic signed [S1_W-1:0] sum,
                                                      input logic [2:0] k);
    logic signed [S1_W:0] half;
    half = (k == '0) ? '0 : (S1_W + 1)'(1) << (k - 1);
    return 16'(((S1_W + 1)'(sum) + half) >>> k);
  endfunction

  function automatic logic [D_W-1:0] scaled_power(input logic [SP_W-1:0] sp, input logic [2:0] k);
    logic [D_W-1:0] half;
    half = (k == '0) ? '0 : D_W'(1) << (2 * k - 1);
    return (D_W'(sp) << k) + half;
  endfunction

  function automatic logic [31:0] floor_of(input logic [D_W-1:0] power, input logic [2:0] k,
                                           input logic [D_W-1:0] mean_sq, input logic on);
    logic [D_W-1:0] difference;
    logic [   31:0] result;
    difference = power - mean_sq;
    result     = 32'(difference >> (2 * k));
    if (!on || power <= mean_sq) begin
      result = '0;
    end
    return result;
  endfunction

  always_ff @(posedge clk) begin
    if (compute) begin
      unique case (step)
        2'd0: begin
          mean_re   <= rounded_mean(avg_s1_re, shift);
          mean_im   <= rounded_mean(avg_s1_im, shift);
          raw_sq_re <= D_W'(D_W'(raw_s1_re) * D_W'(raw_s1_re));
          raw_sq_im <= D_W'(D_W'(raw_s1_im) * D_W'(raw_s1_im));
          avg_sq_re <= D_W'(D_W'(avg_s1_re) * D_W'(avg_s1_re));
          avg_sq_im <= D_W'(D_W'(avg_s1_im) * D_W'(avg_s1_im));
        end
        2'd1: begin
          raw_mean_sq <= raw_sq_re + raw_sq_im;
          avg_mean_sq <= avg_sq_re + avg_sq_im;
          raw_power   <= scaled_power(raw_sp, shift);
          avg_power   <= scaled_power(avg_sp, shift);
        end
        2'd2: begin
          raw_floor <= floor_of(raw_power, shift, raw_mean_sq, enable);
          avg_floor <= floor_of(avg_power, shift, avg_mean_sq, enable);
        end
        default: begin
          logic [39:0] scaled_floor;
          logic [39:0] scaled_noise;
          scaled_floor = (40'(avg_floor) * 40'(thr_factor)) >> 4;
          threshold <= (scaled_floor > 40'(32'hffff_ffff)) ? 32'hffff_ffff : scaled_floor[31:0];
          scaled_noise = degree_nine ? (40'(raw_floor) << 5) : (40'(raw_floor) << 4);
          if (scaled_noise > 40'(2 ** NOISE_W - 1)) begin
            noise_var <= '1;
          end else if (scaled_noise == '0) begin
            noise_var <= NOISE_W'(1);
          end else begin
            noise_var <= scaled_noise[NOISE_W-1:0];
          end
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  // Assertions
  logic        [ 7:0] raw_count;
  logic        [ 7:0] average_count;
  logic        [ 7:0] expected_count;
  logic signed [15:0] lowest         [2][2];
  logic signed [15:0] highest        [2][2];
  logic        [ 1:0] means_inside;

  // Sample counts and ranges, indexed by sample_raw and then by part
  always_ff @(posedge clk) begin
    if (clear) begin
      raw_count     <= '0;
      average_count <= '0;
      lowest        <= '{default: 16'sh7fff};
      highest       <= '{default: 16'sh8000};
    end else if (sample) begin
      if (sample_raw) begin
        raw_count <= raw_count + 8'd1;
      end else begin
        average_count <= average_count + 8'd1;
      end
      if (sample_re < lowest[sample_raw][0]) lowest[sample_raw][0] <= sample_re;
      if (sample_im < lowest[sample_raw][1]) lowest[sample_raw][1] <= sample_im;
      if (sample_re > highest[sample_raw][0]) highest[sample_raw][0] <= sample_re;
      if (sample_im > highest[sample_raw][1]) highest[sample_raw][1] <= sample_im;
    end
  end

  function automatic logic in_range(input logic signed [15:0] value, input logic signed [15:0] low,
                                    input logic signed [15:0] high);
    return value >= low && value <= high;
  endfunction

  assign expected_count  = enable ? 8'd1 << shift : 8'd0;
  assign means_inside[0] = in_range(mean_re, lowest[0][0], highest[0][0]);
  assign means_inside[1] = in_range(mean_im, lowest[0][1], highest[0][1]);

  // Each check starts on the first compute cycle, which always follows a clear
  a_steps_in_order :
  assert property (@(posedge clk)
                   !compute ##1 compute
                   |-> step == 2'd0 ##1 compute && step == 2'd1 ##1 compute && step == 2'd2
                   ##1 compute && step == 2'd3);

  a_lag_count :
  assert property (@(posedge clk)
                   !compute ##1 compute
                   |-> raw_count == expected_count && average_count == expected_count);

  // The mean lies between the smallest and the largest of its K values
  a_mean_inside :
  assert property (@(posedge clk) !compute ##1 compute && enable |=> &means_inside);
`endif

endmodule
