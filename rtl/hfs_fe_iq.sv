// Blind LMS IQ imbalance correction, z = y + w conj(y).
//
// The complex weight w adapts so that the mean of z^2 goes to zero, which is
// where a proper signal has no image left. The update from sample n first reaches
// the products of sample n+6, and while hold is high the weight keeps its value,
// which keeps the real BPSK frame heads out of the average. After its first 16,384
// updates the loop steps four times slower.
module hfs_fe_iq
  import hfs_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  hfs_adc_t       in,
    input  logic           iq_enable,
    input  logic           hold,
    input  logic     [3:0] iq_step_shift,
    output hfs_adc_t       out
);

  localparam int unsigned W_W = 16;
  localparam int unsigned WACC_W = 32;
  localparam int unsigned PROD_W = W_W + ADC_W;
  localparam int unsigned CORR_W = PROD_W + 1;
  localparam int unsigned SUM_W = ADC_W + 2;
  localparam int unsigned SQUARE_W = 2 * ADC_W;
  localparam int unsigned GRAD_W = SQUARE_W + 1;
  localparam int unsigned UPDATE_W = WACC_W + 1;
  localparam int unsigned SETTLE_W = 14;

  function automatic logic signed [ADC_W-1:0] sat_adc(logic signed [SUM_W-1:0] value);
    logic signed [ADC_W-1:0] result;
    result = ADC_W'(value);
    if (value > SUM_W'(2 ** (ADC_W - 1) - 1)) begin
      result = {1'b0, {(ADC_W - 1) {1'b1}}};
    end else if (value < -SUM_W'(2 ** (ADC_W - 1))) begin
      result = {1'b1, {(ADC_W - 1) {1'b0}}};
    end
    return result;
  endfunction

  function automatic logic signed [WACC_W-1:0] clamp_acc(logic signed [UPDATE_W-1:0] value);
    logic signed [WACC_W-1:0] result;
    result = WACC_W'(value);
    if (value > UPDATE_W'(64'sd2147483647)) begin
      result = {1'b0, {(WACC_W - 1) {1'b1}}};
    end else if (value < -UPDATE_W'(64'sd2147483648)) begin
      result = {1'b1, {(WACC_W - 1) {1'b0}}};
    end
    return result;
  endfunction

  logic signed [WACC_W-1:0] weight_re_acc;
  logic signed [WACC_W-1:0] weight_im_acc;
  logic signed [   W_W-1:0] weight_re;
  logic signed [   W_W-1:0] weight_im;

  assign weight_re = weight_re_acc[WACC_W-1-:W_W];
  assign weight_im = weight_im_acc[WACC_W-1-:W_W];

  // Products of w and conj(y)
  logic signed [PROD_W-1:0] prod_rr;
  logic signed [PROD_W-1:0] prod_ii;
  logic signed [PROD_W-1:0] prod_ir;
  logic signed [PROD_W-1:0] prod_ri;
  hfs_adc_t                 delay_1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_rr <= '0;
      prod_ii <= '0;
      prod_ir <= '0;
      prod_ri <= '0;
      delay_1 <= '0;
    end else begin
      prod_rr <= weight_re * in.re;
      prod_ii <= weight_im * in.im;
      prod_ir <= weight_im * in.re;
      prod_ri <= weight_re * in.im;
      delay_1 <= in;
    end
  end

  // Correction terms with the rounding half added
  logic signed [CORR_W-1:0] corr_re;
  logic signed [CORR_W-1:0] corr_im;
  hfs_adc_t                 delay_2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_re <= '0;
      corr_im <= '0;
      delay_2 <= '0;
    end else begin
      corr_re <= CORR_W'(prod_rr) + CORR_W'(prod_ii) + CORR_W'(1 << 14);
      corr_im <= CORR_W'(prod_ir) - CORR_W'(prod_ri) + CORR_W'(1 << 14);
      delay_2 <= delay_1;
    end
  end

  // Corrected sample
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;

  assign sum_re = SUM_W'(delay_2.re) + SUM_W'(corr_re >>> 15);
  assign sum_im = SUM_W'(delay_2.im) + SUM_W'(corr_im >>> 15);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out <= '0;
    end else if (iq_enable) begin
      out.re <= sat_adc(sum_re);
      out.im <= sat_adc(sum_im);
    end else begin
      out <= delay_2;
    end
  end

  // Gradient z^2
  logic signed [SQUARE_W-1:0] square_re;
  logic signed [SQUARE_W-1:0] square_im;
  logic signed [SQUARE_W-1:0] product_ri;
  logic signed [  GRAD_W-1:0] grad_re;
  logic signed [  GRAD_W-1:0] grad_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_re  <= '0;
      square_im  <= '0;
      product_ri <= '0;
      grad_re    <= '0;
      grad_im    <= '0;
    end else begin
      square_re  <= out.re * out.re;
      square_im  <= out.im * out.im;
      product_ri <= out.re * out.im;
      grad_re    <= GRAD_W'(square_re) - GRAD_W'(square_im);
      grad_im    <= GRAD_W'(product_ri) <<< 1;
    end
  end

  // Step shift: the programmed one while the loop pulls in, two more once it has settled. On a
  // DTMB body the weight follows each frame's own data, and the slower step averages that out.
  logic [SETTLE_W:0] update_count;
  logic              settled;
  logic [       4:0] step_slow;
  logic [       3:0] step_shift;

  assign settled    = update_count[SETTLE_W];
  assign step_slow  = 5'(iq_step_shift) + 5'd2;
  assign step_shift = !settled ? iq_step_shift : (step_slow > 5'd15) ? 4'd15 : step_slow[3:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_count <= '0;
    end else if (!iq_enable) begin
      update_count <= '0;
    end else if (!hold && !settled) begin
      update_count <= update_count + 1'b1;
    end
  end

  // Weight update
  logic signed [UPDATE_W-1:0] update_re;
  logic signed [UPDATE_W-1:0] update_im;

  assign update_re = UPDATE_W'(weight_re_acc) - ((UPDATE_W'(grad_re) <<< 3) >>> step_shift);
  assign update_im = UPDATE_W'(weight_im_acc) - ((UPDATE_W'(grad_im) <<< 3) >>> step_shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_re_acc <= '0;
      weight_im_acc <= '0;
    end else if (!iq_enable) begin
      weight_re_acc <= '0;
      weight_im_acc <= '0;
    end else if (!hold) begin
      weight_re_acc <= clamp_acc(update_re);
      weight_im_acc <= clamp_acc(update_im);
    end
  end

`ifndef SYNTHESIS
  // Assertions
  logic                     was_held;
  logic signed [WACC_W-1:0] held_re;
  logic signed [WACC_W-1:0] held_im;
  logic        [SETTLE_W:0] held_count;

  always_ff @(posedge clk) begin
    was_held   <= iq_enable && hold;
    held_re    <= weight_re_acc;
    held_im    <= weight_im_acc;
    held_count <= update_count;
  end

  a_weight_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      was_held && iq_enable |-> weight_re_acc == held_re && weight_im_acc == held_im);

  a_count_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      was_held && iq_enable |-> update_count == held_count);

  a_step_not_faster :
  assert property (@(posedge clk) disable iff (!rst_n) step_shift >= iq_step_shift);

  // The weight stays well inside the accumulator, so the clamp never acts
  a_update_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      iq_enable && !hold |->
      update_re[UPDATE_W-1] == update_re[WACC_W-1] && update_im[UPDATE_W-1] == update_im[WACC_W-1]);
`endif

endmodule
