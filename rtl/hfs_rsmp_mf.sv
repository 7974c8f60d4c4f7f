// Folded symmetric matched filter of the resampler
//
// The filter always spans 129 half samples with its centre 64 back, and a shorter
// programmed filter gets zero coefficients outside it, so the delay never changes.
// Each of three lanes per component adds one symmetric pair and multiplies it by
// its coefficient per cycle, which covers the 65 products in 22 cycles. A new
// sample starts a fold at most every 25 cycles.
module hfs_rsmp_mf
  import hfs_pkg::*;
#(
    parameter hfs_cfg_t CFG = HFS_CFG_BUILD
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic      [    FIR_LEN_W-1:0]                 fir_taps,
    input  logic      [FIR_HALF_TAPS-1:0][FIR_COEF_W-1:0] fir_coef,
    input  logic                                          in_valid,
    input  hfs_cplx_t [ CFG.antennas-1:0]                 in_iq,
    input  logic                                          in_mark,
    output logic                                          in_take,
    output logic                                          out_valid,
    output hfs_cplx_t [ CFG.antennas-1:0]                 out_iq,
    output logic                                          out_mark
);

  localparam int unsigned ANTENNAS = CFG.antennas;
  localparam int unsigned SPAN = 2 * (FIR_HALF_TAPS - 1) + 1;
  localparam int unsigned CENTRE = FIR_HALF_TAPS - 1;
  localparam int unsigned LANES = 3;
  localparam int unsigned FOLD_CYCLES = 22;
  localparam int unsigned PERIOD = 25;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned DIST_W = 8;
  localparam int unsigned PAIR_W = IQ_W + 1;
  localparam int unsigned PROD_W = PAIR_W + FIR_COEF_W;
  localparam int unsigned ACC_W = PROD_W + 5;
  localparam int unsigned SUM_W = ACC_W + 2;
  localparam int unsigned SHIFT = FIR_COEF_W - 1;

  typedef struct packed {
    logic mark;
    hfs_cplx_t [ANTENNAS-1:0] iq;
  } entry_t;

  // Input register. The issuer keeps at most two samples between its issue and
  // the fold start, one in flight and one waiting here, which is all it takes
  // to run folds back to back.
  entry_t held_q;
  logic   held_valid_q;
  logic   start;

  assign in_take = start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
    end else if (in_valid) begin
      held_valid_q <= 1'b1;
    end else if (start) begin
      held_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      held_q <= '{mark: in_mark, iq: in_iq};
    end
  end

  // Fold control
  logic [COUNT_W-1:0] gap_q;
  logic               fold_active_q;
  logic [COUNT_W-1:0] fold_cycle_q;
  logic               fold_mark_q;

  assign start = held_valid_q && gap_q == COUNT_W'(PERIOD - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q         <= COUNT_W'(PERIOD - 1);
      fold_active_q <= 1'b0;
      fold_cycle_q  <= '0;
      fold_mark_q   <= 1'b0;
    end else begin
      if (start) begin
        gap_q <= '0;
      end else if (gap_q != COUNT_W'(PERIOD - 1)) begin
        gap_q <= gap_q + COUNT_W'(1);
      end

      if (start) begin
        fold_active_q <= 1'b1;
        fold_cycle_q  <= '0;
        fold_mark_q   <= held_q.mark;
      end else if (fold_active_q) begin
        fold_active_q <= fold_cycle_q != COUNT_W'(FOLD_CYCLES - 1);
        fold_cycle_q  <= fold_cycle_q + COUNT_W'(1);
      end
    end
  end

  // Filter history, flushed behind a marked sample. It is packed so that synthesis
  // builds the shift register from flops rather than from a memory.
  hfs_cplx_t [SPAN-1:0][ANTENNAS-1:0] history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < SPAN; k++) begin
        history_q[k] <= '0;
      end
    end else if (start) begin
      history_q[0] <= held_q.iq;
      for (int k = 1; k < SPAN; k++) begin
        history_q[k] <= held_q.mark ? '0 : history_q[k-1];
      end
    end
  end

  // Pipeline control: read, pre-add, multiply, accumulate, then three output stages
  logic [6:0] stage_valid_q;
  logic [2:0] stage_first_q;
  logic [6:0] stage_last_q;
  logic [6:0] stage_mark_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      stage_first_q <= '0;
      stage_last_q  <= '0;
      stage_mark_q  <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[5:0], fold_active_q};
      stage_first_q <= {stage_first_q[1:0], fold_active_q && fold_cycle_q == '0};
      stage_last_q <= {
        stage_last_q[5:0], fold_active_q && fold_cycle_q == COUNT_W'(FOLD_CYCLES - 1)
      };
      stage_mark_q <= {stage_mark_q[5:0], fold_mark_q};
    end
  end

  // Coefficients per lane
  logic        [    DIST_W-1:0] half_span;
  logic signed [FIR_COEF_W-1:0] coef_q    [LANES];
  logic        [     LANES-1:0] centre_q;

  assign half_span = (fir_taps >> 1) > DIST_W'(CENTRE) ? DIST_W'(CENTRE) : DIST_W'(fir_taps >> 1);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_coef
    logic signed [DIST_W-1:0] distance;

    assign distance = DIST_W'(CENTRE - FOLD_CYCLES * lane) - DIST_W'(fold_cycle_q);

    always_ff @(posedge clk) begin
      if (!distance[DIST_W-1] && distance <= $signed(half_span)) begin
        coef_q[lane] <= fir_coef[distance];
      end else begin
        coef_q[lane] <= '0;
      end
      centre_q[lane] <= distance == '0;
    end
  end

  // Lane datapath per antenna and component
  logic signed [LANES-1:0][ANTENNAS-1:0][1:0][ACC_W-1:0] acc_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [DIST_W-1:0] front_index;
    logic [DIST_W-1:0] back_index;

    assign front_index = DIST_W'(FOLD_CYCLES * lane) + DIST_W'(fold_cycle_q);
    assign back_index  = DIST_W'(SPAN - 1 - FOLD_CYCLES * lane) - DIST_W'(fold_cycle_q);

    for (genvar antenna = 0; antenna < ANTENNAS; antenna++) begin : g_antenna
      for (genvar part = 0; part < 2; part++) begin : g_part
        logic signed [      IQ_W-1:0] front_q;
        logic signed [      IQ_W-1:0] back_q;
        logic signed [    PAIR_W-1:0] pair_q;
        logic signed [    PROD_W-1:0] product_q;
        logic signed [FIR_COEF_W-1:0] coef_pair_q;

        always_ff @(posedge clk) begin
          if (part == 0) begin
            front_q <= history_q[front_index][antenna].re;
            back_q  <= history_q[back_index][antenna].re;
          end else begin
            front_q <= history_q[front_index][antenna].im;
            back_q  <= history_q[back_index][antenna].im;
          end

          // The centre tap is a single sample, not a pair
          pair_q      <= PAIR_W'(front_q) + (centre_q[lane] ? '0 : PAIR_W'(back_q));
          coef_pair_q <= coef_q[lane];
          product_q   <= pair_q * coef_pair_q;
        end

        // The first tap restarts every sum, yet the sums are reset all the same,
        // because the netlist feeds an unknown sum bit back into its own next value.
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            acc_q[lane][antenna][part] <= '0;
          end else if (stage_valid_q[2]) begin
            acc_q[lane][antenna][part] <= stage_first_q[2] ? ACC_W'(product_q) :
                acc_q[lane][antenna][part] + ACC_W'(product_q);
          end
        end
      end
    end
  end

  // Lane sum, rounding and saturation
  for (genvar antenna = 0; antenna < ANTENNAS; antenna++) begin : g_out
    for (genvar part = 0; part < 2; part++) begin : g_part
      logic signed [SUM_W-1:0] pair_sum_q;
      logic signed [ACC_W-1:0] last_lane_q;
      logic signed [SUM_W-1:0] total_q;
      logic signed [SUM_W-1:0] rounded;
      logic signed [ IQ_W-1:0] clipped;

      always_ff @(posedge clk) begin
        if (stage_last_q[3]) begin
          pair_sum_q <= SUM_W'($signed(
              acc_q[0][antenna][part]
          )) + SUM_W'($signed(
              acc_q[1][antenna][part]
          ));
          last_lane_q <= acc_q[2][antenna][part];
        end
        if (stage_last_q[4]) begin
          total_q <= pair_sum_q + SUM_W'(last_lane_q);
        end
      end

      assign rounded = (total_q + SUM_W'(1 << (SHIFT - 1))) >>> SHIFT;

      always_comb begin
        if (rounded > SUM_W'(32767)) begin
          clipped = 16'sh7fff;
        end else if (rounded < -SUM_W'(32768)) begin
          clipped = -16'sh8000;
        end else begin
          clipped = IQ_W'(rounded);
        end
      end

      always_ff @(posedge clk) begin
        if (stage_last_q[5]) begin
          if (part == 0) begin
            out_iq[antenna].re <= clipped;
          end else begin
            out_iq[antenna].im <= clipped;
          end
        end
      end
    end
  end

  assign out_valid = stage_valid_q[6] && stage_last_q[6];
  assign out_mark  = stage_mark_q[6];

`ifndef SYNTHESIS
  // The issuer reserves the input register for every sample it sends
  a_input_free :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !held_valid_q || start);

  // Folds never overlap
  a_fold_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !fold_active_q);
`endif

endmodule
