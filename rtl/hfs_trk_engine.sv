// Engine of hfs_trk with the shared CORDIC and divider.
//
// One sequential engine takes a coarse measurement, a peak report or a drift report, vectors it
// with the CORDIC, divides by the delay or distance, and marks the symbol index at which its
// update applies. The carrier and timing loops follow the engine state and hand their divider
// operands back from registers. The engine also keeps the values of the latest peak report and
// the frame-rate alias sums, the two vectors that it multiplies into a new report.
module hfs_trk_engine
  import hfs_pkg::*;
  import hfs_trk_pkg::*;
#(
    parameter hfs_cfg_t CFG = HFS_CFG_BUILD
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // The configuration and the symbol beat pass whole, and the engine reads its own fields
    input  hfs_trk_cfg_t                            cfg,
    input  hfs_sym_meta_t                           sym_meta,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                    sym_valid,
    input  hfs_coarse_meas_t                        held_coarse,
    input  hfs_peak_t                               held_peak,
    input  logic                                    take_coarse,
    input  logic                                    take_peak,
    input  logic                                    drift_valid,
    input  hfs_drift_t                              drift,
    input  logic                                    fine_ok,
    input  logic               [ TRK_DIVISOR_W-1:0] pair_distance,
    input  logic signed        [TRK_FINE_NUM_W-1:0] fine_num,
    input  logic                                    timing_run,
    input  logic                                    ted_zero,
    input  logic                                    ted_negative,
    input  logic               [TRK_DIVIDEND_W-1:0] ted_dividend,
    input  logic               [ TRK_DIVISOR_W-1:0] ted_divisor,
    input  logic                                    drift_pair,
    input  logic                                    rate_negative,
    input  logic               [TRK_DIVIDEND_W-1:0] rate_dividend,
    input  logic               [ TRK_DIVISOR_W-1:0] rate_divisor,
    output hfs_trk_engine_e                         engine,
    output hfs_trk_work_e                           work,
    output hfs_peak_t                               peak_q,
    output logic                                    cordic_out_valid,
    output logic signed        [       ANGLE_W-1:0] cordic_angle,
    output logic signed        [       ANGLE_W-1:0] angle,
    output logic               [TRK_DIVIDEND_W-1:0] quotient,
    output logic signed        [  TRK_DIVIDEND_W:0] signed_quotient,
    output logic               [     SYM_IDX_W-1:0] apply_at,
    output logic               [     SYM_IDX_W-1:0] latest,
    output logic               [     SYM_IDX_W-1:0] soonest,
    output logic                                    in_time,
    output logic                                    coarse_done,
    output hfs_coarse_result_t                      coarse_result,
    output logic                                    deadline_miss,
    output logic                                    deadline_error
);

  localparam int unsigned ANT = CFG.antennas;
  localparam int unsigned VEC_W = 24;
  localparam int unsigned VEC_LIMIT_W = 21;
  localparam int unsigned COUNT_W = $clog2(TRK_DIVIDEND_W + 1);
  localparam int unsigned CORDIC_LATENCY = VEC_W + 3;

  // Latest symbol index and the first index an update can still meet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latest  <= '0;
      soonest <= SYM_IDX_W'(1 + UPD_LEAD_SYMS);
    end else if (sym_valid) begin
      latest  <= sym_meta.idx;
      soonest <= sym_meta.idx + SYM_IDX_W'(1 + UPD_LEAD_SYMS);
    end
  end

  // Engine registers
  hfs_coarse_meas_t                         coarse_q;
  logic             [    TRK_ANTENNA_W-1:0] antenna;
  logic                                     last_antenna;
  logic signed      [           2*IQ_W-1:0] product_rr;
  logic signed      [           2*IQ_W-1:0] product_ii;
  logic signed      [           2*IQ_W-1:0] product_ri;
  logic signed      [           2*IQ_W-1:0] product_ir;
  logic signed      [      TRK_CROSS_W-1:0] vec_x;
  logic signed      [      TRK_CROSS_W-1:0] vec_y;
  logic             [   TRK_DIVIDEND_W-1:0] dividend;
  logic             [    TRK_DIVISOR_W-1:0] divisor;
  logic             [    TRK_DIVISOR_W-1:0] remainder;
  logic             [          COUNT_W-1:0] div_count;
  logic                                     negative;
  logic                                     alias_stage;
  logic                                     engine_timing;
  logic                                     engine_rate;
  logic                                     measure_carrier;
  hfs_acc_t         [     MAX_ANTENNAS-1:0] prev_value;

  // Frame-rate alias sums
  logic signed      [      TRK_CROSS_W-1:0] alias_x;
  logic signed      [      TRK_CROSS_W-1:0] alias_y;
  logic             [ TRK_ALIAS_SPAN_W-1:0] alias_span;
  logic             [TRK_ALIAS_COUNT_W-1:0] alias_reports;

  assign measure_carrier = (work == WORK_PEAK) || (work == WORK_DRIFT);
  assign last_antenna    = (32'(antenna) + 1 >= ANT);

  // Cross product of the earlier and the current value, summed over the antennas
  hfs_acc_t    [MAX_ANTENNAS-1:0] earlier;
  logic signed [ TRK_CROSS_W-1:0] cross_x;
  logic signed [ TRK_CROSS_W-1:0] cross_y;

  assign earlier = (work == WORK_ALIAS) ? peak_q.value_next : prev_value;
  assign cross_x = vec_x + TRK_CROSS_W'(product_rr) + TRK_CROSS_W'(product_ii);
  assign cross_y = vec_y + TRK_CROSS_W'(product_ri) - TRK_CROSS_W'(product_ir);

  // Registered, because the deadline test that follows is a 32-bit compare of its own
  always_ff @(posedge clk) begin
    apply_at <= ((work == WORK_COARSE || work == WORK_WRAP) ? coarse_q.last_idx : peak_q.last_idx)
        + SYM_IDX_W'(cfg.apply_offset);
  end
  assign in_time = ($signed(apply_at - latest - 1'b1) >= $signed(SYM_IDX_W'(UPD_LEAD_SYMS)));

  // Vector fits the CORDIC input range
  logic vec_fits;

  assign vec_fits = fits(vec_x) && fits(vec_y);

  function automatic logic fits(logic signed [TRK_CROSS_W-1:0] value);
    return (value >= -TRK_CROSS_W'(2 ** (VEC_LIMIT_W - 1)))
        && (value <= TRK_CROSS_W'(2 ** (VEC_LIMIT_W - 1) - 1));
  endfunction

  // Shared CORDIC, vectoring only
  logic                                       cordic_in_valid;
  logic signed [                   VEC_W-1:0] cordic_x;
  logic signed [                   VEC_W-1:0] cordic_y;
  logic                                       cordic_tag;
  logic        [$clog2(CORDIC_LATENCY+2)-1:0] cordic_wait;

  assign cordic_in_valid = (engine == ENG_NORMALIZE) && vec_fits;

  hfs_cordic #(
      .WIDTH  (VEC_W),
      .ANGLE_W(ANGLE_W)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cordic_in_valid),
      .in_vector(1'b1),
      .in_x     (VEC_W'(vec_x)),
      .in_y     (VEC_W'(vec_y)),
      .in_angle ('0),
      .in_tag   (1'b0),
      .out_valid(cordic_out_valid),
      .out_x    (cordic_x),
      .out_y    (cordic_y),
      .out_angle(cordic_angle),
      .out_tag  (cordic_tag)
  );

  // Alias sums, cleared by the move and under the hold, because the report that would restart
  // them can be ignored while the hold is set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alias_x       <= '0;
      alias_y       <= '0;
      alias_span    <= '0;
      alias_reports <= '0;
    end else if (cfg.nco_hold || (engine == ENG_ALIAS_APPLY)) begin
      alias_x       <= '0;
      alias_y       <= '0;
      alias_span    <= '0;
      alias_reports <= '0;
    end else if ((engine == ENG_ACCUMULATE) && last_antenna && (work == WORK_ALIAS)) begin
      alias_x       <= cross_x;
      alias_y       <= cross_y;
      alias_span    <= (peak_q.pair ? '0 : alias_span) + TRK_ALIAS_SPAN_W'(peak_q.head_len);
      alias_reports <= (peak_q.pair ? '0 : alias_reports) + 1'b1;
    end
  end

  // Restoring divider step
  logic [TRK_DIVISOR_W+1:0] trial;

  assign trial = {1'b0, remainder, dividend[TRK_DIVIDEND_W-1]} - {2'b0, divisor};

  // Engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine          <= ENG_IDLE;
      work            <= WORK_COARSE;
      alias_stage     <= '0;
      angle           <= '0;
      coarse_q        <= '0;
      coarse_result   <= '0;
      div_count       <= '0;
      dividend        <= '0;
      divisor         <= '0;
      negative        <= '0;
      peak_q          <= '0;
      product_ii      <= '0;
      product_ir      <= '0;
      product_ri      <= '0;
      product_rr      <= '0;
      quotient        <= '0;
      remainder       <= '0;
      signed_quotient <= '0;
      vec_x           <= '0;
      vec_y           <= '0;
      coarse_done     <= 1'b0;
      deadline_miss   <= 1'b0;
      deadline_error  <= 1'b0;
      cordic_wait     <= '0;
      antenna         <= '0;
      prev_value      <= '0;
    end else begin
      coarse_done   <= 1'b0;
      deadline_miss <= 1'b0;

      case (engine)
        ENG_IDLE: begin
          if (take_coarse) begin
            coarse_q <= held_coarse;
            if (cfg.nco_hold) begin
              coarse_done   <= 1'b1;
              coarse_result <= '{angle: '0, apply_at: '0, skipped: 1'b1};
            end else if (held_coarse.wrap) begin
              angle     <= '0;
              negative  <= held_coarse.down;
              dividend  <= TRK_DIVIDEND_W'(2 ** 31);
              divisor   <= TRK_DIVISOR_W'(held_coarse.delay);
              remainder <= '0;
              div_count <= '0;
              work      <= WORK_WRAP;
              engine    <= ENG_DIVIDE;
            end else begin
              work   <= WORK_COARSE;
              vec_x  <= TRK_CROSS_W'(held_coarse.re);
              vec_y  <= TRK_CROSS_W'(held_coarse.im);
              engine <= ENG_NORMALIZE;
            end
          end else if (take_peak && !cfg.nco_hold) begin
            work    <= held_peak.alias_pair ? WORK_ALIAS : WORK_PEAK;
            peak_q  <= held_peak;
            vec_x   <= (held_peak.alias_pair && !held_peak.pair) ? alias_x : '0;
            vec_y   <= (held_peak.alias_pair && !held_peak.pair) ? alias_y : '0;
            antenna <= '0;
            engine  <= ENG_FRESH_LEAD;
          end else if (drift_valid && !cfg.nco_hold) begin
            work            <= WORK_DRIFT;
            peak_q          <= '0;
            peak_q.pair     <= drift.locked;
            peak_q.pos      <= drift.pos;
            peak_q.pos_next <= drift.pos;
            peak_q.last_idx <= drift.last_idx;
            vec_x           <= TRK_CROSS_W'(drift.re);
            vec_y           <= TRK_CROSS_W'(drift.im);
            engine          <= ENG_FRESH_LEAD;
          end
        end

        // Freshness of the report for each loop, worked out by the loops
        ENG_FRESH_LEAD: begin
          engine <= ENG_FRESH_NEED;
        end

        ENG_FRESH_NEED: begin
          engine <= ENG_FRESH_TEST;
        end

        ENG_FRESH_TEST: begin
          engine <= ENG_PRODUCT;
        end

        ENG_PRODUCT: begin
          if ((work == WORK_DRIFT) && !fine_ok) begin
            engine <= ENG_DRIFT_DONE;
          end else if (work == WORK_DRIFT) begin
            engine <= ENG_NORMALIZE;
          end else if ((work == WORK_PEAK) && !fine_ok) begin
            engine <= ENG_TIMING;
          end else begin
            product_rr <= trk_short(earlier[antenna].re) * trk_short(peak_q.value[antenna].re);
            product_ii <= trk_short(earlier[antenna].im) * trk_short(peak_q.value[antenna].im);
            product_ri <= trk_short(earlier[antenna].re) * trk_short(peak_q.value[antenna].im);
            product_ir <= trk_short(earlier[antenna].im) * trk_short(peak_q.value[antenna].re);
            engine     <= ENG_ACCUMULATE;
          end
        end

        ENG_ACCUMULATE: begin
          vec_x <= cross_x;
          vec_y <= cross_y;
          if (last_antenna && (work == WORK_ALIAS)) begin
            engine <= peak_q.alias_last ? ENG_NORMALIZE : ENG_IDLE;
          end else if (last_antenna) begin
            engine <= ENG_NORMALIZE;
          end else begin
            antenna <= antenna + 1'b1;
            engine  <= ENG_PRODUCT;
          end
        end

        ENG_NORMALIZE: begin
          if (vec_fits) begin
            cordic_wait <= '0;
            engine      <= ENG_VECTOR;
          end else begin
            vec_x <= vec_x >>> 1;
            vec_y <= vec_y >>> 1;
          end
        end

        ENG_VECTOR: begin
          if (cordic_out_valid) begin
            angle    <= cordic_angle;
            negative <= cordic_angle[ANGLE_W-1];
            if (work == WORK_ALIAS) begin
              dividend <= TRK_DIVIDEND_W'(absolute(
                  cordic_angle
              )) * TRK_DIVIDEND_W'({peak_q.frame_len, 1'b0});
              alias_stage <= 1'b0;
            end else begin
              dividend <= TRK_DIVIDEND_W'(absolute(cordic_angle)) << 15;
              divisor  <= measure_carrier ? pair_distance : TRK_DIVISOR_W'(coarse_q.delay);
            end
            remainder <= '0;
            div_count <= '0;
            engine <= measure_carrier ? ENG_SPAN_PRODUCT
                : (work == WORK_ALIAS) ? ENG_ALIAS_SCALE : ENG_DIVIDE;
          end
        end

        // Heads of one check may have different spans, so the summed phase is divided by
        // their mean span
        ENG_ALIAS_SCALE: begin
          dividend <= dividend * TRK_DIVIDEND_W'(alias_reports);
          divisor  <= TRK_DIVISOR_W'(alias_span);
          engine   <= ENG_DIVIDE;
        end

        // Old word's share of the pair, formed in the carrier loop
        ENG_SPAN_PRODUCT: begin
          engine <= ENG_SPAN_SUM;
        end

        ENG_SPAN_SUM: begin
          engine <= ENG_SPAN_ADD;
        end

        ENG_SPAN_ADD: begin
          engine <= ENG_SPAN_ABS;
        end

        ENG_SPAN_ABS: begin
          negative <= fine_num[TRK_FINE_NUM_W-1];
          dividend <= TRK_DIVIDEND_W'(fine_num[TRK_FINE_NUM_W-1] ? -fine_num : fine_num);
          engine   <= ENG_DIVIDE;
        end

        ENG_DIVIDE: begin
          if (div_count == COUNT_W'(TRK_DIVIDEND_W)) begin
            signed_quotient <= negative ? -$signed({1'b0, quotient}) : $signed({1'b0, quotient});
            if (work == WORK_ALIAS) begin
              engine <= alias_stage ? ENG_ALIAS_APPLY : ENG_ALIAS_K;
            end else begin
              engine <= (work != WORK_PEAK || !engine_timing) ? ENG_CARRIER
                  : engine_rate ? ENG_TIMING_LEAD : ENG_TIMING_CLIP;
            end
          end else begin
            div_count <= div_count + 1'b1;
            dividend  <= dividend << 1;
            if (!trial[TRK_DIVISOR_W+1]) begin
              remainder <= trial[TRK_DIVISOR_W-1:0];
              quotient  <= {quotient[TRK_DIVIDEND_W-2:0], 1'b1};
            end else begin
              remainder <= {remainder[TRK_DIVISOR_W-2:0], dividend[TRK_DIVIDEND_W-1]};
              quotient  <= {quotient[TRK_DIVIDEND_W-2:0], 1'b0};
            end
          end
        end

        ENG_CARRIER: begin
          if (!in_time) begin
            deadline_miss  <= 1'b1;
            deadline_error <= 1'b1;
          end
          if (work == WORK_PEAK) begin
            engine <= ENG_TIMING;
          end else if (work == WORK_DRIFT) begin
            engine <= ENG_DRIFT_DONE;
          end else begin
            coarse_done            <= 1'b1;
            coarse_result.angle    <= angle;
            coarse_result.apply_at <= apply_at;
            coarse_result.skipped  <= !in_time;
            engine                 <= ENG_IDLE;
          end
        end

        ENG_TIMING: begin
          antenna <= '0;
          engine  <= timing_run ? ENG_TIMING_PRODUCT : ENG_FINISH;
        end

        ENG_TIMING_PRODUCT: begin
          engine <= ENG_TIMING_SUM;
        end

        ENG_TIMING_SUM: begin
          if (last_antenna) begin
            engine <= ENG_TIMING_MAGNITUDE;
          end else begin
            antenna <= antenna + 1'b1;
            engine  <= ENG_TIMING_PRODUCT;
          end
        end

        // The timing loop registers the divider operands
        ENG_TIMING_MAGNITUDE: begin
          engine <= ENG_TIMING_DIVIDEND;
        end

        ENG_TIMING_DIVIDEND: begin
          engine <= ENG_TIMING_SETUP;
        end

        ENG_TIMING_SETUP: begin
          if (ted_zero) begin
            signed_quotient <= '0;
            engine          <= ENG_TIMING_CLIP;
          end else begin
            negative  <= ted_negative;
            dividend  <= ted_dividend;
            divisor   <= ted_divisor;
            remainder <= '0;
            div_count <= '0;
            engine    <= ENG_DIVIDE;
          end
        end

        ENG_TIMING_CLIP: begin
          engine <= ENG_TIMING_SQUARE;
        end

        // Reading corrected for the curve of the detector
        ENG_TIMING_SQUARE: begin
          engine <= ENG_TIMING_CUBE;
        end

        ENG_TIMING_CUBE: begin
          engine <= ENG_TIMING_FIFTH;
        end

        ENG_TIMING_FIFTH: begin
          engine <= ENG_TIMING_LINEAR;
        end

        ENG_TIMING_LINEAR: begin
          engine <= drift_pair ? ENG_TIMING_DRIFT : ENG_TIMING_GAIN;
        end

        // Drift over the pair of reports, divided by their distance
        ENG_TIMING_DRIFT: begin
          engine <= ENG_TIMING_RATE;
        end

        ENG_TIMING_RATE: begin
          negative  <= rate_negative;
          dividend  <= rate_dividend;
          divisor   <= rate_divisor;
          remainder <= '0;
          div_count <= '0;
          engine    <= ENG_DIVIDE;
        end

        ENG_TIMING_LEAD: begin
          engine <= ENG_TIMING_SCALE;
        end

        ENG_TIMING_SCALE: begin
          engine <= ENG_TIMING_GAIN;
        end

        ENG_TIMING_GAIN: begin
          engine <= ENG_TIMING_APPLY;
        end

        ENG_TIMING_APPLY: begin
          if (!in_time) begin
            deadline_miss  <= 1'b1;
            deadline_error <= 1'b1;
          end
          engine <= ENG_FINISH;
        end

        ENG_ALIAS_K: begin
          dividend    <= TRK_DIVIDEND_W'(2 ** 31);
          divisor     <= TRK_DIVISOR_W'(peak_q.frame_len);
          remainder   <= '0;
          div_count   <= '0;
          alias_stage <= 1'b1;
          engine      <= ENG_DIVIDE;
        end

        // A late alias move is issued at the soonest index instead of being skipped, because
        // without it the relock lands on the same alias. A move behind a waiting carrier update
        // is kept back in the carrier loop.
        ENG_ALIAS_APPLY: begin
          engine <= ENG_IDLE;
        end

        ENG_DRIFT_DONE: begin
          engine <= ENG_IDLE;
        end

        ENG_FINISH: begin
          prev_value <= peak_q.value_next;
          engine     <= ENG_IDLE;
        end

        default: begin
          engine <= ENG_IDLE;
        end
      endcase

      if (engine == ENG_VECTOR) begin
        cordic_wait <= cordic_wait + 1'b1;
      end
    end
  end

  // The divider serves the timing error once the carrier part is done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_timing <= 1'b0;
    end else if (engine == ENG_TIMING) begin
      engine_timing <= 1'b1;
    end else if (engine == ENG_IDLE) begin
      engine_timing <= 1'b0;
    end
  end

  // The second division of a timing update is the drift rate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_rate <= 1'b0;
    end else if (engine == ENG_TIMING_RATE) begin
      engine_rate <= 1'b1;
    end else if (engine == ENG_IDLE) begin
      engine_rate <= 1'b0;
    end
  end

  function automatic logic [ANGLE_W:0] absolute(logic signed [ANGLE_W-1:0] value);
    return (value < 0) ?
        (ANGLE_W + 1)'(-$signed({value[ANGLE_W-1], value})) : (ANGLE_W + 1)'(value);
  endfunction

`ifndef SYNTHESIS
  a_cordic_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine == ENG_VECTOR |-> cordic_wait <= ($bits(
      cordic_wait
  ))'(CORDIC_LATENCY + 1))
  else $error("hfs_trk_engine CORDIC result did not arrive");

  a_divisor_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) engine == ENG_DIVIDE |-> divisor != '0)
  else $error("hfs_trk_engine divide by zero");
`endif

endmodule
