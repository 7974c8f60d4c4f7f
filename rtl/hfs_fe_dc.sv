// DC removal by a leaky integrator per component
module hfs_fe_dc
  import hfs_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  hfs_adc_t       in,
    input  logic     [3:0] dc_shift,
    output hfs_adc_t       out
);

  localparam int unsigned ACC_W = 29;
  localparam int unsigned DIFF_W = ADC_W + 3;

  function automatic logic signed [ADC_W-1:0] sat_adc(logic signed [DIFF_W-1:0] value);
    logic signed [ADC_W-1:0] result;
    result = ADC_W'(value);
    if (value > DIFF_W'(2 ** (ADC_W - 1) - 1)) begin
      result = {1'b0, {(ADC_W - 1) {1'b1}}};
    end else if (value < -DIFF_W'(2 ** (ADC_W - 1))) begin
      result = {1'b1, {(ADC_W - 1) {1'b0}}};
    end
    return result;
  endfunction

  logic signed [ADC_W-1:0] sample [2];
  logic signed [ADC_W-1:0] cleaned[2];

  assign sample[0] = in.re;
  assign sample[1] = in.im;

  for (genvar c = 0; c < 2; c++) begin : g_component
    logic signed [ ACC_W-1:0] acc;
    logic signed [DIFF_W-1:0] estimate;
    logic signed [DIFF_W-1:0] diff;
    logic signed [DIFF_W-1:0] diff_q;

    assign estimate = DIFF_W'(acc >>> dc_shift);
    assign diff     = (dc_shift == '0) ? DIFF_W'(sample[c]) : DIFF_W'(sample[c]) - estimate;

    // The accumulator adds the previous difference so that each stage holds one add
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acc        <= '0;
        diff_q     <= '0;
        cleaned[c] <= '0;
      end else begin
        acc        <= (dc_shift == '0) ? '0 : acc + ACC_W'(diff_q);
        diff_q     <= diff;
        cleaned[c] <= sat_adc(diff);
      end
    end
  end

  assign out.re = cleaned[0];
  assign out.im = cleaned[1];

`ifndef SYNTHESIS
  // Assertions
  for (genvar c = 0; c < 2; c++) begin : g_check
    logic signed [  ACC_W:0] acc_next;
    logic signed [ACC_W-1:0] acc_shifted;
    logic signed [ DIFF_W:0] diff_wide;

    assign acc_next    = (ACC_W + 1)'(g_component[c].acc) + (ACC_W + 1)'(g_component[c].diff_q);
    assign acc_shifted = g_component[c].acc >>> dc_shift;
    assign diff_wide   = (DIFF_W + 1)'(sample[c]) - (DIFF_W + 1)'(acc_shifted);

    a_accumulator_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
                     dc_shift != '0 |-> acc_next[ACC_W] == acc_next[ACC_W-1]);

    // The 15-bit difference holds the estimate and the unclipped error whole
    a_difference_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
                     dc_shift != '0
                     |-> acc_shifted == ACC_W'(g_component[c].estimate)
                     && diff_wide[DIFF_W] == diff_wide[DIFF_W-1]);
  end
`endif

endmodule
