// Unit phasor of the frame-to-frame rotation, from the correlation z
module hfs_chest_phasor
  import hfs_pkg::*;
#(
    parameter int unsigned Z_W = 33
) (
    input logic clk,
    input logic rst_n,

    input logic                  start,
    input logic signed [Z_W-1:0] z_re,
    input logic signed [Z_W-1:0] z_im,

    output logic signed [15:0] w_re,
    output logic signed [15:0] w_im
);

  localparam int unsigned ITERATIONS = 6;
  localparam int unsigned LAST = 1 + 4 * ITERATIONS;

  // Step 0 measures z, step 1 shifts it, then each iteration takes four steps
  logic [4:0] count;
  logic [1:0] phase;
  logic       running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      count   <= '0;
      phase   <= '0;
    end else if (start) begin
      running <= 1'b1;
      count   <= '0;
      phase   <= '0;
    end else if (running) begin
      count <= count + 5'd1;
      if (count >= 5'd2) begin
        phase <= phase + 2'd1;
      end
      if (count == 5'(LAST)) begin
        running <= 1'b0;
      end
    end
  end

  logic        [ 5:0] z_length;
  logic signed [31:0] w_sq_re;
  logic signed [31:0] w_sq_im;
  logic signed [32:0] w_norm;
  logic signed [16:0] w_gain;

  always_ff @(posedge clk) begin
    if (running) begin
      if (count == 5'd0) begin
        logic [5:0] length_re;
        logic [5:0] length_im;
        length_re = bit_length(64'(z_re));
        length_im = bit_length(64'(z_im));
        z_length <= (length_re > length_im) ? length_re : length_im;
      end else if (count == 5'd1) begin
        logic signed [Z_W-1:0] shifted_re;
        logic signed [Z_W-1:0] shifted_im;
        if (z_length == '0) begin
          shifted_re = Z_W'(32768);
          shifted_im = '0;
        end else if (z_length > 6'd15) begin
          shifted_re = z_re >>> (z_length - 6'd15);
          shifted_im = z_im >>> (z_length - 6'd15);
        end else begin
          shifted_re = z_re <<< (6'd15 - z_length);
          shifted_im = z_im <<< (6'd15 - z_length);
        end
        w_re <= 16'(shifted_re >>> 1);
        w_im <= 16'(shifted_im >>> 1);
      end else if (z_length != '0) begin
        // q = |w|^2, f = (3 - q) / 2, w = w f
        unique case (phase)
          2'd0: begin
            w_sq_re <= 32'(w_re) * 32'(w_re);
            w_sq_im <= 32'(w_im) * 32'(w_im);
          end
          2'd1: begin
            w_norm <= (33'(w_sq_re) + 33'(w_sq_im)) >>> 14;
          end
          2'd2: begin
            w_gain <= 17'((33'sd49152 - w_norm) >>> 1);
          end
          default: begin
            w_re <= 16'((33'(w_re) * 33'(w_gain)) >>> 14);
            w_im <= 16'((33'(w_im) * 33'(w_gain)) >>> 14);
          end
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  logic signed [63:0] w_power;
  logic               unit_magnitude;

  assign w_power        = (64'(w_re) * 64'(w_re) + 64'(w_im) * 64'(w_im)) >>> 14;
  assign unit_magnitude = w_power >= 64'sd16368 && w_power <= 64'sd16400;

  a_start_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !running);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> count <= 5'(LAST));

  a_phase_follows_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   running && count >= 5'd2 |-> phase == 2'(count - 5'd2));

  // Six iterations leave |w|^2 within a few LSB of 1.0 (16384 in Q2.14)
  a_unit_magnitude :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(running) |-> unit_magnitude);
`endif

endmodule
