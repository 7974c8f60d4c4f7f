// Noise of the last window samples, rebuilt from the raw lags of a head less its estimate.
//
// Lag i adds into window sample L - 1 - q wherever head chip G - 1 - q - i is 1,
// which inverts the circular correlation with an m-sequence up to the sum Y of
// the estimate. The lane feeds the lags in descending order, two RAM reads each,
// and we keep the chips of the SAMPLES samples in a window that moves one chip
// per lag. The noise variance is the mean power of the rebuilt samples.
module hfs_chest_resid
  import hfs_pkg::*;
  import hfs_chest_pkg::*;
#(
    parameter int unsigned TAPS    = 64,
    parameter int unsigned SAMPLES = 16
) (
    input logic clk,
    input logic rst_n,

    // Head setup, on the first beat
    input logic                  setup,
    input logic                  residual,
    input logic                  degree_nine,
    input logic [  PN_LEN_W-1:0] length,
    input logic [   AMBLE_W-1:0] pre_len,
    input logic [   AMBLE_W-1:0] post_len,
    input logic [PN_MAX_DEG-1:0] chip_taps,
    input logic [PN_MAX_DEG-1:0] chip_state,

    // Lags: take with the raw value, the average one cycle later
    input logic                       clear,
    input logic                       in_pass,
    input logic                       pass_start,
    input logic                       take,
    input logic                       take_valid,
    input logic        [PN_LEN_W-1:0] lag_index,
    input logic signed [   CIR_W-1:0] raw_re,
    input logic signed [   CIR_W-1:0] raw_im,
    input logic signed [   CIR_W-1:0] average_re,
    input logic signed [   CIR_W-1:0] average_im,

    // Estimate of the head
    input logic        [       TAP_IDX_W:0]               kept,
    input logic        [          TAPS-1:0][PN_LEN_W-1:0] entry_index,
    input logic        [ECHO_FAR_SLOTS-1:0]               image_valid,
    input logic        [ECHO_FAR_SLOTS-1:0][PN_LEN_W-1:0] image_first,
    input logic        [ECHO_FAR_SLOTS-1:0][FAR_SENT-1:0] image_used,
    input far_sent_t   [ECHO_FAR_SLOTS-1:0]               far_value,
    input logic signed [              23:0]               bias_re,
    input logic signed [              23:0]               bias_im,

    // Sum of the samples
    input  logic                       sum_valid,
    input  logic [$clog2(SAMPLES)-1:0] sum_index,
    input  logic                       finish,
    output logic [        NOISE_W-1:0] noise
);

  localparam int unsigned RESID_W = 30;
  localparam int unsigned COUNT_W = TAP_IDX_W + 1;

  logic                         nine;
  logic        [HEAD_LEN_W-1:0] chip_head_len;
  logic        [HEAD_LEN_W-1:0] chip_first;
  logic        [PN_MAX_DEG-1:0] chip_taps_used;
  logic        [PN_MAX_DEG-1:0] chip_state_used;
  logic                         chip_start;
  logic                         chip_valid;
  logic                         chip_ready;
  logic                         chip_bit;
  logic                         chip_last;
  logic        [HEAD_LEN_W-1:0] chip_index;
  logic        [HEAD_LEN_W-1:0] chip_prefill_last;
  logic                         chip_prefill;
  logic        [   SAMPLES-1:0] chip_window;
  logic        [    PN_LEN_W:0] ambles_used;
  logic        [  PN_LEN_W-1:0] resid_index_1;
  logic        [  PN_LEN_W-1:0] resid_index_2;
  logic        [  PN_LEN_W-1:0] resid_index_3;
  logic        [  PN_LEN_W-1:0] resid_index_4;
  logic        [  PN_LEN_W-1:0] resid_index_5;
  logic                         resid_raw_valid;
  logic                         resid_model_valid;
  logic                         resid_product_valid;
  logic                         resid_scaled_valid;
  logic                         resid_diff_valid;
  tap_t                         resid_raw_re;
  tap_t                         resid_raw_im;
  tap_t                         resid_raw_re_1;
  tap_t                         resid_raw_im_1;
  logic                         resid_kept_1;
  logic                         resid_image_1;
  hfs_cir_t                     resid_far_1;
  tap_t                         resid_model_re;
  tap_t                         resid_model_im;
  tap_t                         resid_raw_re_2;
  tap_t                         resid_raw_im_2;
  tap_t                         resid_raw_re_3;
  tap_t                         resid_raw_im_3;
  logic        [          15:0] resid_gain_1;
  logic        [          15:0] resid_gain_2;
  logic signed [          34:0] resid_product_re;
  logic signed [          34:0] resid_product_im;
  tap_t                         resid_scaled_re;
  tap_t                         resid_scaled_im;
  logic signed [       CIR_W:0] resid_diff_re;
  logic signed [       CIR_W:0] resid_diff_im;
  tap_t                         resid_model_re_1;
  tap_t                         resid_model_im_1;
  logic signed [   RESID_W-1:0] resid_sum_re        [SAMPLES];
  logic signed [   RESID_W-1:0] resid_sum_im        [SAMPLES];
  logic signed [   RESID_W-1:0] resid_total_re;
  logic signed [   RESID_W-1:0] resid_total_im;
  logic                         resid_pick_valid;
  logic signed [   RESID_W-1:0] resid_pick_re;
  logic signed [   RESID_W-1:0] resid_pick_im;
  logic                         resid_sample_valid;
  logic                         resid_square_valid;
  logic                         resid_power_valid;
  tap_t                         resid_sample_re;
  tap_t                         resid_sample_im;
  logic        [          35:0] resid_square_re;
  logic        [          35:0] resid_square_im;
  logic        [          36:0] resid_power;
  logic        [          39:0] resid_energy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chip_start <= 1'b0;
    end else begin
      chip_start <= setup && residual;
    end
  end

  // Head constants: chips from G - L - SAMPLES + 1 on fill the window
  always_ff @(posedge clk) begin
    if (setup) begin
      logic [HEAD_LEN_W-1:0] ambles;
      ambles = HEAD_LEN_W'(pre_len) + HEAD_LEN_W'(post_len);
      chip_prefill_last <= ambles;
      ambles_used       <= (PN_LEN_W + 1)'(ambles);
      chip_first        <= ambles - HEAD_LEN_W'(SAMPLES - 1);
      chip_head_len     <= ambles + (degree_nine ? HEAD_LEN_W'(511) : HEAD_LEN_W'(255));
      chip_taps_used    <= chip_taps;
      chip_state_used   <= chip_state;
      nine              <= degree_nine;
    end
  end

  assign chip_prefill = chip_valid && (chip_index <= chip_prefill_last);
  assign chip_ready   = chip_prefill || (resid_diff_valid && (resid_index_5 != '0) && in_pass);

  hfs_chipgen u_chips (
      .clk       (clk),
      .rst_n     (rst_n),
      .degree    (nine ? PN_DEG_W'(9) : PN_DEG_W'(8)),
      .taps      (chip_taps_used),
      .init_state(chip_state_used),
      .head_len  (chip_head_len),
      .start     (chip_start),
      .valid     (chip_valid),
      .ready     (chip_ready),
      .chip      (chip_bit),
      .index     (chip_index),
      .last      (chip_last)
  );

  always_ff @(posedge clk) begin
    if (chip_valid && chip_ready && (chip_index >= chip_first)) begin
      chip_window <= {chip_window[SAMPLES-2:0], chip_bit};
    end
  end

  // Two reads per lag, raw then average, in descending lag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resid_raw_valid     <= 1'b0;
      resid_model_valid   <= 1'b0;
      resid_product_valid <= 1'b0;
      resid_scaled_valid  <= 1'b0;
      resid_diff_valid    <= 1'b0;
    end else begin
      resid_raw_valid     <= take_valid;
      resid_model_valid   <= resid_raw_valid;
      resid_product_valid <= resid_model_valid;
      resid_scaled_valid  <= resid_product_valid;
      resid_diff_valid    <= resid_scaled_valid;
    end
  end

  // The place of the lag among each slot's images, a cycle ahead of its take, which finds the
  // same lag index
  logic [ECHO_FAR_SLOTS-1:0][FAR_SENT_W-1:0] image_offset_0;
  logic [ECHO_FAR_SLOTS-1:0]                 image_near_0;

  always_ff @(posedge clk) begin
    for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
      logic [PN_LEN_W-1:0] offset;
      offset = image_offset(lag_index, image_first[j], length);
      image_offset_0[j] <= FAR_SENT_W'(offset);
      image_near_0[j]   <= image_valid[j] && (offset < PN_LEN_W'(FAR_SENT));
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      resid_raw_re  <= raw_re;
      resid_raw_im  <= raw_im;
      resid_index_1 <= lag_index;
      resid_kept_1  <= 1'b0;
      resid_image_1 <= 1'b0;
      resid_far_1   <= '0;
      for (int j = 0; j < TAPS; j++) begin
        if (COUNT_W'(j) < kept && entry_index[j] == lag_index) begin
          resid_kept_1 <= 1'b1;
        end
      end
      for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
        if (image_near_0[j] && image_used[j][image_offset_0[j]]) begin
          resid_image_1 <= 1'b1;
          resid_far_1   <= far_value[j][image_offset_0[j]];
        end
      end
    end

    // Estimate at this lag: the retained tap with its bias and gain, or the far tap at its image
    resid_index_2  <= resid_index_1;
    resid_raw_re_1 <= resid_raw_re;
    resid_raw_im_1 <= resid_raw_im;
    resid_gain_2   <= resid_kept_1 ? resid_gain_1 : 16'd16384;
    if (resid_kept_1) begin
      resid_model_re <= sat_tap(36'(average_re) + 36'(bias_re));
      resid_model_im <= sat_tap(36'(average_im) + 36'(bias_im));
    end else if (resid_image_1) begin
      resid_model_re <= resid_far_1.re;
      resid_model_im <= resid_far_1.im;
    end else begin
      resid_model_re <= '0;
      resid_model_im <= '0;
    end

    resid_index_3    <= resid_index_2;
    resid_raw_re_2   <= resid_raw_re_1;
    resid_raw_im_2   <= resid_raw_im_1;
    resid_product_re <= 35'(resid_model_re) * 35'($signed({1'b0, resid_gain_2}));
    resid_product_im <= 35'(resid_model_im) * 35'($signed({1'b0, resid_gain_2}));

    resid_index_4    <= resid_index_3;
    resid_raw_re_3   <= resid_raw_re_2;
    resid_raw_im_3   <= resid_raw_im_2;
    resid_scaled_re  <= round_tap(36'(resid_product_re));
    resid_scaled_im  <= round_tap(36'(resid_product_im));

    resid_index_5    <= resid_index_4;
    resid_diff_re    <= (CIR_W + 1)'(resid_raw_re_3) - (CIR_W + 1)'(resid_scaled_re);
    resid_diff_im    <= (CIR_W + 1)'(resid_raw_im_3) - (CIR_W + 1)'(resid_scaled_im);
    resid_model_re_1 <= resid_scaled_re;
    resid_model_im_1 <= resid_scaled_im;
  end

  hfs_chest_gain u_gain (
      .nine  (nine),
      .ambles(ambles_used),
      .index (resid_index_1),
      .gain  (resid_gain_1)
  );

  always_ff @(posedge clk) begin
    if (clear) begin
      resid_total_re <= '0;
      resid_total_im <= '0;
      for (int q = 0; q < SAMPLES; q++) begin
        resid_sum_re[q] <= '0;
        resid_sum_im[q] <= '0;
      end
    end else if (resid_diff_valid) begin
      resid_total_re <= resid_total_re + RESID_W'(resid_model_re_1);
      resid_total_im <= resid_total_im + RESID_W'(resid_model_im_1);
      for (int q = 0; q < SAMPLES; q++) begin
        if (chip_window[q]) begin
          resid_sum_re[q] <= resid_sum_re[q] + RESID_W'(resid_diff_re);
          resid_sum_im[q] <= resid_sum_im[q] + RESID_W'(resid_diff_im);
        end
      end
    end
  end

  // Samples u = 2 s + Y, then the mean power of the SAMPLES of them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resid_pick_valid   <= 1'b0;
      resid_sample_valid <= 1'b0;
      resid_square_valid <= 1'b0;
      resid_power_valid  <= 1'b0;
    end else begin
      resid_pick_valid   <= sum_valid;
      resid_sample_valid <= resid_pick_valid;
      resid_square_valid <= resid_sample_valid;
      resid_power_valid  <= resid_square_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [RESID_W+1:0] wide_re;
    logic signed [RESID_W+1:0] wide_im;
    resid_pick_re <= resid_sum_re[sum_index];
    resid_pick_im <= resid_sum_im[sum_index];
    wide_re = ((RESID_W + 2)'(resid_pick_re) <<< 1) + (RESID_W + 2)'(resid_total_re);
    wide_im = ((RESID_W + 2)'(resid_pick_im) <<< 1) + (RESID_W + 2)'(resid_total_im);
    resid_sample_re <= sat_tap(36'(wide_re));
    resid_sample_im <= sat_tap(36'(wide_im));
    resid_square_re <= 36'(36'(resid_sample_re) * 36'(resid_sample_re));
    resid_square_im <= 36'(36'(resid_sample_im) * 36'(resid_sample_im));
    resid_power     <= 37'(resid_square_re) + 37'(resid_square_im);
    if (clear) begin
      resid_energy <= '0;
    end else if (resid_power_valid) begin
      resid_energy <= resid_energy + 40'(resid_power);
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      if ((resid_energy >> 12) > 40'(2 ** NOISE_W - 1)) begin
        noise <= '1;
      end else if ((resid_energy >> 12) == '0) begin
        noise <= NOISE_W'(1);
      end else begin
        noise <= NOISE_W'(resid_energy >> 12);
      end
    end
  end


`ifndef SYNTHESIS
  a_last_chip_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) chip_last && chip_ready |-> in_pass);

  a_window_primed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pass_start |-> chip_valid && chip_index == chip_prefill_last + 1'b1);

  // The image places are taken from the cycle before, so the lag must not move under a take
  a_take_lag_held :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> lag_index == $past(lag_index));
`endif

endmodule
