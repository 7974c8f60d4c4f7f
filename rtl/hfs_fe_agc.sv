// AGC loop: block power, log-domain error and the dB-linear gain word.
//
// The power of the DC-free samples is summed over blocks of 256, and the
// block mean goes through a piecewise-linear log2. Its difference from the
// log of the target, scaled to gain codes and shifted by the attack or settle
// shift of the loop mode, is integrated into a 20-bit accumulator whose integer
// part is the gain word.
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

  // Leading-one position and the 8 bits below it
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
    return {position, fraction};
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
  // error falls inside the window, then tracks with the settle shift and only
  // returns to acquire on a level change of 3 dB or more, so that the noise of a
  // single block does not cause attack steps.
  logic signed [ ERR_W-1:0] error;
  logic signed [ ERR_W-1:0] error_abs;
  logic signed [STEP_W-1:0] scaled;
  logic signed [STEP_W-1:0] step;
  logic                     error_valid;
  logic                     step_valid;
  logic                     tracking;
  logic                     acquire;

  assign error_abs = error[ERR_W-1] ? -error : error;
  assign scaled    = (STEP_W'(error) <<< 7) + (STEP_W'(error) <<< 6);
  assign acquire   = !tracking || (error_abs >= LEAVE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error       <= '0;
      error_valid <= 1'b0;
      step        <= '0;
      step_valid  <= 1'b0;
      tracking    <= 1'b0;
    end else begin
      error_valid <= log_valid;
      step_valid  <= error_valid;
      if (log_valid) begin
        error <= ERR_W'(mean_log) - ERR_W'(target_log);
      end
      if (error_valid) begin
        step <= scaled >>> (acquire ? agc_attack_shift : agc_settle_shift);
      end
      if (!agc_enable) begin
        tracking <= 1'b0;
      end else if (error_valid) begin
        tracking <= !acquire || (error_abs < WINDOW);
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

endmodule
