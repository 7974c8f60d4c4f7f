// Half-band anti-alias filter at the input rate, ahead of the Farrow interpolator.
//
// Without it the cubic Farrow folds the noise between 11.15 and 15.2 MHz onto
// the signal band. Eleven taps with constant coefficients (in 2^-12) take one
// popped word per cycle per antenna through a five-stage pipeline. A break
// word clears the history, so nothing before a break reaches a later output.
module hfs_rsmp_aa
  import hfs_pkg::*;
#(
    parameter int unsigned ANTENNAS = 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic                    in_brk,
    input  hfs_adc_t [ANTENNAS-1:0] in_iq,
    output logic                    out_valid,
    output logic                    out_brk,
    output hfs_adc_t [ANTENNAS-1:0] out_iq
);

  localparam int unsigned LANES = 2 * ANTENNAS;
  localparam int unsigned TAPS = 11;
  localparam int unsigned STAGES = 5;
  localparam int unsigned COEF_FRAC = 12;
  localparam int unsigned PAIR_W = ADC_W + 1;
  localparam int unsigned PRODUCT_W = PAIR_W + 12;
  localparam int unsigned SUM_W = PRODUCT_W + 2;
  localparam logic signed [12:0] COEF_1 = 13'sd1236;
  localparam logic signed [12:0] COEF_3 = -13'sd262;
  localparam logic signed [12:0] COEF_5 = 13'sd53;

  // Valid and break along the pipeline
  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0] brk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      brk_q   <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
      brk_q   <= {brk_q[STAGES-2:0], in_valid && in_brk};
    end
  end

  // History, newest first
  logic signed [LANES-1:0][ADC_W-1:0] sample;
  logic signed [ TAPS-1:0][ADC_W-1:0] history_q[LANES];

  always_comb begin
    for (int a = 0; a < ANTENNAS; a++) begin
      sample[2*a]   = in_iq[a].re;
      sample[2*a+1] = in_iq[a].im;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        history_q[l] <= '0;
      end
    end else if (in_valid) begin
      for (int l = 0; l < LANES; l++) begin
        history_q[l][0] <= sample[l];
        for (int k = 1; k < TAPS; k++) begin
          history_q[l][k] <= in_brk ? '0 : history_q[l][k-1];
        end
      end
    end
  end

  // Symmetric pairs
  logic signed [LANES-1:0][PAIR_W-1:0] pair_1_q;
  logic signed [LANES-1:0][PAIR_W-1:0] pair_3_q;
  logic signed [LANES-1:0][PAIR_W-1:0] pair_5_q;
  logic signed [LANES-1:0][ ADC_W-1:0] centre_q;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int l = 0; l < LANES; l++) begin
        pair_1_q[l] <= PAIR_W'($signed(history_q[l][4])) + PAIR_W'($signed(history_q[l][6]));
        pair_3_q[l] <= PAIR_W'($signed(history_q[l][2])) + PAIR_W'($signed(history_q[l][8]));
        pair_5_q[l] <= PAIR_W'($signed(history_q[l][0])) + PAIR_W'($signed(history_q[l][10]));
        centre_q[l] <= history_q[l][5];
      end
    end
  end

  // Products
  logic signed [LANES-1:0][PRODUCT_W-1:0] product_1_q;
  logic signed [LANES-1:0][PRODUCT_W-1:0] product_3_q;
  logic signed [LANES-1:0][PRODUCT_W-1:0] product_5_q;
  logic signed [LANES-1:0][PRODUCT_W-1:0] product_centre_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int l = 0; l < LANES; l++) begin
        product_1_q[l]      <= PRODUCT_W'($signed(pair_1_q[l])) * PRODUCT_W'(COEF_1);
        product_3_q[l]      <= PRODUCT_W'($signed(pair_3_q[l])) * PRODUCT_W'(COEF_3);
        product_5_q[l]      <= PRODUCT_W'($signed(pair_5_q[l])) * PRODUCT_W'(COEF_5);
        product_centre_q[l] <= PRODUCT_W'($signed(centre_q[l])) <<< (COEF_FRAC - 1);
      end
    end
  end

  // Sum, with the rounding half in the centre term
  logic signed [LANES-1:0][SUM_W-1:0] partial_a_q;
  logic signed [LANES-1:0][SUM_W-1:0] partial_b_q;
  logic signed [LANES-1:0][SUM_W-1:0] total_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int l = 0; l < LANES; l++) begin
        partial_a_q[l] <= SUM_W'($signed(product_1_q[l])) + SUM_W'($signed(product_3_q[l]));
        partial_b_q[l] <= SUM_W'($signed(
            product_5_q[l]
        )) + SUM_W'($signed(
            product_centre_q[l]
        )) + SUM_W'(2 ** (COEF_FRAC - 1));
      end
    end
    if (valid_q[3]) begin
      for (int l = 0; l < LANES; l++) begin
        total_q[l] <= $signed(partial_a_q[l]) + $signed(partial_b_q[l]);
      end
    end
  end

  // Round and saturate to the ADC word
  logic signed [LANES-1:0][SUM_W-COEF_FRAC-1:0] scaled;
  logic signed [LANES-1:0][          ADC_W-1:0] result_q;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      scaled[l] = (SUM_W - COEF_FRAC)'($signed(total_q[l]) >>> COEF_FRAC);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      for (int l = 0; l < LANES; l++) begin
        if ($signed(scaled[l]) > $signed((SUM_W - COEF_FRAC)'(2 ** (ADC_W - 1) - 1))) begin
          result_q[l] <= ADC_W'(2 ** (ADC_W - 1) - 1);
        end else if ($signed(scaled[l]) < -$signed((SUM_W - COEF_FRAC)'(2 ** (ADC_W - 1)))) begin
          result_q[l] <= ADC_W'(-(2 ** (ADC_W - 1)));
        end else begin
          result_q[l] <= ADC_W'(scaled[l]);
        end
      end
    end
  end

  // Output one cycle after the last stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_brk   <= 1'b0;
    end else begin
      out_valid <= valid_q[STAGES-1];
      out_brk   <= brk_q[STAGES-1];
    end
  end

  always_comb begin
    for (int a = 0; a < ANTENNAS; a++) begin
      out_iq[a].re = result_q[2*a];
      out_iq[a].im = result_q[2*a+1];
    end
  end

`ifndef SYNTHESIS
  a_brk_follows_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_brk |-> out_valid)
  else $error("hfs_rsmp_aa break without a word");
`endif

endmodule
