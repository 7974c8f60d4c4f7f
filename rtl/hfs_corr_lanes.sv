// Accumulator lanes of hfs_corr and the response beats of each block.
//
// Lane k takes the sample of step t with the chip of step t - k, so one chip
// shift register feeds all 24 lanes. A lane starts at its own first step and
// stops after L steps. Every lane keeps a second sum of the off-time samples
// with the same chips, the correlation half a symbol earlier. When the last
// sample of a block arrives the lanes are copied into a shadow set, which
// leaves as one beat per cycle while the next block accumulates.
module hfs_corr_lanes
  import hfs_pkg::*;
#(
    parameter  hfs_cfg_t    CFG             = HFS_CFG_BUILD,
    parameter  type         RSP_T           = hfs_corr_rsp_t,
    localparam int unsigned STEP_W          = LAG_W + 1,
    localparam int unsigned COUNT_W         = $clog2(CORR_LANES + 1),
    localparam int unsigned SAMPLE_ENERGY_W = 2 * IQ_W + 2
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              flush,
    input  logic        [         PN_LEN_W:0] seq_len,
    input  logic                              in_valid,
    input  logic signed [         STEP_W-1:0] in_step,
    input  logic                              in_chip,
    input  logic                              in_last,
    input  hfs_cplx_t   [   CFG.antennas-1:0] in_sample,
    input  hfs_cplx_t   [   CFG.antennas-1:0] in_half,
    input  logic        [SAMPLE_ENERGY_W-1:0] in_energy,
    input  hfs_pass_e                         block_pass,
    input  logic signed [          LAG_W-1:0] block_lag,
    input  logic        [        COUNT_W-1:0] block_count,
    input  logic        [    FRAME_IDX_W-1:0] block_frame,
    input  logic                              block_end,
    output logic                              rsp_valid,
    output RSP_T                              rsp,
    output hfs_acc_t    [   CFG.antennas-1:0] rsp_value
);

  localparam int unsigned ANT = CFG.antennas;
  localparam int unsigned LANES = CORR_LANES;
  localparam int unsigned SUM_W = CORR_ACC_W + 2;
  localparam int unsigned LANE_ENERGY_W = ENERGY_W + 2;
  localparam int unsigned INDEX_W = $clog2(LANES);

  typedef struct packed {
    logic signed [SUM_W-1:0] im;
    logic signed [SUM_W-1:0] re;
  } sum_t;

  // Chip history, one entry per lane after lane 0
  logic [LANES-2:0] chip_history;
  logic [LANES-2:0] live_history;
  logic [LANES-2:0] start_history;
  logic             in_live;
  logic             in_start;
  logic             lane_chip     [LANES];
  logic             lane_live     [LANES];
  logic             lane_start    [LANES];

  assign in_live  = (in_step <= STEP_W'(seq_len) - STEP_W'(1));
  assign in_start = (in_step == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chip_history  <= '0;
      live_history  <= '0;
      start_history <= '0;
    end else if (in_valid) begin
      chip_history  <= {chip_history[LANES-3:0], in_chip};
      start_history <= {start_history[LANES-3:0], in_start};
      if (in_start) begin
        live_history <= {{(LANES - 2) {1'b0}}, in_live};
      end else begin
        live_history <= {live_history[LANES-3:0], in_live};
      end
    end
  end

  for (genvar k = 0; k < LANES; k++) begin : g_lane_chip
    if (k == 0) begin : g_first
      assign lane_chip[k]  = in_chip;
      assign lane_live[k]  = in_live;
      assign lane_start[k] = in_start;
    end else begin : g_later
      assign lane_chip[k]  = chip_history[k-1];
      assign lane_live[k]  = live_history[k-1] && !in_start;
      assign lane_start[k] = start_history[k-1] && !in_start;
    end
  end

  // Lanes
  sum_t                     lane_sum        [LANES] [ANT];
  sum_t                     lane_next       [LANES] [ANT];
  sum_t                     half_sum        [LANES] [ANT];
  sum_t                     half_next       [LANES] [ANT];
  logic [LANE_ENERGY_W-1:0] lane_energy     [LANES];
  logic [LANE_ENERGY_W-1:0] lane_energy_next[LANES];

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    always_comb begin
      for (int a = 0; a < ANT; a++) begin
        sum_t term;
        sum_t half_term;
        term.re      = lane_chip[k] ? -SUM_W'(in_sample[a].re) : SUM_W'(in_sample[a].re);
        term.im      = lane_chip[k] ? -SUM_W'(in_sample[a].im) : SUM_W'(in_sample[a].im);
        half_term.re = lane_chip[k] ? -SUM_W'(in_half[a].re) : SUM_W'(in_half[a].re);
        half_term.im = lane_chip[k] ? -SUM_W'(in_half[a].im) : SUM_W'(in_half[a].im);
        if (!lane_live[k]) begin
          lane_next[k][a] = lane_sum[k][a];
          half_next[k][a] = half_sum[k][a];
        end else if (lane_start[k]) begin
          lane_next[k][a] = term;
          half_next[k][a] = half_term;
        end else begin
          lane_next[k][a].re = lane_sum[k][a].re + term.re;
          lane_next[k][a].im = lane_sum[k][a].im + term.im;
          half_next[k][a].re = half_sum[k][a].re + half_term.re;
          half_next[k][a].im = half_sum[k][a].im + half_term.im;
        end
      end

      if (!lane_live[k]) begin
        lane_energy_next[k] = lane_energy[k];
      end else if (lane_start[k]) begin
        lane_energy_next[k] = LANE_ENERGY_W'(in_energy);
      end else begin
        lane_energy_next[k] = lane_energy[k] + LANE_ENERGY_W'(in_energy);
      end
    end

    // Every lane starts its sums afresh, yet they are reset all the same, because
    // the netlist feeds each sum bit back into itself and keeps an unknown bit.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_sum[k]    <= '{default: '0};
        half_sum[k]    <= '{default: '0};
        lane_energy[k] <= '0;
      end else if (in_valid) begin
        lane_sum[k]    <= lane_next[k];
        half_sum[k]    <= half_next[k];
        lane_energy[k] <= lane_energy_next[k];
      end
    end
  end

  // Shadow set
  sum_t                            shadow_sum   [LANES] [ANT];
  sum_t                            shadow_half  [LANES] [ANT];
  logic        [LANE_ENERGY_W-1:0] shadow_energy[LANES];
  hfs_pass_e                       shadow_pass;
  logic signed [        LAG_W-1:0] shadow_lag;
  logic        [      COUNT_W-1:0] shadow_count;
  logic        [  FRAME_IDX_W-1:0] shadow_frame;
  logic                            shadow_end;
  logic                            emitting;
  logic        [      INDEX_W-1:0] emit_index;
  logic                            emit_final;

  assign emit_final = (COUNT_W'(emit_index) == shadow_count - 1'b1);

  always_ff @(posedge clk) begin
    if (in_valid && in_last) begin
      shadow_sum    <= lane_next;
      shadow_half   <= half_next;
      shadow_energy <= lane_energy_next;
      shadow_pass   <= block_pass;
      shadow_lag    <= block_lag;
      shadow_count  <= block_count;
      shadow_frame  <= block_frame;
      shadow_end    <= block_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emitting   <= 1'b0;
      emit_index <= '0;
    end else if (flush) begin
      emitting   <= 1'b0;
      emit_index <= '0;
    end else if (in_valid && in_last) begin
      emitting   <= 1'b1;
      emit_index <= '0;
    end else if (emitting) begin
      emitting   <= !emit_final;
      emit_index <= emit_index + 1'b1;
    end
  end

  // Response beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= emitting && !flush;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp       <= '0;
      rsp_value <= '0;
    end else if (emitting) begin
      rsp       <= '0;
      rsp.pass  <= shadow_pass;
      rsp.lag   <= shadow_lag + LAG_W'(emit_index);
      rsp.frame <= shadow_frame;
      rsp.last  <= shadow_end && emit_final;
      if ((shadow_pass == HFS_PASS_SEARCH) || (shadow_pass == HFS_PASS_TRACK)) begin
        rsp.energy <= saturate_energy(shadow_energy[emit_index]);
        for (int a = 0; a < ANT; a++) begin
          rsp.half[a].re <= saturate_value(shadow_half[emit_index][a].re);
          rsp.half[a].im <= saturate_value(shadow_half[emit_index][a].im);
        end
      end
      for (int a = 0; a < ANT; a++) begin
        rsp_value[a].re <= saturate_value(shadow_sum[emit_index][a].re);
        rsp_value[a].im <= saturate_value(shadow_sum[emit_index][a].im);
      end
    end
  end

  function automatic logic signed [CORR_ACC_W-1:0] saturate_value(logic signed [SUM_W-1:0] value);
    logic signed [CORR_ACC_W-1:0] result;
    result = CORR_ACC_W'(value);
    if (value > SUM_W'(2 ** (CORR_ACC_W - 1) - 1)) begin
      result = CORR_ACC_W'(2 ** (CORR_ACC_W - 1) - 1);
    end else if (value < -SUM_W'(2 ** (CORR_ACC_W - 1))) begin
      result = CORR_ACC_W'(-(2 ** (CORR_ACC_W - 1)));
    end
    return result;
  endfunction

  function automatic logic [ENERGY_W-1:0] saturate_energy(logic [LANE_ENERGY_W-1:0] value);
    logic [ENERGY_W-1:0] result;
    result = ENERGY_W'(value);
    if (value[LANE_ENERGY_W-1:ENERGY_W] != '0) begin
      result = '1;
    end
    return result;
  endfunction

`ifndef SYNTHESIS
  a_shadow_free :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      in_valid && in_last |-> !emitting || emit_final)
  else $error("hfs_corr_lanes block ended while the previous one was still leaving");

  a_half_only_sliding :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && (rsp.pass == HFS_PASS_COARSE || rsp.pass == HFS_PASS_CIR) |-> rsp.half == '0)
  else $error("hfs_corr_lanes half-symbol value on a coarse or CIR beat");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_last |-> (block_count != '0) && (block_count <= COUNT_W'(LANES)))
  else $error("hfs_corr_lanes block count out of range");
`endif

endmodule
