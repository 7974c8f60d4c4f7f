// AGC loop: block power, log-domain error and the dB-linear gain word.
//
// The power of the DC-free samples is summed over blocks of 256, and the
// block mean goes through a log2 whose fraction is corrected from a table. Its
// difference from the log of the target, scaled to gain codes and shifted by the
// attack or settle shift of the loop mode, is integrated into a 20-bit
// accumulator whose integer part is the gain word.
module hfs_fe_agc
  import hfs_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  hfs_adc_t             in,
    input  logic                 in_valid,
    input  logic                 agc_enable,
    input  logic     [     15:0] agc_target,
    input  logic     [      3:0] agc_attack_shift,
    input  logic     [      3:0] agc_settle_shift,
    input  logic     [AGC_W-1:0] agc_init,
    output logic     [AGC_W-1:0] gain,
    output logic     [     15:0] power
);

  localparam int unsigned BLOCK_SHIFT = 8;
  localparam int unsigned SQUARE_W = 2 * ADC_W - 1;
  localparam int unsigned POWER_W = SQUARE_W + 1;
  localparam int unsigned SUM_W = POWER_W + BLOCK_SHIFT;
  localparam int unsigned MEAN_W = 24;
  localparam int unsigned LOG_W = 13;
  localparam int unsigned ERR_W = LOG_W + 1;
  localparam int unsigned STEP_W = ERR_W + 8;
  localparam int unsigned GAIN_FRAC = 8;
  localparam int unsigned ACC_W = AGC_W + GAIN_FRAC;
  localparam logic signed [ERR_W-1:0] WINDOW = ERR_W'(64);
  localparam logic signed [ERR_W-1:0] LEAVE = ERR_W'(256);

  // Log correction per quarter of the fraction. A straight line between octaves reads
  // up to 0.26 dB low in mid-octave, and on a noise-like signal whose block powers
  // spread across the target the loop then settles high, so we add
  // round(256 log2(1 + m / 256) - m) at the segment centre m = 4 i + 1.5.
  localparam logic [4:0] LOG_CORRECTION[64] = '{
      5'd1,
      5'd2,
      5'd4,
      5'd5,
      5'd7,
      5'd8,
      5'd10,
      5'd11,
      5'd12,
      5'd13,
      5'd14,
      5'd15,
      5'd16,
      5'd17,
      5'd17,
      5'd18,
      5'd19,
      5'd19,
      5'd20,
      5'd20,
      5'd21,
      5'd21,
      5'd21,
      5'd21,
      5'd22,
      5'd22,
      5'd22,
      5'd22,
      5'd22,
      5'd22,
      5'd22,
      5'd22,
      5'd22,
      5'd22,
      5'd21,
      5'd21,
      5'd21,
      5'd20,
      5'd20,
      5'd20,
      5'd19,
      5'd19,
      5'd18,
      5'd18,
      5'd17,
      5'd16,
      5'd16,
      5'd15,
      5'd14,
      5'd14,
      5'd13,
      5'd12,
      5'd11,
      5'd10,
      5'd10,
      5'd9,
      5'd8,
      5'd7,
      5'd6,
      5'd5,
      5'd4,
      5'd3,
      5'd2,
      5'd1
  };

  // Leading-one position, the 8 bits below it and the correction
  function automatic logic [LOG_W-1:0] log2_approx(logic [MEAN_W-1:0] value);
    logic [4:0] position;
    logic [7:0] fraction;
    position = '0;
    for (int b = 0; b < MEAN_W; b++) begin
      if (value[b]) begin
        position = 5'(b);
      end
    end
    fraction = 8'((value << (5'(MEAN_W - 1) - position)) >> (MEAN_W - 9));
    return (value == '0) ? '0 : {position, fraction} + LOG_W'(LOG_CORRECTION[fraction[7:2]]);
  endfunction

  // Power per sample
  logic [SQUARE_W-1:0] square_re;
  logic [SQUARE_W-1:0] square_im;
  logic [ POWER_W-1:0] sample_power;
  logic                square_valid;
  logic                power_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_re    <= '0;
      square_im    <= '0;
      sample_power <= '0;
      square_valid <= 1'b0;
      power_valid  <= 1'b0;
    end else begin
      square_re    <= SQUARE_W'(in.re * in.re);
      square_im    <= SQUARE_W'(in.im * in.im);
      sample_power <= POWER_W'(square_re) + POWER_W'(square_im);
      square_valid <= in_valid;
      power_valid  <= square_valid;
    end
  end

  // Block sum
  logic [BLOCK_SHIFT-1:0] count;
  logic [      SUM_W-1:0] acc;
  logic [      SUM_W-1:0] block_sum;
  logic                   sum_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count     <= '0;
      acc       <= '0;
      block_sum <= '0;
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= 1'b0;
      if (power_valid) begin
        count <= count + BLOCK_SHIFT'(1);
        if (count == '1) begin
          acc       <= '0;
          block_sum <= acc + SUM_W'(sample_power);
          sum_valid <= 1'b1;
        end else begin
          acc <= acc + SUM_W'(sample_power);
        end
      end
    end
  end

  // Log of the block mean and of the target
  logic [MEAN_W-1:0] mean;
  logic [ LOG_W-1:0] mean_log;
  logic [ LOG_W-1:0] target_log;
  logic              log_valid;

  assign mean = MEAN_W'(block_sum >> BLOCK_SHIFT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_log   <= '0;
      target_log <= '0;
      log_valid  <= 1'b0;
      power      <= '0;
    end else begin
      target_log <= log2_approx(MEAN_W'(agc_target) << 7);
      log_valid  <= sum_valid;
      if (sum_valid) begin
        mean_log <= log2_approx(mean);
        power    <= (mean[MEAN_W-1:23] != '0) ? 16'hFFFF : 16'(mean >> 7);
      end
    end
  end

  // Error, loop mode and step. The loop acquires with the attack shift until the
  // error falls inside the window and only returns to acquire on a level change of
  // 3 dB or more, so that the noise of a single block does not cause attack steps.
  // It then settles for 16 blocks with the settle shift on every block, and after
  // that tracks with one step per 16 blocks from their mean error. The gain word
  // otherwise wanders by several codes inside a frame on a noise-like signal, which
  // the equalizer sees as an amplitude ripple about 40 dB below the carriers.
  localparam int unsigned AVERAGE_SHIFT = 4;
  localparam int unsigned TOTAL_W = ERR_W + AVERAGE_SHIFT;
  localparam int unsigned SCALED_TOTAL_W = STEP_W + AVERAGE_SHIFT;

  typedef enum logic [1:0] {
    AGC_ACQUIRE,
    AGC_SETTLE,
    AGC_TRACK
  } agc_mode_e;

  logic signed [         ERR_W-1:0] error;
  logic signed [         ERR_W-1:0] error_abs;
  logic signed [        STEP_W-1:0] scaled;
  logic signed [       TOTAL_W-1:0] error_sum;
  logic signed [       TOTAL_W-1:0] error_total;
  logic signed [SCALED_TOTAL_W-1:0] scaled_total;
  logic signed [        STEP_W-1:0] step;
  logic                             error_valid;
  logic                             step_valid;
  agc_mode_e                        mode;
  logic        [ AVERAGE_SHIFT-1:0] block_count;
  logic                             period_end;
  logic                             acquire;

  assign error_abs = error[ERR_W-1] ? -error : error;
  assign scaled = (STEP_W'(error) <<< 7) + (STEP_W'(error) <<< 6);
  assign error_total = error_sum + TOTAL_W'(error);
  assign scaled_total = (SCALED_TOTAL_W'(error_total) <<< 7) + (SCALED_TOTAL_W'(error_total) <<< 6);
  assign period_end = block_count == '1;
  assign acquire = (mode == AGC_ACQUIRE) || (error_abs >= LEAVE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error       <= '0;
      error_valid <= 1'b0;
      step        <= '0;
      step_valid  <= 1'b0;
    end else begin
      error_valid <= log_valid;
      step_valid  <= error_valid;
      if (log_valid) begin
        error <= ERR_W'(mean_log) - ERR_W'(target_log);
      end
      if (error_valid) begin
        if (acquire) begin
          step <= scaled >>> agc_attack_shift;
        end else if (mode == AGC_SETTLE) begin
          step <= scaled >>> agc_settle_shift;
        end else if (period_end) begin
          step <= STEP_W'(scaled_total >>> (5'(agc_settle_shift) + 5'(AVERAGE_SHIFT)));
        end else begin
          step <= '0;
        end
      end
    end
  end

  // Loop mode and the tracking period
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode        <= AGC_ACQUIRE;
      block_count <= '0;
      error_sum   <= '0;
    end else if (!agc_enable) begin
      mode        <= AGC_ACQUIRE;
      block_count <= '0;
      error_sum   <= '0;
    end else if (error_valid) begin
      if (acquire) begin
        mode        <= (error_abs < WINDOW) ? AGC_SETTLE : AGC_ACQUIRE;
        block_count <= '0;
        error_sum   <= '0;
      end else begin
        block_count <= block_count + 1'b1;
        if (mode == AGC_SETTLE) begin
          if (period_end) begin
            mode <= AGC_TRACK;
          end
        end else begin
          error_sum <= period_end ? '0 : error_total;
        end
      end
    end
  end

  // Gain accumulator
  localparam int unsigned UPDATED_W = STEP_W + 2;

  logic        [    ACC_W-1:0] gain_acc;
  logic signed [UPDATED_W-1:0] updated;

  assign updated = $signed(UPDATED_W'(gain_acc)) - UPDATED_W'(step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_acc <= {AGC_RESET_CODE, GAIN_FRAC'(0)};
    end else if (!agc_enable) begin
      gain_acc <= {agc_init, GAIN_FRAC'(0)};
    end else if (step_valid) begin
      if (updated < 0) begin
        gain_acc <= '0;
      end else if (updated > $signed(UPDATED_W'(2 ** ACC_W - 1))) begin
        gain_acc <= '1;
      end else begin
        gain_acc <= ACC_W'(updated);
      end
    end
  end

  assign gain = gain_acc[ACC_W-1:GAIN_FRAC];

`ifndef SYNTHESIS
  a_mode_known :
  assert property (@(posedge clk) disable iff (!rst_n) mode != agc_mode_e'(2'd3));

  // While tracking, only the last block of a period moves the gain word
  a_track_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    error_valid && !acquire && mode == AGC_TRACK && !period_end |=> step == '0);
`endif

endmodule
