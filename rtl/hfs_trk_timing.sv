// Sample-timing loop of hfs_trk: half-symbol early-late error, PI gains and the timing update.
//
// The engine of hfs_trk steps through the timing states after the carrier part of a peak
// report. We form Re(conj(R0) (Rlate - Rearly)) over the antennas, hand it with the on-time
// power to the shared divider, and turn the clipped quotient into a phase step and an integral
// update. The first timing updates after reset or a coarse correction run at full gain: the very
// first one only aligns the phase, and the others set the integral from the drift between two
// measured peaks, whole symbols included, which takes a second pass through the divider. A
// drift pair reads the error through the inverse of the detector's S-curve, because near half a
// symbol the plain reading is 0.05 symbol off, which is 12 ppm over one frame.
module hfs_trk_timing
  import hfs_pkg::*;
  import hfs_trk_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // The configuration and the report pass whole, and the timing loop reads its own fields
    input  hfs_trk_cfg_t                         cfg,
    input  hfs_peak_t                            peak_q,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            [        TNCO_W-1:0] tnco_nominal,
    input  hfs_trk_engine_e                      engine,
    input  logic                                 take_coarse,
    input  logic signed     [  TRK_DIVIDEND_W:0] signed_quotient,
    input  logic            [     SYM_IDX_W-1:0] apply_at,
    input  logic                                 in_time,
    output logic                                 timing_run,
    output logic                                 ted_zero,
    output logic                                 ted_negative,
    output logic            [TRK_DIVIDEND_W-1:0] ted_dividend,
    output logic            [ TRK_DIVISOR_W-1:0] ted_divisor,
    output logic                                 drift_pair,
    output logic                                 rate_negative,
    output logic            [TRK_DIVIDEND_W-1:0] rate_dividend,
    output logic            [ TRK_DIVISOR_W-1:0] rate_divisor,
    output logic                                 tnco_valid,
    output hfs_tnco_upd_t                        tnco_upd,
    output logic signed     [        TNCO_W-1:0] timing_integral
);

  // Early and late values lie half a symbol off the lag, so the detector gain is 1 / |p'(1/2)|
  // of the raised-cosine pulse, in units of 2^-15
  localparam int unsigned TED_GAIN = 25721;
  localparam int unsigned SHORT_W = 16;
  localparam int unsigned TIMING_NUM_W = 2 * IQ_W + 4;
  localparam int unsigned WIDE_W = 2;
  localparam int unsigned WIDE_TIMING_REPORTS = 3;

  // Drift pairs: slack on the frame distance in symbols, and the widths of the drift m
  // (2^-16 symbol), the rate q (2^-32 symbol per symbol), the lead and the step's share
  localparam int unsigned PAIR_SLACK = 3;
  localparam int unsigned PAIR_SPAN_W = 16;
  localparam int unsigned DRIFT_W = 19;
  localparam int unsigned RATE_W = 24;
  localparam int unsigned LEAD_LEN_W = 13;
  localparam int unsigned LEAD_W = 21;
  localparam int unsigned STEP_SHARE_W = 16;
  localparam int unsigned NOMINAL_HIGH_W = 16;
  localparam int unsigned ERROR_SUM_W = LEAD_W + 1;

  // A drift pair takes the reading back through the curve of the detector, which reads 0.617
  // symbol at tau = 0.5, with tau = w - 11/16 w^3 + 1/2 w^5. The reading w is clipped at 0.625
  // symbol, and its powers are in 2^-16 symbol.
  localparam int unsigned WIDE_READ_W = 17;
  localparam int unsigned WIDE_READ_MAX = 40960;
  localparam int unsigned SQUARE_W = 15;
  localparam int unsigned CUBE_W = 15;
  localparam int unsigned FIFTH_W = 14;
  localparam int unsigned CUBE_MUL = 11;
  localparam int unsigned CUBE_SHIFT = 4;
  localparam int unsigned LINEAR_W = WIDE_READ_W + 1;

  logic                            timing_applied;
  logic        [    SYM_IDX_W-1:0] timing_applied_at;
  logic        [    SYM_IDX_W-1:0] timing_lead;
  logic        [       WIDE_W-1:0] timing_wide_left;
  logic        [              4:0] kp_shift;
  logic        [              4:0] ki_shift;
  logic signed [ TIMING_NUM_W-1:0] timing_num;
  logic        [TRK_ANTENNA_W-1:0] operand_antenna;
  logic signed [         IQ_W-1:0] value_re;
  logic signed [         IQ_W-1:0] value_im;
  logic signed [           IQ_W:0] spread_re;
  logic signed [           IQ_W:0] spread_im;
  logic signed [         2*IQ_W:0] timing_part_re;
  logic signed [         2*IQ_W:0] timing_part_im;
  logic signed [        ANGLE_W:0] timing_error;
  logic signed [       TNCO_W-1:0] integral_q;
  logic signed [    TNCO_FRAC_W:0] phase_step;
  logic signed [ ERROR_SUM_W+15:0] proportional;
  logic signed [       TNCO_W-1:0] integral_next;
  logic                            wide_report;

  // Reference report of the drift pair, and the latest update's step and lead
  logic                            reference_valid;
  logic        [    SYM_IDX_W-1:0] reference_pos;
  logic signed [     LINEAR_W-1:0] reference_delta;
  logic signed [ STEP_SHARE_W-1:0] applied_step;
  logic signed [       LEAD_W-1:0] applied_lead;
  logic        [    SYM_IDX_W-1:0] pair_span;
  logic        [    SYM_IDX_W-1:0] since_reference;
  logic        [    SYM_IDX_W-1:0] reference_distance;
  logic signed [    SYM_IDX_W-1:0] pair_offset;
  logic signed [         LEAD_W:0] step_share;
  logic signed [       LEAD_W+1:0] pair_carry;
  logic signed [    SYM_IDX_W-1:0] drift_base;
  logic signed [    SYM_IDX_W-1:0] drift_raw;
  logic        [    SYM_IDX_W-1:0] lead_raw;
  logic        [   LEAD_LEN_W-1:0] lead_len;
  logic signed [       RATE_W-1:0] rate;
  logic signed [       RATE_W-1:0] integral_step;
  logic signed [       LEAD_W-1:0] lead;
  logic        [      DRIFT_W-2:0] drift_magnitude;
  logic signed [  WIDE_READ_W-1:0] reading_wide;
  logic        [     SQUARE_W-1:0] reading_square;
  logic signed [       CUBE_W-1:0] reading_cube;
  logic signed [      FIFTH_W-1:0] reading_fifth;
  logic signed [     LINEAR_W-1:0] reading;

  // Error operands, both shifted so that the power fits 16 bits. Every divider operand leaves
  // this module from a register, because the engine loads it in the same cycle.
  logic        [              5:0] power_top;
  logic        [              5:0] power_shift;
  logic        [      SHORT_W-1:0] power_on;
  logic signed [ TIMING_NUM_W-1:0] timing_num_short;
  logic        [ TIMING_NUM_W-1:0] ted_magnitude;

  always_comb begin
    power_top = '0;
    for (int b = SHORT_W; b < PEAK_POWER_W; b++) begin
      if (peak_q.on_time[b]) begin
        power_top = 6'(b - SHORT_W + 1);
      end
    end
  end

  assign power_on         = SHORT_W'(peak_q.on_time >> power_shift);
  assign timing_num_short = timing_num >>> power_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_shift   <= '0;
      ted_zero      <= 1'b0;
      ted_divisor   <= '0;
      ted_negative  <= 1'b0;
      ted_magnitude <= '0;
      ted_dividend  <= '0;
    end else begin
      case (engine)
        ENG_TIMING: begin
          power_shift <= power_top;
        end

        ENG_TIMING_PRODUCT: begin
          ted_zero    <= (power_on == '0);
          ted_divisor <= TRK_DIVISOR_W'(power_on);
        end

        ENG_TIMING_MAGNITUDE: begin
          ted_negative  <= timing_num_short[TIMING_NUM_W-1];
          ted_magnitude <= absolute_num(timing_num_short);
        end

        ENG_TIMING_DIVIDEND: begin
          ted_dividend <= TRK_DIVIDEND_W'(ted_magnitude) * TRK_DIVIDEND_W'(TED_GAIN);
        end

        default: begin
        end
      endcase
    end
  end

  // The nominal rate is registered before the rate add, because the port arrives late in the
  // cycle. It changes only with a register commit, long before a report can use it.
  logic [TNCO_W-1:0] nominal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nominal_q <= '0;
    end else begin
      nominal_q <= tnco_nominal;
    end
  end

  // Full gain while settling. The shifts are registered to keep the configuration port off the
  // barrel shifters, and the count changes many cycles before the next report uses them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kp_shift <= '0;
      ki_shift <= '0;
    end else begin
      kp_shift <= (timing_wide_left != '0) ? '0 : 5'(cfg.kp_shift);
      ki_shift <= 5'(cfg.ki_shift);
    end
  end

  // Loop terms from the registered error, one stage ahead of the rate add. The lead is 0 unless
  // the report closes a drift pair.
  logic                          settled;
  logic                          aligning;
  logic signed [ERROR_SUM_W-1:0] error_sum;

  assign settled   = (timing_wide_left == '0);
  assign aligning  = (timing_wide_left == WIDE_W'(WIDE_TIMING_REPORTS));
  assign error_sum = ERROR_SUM_W'(drift_pair ? reading : timing_error) + ERROR_SUM_W'(lead);

  always_comb begin
    integral_next = timing_integral + TNCO_W'(($signed(TNCO_W'(timing_error)) <<< 14) >>> ki_shift);
    proportional = ($signed((ERROR_SUM_W + 16)'(error_sum)) <<< 15) >>> kp_shift;
  end

  // Drift operands of the divider, the magnitude clipped below 2^18
  always_comb begin
    drift_magnitude = (DRIFT_W - 1)'(absolute_drift(drift_raw));
    if (absolute_drift(drift_raw) > SYM_IDX_W'(2 ** (DRIFT_W - 1) - 1)) begin
      drift_magnitude = (DRIFT_W - 1)'(2 ** (DRIFT_W - 1) - 1);
    end
  end

  assign rate_negative = drift_raw[SYM_IDX_W-1];
  assign rate_dividend = TRK_DIVIDEND_W'(drift_magnitude) << 16;
  assign rate_divisor  = TRK_DIVISOR_W'(pair_span);

  // Rate times the nominal rate's upper half, and times the symbols until the step applies
  logic signed [RATE_W+NOMINAL_HIGH_W:0] integral_product;
  logic signed [    RATE_W+LEAD_LEN_W:0] lead_product;

  assign integral_product = (RATE_W + NOMINAL_HIGH_W + 1)'(rate) * $signed(
      (RATE_W + NOMINAL_HIGH_W + 1)'({1'b0, nominal_q[TNCO_W-1-:NOMINAL_HIGH_W]})
  );
  assign lead_product = (RATE_W + LEAD_LEN_W + 1)'(rate) * $signed(
      (RATE_W + LEAD_LEN_W + 1)'({1'b0, lead_len})
  );

  // A pair lies within a few symbols of its nominal distance and joins two reports that both
  // read the timing
  logic pair_near;
  logic pair_allowed;

  assign pair_near = (pair_offset >= -$signed(
      SYM_IDX_W'(PAIR_SLACK)
  )) && (pair_offset <= $signed(
      SYM_IDX_W'(PAIR_SLACK)
  ));
  assign pair_allowed = !settled && !aligning && reference_valid && peak_q.pair && wide_report
      && (peak_q.on_time != '0) && (pair_span[SYM_IDX_W-1:PAIR_SPAN_W] == '0)
      && (pair_span != '0);

  // A confirmation report carries no neighbours and does not use up a settling step
  assign wide_report = (peak_q.early != '0) || (peak_q.late != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_integral    <= '0;
      timing_applied     <= 1'b0;
      timing_applied_at  <= '0;
      timing_lead        <= '0;
      timing_run         <= 1'b0;
      timing_wide_left   <= WIDE_W'(WIDE_TIMING_REPORTS);
      timing_num         <= '0;
      operand_antenna    <= '0;
      value_re           <= '0;
      value_im           <= '0;
      spread_re          <= '0;
      spread_im          <= '0;
      timing_part_re     <= '0;
      timing_part_im     <= '0;
      timing_error       <= '0;
      integral_q         <= '0;
      phase_step         <= '0;
      tnco_valid         <= 1'b0;
      tnco_upd           <= '0;
      reference_valid    <= 1'b0;
      reference_pos      <= '0;
      reference_delta    <= '0;
      applied_step       <= '0;
      applied_lead       <= '0;
      pair_span          <= '0;
      since_reference    <= '0;
      reference_distance <= '0;
      pair_offset        <= '0;
      step_share         <= '0;
      pair_carry         <= '0;
      drift_pair         <= 1'b0;
      drift_base         <= '0;
      drift_raw          <= '0;
      lead_raw           <= '0;
      lead_len           <= '0;
      rate               <= '0;
      integral_step      <= '0;
      lead               <= '0;
      reading_wide       <= '0;
      reading_square     <= '0;
      reading_cube       <= '0;
      reading_fifth      <= '0;
      reading            <= '0;
    end else begin
      tnco_valid <= 1'b0;

      case (engine)
        ENG_IDLE: begin
          if (take_coarse && !cfg.nco_hold) begin
            timing_wide_left <= WIDE_W'(WIDE_TIMING_REPORTS);
            reference_valid  <= 1'b0;
          end
        end

        ENG_FRESH_LEAD: begin
          timing_lead <= peak_q.pos - timing_applied_at;
        end

        ENG_FRESH_TEST: begin
          timing_run <= cfg.timing_enable &&
              (!timing_applied || ($signed(timing_lead) >= $signed(SYM_IDX_W'(TRK_SETTLE_SYMS))));
        end

        // An unpaired report opens a new search, after a loss or a head-mode commit, so it aligns
        // the phase again and leaves the integral alone
        ENG_TIMING: begin
          operand_antenna    <= TRK_ANTENNA_W'(1);
          value_re           <= trk_short(peak_q.value[0].re);
          value_im           <= trk_short(peak_q.value[0].im);
          spread_re          <= spread(peak_q.value_late[0].re, peak_q.value_early[0].re);
          spread_im          <= spread(peak_q.value_late[0].im, peak_q.value_early[0].im);
          timing_num         <= '0;
          pair_span          <= peak_q.pos - reference_pos;
          since_reference    <= timing_applied_at - reference_pos;
          lead_raw           <= apply_at - peak_q.pos;
          drift_pair         <= 1'b0;
          lead               <= '0;
          reference_distance <= reference_distance + SYM_IDX_W'(peak_q.distance);
          if (!peak_q.pair) begin
            timing_wide_left <= WIDE_W'(WIDE_TIMING_REPORTS);
          end
          if (!peak_q.pair || (peak_q.distance == '0)) begin
            reference_valid <= 1'b0;
          end
        end

        ENG_TIMING_PRODUCT: begin
          pair_offset    <= pair_span - reference_distance;
          step_share     <= (LEAD_W + 1)'(applied_step) - (LEAD_W + 1)'(applied_lead);
          timing_part_re <= (2 * IQ_W + 1)'(value_re) * (2 * IQ_W + 1)'(spread_re);
          timing_part_im <= (2 * IQ_W + 1)'(value_im) * (2 * IQ_W + 1)'(spread_im);
        end

        ENG_TIMING_SUM: begin
          timing_num <= timing_num + TIMING_NUM_W'(timing_part_re) + TIMING_NUM_W'(timing_part_im);

          // The next antenna's operands are picked a cycle ahead of their product, which keeps
          // the antenna multiplexer and the spread out of the multiplier stage
          if (32'(operand_antenna) < MAX_ANTENNAS) begin
            operand_antenna <= operand_antenna + 1'b1;
            value_re <= trk_short(peak_q.value[operand_antenna].re);
            value_im <= trk_short(peak_q.value[operand_antenna].im);
            spread_re <= spread(
                peak_q.value_late[operand_antenna].re, peak_q.value_early[operand_antenna].re
            );
            spread_im <= spread(
                peak_q.value_late[operand_antenna].im, peak_q.value_early[operand_antenna].im
            );
          end
          drift_pair <= pair_allowed && pair_near;
          if (timing_applied && ($signed(since_reference) > 0)) begin
            pair_carry <= (LEAD_W + 2)'(step_share) - (LEAD_W + 2)'(reference_delta);
          end else begin
            pair_carry <= -(LEAD_W + 2)'(reference_delta);
          end
        end

        ENG_TIMING_SETUP: begin
          drift_base <= (pair_offset <<< 16) + SYM_IDX_W'(pair_carry);
        end

        ENG_TIMING_SQUARE: begin
          reading_square <= SQUARE_W'(((2 * WIDE_READ_W)'(reading_wide) * (2 * WIDE_READ_W)'(reading_wide)) >> 16);
        end

        ENG_TIMING_CUBE: begin
          reading_cube <= CUBE_W'(((SQUARE_W + WIDE_READ_W + 1)'($signed({1'b0, reading_square})) *
                                   (SQUARE_W + WIDE_READ_W + 1)'(reading_wide)) >>> 16);
        end

        ENG_TIMING_FIFTH: begin
          reading_fifth <= FIFTH_W'(((SQUARE_W + CUBE_W + 1)'($signed({1'b0, reading_square})) *
                                     (SQUARE_W + CUBE_W + 1)'(reading_cube)) >>> 16);
        end

        ENG_TIMING_LINEAR: begin
          reading <= LINEAR_W'(reading_wide) - LINEAR_W
              '(((CUBE_W + 4)'(reading_cube) * $signed((CUBE_W + 4)'(CUBE_MUL))) >>> CUBE_SHIFT) +
              LINEAR_W'(reading_fifth >>> 1);
        end

        ENG_TIMING_DRIFT: begin
          drift_raw <= drift_base + SYM_IDX_W'(reading);
        end

        ENG_TIMING_LEAD: begin
          rate <= clip_rate(signed_quotient);
          lead_len <= ($signed(
              lead_raw
          ) < 0) ? '0 : (lead_raw > SYM_IDX_W'(2 ** LEAD_LEN_W - 1)) ?
              LEAD_LEN_W'(2 ** LEAD_LEN_W - 1) : LEAD_LEN_W'(lead_raw);
        end

        ENG_TIMING_SCALE: begin
          integral_step <= RATE_W'(integral_product >>> 16);
          lead          <= LEAD_W'(lead_product >>> 16);
        end

        ENG_TIMING_CLIP: begin
          if (signed_quotient > $signed((TRK_DIVIDEND_W + 1)'(WIDE_READ_MAX))) begin
            reading_wide <= WIDE_READ_W'(WIDE_READ_MAX);
          end else if (signed_quotient < -$signed((TRK_DIVIDEND_W + 1)'(WIDE_READ_MAX))) begin
            reading_wide <= -WIDE_READ_W'(WIDE_READ_MAX);
          end else begin
            reading_wide <= WIDE_READ_W'(signed_quotient);
          end
          if (signed_quotient > (TRK_DIVIDEND_W + 1)'(32767)) begin
            timing_error <= (ANGLE_W + 1)'(32767);
          end else if (signed_quotient < -(TRK_DIVIDEND_W + 1)'(32767)) begin
            timing_error <= -(ANGLE_W + 1)'(32767);
          end else begin
            timing_error <= (ANGLE_W + 1)'(signed_quotient);
          end
        end

        // The first measurement after reset or a coarse correction aligns the phase only, and
        // a full-gain report without a drift pair leaves the integral alone as well
        ENG_TIMING_GAIN: begin
          if (drift_pair) begin
            integral_q <= timing_integral + TNCO_W'(integral_step);
          end else if (settled) begin
            integral_q <= integral_next;
          end else begin
            integral_q <= timing_integral;
          end
          if (proportional > (ERROR_SUM_W + 16)'(2 ** TNCO_FRAC_W - 1)) begin
            phase_step <= (TNCO_FRAC_W + 1)'(2 ** TNCO_FRAC_W - 1);
          end else if (proportional < -(ERROR_SUM_W + 16)'(2 ** TNCO_FRAC_W)) begin
            phase_step <= -(TNCO_FRAC_W + 1)'(2 ** TNCO_FRAC_W);
          end else begin
            phase_step <= (TNCO_FRAC_W + 1)'(proportional);
          end
        end

        // Every measured report becomes the reference, whether its update goes out or not
        ENG_TIMING_APPLY: begin
          reference_valid <= (peak_q.pos_next == peak_q.pos) && wide_report
              && (peak_q.on_time != '0);
          reference_pos <= peak_q.pos;
          reference_distance <= '0;
          reference_delta <= reading;
          if (in_time) begin
            applied_step        <= STEP_SHARE_W'(phase_step >>> 15);
            applied_lead        <= lead;
            timing_integral     <= integral_q;
            tnco_valid          <= 1'b1;
            tnco_upd.rate       <= nominal_q + TNCO_W'(integral_q);
            tnco_upd.phase_step <= phase_step;
            tnco_upd.apply_at   <= apply_at;
            timing_applied      <= 1'b1;
            timing_applied_at   <= apply_at;
            if (wide_report && (timing_wide_left != '0)) begin
              timing_wide_left <= timing_wide_left - 1'b1;
            end
          end
        end

        default: begin
        end
      endcase
    end
  end

  function automatic logic signed [IQ_W:0] spread(logic signed [CORR_ACC_W-1:0] late_value,
                                                  logic signed [CORR_ACC_W-1:0] early_value);
    return (IQ_W + 1)'(trk_short(late_value)) - (IQ_W + 1)'(trk_short(early_value));
  endfunction

  function automatic logic [SYM_IDX_W-1:0] absolute_drift(logic signed [SYM_IDX_W-1:0] value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic logic signed [RATE_W-1:0] clip_rate(logic signed [TRK_DIVIDEND_W:0] value);
    if (value > (TRK_DIVIDEND_W + 1)'(2 ** (RATE_W - 1) - 1)) begin
      return RATE_W'(2 ** (RATE_W - 1) - 1);
    end else if (value < -(TRK_DIVIDEND_W + 1)'(2 ** (RATE_W - 1) - 1)) begin
      return -RATE_W'(2 ** (RATE_W - 1) - 1);
    end
    return RATE_W'(value);
  endfunction

  function automatic logic [TIMING_NUM_W-1:0] absolute_num(logic signed [TIMING_NUM_W-1:0] value);
    return (value < 0) ? -value : value;
  endfunction

`ifndef SYNTHESIS
  a_update_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      tnco_valid |-> timing_applied && (timing_applied_at == tnco_upd.apply_at))
  else $error("hfs_trk_timing issued an update without marking where it applies");

  a_integral_on_update :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      timing_integral
  ) |-> $past(
      engine == ENG_TIMING_APPLY && in_time
  ))
  else $error("hfs_trk_timing integral moved without an update");

  a_pair_at_full_gain :
  assert property (@(posedge clk) disable iff (!rst_n)
      (engine == ENG_TIMING_GAIN) && drift_pair |-> (timing_wide_left != '0) && !aligning)
  else $error("hfs_trk_timing closed a drift pair outside the full-gain updates");

  a_operands_ready :
  assert property (@(posedge clk) disable iff (!rst_n) engine == ENG_TIMING_SETUP |-> $past(
      engine
  ) == ENG_TIMING_DIVIDEND)
  else $error("hfs_trk_timing handed over the error before its operands were registered");

  a_lead_of_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      (engine == ENG_TIMING_GAIN) && !drift_pair |-> (lead == '0))
  else $error("hfs_trk_timing carries a lead without a drift pair");
`endif

endmodule
