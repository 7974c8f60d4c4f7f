// Beat power and threshold tests of hfs_acq, four register stages deep
module hfs_acq_metric
  import hfs_pkg::*;
#(
    parameter  hfs_cfg_t    CFG   = HFS_CFG_BUILD,
    parameter  type         RSP_T = hfs_corr_rsp_t,
    localparam int unsigned AVG_W = ENERGY_W
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        flush,
    input  logic     [    PN_DEG_W-1:0] degree,
    input  logic     [             7:0] eta,
    input  logic     [             7:0] floor_ratio,
    input  logic     [             7:0] path_ratio,
    input  logic     [       AVG_W-1:0] path_level,
    input  logic     [       AVG_W-1:0] peak_level,
    input  logic                        in_valid,
    input  RSP_T                        in_rsp,
    input  hfs_acc_t [CFG.antennas-1:0] in_value,
    output logic                        out_valid,
    output RSP_T                        out_rsp,
    output hfs_acc_t [CFG.antennas-1:0] out_value,
    output logic     [PEAK_POWER_W-1:0] out_power,
    output logic                        out_pass_eta,
    output logic                        out_pass_floor,
    output logic                        out_pass_path,
    output logic                        out_pass_adapt
);

  localparam int unsigned ANT = CFG.antennas;
  localparam int unsigned PART_W = 2 * IQ_W;
  localparam int unsigned EQ_W = ENERGY_W - 16;
  localparam int unsigned LEQ_W = EQ_W + PN_MAX_DEG + 1;
  localparam int unsigned TEST_W = PEAK_POWER_W + 8;
  localparam int unsigned PATH_W = AVG_W + 8;
  localparam int unsigned DEPTH = 4;

  // Beat fields along the stages
  logic     [DEPTH-1:0] valid;
  RSP_T                 rsp_stage  [DEPTH];
  hfs_acc_t [  ANT-1:0] value_stage[DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else if (flush) begin
      valid <= '0;
    end else begin
      valid <= {valid[DEPTH-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    rsp_stage[0]   <= in_rsp;
    value_stage[0] <= in_value;
    for (int s = 1; s < DEPTH; s++) begin
      rsp_stage[s]   <= rsp_stage[s-1];
      value_stage[s] <= value_stage[s-1];
    end
  end

  // Stage 1: squares and the L E term
  logic [PART_W-1:0] square_re  [ANT];
  logic [PART_W-1:0] square_im  [ANT];
  logic [  EQ_W-1:0] energy_q;
  logic [ LEQ_W-1:0] len_energy;

  assign energy_q = EQ_W'(in_rsp.energy >> 16);

  always_ff @(posedge clk) begin
    for (int a = 0; a < ANT; a++) begin
      square_re[a] <= PART_W'(short16(in_value[a].re) * short16(in_value[a].re));
      square_im[a] <= PART_W'(short16(in_value[a].im) * short16(in_value[a].im));
    end
    len_energy <= (LEQ_W'(energy_q) << ((degree == PN_DEG_W'(8)) ? 8 : 9)) - LEQ_W'(energy_q);
  end

  function automatic logic signed [IQ_W-1:0] short16(logic signed [CORR_ACC_W-1:0] value);
    return IQ_W'(value >>> (CORR_ACC_W - IQ_W));
  endfunction

  // The ratios come straight from the configuration and are registered before their
  // multiplies, which keeps the input ports off the product paths.
  logic [7:0] eta_q;
  logic [7:0] floor_ratio_q;
  logic [7:0] path_ratio_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eta_q         <= '0;
      floor_ratio_q <= '0;
      path_ratio_q  <= '0;
    end else begin
      eta_q         <= eta;
      floor_ratio_q <= floor_ratio;
      path_ratio_q  <= path_ratio;
    end
  end

  // Stage 2: antenna powers and threshold products
  logic [  PART_W:0] antenna_power[ANT];
  logic [TEST_W-1:0] eta_level;
  logic [TEST_W-1:0] floor_level;
  logic [PATH_W-1:0] path_test;

  always_ff @(posedge clk) begin
    for (int a = 0; a < ANT; a++) begin
      antenna_power[a] <= (PART_W + 1)'(square_re[a]) + (PART_W + 1)'(square_im[a]);
    end
    eta_level   <= TEST_W'(eta_q) * TEST_W'(len_energy);
    floor_level <= TEST_W'(floor_ratio_q) * TEST_W'(len_energy);
    path_test   <= PATH_W'(path_ratio_q) * PATH_W'(path_level);
  end

  // Stage 3: beat power
  logic [PEAK_POWER_W-1:0] power;
  logic [      TEST_W-1:0] eta_level3;
  logic [      TEST_W-1:0] floor_level3;
  logic [      PATH_W-1:0] path_test3;

  always_ff @(posedge clk) begin
    power        <= total_power();
    eta_level3   <= eta_level;
    floor_level3 <= floor_level;
    path_test3   <= path_test;
  end

  function automatic logic [PEAK_POWER_W-1:0] total_power();
    logic [PEAK_POWER_W-1:0] total = '0;
    for (int a = 0; a < ANT; a++) begin
      total += PEAK_POWER_W'(antenna_power[a]);
    end
    return total;
  endfunction

  // Stage 4: comparisons
  logic [TEST_W-1:0] scaled_power;
  logic [PATH_W-1:0] scaled_path_power;

  assign scaled_power      = TEST_W'(power) << 8;
  assign scaled_path_power = PATH_W'(power) << 8;

  always_ff @(posedge clk) begin
    out_power      <= power;
    out_pass_eta   <= (scaled_power >= eta_level3);
    out_pass_floor <= (scaled_power >= floor_level3);
    out_pass_path  <= (scaled_path_power >= path_test3);
    out_pass_adapt <= ((AVG_W + 2)'(power) << 2) >= (AVG_W + 2)'(peak_level);
  end

  assign out_valid = valid[DEPTH-1];
  assign out_rsp   = rsp_stage[DEPTH-1];
  assign out_value = value_stage[DEPTH-1];

`ifndef SYNTHESIS
  a_energy_in_search :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && (in_rsp.pass == HFS_PASS_COARSE) |-> in_rsp.energy == '0)
  else $error("hfs_acq_metric coarse beat carries energy");
`endif

endmodule
