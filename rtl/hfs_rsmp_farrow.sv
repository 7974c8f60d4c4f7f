// Cubic Lagrange Farrow interpolator for a group of real components
//
// We evaluate the Lagrange cubic on taps x[n-1] to x[n+2] by Horner's rule with
// every coefficient scaled by 6, so the coefficients are exact integers and the
// division by 6 becomes one constant multiply at the end. Every component of the
// group shares the fractional delay mu, and the tag travels with the data through
// the nine stages, each of which holds one multiply or one add.
module hfs_rsmp_farrow
  import hfs_pkg::*;
#(
    parameter  int unsigned LANES = 2,
    parameter  type         tag_t = logic,
    localparam int unsigned MU_W  = 16,
    localparam int unsigned OUT_W = IQ_W
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_valid,
    input  logic signed [LANES-1:0][ADC_W-1:0] in_a,
    input  logic signed [LANES-1:0][ADC_W-1:0] in_b,
    input  logic signed [LANES-1:0][ADC_W-1:0] in_c,
    input  logic signed [LANES-1:0][ADC_W-1:0] in_d,
    input  logic        [ MU_W-1:0]            in_mu,
    input  tag_t                               in_tag,
    output logic                               out_valid,
    output logic signed [LANES-1:0][OUT_W-1:0] out_y,
    output tag_t                               out_tag
);

  localparam int unsigned DIFF_W = ADC_W + 3;
  localparam int unsigned COEF_W = ADC_W + 4;
  localparam int unsigned V2_W = ADC_W + 7;
  localparam int unsigned V1_W = ADC_W + 8;
  localparam int unsigned V0_W = ADC_W + 7;
  localparam int unsigned SIXTH_W = 16;
  localparam int unsigned T_W = ADC_W + 22;
  localparam logic signed [SIXTH_W-1:0] SIXTH = 16'sd10923;
  localparam int unsigned STAGES = 9;
  localparam logic signed [17:0] ROUND_HALF = 18'sh04000;

  // Valid and tag chain
  logic [STAGES-1:0] valid_q;
  tag_t              tag_q   [STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_q[0] <= in_tag;
    for (int i = 1; i < STAGES; i++) begin
      tag_q[i] <= tag_q[i-1];
    end
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_tag   = tag_q[STAGES-1];

  // Fractional delay, aligned to each multiply
  logic [MU_W-1:0] mu_q[6];

  always_ff @(posedge clk) begin
    mu_q[0] <= in_mu;
    for (int i = 1; i < 6; i++) begin
      mu_q[i] <= mu_q[i-1];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // Stage 1: tap differences
    logic signed [DIFF_W-1:0] edge_diff_q;
    logic signed [DIFF_W-1:0] inner_diff_q;
    logic signed [DIFF_W-1:0] curve_q;
    logic signed [DIFF_W-1:0] lead_q;
    logic signed [DIFF_W-1:0] trail_q;
    logic signed [ ADC_W-1:0] centre_q     [8];
    logic signed [ ADC_W-1:0] tap_a;
    logic signed [ ADC_W-1:0] tap_b;
    logic signed [ ADC_W-1:0] tap_c;
    logic signed [ ADC_W-1:0] tap_d;

    assign tap_a = in_a[lane];
    assign tap_b = in_b[lane];
    assign tap_c = in_c[lane];
    assign tap_d = in_d[lane];

    always_ff @(posedge clk) begin
      edge_diff_q  <= DIFF_W'(tap_d) - DIFF_W'(tap_a);
      inner_diff_q <= DIFF_W'(tap_b) - DIFF_W'(tap_c);
      curve_q      <= DIFF_W'(tap_a) + DIFF_W'(tap_c) - (DIFF_W'(tap_b) <<< 1);
      lead_q       <= (DIFF_W'(tap_c) <<< 1) - DIFF_W'(tap_b);
      trail_q      <= (DIFF_W'(tap_a) <<< 1) + DIFF_W'(tap_d);
      centre_q[0]  <= tap_b;
      for (int i = 1; i < 8; i++) begin
        centre_q[i] <= centre_q[i-1];
      end
    end

    // Stage 2: coefficients times 6
    logic signed [COEF_W-1:0] d3_q;
    logic signed [COEF_W-1:0] d2_q [2];
    logic signed [COEF_W-1:0] d1_q [4];

    always_ff @(posedge clk) begin
      d3_q    <= COEF_W'(edge_diff_q) + COEF_W'(inner_diff_q) + (COEF_W'(inner_diff_q) <<< 1);
      d2_q[0] <= COEF_W'(curve_q) + (COEF_W'(curve_q) <<< 1);
      d1_q[0] <= COEF_W'(lead_q) + (COEF_W'(lead_q) <<< 1) - COEF_W'(trail_q);
      d2_q[1] <= d2_q[0];
      for (int i = 1; i < 4; i++) begin
        d1_q[i] <= d1_q[i-1];
      end
    end

    // Stages 3 to 6: Horner steps
    logic signed [MU_W+COEF_W:0] m_d3_q;
    logic signed [     V2_W-1:0] v2_q;
    logic signed [  MU_W+V2_W:0] m_v2_q;
    logic signed [     V1_W-1:0] v1_q;

    always_ff @(posedge clk) begin
      m_d3_q <= $signed({1'b0, mu_q[1]}) * d3_q;
      v2_q   <= (V2_W'(d2_q[1]) <<< 2) + V2_W'(m_d3_q >>> 14);
      m_v2_q <= $signed({1'b0, mu_q[3]}) * v2_q;
      v1_q   <= (V1_W'(d1_q[3]) <<< 2) + V1_W'(m_v2_q >>> 16);
    end

    // Stages 7 to 9: last Horner product, division by 6, rounding
    logic signed [MU_W+V1_W:0] m_v1_q;
    logic signed [    T_W-1:0] sixth_q;
    logic signed [    T_W-1:0] sum;

    always_ff @(posedge clk) begin
      m_v1_q  <= $signed({1'b0, mu_q[5]}) * v1_q;
      sixth_q <= V0_W'(m_v1_q >>> 16) * SIXTH;
    end

    // The rounding constant sits below the shifted centre tap, so it costs no adder.
    assign sum = T_W'($signed({centre_q[7], ROUND_HALF})) + sixth_q;

    always_ff @(posedge clk) begin
      out_y[lane] <= OUT_W'(sum >>> 15);
    end

`ifndef SYNTHESIS
    // Lagrange overshoot bound
    a_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[STAGES-2] |-> (sum >>> 15) < T_W'(20500) && (sum >>> 15) > -T_W'(20500));
`endif
  end

endmodule
