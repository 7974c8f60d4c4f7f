// Far-tap averages of one antenna.
//
// Each slot holds the running averages of a block of linear correlations around a delay
// that the long-echo scan published, and the values it sends on the wider run of sent lags.
// The beats of a measurement block are scaled and stepped towards into a buffer, and once the
// block is complete every lag is compared with the outer lags of the block before the whole
// block enters its slot, as averages and as sent values. The pulse fit then reads a slot one
// lag per cycle for its scores and writes the fitted pulse over the sent values. Once per head
// the kept slots are rotated by the head's phasor, one sent lag per cycle, so they stay
// aligned with the circular taps.
module hfs_chest_far
  import hfs_pkg::*;
  import hfs_chest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Measurement beat
    input logic                                     beat_valid,
    input logic        [$clog2(ECHO_FAR_SLOTS)-1:0] beat_slot,
    input logic        [             FAR_LAG_W-1:0] beat_lag,
    input logic                                     beat_average,
    input logic                                     beat_commit,
    input logic                                     degree_nine,
    input logic        [                       3:0] avg_shift,
    input logic signed [            CORR_ACC_W-1:0] beat_re,
    input logic signed [            CORR_ACC_W-1:0] beat_im,

    // Rotation of one lag per cycle
    input logic                                     rotate_valid,
    input logic        [$clog2(ECHO_FAR_SLOTS)-1:0] rotate_slot,
    input logic        [            FAR_SENT_W-1:0] rotate_lag,
    input logic signed [                      15:0] phase_re,
    input logic signed [                      15:0] phase_im,

    // Pulse fit, one lag per cycle: scores of every fraction, then the fitted lags
    input  logic                                     fit_valid,
    input  logic                                     fit_write,
    input  logic        [$clog2(ECHO_FAR_SLOTS)-1:0] fit_slot,
    input  logic        [            FAR_SENT_W-1:0] fit_lag,
    input  logic signed [                      15:0] fit_pulse,
    input  logic                                     fit_first,
    input  logic                                     fit_last,
    input  logic                                     fit_centre,
    input  logic                                     take_best,
    input  logic                                     take_centre,
    output logic                                     score_valid,
    output logic        [                      35:0] score,

    // Sent values: the fitted pulse of a fitted slot, else its averages
    output far_sent_t [ECHO_FAR_SLOTS-1:0] value,

    // A completed block, with the lags that stand out of it and its powers
    output logic                              commit_valid,
    output logic [$clog2(ECHO_FAR_SLOTS)-1:0] commit_slot,
    output logic [              FAR_LAGS-1:0] commit_pass,
    output logic [                      36:0] commit_energy,
    output logic [                      34:0] commit_reference
);

  localparam int unsigned SLOT_W = $clog2(ECHO_FAR_SLOTS);

  typedef struct packed {
    logic [SLOT_W-1:0]    slot;
    logic [FAR_LAG_W-1:0] lag;
    logic                 commit;
  } beat_tag_t;

  // Beat pipeline: scale, step towards the beat, add, square, sum
  logic                                   scaled_valid;
  logic                                   step_valid;
  logic                                   fresh_valid;
  logic                                   square_valid;
  logic                                   power_valid;
  logic                                   sum_valid;
  logic                                   reference_valid;
  beat_tag_t                              scaled_tag;
  beat_tag_t                              step_tag;
  beat_tag_t                              fresh_tag;
  beat_tag_t                              square_tag;
  beat_tag_t                              power_tag;
  logic        [        SLOT_W-1:0]       sum_slot;
  logic        [        SLOT_W-1:0]       reference_slot;
  logic                                   scaled_average;
  logic                                   step_average;
  logic        [               3:0]       scaled_shift;
  tap_t                                   scaled_re;
  tap_t                                   scaled_im;
  tap_t                                   step_fresh_re;
  tap_t                                   step_fresh_im;
  tap_t                                   step_old_re;
  tap_t                                   step_old_im;
  logic signed [         CIR_W+1:0]       step_re;
  logic signed [         CIR_W+1:0]       step_im;
  tap_t                                   fresh_re;
  tap_t                                   fresh_im;
  logic        [              31:0]       square_re;
  logic        [              31:0]       square_im;
  logic        [              32:0]       power;
  far_block_t                             block;
  logic        [      FAR_LAGS-1:0][32:0] block_power;
  logic        [              34:0]       reference;
  logic        [              36:0]       energy_sum;
  logic        [              36:0]       energy;

  tap_t                                   beat_tap_re;
  tap_t                                   beat_tap_im;
  hfs_cir_t                               slot_old;
  far_block_t  [ECHO_FAR_SLOTS-1:0]       average;
  far_sent_t   [ECHO_FAR_SLOTS-1:0]       sent;
  far_sent_t                              block_sent;

  hfs_chest_scale u_scale (
      .degree_nine(degree_nine),
      .beat_re    (beat_re),
      .beat_im    (beat_im),
      .tap_re     (beat_tap_re),
      .tap_im     (beat_tap_im)
  );

  assign slot_old = average[scaled_tag.slot][scaled_tag.lag];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scaled_valid    <= 1'b0;
      step_valid      <= 1'b0;
      fresh_valid     <= 1'b0;
      square_valid    <= 1'b0;
      power_valid     <= 1'b0;
      sum_valid       <= 1'b0;
      reference_valid <= 1'b0;
      commit_valid    <= 1'b0;
    end else begin
      scaled_valid    <= beat_valid;
      step_valid      <= scaled_valid;
      fresh_valid     <= step_valid;
      square_valid    <= fresh_valid;
      power_valid     <= square_valid;
      sum_valid       <= power_valid && power_tag.commit;
      reference_valid <= sum_valid;
      commit_valid    <= reference_valid;
    end
  end

  always_ff @(posedge clk) begin
    scaled_tag     <= '{slot: beat_slot, lag: beat_lag, commit: beat_commit};
    scaled_average <= beat_average;
    scaled_shift   <= avg_shift;
    scaled_re      <= beat_tap_re;
    scaled_im      <= beat_tap_im;

    step_tag       <= scaled_tag;
    step_average   <= scaled_average;
    step_fresh_re  <= scaled_re;
    step_fresh_im  <= scaled_im;
    step_old_re    <= slot_old.re;
    step_old_im    <= slot_old.im;
    step_re        <= average_step(slot_old.re, scaled_re, scaled_shift);
    step_im        <= average_step(slot_old.im, scaled_im, scaled_shift);

    fresh_tag      <= step_tag;
    if (step_average) begin
      fresh_re <= sat_tap(36'(step_old_re) + 36'(step_re));
      fresh_im <= sat_tap(36'(step_old_im) + 36'(step_im));
    end else begin
      fresh_re <= step_fresh_re;
      fresh_im <= step_fresh_im;
    end

    // The block holds the new averages until its last beat commits them
    if (fresh_valid) begin
      block[fresh_tag.lag].re <= fresh_re;
      block[fresh_tag.lag].im <= fresh_im;
    end
    square_tag <= fresh_tag;
    square_re  <= 32'(32'(fresh_re >>> 2) * 32'(fresh_re >>> 2));
    square_im  <= 32'(32'(fresh_im >>> 2) * 32'(fresh_im >>> 2));

    power_tag  <= square_tag;
    power      <= 33'(square_re) + 33'(square_im);
    if (power_valid) begin
      block_power[power_tag.lag] <= power;
      energy_sum                 <= (power_tag.lag == '0) ? 37'(power) : energy_sum + 37'(power);
    end

    // The two outer lags at each end show how far the average still lies off
    sum_slot <= power_tag.slot;
    reference_slot <= sum_slot;
    reference      <= 35'(block_power[0]) + 35'(block_power[1])
        + 35'(block_power[FAR_LAGS-2]) + 35'(block_power[FAR_LAGS-1]);
    energy <= energy_sum;
    commit_slot <= reference_slot;
    commit_energy <= energy;
    commit_reference <= reference;
    for (int k = 0; k < FAR_LAGS; k++) begin
      commit_pass[k] <= 35'(block_power[k]) > reference;
    end
  end

  // The sent values of a new block are its averages, and nothing on the outer sent lags
  always_comb begin
    block_sent = '0;
    for (int k = 0; k < FAR_LAGS; k++) begin
      block_sent[k+FAR_OFFSET] = block[k];
    end
  end

  // Rotation pipeline: products, then the rounded sums. The averages turn on the measured
  // lags only.
  logic                         product_valid;
  logic                         product_measured;
  logic        [    SLOT_W-1:0] product_slot;
  logic        [FAR_SENT_W-1:0] product_lag;
  logic        [ FAR_LAG_W-1:0] product_block_lag;
  logic                         rotate_measured;
  logic        [ FAR_LAG_W-1:0] rotate_block_lag;
  logic signed [          33:0] product_re_re;
  logic signed [          33:0] product_im_im;
  logic signed [          33:0] product_re_im;
  logic signed [          33:0] product_im_re;
  hfs_cir_t                     rotate_old;
  hfs_cir_t                     rotate_pulse_old;
  logic signed [          33:0] pulse_re_re;
  logic signed [          33:0] pulse_im_im;
  logic signed [          33:0] pulse_re_im;
  logic signed [          33:0] pulse_im_re;

  assign rotate_measured = (rotate_lag >= FAR_SENT_W'(FAR_OFFSET))
      && (rotate_lag < FAR_SENT_W'(FAR_OFFSET + FAR_LAGS));
  assign rotate_block_lag = FAR_LAG_W'(rotate_lag - FAR_SENT_W'(FAR_OFFSET));
  assign rotate_old = rotate_measured ? average[rotate_slot][rotate_block_lag] : '0;
  assign rotate_pulse_old = sent[rotate_slot][rotate_lag];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
    end else begin
      product_valid <= rotate_valid;
    end
  end

  always_ff @(posedge clk) begin
    product_slot      <= rotate_slot;
    product_lag       <= rotate_lag;
    product_measured  <= rotate_measured;
    product_block_lag <= rotate_block_lag;
    product_re_re     <= 34'(rotate_old.re) * 34'(phase_re);
    product_im_im     <= 34'(rotate_old.im) * 34'(phase_im);
    product_re_im     <= 34'(rotate_old.re) * 34'(phase_im);
    product_im_re     <= 34'(rotate_old.im) * 34'(phase_re);
    pulse_re_re       <= 34'(rotate_pulse_old.re) * 34'(phase_re);
    pulse_im_im       <= 34'(rotate_pulse_old.im) * 34'(phase_im);
    pulse_re_im       <= 34'(rotate_pulse_old.re) * 34'(phase_im);
    pulse_im_re       <= 34'(rotate_pulse_old.im) * 34'(phase_re);
  end

  // Fit scores: the lag, its product with the pulse, the sum over the block, the amplitude and
  // its power
  logic               score_read_valid;
  logic               score_read_first;
  logic               score_read_last;
  logic signed [15:0] score_read_pulse;
  hfs_cir_t           score_read;
  logic               score_product_valid;
  logic               score_product_first;
  logic               score_product_last;
  logic signed [33:0] score_product_re;
  logic signed [33:0] score_product_im;
  logic               sum_done;
  logic signed [35:0] sum_re;
  logic signed [35:0] sum_im;
  logic               amplitude_valid;
  tap_t               amplitude_re;
  tap_t               amplitude_im;
  logic               amplitude_square_valid;
  logic        [31:0] high_square_re;
  logic        [31:0] high_square_im;
  logic signed [17:0] cross_re;
  logic signed [17:0] cross_im;
  logic        [ 3:0] low_square_re;
  logic        [ 3:0] low_square_im;
  logic               part_valid;
  logic        [34:0] part_re;
  logic        [34:0] part_im;
  hfs_cir_t           best_amplitude;
  hfs_cir_t           centre_amplitude;
  hfs_cir_t           fit_old;

  assign fit_old = average[fit_slot][FAR_LAG_W'(fit_lag)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      score_read_valid       <= 1'b0;
      score_product_valid    <= 1'b0;
      sum_done               <= 1'b0;
      amplitude_valid        <= 1'b0;
      amplitude_square_valid <= 1'b0;
      part_valid             <= 1'b0;
      score_valid            <= 1'b0;
    end else begin
      score_read_valid       <= fit_valid && !fit_write;
      score_product_valid    <= score_read_valid;
      sum_done               <= score_product_valid && score_product_last;
      amplitude_valid        <= sum_done;
      amplitude_square_valid <= amplitude_valid;
      part_valid             <= amplitude_square_valid;
      score_valid            <= part_valid;
    end
  end

  always_ff @(posedge clk) begin
    score_read_first    <= fit_first;
    score_read_last     <= fit_last;
    score_read_pulse    <= fit_pulse;
    score_read          <= fit_old;
    score_product_first <= score_read_first;
    score_product_last  <= score_read_last;
    score_product_re    <= 34'(score_read.re) * 34'(score_read_pulse);
    score_product_im    <= 34'(score_read.im) * 34'(score_read_pulse);
    if (score_product_valid) begin
      sum_re <= score_product_first ? 36'(score_product_re) : sum_re + 36'(score_product_re);
      sum_im <= score_product_first ? 36'(score_product_im) : sum_im + 36'(score_product_im);
    end
    if (sum_done) begin
      amplitude_re <= round_tap(sum_re);
      amplitude_im <= round_tap(sum_im);
    end

    // Square of the whole amplitude from its top 16 bits h and low 2 bits l, as
    // 16 h^2 + 8 h l + l^2, to keep every multiply within 16 by 16 bits
    high_square_re <= 32'(32'(amplitude_re >>> 2) * 32'(amplitude_re >>> 2));
    high_square_im <= 32'(32'(amplitude_im >>> 2) * 32'(amplitude_im >>> 2));
    cross_re       <= 18'(18'(amplitude_re >>> 2) * 18'($signed({1'b0, amplitude_re[1:0]})));
    cross_im       <= 18'(18'(amplitude_im >>> 2) * 18'($signed({1'b0, amplitude_im[1:0]})));
    low_square_re  <= 4'(amplitude_re[1:0] * amplitude_re[1:0]);
    low_square_im  <= 4'(amplitude_im[1:0] * amplitude_im[1:0]);
    part_re        <= 35'((37'(high_square_re) << 4) + (37'(cross_re) <<< 3) + 37'(low_square_re));
    part_im        <= 35'((37'(high_square_im) << 4) + (37'(cross_im) <<< 3) + 37'(low_square_im));
    score          <= 36'(part_re) + 36'(part_im);
  end

  // The amplitude of a fraction is still in place when its take arrives, because the next
  // fraction's sum ends 13 cycles later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_amplitude   <= '0;
      centre_amplitude <= '0;
    end else begin
      if (take_best) begin
        best_amplitude <= '{re: amplitude_re, im: amplitude_im};
      end
      if (take_centre) begin
        centre_amplitude <= '{re: amplitude_re, im: amplitude_im};
      end
    end
  end

  // Fitted lags: the chosen amplitude times the pulse
  logic                         written_valid;
  logic        [    SLOT_W-1:0] written_slot;
  logic        [FAR_SENT_W-1:0] written_lag;
  logic signed [          33:0] written_re;
  logic signed [          33:0] written_im;
  hfs_cir_t                     chosen;

  assign chosen = fit_centre ? centre_amplitude : best_amplitude;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_valid <= 1'b0;
    end else begin
      written_valid <= fit_valid && fit_write;
    end
  end

  always_ff @(posedge clk) begin
    written_slot <= fit_slot;
    written_lag  <= fit_lag;
    written_re   <= 34'(chosen.re) * 34'(fit_pulse);
    written_im   <= 34'(chosen.im) * 34'(fit_pulse);
  end

  // Slot registers. The averages stay as measured and the fitted pulse is kept beside them,
  // because a pulse written back into the averages would hold the fraction of its first fit.
  // A new block also replaces the sent values, so they always hold what the slot sends and no
  // choice stands between them and the output. A commit never meets a rotation, because beats
  // are taken only while idle, and a fitted lag never lands during a rotation.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      average <= '0;
      sent    <= '0;
    end else begin
      if (product_valid) begin
        if (product_measured) begin
          average[product_slot][product_block_lag].re <= round_tap(
              36'(product_re_re) - 36'(product_im_im)
          );
          average[product_slot][product_block_lag].im <= round_tap(
              36'(product_re_im) + 36'(product_im_re)
          );
        end
        sent[product_slot][product_lag].re <= round_tap(36'(pulse_re_re) - 36'(pulse_im_im));
        sent[product_slot][product_lag].im <= round_tap(36'(pulse_re_im) + 36'(pulse_im_re));
      end
      if (written_valid) begin
        sent[written_slot][written_lag].re <= round_tap(36'(written_re));
        sent[written_slot][written_lag].im <= round_tap(36'(written_im));
      end
      if (commit_valid) begin
        average[commit_slot] <= block;
        sent[commit_slot]    <= block_sent;
      end
    end
  end

  assign value = sent;

`ifndef SYNTHESIS
  a_lag_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> beat_lag < FAR_LAG_W'(FAR_LAGS));

  a_rotate_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rotate_valid |-> rotate_lag < FAR_SENT_W'(FAR_SENT));

  a_block_apart_from_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (sum_valid || reference_valid) |-> !power_valid);

  a_commit_apart_from_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_valid && product_valid));

  a_fit_apart_from_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) !(written_valid && product_valid));


  a_fit_lag_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fit_valid |-> fit_lag < (fit_write ? FAR_SENT_W'(FAR_SENT) : FAR_SENT_W'(FAR_LAGS)));

  a_commit_apart_from_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(commit_valid && written_valid && commit_slot == written_slot));
`endif

endmodule
