// Tap selection of one lane over the new average.
//
// The lane reads the average in ascending lag. We take the off-window mean off each lag,
// square it, and offer every lag above the threshold to the top-N register, skipping the
// images of the far taps sent on this head. A strong lag past the clean span sets the span
// warning.
module hfs_chest_select
  import hfs_pkg::*;
  import hfs_chest_pkg::*;
#(
    parameter int unsigned TAPS    = 64,
    parameter int unsigned COUNT_W = TAP_IDX_W + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                       setup,
    input logic        [ COUNT_W-1:0] limit,
    input logic        [  PN_LEN_W:0] span_index,
    input logic        [PN_LEN_W-1:0] length,
    input logic        [        31:0] threshold,
    input logic signed [        15:0] mean_re,
    input logic signed [        15:0] mean_im,

    input logic      [ECHO_FAR_SLOTS-1:0]               image_valid,
    input logic      [ECHO_FAR_SLOTS-1:0][PN_LEN_W-1:0] image_first,
    input logic      [ECHO_FAR_SLOTS-1:0][FAR_SENT-1:0] image_used,
    input far_sent_t [ECHO_FAR_SLOTS-1:0]               far_value,

    // One lag per cycle, its value one cycle after read
    input logic                       read,
    input logic        [PN_LEN_W-1:0] index,
    input logic signed [   CIR_W-1:0] sample_re,
    input logic signed [   CIR_W-1:0] sample_im,

    output logic                                    span_seen,
    output logic [ECHO_FAR_SLOTS-1:0][FAR_SENT-1:0] far_lost,
    output logic [       COUNT_W-1:0]               kept,
    output logic [          TAPS-1:0][PN_LEN_W-1:0] entry_index
);

  localparam int unsigned SLOT_W = $clog2(ECHO_FAR_SLOTS);

  typedef logic signed [15:0] top_t;

  // Power of every lag less the off-window mean
  logic                                             select_read_valid;
  logic                                             select_diff_valid;
  logic                                             select_square_valid;
  logic                                             select_offer;
  logic        [      PN_LEN_W-1:0]                 select_index_1;
  logic        [      PN_LEN_W-1:0]                 select_index_2;
  logic        [      PN_LEN_W-1:0]                 select_index_3;
  logic        [      PN_LEN_W-1:0]                 select_index_4;
  logic signed [              15:0]                 select_diff_re;
  logic signed [              15:0]                 select_diff_im;
  logic        [              31:0]                 select_square_re;
  logic        [              31:0]                 select_square_im;
  logic        [              31:0]                 select_power;
  logic                                             select_image_3;
  logic                                             far_hit_2;
  logic                                             far_hit_3;
  logic        [        SLOT_W-1:0]                 far_slot_2;
  logic        [        SLOT_W-1:0]                 far_slot_3;
  logic        [    FAR_SENT_W-1:0]                 far_lag_2;
  logic        [    FAR_SENT_W-1:0]                 far_lag_3;
  logic        [ECHO_FAR_SLOTS-1:0][FAR_SENT_W-1:0] image_offset_1;
  logic        [ECHO_FAR_SLOTS-1:0]                 image_near_1;
  hfs_cir_t                                         far_tap_2;
  logic        [              31:0]                 far_square_re;
  logic        [              31:0]                 far_square_im;
  logic        [              32:0]                 far_power_3;
  logic        [              32:0]                 lag_power_3;
  logic        [              31:0]                 span_threshold;
  logic                                             select_past_3;
  logic                                             lag_passes_3;

  function automatic logic signed [15:0] centred(input tap_t value, input top_t mean);
    logic signed [16:0] difference;
    logic signed [15:0] result;
    difference = 17'(top_t'(value >>> 2)) - 17'(mean);
    result     = difference[15:0];
    if (difference > 17'sd32767) begin
      result = 16'sd32767;
    end else if (difference < -17'sd32768) begin
      result = -16'sd32768;
    end
    return result;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_read_valid   <= 1'b0;
      select_diff_valid   <= 1'b0;
      select_square_valid <= 1'b0;
      select_offer        <= 1'b0;
    end else begin
      select_read_valid   <= read;
      select_diff_valid   <= select_read_valid;
      select_square_valid <= select_diff_valid;
      select_offer        <= select_square_valid && !select_image_3 && lag_passes_3;
    end
  end

  // A far lag and its image: the image keeps the pair only when it passes its threshold and
  // is at least as strong, so a tail of a fitted pulse is not lost to the noise of its image
  assign far_power_3 = 33'(far_square_re) + 33'(far_square_im);
  assign lag_power_3 = 33'(select_square_re) + 33'(select_square_im);
  assign lag_passes_3   = select_past_3 ? (select_square_re + select_square_im > span_threshold)
      : (select_square_re + select_square_im > threshold);
  assign select_image_3 = far_hit_3 && !(lag_passes_3 && (lag_power_3 >= far_power_3));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_lost <= '0;
    end else if (setup) begin
      far_lost <= '0;
    end else if (select_square_valid && far_hit_3 && !select_image_3) begin
      far_lost[far_slot_3][far_lag_3] <= 1'b1;
    end
  end

  // Past the clean span a lag must clear four times the threshold, to be kept or to raise
  // the warning, because a long echo's previous body there passes the threshold now and then
  assign span_threshold = (threshold[31:30] != '0) ? 32'hffff_ffff : (threshold << 2);
  assign select_past_3  = (PN_LEN_W + 1)'(select_index_3) > span_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_seen <= 1'b0;
    end else if (setup) begin
      span_seen <= 1'b0;
    end else if (select_square_valid && select_past_3
                 && (select_square_re + select_square_im > span_threshold)) begin
      span_seen <= 1'b1;
    end
  end

  // The off-window mean is the m-sequence bias, so it comes off before the square
  always_ff @(posedge clk) begin
    select_index_1 <= index;
    select_index_2 <= select_index_1;
    select_index_3 <= select_index_2;
    select_index_4 <= select_index_3;
    // The far lag whose image this is: its place in each slot, then the lag and its value,
    // then its power
    for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
      logic [PN_LEN_W-1:0] offset;
      offset = image_offset(index, image_first[j], length);
      image_offset_1[j] <= FAR_SENT_W'(offset);
      image_near_1[j]   <= image_valid[j] && (offset < PN_LEN_W'(FAR_SENT));
    end
    far_hit_2  <= 1'b0;
    far_slot_2 <= '0;
    far_lag_2  <= '0;
    far_tap_2  <= '0;
    for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
      if (image_near_1[j] && image_used[j][image_offset_1[j]]) begin
        far_hit_2  <= 1'b1;
        far_slot_2 <= SLOT_W'(j);
        far_lag_2  <= image_offset_1[j];
        far_tap_2  <= far_value[j][image_offset_1[j]];
      end
    end
    far_hit_3        <= far_hit_2;
    far_slot_3       <= far_slot_2;
    far_lag_3        <= far_lag_2;
    far_square_re    <= 32'(32'(far_tap_2.re >>> 2) * 32'(far_tap_2.re >>> 2));
    far_square_im    <= 32'(32'(far_tap_2.im >>> 2) * 32'(far_tap_2.im >>> 2));
    select_diff_re   <= centred(sample_re, mean_re);
    select_diff_im   <= centred(sample_im, mean_im);
    select_square_re <= 32'(32'(select_diff_re) * 32'(select_diff_re));
    select_square_im <= 32'(32'(select_diff_im) * 32'(select_diff_im));
    select_power     <= select_square_re + select_square_im;
  end

  hfs_chest_topn #(
      .ENTRIES(TAPS),
      .POWER_W(32),
      .INDEX_W(PN_LEN_W),
      .COUNT_W(COUNT_W)
  ) u_topn (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (setup),
      .limit      (limit),
      .offer      (select_offer),
      .power      (select_power),
      .index      (select_index_4),
      .count      (kept),
      .entry_index(entry_index)
  );

`ifndef SYNTHESIS
  // Assertions
  logic                offered_any;
  logic [PN_LEN_W-1:0] offered_index;
  logic                in_pass;
  logic [        73:0] pass_constants;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_any   <= 1'b0;
      offered_index <= '0;
    end else if (setup) begin
      offered_any <= 1'b0;
    end else if (select_offer) begin
      offered_any   <= 1'b1;
      offered_index <= select_index_4;
    end
  end

  assign in_pass        = select_read_valid || select_diff_valid || select_square_valid;
  assign pass_constants = {threshold, mean_re, mean_im, span_index};

  a_offers_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
                   select_offer && offered_any |-> select_index_4 > offered_index);

  // A far lag meets its image once per head
  a_far_image_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   select_square_valid && far_hit_3 && !select_image_3
                   |-> !far_lost[far_slot_3][far_lag_3]);

  a_threshold_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_pass |-> $stable(pass_constants));
`endif

endmodule
