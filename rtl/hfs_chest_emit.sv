// Output pass of one lane: the retained taps with their bias and gain, then the done beat
module hfs_chest_emit
  import hfs_pkg::*;
  import hfs_chest_pkg::*;
#(
    parameter int unsigned COUNT_W = TAP_IDX_W + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                       nine,
    input logic        [  PN_LEN_W:0] ambles,
    input logic        [MARGIN_W-1:0] margin,
    input logic        [ COUNT_W-1:0] kept,
    input logic signed [        23:0] bias_re,
    input logic signed [        23:0] bias_im,

    // One retained tap per cycle, its average one cycle after read
    input logic                        read,
    input logic        [ PN_LEN_W-1:0] index,
    input logic        [TAP_IDX_W-1:0] count,
    input logic signed [    CIR_W-1:0] sample_re,
    input logic signed [    CIR_W-1:0] sample_im,
    input logic                        done,

    output logic                     tap_valid,
    output hfs_tap_t                 tap,
    output logic     [TAP_IDX_W-1:0] tap_index,
    output logic                     tap_last,
    output logic                     done_valid
);

  logic                        out_read_valid;
  logic                        out_sum_valid;
  logic                        out_product_valid;
  logic        [ PN_LEN_W-1:0] out_index_1;
  logic        [TAP_IDX_W-1:0] out_count_1;
  logic        [TAP_IDX_W-1:0] out_count_2;
  logic        [TAP_IDX_W-1:0] out_count_3;
  logic        [    LAG_W-1:0] out_pos_2;
  logic        [    LAG_W-1:0] out_pos_3;
  tap_t                        out_sum_re;
  tap_t                        out_sum_im;
  logic        [         15:0] out_gain_1;
  logic        [         15:0] out_gain_2;
  logic signed [         34:0] out_product_re;
  logic signed [         34:0] out_product_im;

  hfs_chest_gain u_out_gain (
      .nine  (nine),
      .ambles(ambles),
      .index (out_index_1),
      .gain  (out_gain_1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_read_valid    <= 1'b0;
      out_sum_valid     <= 1'b0;
      out_product_valid <= 1'b0;
      tap_valid         <= 1'b0;
      done_valid        <= 1'b0;
    end else begin
      out_read_valid    <= read;
      out_sum_valid     <= out_read_valid;
      out_product_valid <= out_sum_valid;
      tap_valid         <= out_product_valid;
      done_valid        <= done;
    end
  end

  // Bias, then the gain of a lag past the clean span
  always_ff @(posedge clk) begin
    out_index_1    <= index;
    out_count_1    <= count;
    out_sum_re     <= sat_tap(36'(sample_re) + 36'(bias_re));
    out_sum_im     <= sat_tap(36'(sample_im) + 36'(bias_im));
    out_gain_2     <= out_gain_1;
    out_pos_2      <= LAG_W'(out_index_1) - LAG_W'(margin);
    out_count_2    <= out_count_1;
    out_product_re <= 35'(out_sum_re) * 35'($signed({1'b0, out_gain_2}));
    out_product_im <= 35'(out_sum_im) * 35'($signed({1'b0, out_gain_2}));
    out_pos_3      <= out_pos_2;
    out_count_3    <= out_count_2;
    if (out_product_valid) begin
      tap.pos      <= out_pos_3;
      tap.value.re <= round_tap(36'(out_product_re));
      tap.value.im <= round_tap(36'(out_product_im));
      tap_index    <= out_count_3;
      tap_last     <= (COUNT_W'(out_count_3) + COUNT_W'(1) == kept);
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_first_index_zero :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(tap_valid) |-> tap_index == '0);

  a_index_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tap_valid && !tap_last
                   |=> tap_valid && tap_index == $past(
      tap_index
  ) + 1'b1);

  a_index_below_kept :
  assert property (@(posedge clk) disable iff (!rst_n) tap_valid |-> COUNT_W'(tap_index) < kept);

  a_done_follows_last :
  assert property (@(posedge clk) disable iff (!rst_n) tap_valid && tap_last |=> done_valid);
`endif

endmodule
