// Carrier and timing loops, sole owner of the NCO control words.
//
// One sequential engine takes a coarse measurement, a peak report or a drift
// report, vectors it with the shared CORDIC, divides by the delay or distance,
// and issues the NCO update for the symbol index at which it applies. A
// measurement that arrives while the engine is busy waits in a slot of its
// kind, and the slots are served in arrival order. After reset or a coarse
// correction the first peak reports run both loops at full gain, then the
// configured gains take over, and once settled the carrier loop narrows. In
// lock the carrier loop follows the drift reports of the channel estimate,
// which weigh every path by its power. An update that would reach the NCO too
// late is dropped with the sticky deadline error.
module hfs_trk
  import hfs_pkg::*;
#(
    parameter hfs_cfg_t CFG = HFS_CFG_BUILD
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  hfs_trk_cfg_t                    cfg,
    input  logic               [TNCO_W-1:0] tnco_nominal,
    input  logic                            sym_valid,
    input  hfs_sym_meta_t                   sym_meta,
    input  logic                            coarse_valid,
    input  hfs_coarse_meas_t                coarse,
    output logic                            coarse_done,
    output hfs_coarse_result_t              coarse_result,
    input  logic                            peak_valid,
    input  hfs_peak_t                       peak,
    input  logic                            drift_valid,
    output logic                            drift_ready,
    input  hfs_drift_t                      drift,
    output logic                            busy,
    output logic                            cnco_valid,
    output hfs_cnco_upd_t                   cnco_upd,
    output logic                            tnco_valid,
    output hfs_tnco_upd_t                   tnco_upd,
    output hfs_trk_status_t                 status,
    output logic                            deadline_miss,
    output logic                            deadline_error,
    output logic                            report_lost
);

  localparam int unsigned ANT = CFG.antennas;
  localparam int unsigned VEC_W = 24;
  localparam int unsigned VEC_LIMIT_W = 21;
  localparam int unsigned CROSS_W = 2 * IQ_W + 6;
  localparam int unsigned DIVIDEND_W = 37;
  // Early and late values lie half a symbol off the lag, so the detector gain is 1 / |p'(1/2)|
  // of the raised-cosine pulse, in units of 2^-15
  localparam int unsigned TED_GAIN = 25721;
  localparam int unsigned DIVISOR_W = 19;
  localparam int unsigned COUNT_W = $clog2(DIVIDEND_W + 1);
  localparam int unsigned SHORT_W = 16;
  localparam int unsigned MAX_DISTANCE = 8191;
  localparam int unsigned CORDIC_LATENCY = VEC_W + 3;
  localparam int unsigned WIDE_W = 2;
  localparam int unsigned WIDE_FINE_REPORTS = 2;
  localparam int unsigned WIDE_KI_SHIFT = 12;
  localparam int unsigned NARROW_W = 4;
  localparam int unsigned WIDE_TIMING_REPORTS = 3;
  localparam int unsigned SETTLE_SYMS = 64;
  localparam int unsigned WIDE_ANGLE = 2 ** (ANGLE_W - 2);
  localparam int unsigned SPAN_W = 13;
  localparam int unsigned CHANGE_W = 24;
  localparam int unsigned SPAN_TERM_W = SPAN_W + CHANGE_W + 1;
  localparam int unsigned FINE_NUM_W = SPAN_TERM_W + 1;

  typedef enum logic [4:0] {
    ENG_IDLE,
    ENG_PRODUCT,
    ENG_ACCUMULATE,
    ENG_NORMALIZE,
    ENG_VECTOR,
    ENG_DIVIDE,
    ENG_CARRIER,
    ENG_TIMING,
    ENG_TIMING_APPLY,
    ENG_FINISH,
    ENG_ALIAS_K,
    ENG_ALIAS_APPLY,
    ENG_TIMING_PRODUCT,
    ENG_TIMING_SUM,
    ENG_TIMING_SETUP,
    ENG_TIMING_CLIP,
    ENG_TIMING_GAIN,
    ENG_FRESH_LEAD,
    ENG_FRESH_NEED,
    ENG_FRESH_TEST,
    ENG_SPAN_PRODUCT,
    ENG_SPAN_SUM,
    ENG_SPAN_ADD,
    ENG_SPAN_ABS,
    ENG_ALIAS_SCALE,
    ENG_DRIFT_DONE
  } engine_e;

  typedef enum logic [2:0] {
    WORK_COARSE,
    WORK_WRAP,
    WORK_PEAK,
    WORK_ALIAS,
    WORK_DRIFT
  } work_e;

  // Latest symbol index
  logic [SYM_IDX_W-1:0] latest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latest <= '0;
    end else if (sym_valid) begin
      latest <= sym_meta.idx;
    end
  end

  // Measurements waiting for the engine, one slot of each kind
  engine_e          engine;
  logic             held_coarse_valid;
  hfs_coarse_meas_t held_coarse;
  logic             held_peak_valid;
  hfs_peak_t        held_peak;
  logic             peak_first;
  logic             take_coarse;
  logic             take_peak;
  logic             coarse_room;
  logic             peak_room;

  // A peak and a coarse measurement of the same cycle are served peak first
  assign take_coarse = (engine == ENG_IDLE) && held_coarse_valid && !(held_peak_valid && peak_first);
  assign take_peak = (engine == ENG_IDLE) && held_peak_valid && !take_coarse;
  assign drift_ready = (engine == ENG_IDLE) && !held_coarse_valid && !held_peak_valid;
  assign coarse_room = !held_coarse_valid || take_coarse;
  assign peak_room = !held_peak_valid || take_peak;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_coarse_valid <= 1'b0;
      held_coarse       <= '0;
      held_peak_valid   <= 1'b0;
      held_peak         <= '0;
      peak_first        <= 1'b0;
      report_lost       <= 1'b0;
    end else begin
      report_lost <= (coarse_valid && !coarse_room) || (peak_valid && !peak_room);

      if (take_coarse) begin
        held_coarse_valid <= 1'b0;
      end
      if (coarse_valid && coarse_room) begin
        held_coarse_valid <= 1'b1;
        held_coarse       <= coarse;
      end

      if (take_peak) begin
        held_peak_valid <= 1'b0;
      end
      if (peak_valid && peak_room) begin
        held_peak_valid <= 1'b1;
        held_peak       <= peak;
      end

      if (peak_valid && peak_room) begin
        peak_first <= coarse_valid && coarse_room;
      end else if (coarse_valid && coarse_room) begin
        peak_first <= 1'b1;
      end
    end
  end

  // Loop state
  logic signed      [                CNCO_W-1:0] carrier_word;
  logic signed      [                CNCO_W-1:0] carrier_before;
  logic signed      [                TNCO_W-1:0] timing_integral;
  logic                                          have_prev;
  hfs_acc_t         [          MAX_ANTENNAS-1:0] prev_value;
  logic             [             SYM_IDX_W-1:0] prev_pos;
  logic                                          hold_sent;
  logic             [                WIDE_W-1:0] fine_wide_left;
  logic             [                WIDE_W-1:0] timing_wide_left;
  logic             [              NARROW_W-1:0] settled_updates;
  logic                                          narrow;

  // Where the latest update of each loop applies, and whether a report is measured after it
  logic                                          carrier_applied;
  logic             [             SYM_IDX_W-1:0] carrier_applied_at;
  logic                                          timing_applied;
  logic             [             SYM_IDX_W-1:0] timing_applied_at;
  logic             [             SYM_IDX_W-1:0] carrier_lead;
  logic             [             SYM_IDX_W-1:0] timing_lead;
  logic                                          fine_fresh;
  logic                                          carrier_wide;
  logic                                          timing_fresh;

  // Kept drift report. While drift reports arrive in lock the peak pairs leave the carrier alone.
  logic                                          have_drift;
  logic                                          drift_locked;
  logic             [             SYM_IDX_W-1:0] drift_pos;
  logic             [             SYM_IDX_W-1:0] drift_age;
  logic                                          drift_active;
  logic                                          drift_started;
  logic                                          drift_first;
  logic             [             SYM_IDX_W-1:0] pair_start;
  logic                                          measure_carrier;


  // Part of the pair distance that ran under the word before the latest carrier update
  logic             [             SYM_IDX_W-1:0] carrier_span;
  logic signed      [                CNCO_W-1:0] carrier_change;
  logic             [                SPAN_W-1:0] span;
  logic signed      [              CHANGE_W-1:0] change;
  logic signed      [           SPAN_TERM_W-1:0] span_low;
  logic signed      [           SPAN_TERM_W-1:0] span_high;
  logic signed      [           SPAN_TERM_W-1:0] span_term;
  logic signed      [            FINE_NUM_W-1:0] fine_num;

  // Engine registers
  work_e                                         work;
  hfs_coarse_meas_t                              coarse_q;
  hfs_peak_t                                     peak_q;
  logic             [             SYM_IDX_W-1:0] apply_at;
  logic             [$clog2(MAX_ANTENNAS+1)-1:0] antenna;
  logic signed      [                2*IQ_W-1:0] product_rr;
  logic signed      [                2*IQ_W-1:0] product_ii;
  logic signed      [                2*IQ_W-1:0] product_ri;
  logic signed      [                2*IQ_W-1:0] product_ir;
  logic signed      [               CROSS_W-1:0] vec_x;
  logic signed      [               CROSS_W-1:0] vec_y;
  logic signed      [               ANGLE_W-1:0] angle;
  logic             [            DIVIDEND_W-1:0] dividend;
  logic             [             DIVISOR_W-1:0] divisor;
  logic             [             DIVISOR_W-1:0] remainder;
  logic             [            DIVIDEND_W-1:0] quotient;
  logic             [               COUNT_W-1:0] div_count;
  logic                                          negative;
  logic             [             SYM_IDX_W-1:0] distance;
  logic                                          fine_ok;
  logic                                          in_time;
  logic                                          engine_timing;

  assign pair_start      = (work == WORK_DRIFT) ? drift_pos : prev_pos;
  assign measure_carrier = (work == WORK_PEAK) || (work == WORK_DRIFT);
  assign drift_first     = (work == WORK_DRIFT) && !drift_started;

  // Frame-rate alias: sum over heads, multiple of the frame rate and its carrier step
  localparam int unsigned ALIAS_K_W = 5;
  localparam int unsigned ALIAS_COUNT_W = 3;
  localparam int unsigned ALIAS_SPAN_W = HEAD_LEN_W + 1 + ALIAS_COUNT_W;
  logic        [ ALIAS_SPAN_W-1:0] alias_span;
  logic        [ALIAS_COUNT_W-1:0] alias_reports;
  logic signed [      CROSS_W-1:0] alias_x;
  logic signed [      CROSS_W-1:0] alias_y;
  logic                            alias_stage;
  logic        [    ALIAS_K_W-1:0] alias_multiple;
  logic signed [       CNCO_W-1:0] alias_step;
  hfs_acc_t    [ MAX_ANTENNAS-1:0] earlier;
  logic signed [      CROSS_W-1:0] cross_x;
  logic signed [      CROSS_W-1:0] cross_y;
  logic                            negative_alias;

  assign earlier = (work == WORK_ALIAS) ? peak_q.value_next : prev_value;
  assign cross_x = vec_x + CROSS_W'(product_rr) + CROSS_W'(product_ii);
  assign cross_y = vec_y + CROSS_W'(product_ri) - CROSS_W'(product_ir);
  assign alias_step = negative_alias ? -CNCO_W'(alias_multiple * quotient[CNCO_W-1:0])
      : CNCO_W'(alias_multiple * quotient[CNCO_W-1:0]);

  // Registered, because the deadline test that follows is a 32-bit compare of its own
  always_ff @(posedge clk) begin
    apply_at <= ((work == WORK_COARSE || work == WORK_WRAP) ? coarse_q.last_idx : peak_q.last_idx)
        + SYM_IDX_W'(cfg.apply_offset);
  end
  assign in_time = ($signed(apply_at - latest - 1'b1) >= $signed(SYM_IDX_W'(UPD_LEAD_SYMS)));
  assign distance = peak_q.pos - pair_start;
  assign fine_ok = cfg.fine_enable && peak_q.pair && (distance != '0)
      && (distance <= SYM_IDX_W'(MAX_DISTANCE)) && fine_fresh
      && ((work == WORK_DRIFT) ? (have_drift && cfg.drift_enable) : (have_prev && !drift_active));
  assign busy = (engine != ENG_IDLE) || held_coarse_valid || held_peak_valid;

  // Vector fits the CORDIC input range
  logic vec_fits;

  assign vec_fits = fits(vec_x) && fits(vec_y);

  function automatic logic fits(logic signed [CROSS_W-1:0] value);
    return (value >= -CROSS_W'(2 ** (VEC_LIMIT_W - 1)))
        && (value <= CROSS_W'(2 ** (VEC_LIMIT_W - 1) - 1));
  endfunction

  // Shared CORDIC, vectoring only
  logic                                       cordic_in_valid;
  logic                                       cordic_out_valid;
  logic signed [                   VEC_W-1:0] cordic_x;
  logic signed [                   VEC_W-1:0] cordic_y;
  logic signed [                 ANGLE_W-1:0] cordic_angle;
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

  // Timing error operands: Re(conj(R0) (Rlate - Rearly)) over the antennas, and the on-time
  // power, both shifted so that the power fits 16 bits
  localparam int unsigned TIMING_NUM_W = 2 * IQ_W + 4;
  logic signed [TIMING_NUM_W-1:0] timing_num;
  logic signed [        2*IQ_W:0] timing_part_re;
  logic signed [        2*IQ_W:0] timing_part_im;
  logic signed [TIMING_NUM_W-1:0] timing_num_short;
  logic        [     SHORT_W-1:0] power_on;
  logic        [             5:0] power_shift;

  always_comb begin
    power_shift = '0;
    for (int b = SHORT_W; b < PEAK_POWER_W; b++) begin
      if (peak_q.on_time[b]) begin
        power_shift = 6'(b - SHORT_W + 1);
      end
    end
    power_on         = SHORT_W'(peak_q.on_time >> power_shift);
    timing_num_short = timing_num >>> power_shift;
  end

  // Signed quotient and the loop terms
  logic signed [ DIVIDEND_W:0] signed_quotient;
  logic signed [   CNCO_W-1:0] carrier_step;
  logic        [          4:0] dpll_shift;
  logic        [          4:0] kp_shift;
  logic        [          4:0] ki_shift;
  logic signed [    ANGLE_W:0] timing_error;
  logic signed [TNCO_FRAC_W:0] phase_step;
  logic signed [   TNCO_W+1:0] proportional;
  logic signed [   TNCO_W-1:0] integral_next;


  // Full gain while settling, and a narrower carrier loop once settled. The shifts are registered
  // to keep the configuration port off the barrel shifters, and the counters change many cycles
  // before the next report uses them.
  logic        [          5:0] narrow_sum;

  assign narrow     = (cfg.narrow_shift != '0) && (settled_updates >= cfg.narrow_after);
  assign narrow_sum = 6'(cfg.dpll_shift) + 6'(cfg.narrow_shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dpll_shift <= '0;
      kp_shift   <= '0;
      ki_shift   <= 5'(WIDE_KI_SHIFT);
    end else begin
      dpll_shift <= carrier_wide ? '0 : !narrow ? 5'(cfg.dpll_shift)
          : narrow_sum[5] ? 5'd31 : narrow_sum[4:0];
      kp_shift <= (timing_wide_left != '0) ? '0 : 5'(cfg.kp_shift);
      ki_shift <= (timing_wide_left != '0) ? 5'(WIDE_KI_SHIFT) : 5'(cfg.ki_shift);
    end
  end

  assign carrier_step = measure_carrier ? CNCO_W'(signed_quotient >>> dpll_shift)
      : CNCO_W'(signed_quotient);

  // Timing terms from the registered error, one stage ahead of the rate add
  always_comb begin
    integral_next = timing_integral + TNCO_W'(($signed(TNCO_W'(timing_error)) <<< 14) >>> ki_shift);
    proportional = ($signed((TNCO_W + 2)'(timing_error)) <<< 15) >>> kp_shift;
  end

  logic signed [TNCO_W-1:0] integral_q;
  logic                     wide_report;

  // A confirmation report carries no neighbours and does not use up a settling step
  assign wide_report = (peak_q.early != '0) || (peak_q.late != '0);

  // Restoring divider step
  logic [DIVISOR_W+1:0] trial;

  assign trial = {1'b0, remainder, dividend[DIVIDEND_W-1]} - {2'b0, divisor};

  // Engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine             <= ENG_IDLE;
      alias_multiple     <= '0;
      alias_stage        <= '0;
      angle              <= '0;
      cnco_upd           <= '0;
      coarse_q           <= '0;
      coarse_result      <= '0;
      div_count          <= '0;
      dividend           <= '0;
      divisor            <= '0;
      negative           <= '0;
      negative_alias     <= '0;
      peak_q             <= '0;
      prev_pos           <= '0;
      prev_value         <= '0;
      product_ii         <= '0;
      product_ir         <= '0;
      product_ri         <= '0;
      product_rr         <= '0;
      quotient           <= '0;
      remainder          <= '0;
      signed_quotient    <= '0;
      timing_num         <= '0;
      timing_part_im     <= '0;
      timing_part_re     <= '0;
      tnco_upd           <= '0;
      vec_x              <= '0;
      vec_y              <= '0;
      work               <= WORK_COARSE;
      carrier_word       <= '0;
      carrier_before     <= '0;
      carrier_span       <= '0;
      carrier_change     <= '0;
      span               <= '0;
      change             <= '0;
      span_low           <= '0;
      span_high          <= '0;
      span_term          <= '0;
      fine_num           <= '0;
      timing_integral    <= '0;
      have_prev          <= 1'b0;
      hold_sent          <= 1'b0;
      carrier_applied    <= 1'b0;
      carrier_applied_at <= '0;
      timing_applied     <= 1'b0;
      timing_applied_at  <= '0;
      carrier_lead       <= '0;
      timing_lead        <= '0;
      fine_fresh         <= 1'b0;
      carrier_wide       <= 1'b0;
      timing_fresh       <= 1'b0;
      fine_wide_left     <= WIDE_W'(WIDE_FINE_REPORTS);
      settled_updates    <= '0;
      timing_wide_left   <= WIDE_W'(WIDE_TIMING_REPORTS);
      timing_error       <= '0;
      integral_q         <= '0;
      phase_step         <= '0;
      coarse_done        <= 1'b0;
      cnco_valid         <= 1'b0;
      tnco_valid         <= 1'b0;
      deadline_miss      <= 1'b0;
      deadline_error     <= 1'b0;
      cordic_wait        <= '0;
      antenna            <= '0;
      alias_x            <= '0;
      alias_y            <= '0;
      alias_span         <= '0;
      alias_reports      <= '0;
      have_drift         <= 1'b0;
      drift_locked       <= 1'b0;
      drift_pos          <= '0;
      drift_age          <= '0;
      drift_active       <= 1'b0;
      drift_started      <= 1'b0;
    end else begin
      coarse_done   <= 1'b0;
      cnco_valid    <= 1'b0;
      tnco_valid    <= 1'b0;
      deadline_miss <= 1'b0;

      // Held carrier word
      if (!cfg.nco_hold) begin
        hold_sent <= 1'b0;
      end else if (sym_valid && !hold_sent && (engine == ENG_IDLE)) begin
        hold_sent          <= 1'b1;
        carrier_before     <= carrier_word;
        carrier_word       <= cfg.nco_hold_freq;
        cnco_valid         <= 1'b1;
        cnco_upd.freq      <= cfg.nco_hold_freq;
        cnco_upd.apply_at  <= sym_meta.idx + SYM_IDX_W'(1 + UPD_LEAD_SYMS);
        carrier_applied    <= 1'b1;
        carrier_applied_at <= sym_meta.idx + SYM_IDX_W'(1 + UPD_LEAD_SYMS);
      end

      case (engine)
        ENG_IDLE: begin
          if (take_coarse) begin
            coarse_q <= held_coarse;
            if (!cfg.nco_hold) begin
              fine_wide_left   <= WIDE_W'(WIDE_FINE_REPORTS);
              timing_wide_left <= WIDE_W'(WIDE_TIMING_REPORTS);
              settled_updates  <= '0;
              drift_started    <= 1'b0;
            end
            if (cfg.nco_hold) begin
              coarse_done   <= 1'b1;
              coarse_result <= '{angle: '0, apply_at: '0, skipped: 1'b1};
            end else if (held_coarse.wrap) begin
              angle     <= '0;
              negative  <= held_coarse.down;
              dividend  <= DIVIDEND_W'(2 ** 31);
              divisor   <= DIVISOR_W'(held_coarse.delay);
              remainder <= '0;
              div_count <= '0;
              work      <= WORK_WRAP;
              engine    <= ENG_DIVIDE;
            end else begin
              work   <= WORK_COARSE;
              vec_x  <= CROSS_W'(held_coarse.re);
              vec_y  <= CROSS_W'(held_coarse.im);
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
            vec_x           <= CROSS_W'(drift.re);
            vec_y           <= CROSS_W'(drift.im);
            engine          <= ENG_FRESH_LEAD;
          end
        end

        // Freshness of the report for each loop, one add per cycle
        ENG_FRESH_LEAD: begin
          carrier_lead   <= peak_q.pos - carrier_applied_at;
          timing_lead    <= peak_q.pos - timing_applied_at;
          carrier_span   <= carrier_applied_at - pair_start;
          drift_age      <= peak_q.pos - drift_pos;
          carrier_change <= carrier_before - carrier_word;
          engine         <= ENG_FRESH_NEED;
        end

        ENG_FRESH_NEED: begin
          span <= (carrier_applied && ($signed(
              carrier_span
          ) > 0) && (carrier_span < SYM_IDX_W'(2 ** SPAN_W))) ? SPAN_W'(carrier_span) : '0;
          change <= clip_change(carrier_change);
          drift_active <= cfg.drift_enable && have_drift && drift_locked && ($signed(
              drift_age
          ) < $signed(
              SYM_IDX_W'(MAX_DISTANCE + 1)
          ));
          engine <= ENG_FRESH_TEST;
        end

        ENG_FRESH_TEST: begin
          fine_fresh <= !carrier_applied || ($signed(
              carrier_lead
          ) >= $signed(
              SYM_IDX_W'(SETTLE_SYMS)
          ));
          timing_fresh <= !timing_applied || ($signed(
              timing_lead
          ) >= $signed(
              SYM_IDX_W'(SETTLE_SYMS)
          ));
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
            product_rr <= short16(earlier[antenna].re) * short16(peak_q.value[antenna].re);
            product_ii <= short16(earlier[antenna].im) * short16(peak_q.value[antenna].im);
            product_ri <= short16(earlier[antenna].re) * short16(peak_q.value[antenna].im);
            product_ir <= short16(earlier[antenna].im) * short16(peak_q.value[antenna].re);
            engine     <= ENG_ACCUMULATE;
          end
        end

        ENG_ACCUMULATE: begin
          vec_x <= cross_x;
          vec_y <= cross_y;
          if ((32'(antenna) + 1 >= ANT) && (work == WORK_ALIAS)) begin
            alias_x       <= cross_x;
            alias_y       <= cross_y;
            alias_span    <= (peak_q.pair ? '0 : alias_span) + ALIAS_SPAN_W'(peak_q.head_len);
            alias_reports <= (peak_q.pair ? '0 : alias_reports) + 1'b1;
            engine        <= peak_q.alias_last ? ENG_NORMALIZE : ENG_IDLE;
          end else if (32'(antenna) + 1 >= ANT) begin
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
            angle <= cordic_angle;
            negative <= cordic_angle[ANGLE_W-1];
            negative_alias <= cordic_angle[ANGLE_W-1];
            carrier_wide <= ((fine_wide_left != '0) || drift_first) && (absolute(
                cordic_angle
            ) < (ANGLE_W + 1)'(WIDE_ANGLE));
            if (work == WORK_ALIAS) begin
              dividend <= DIVIDEND_W'(absolute(
                  cordic_angle
              )) * DIVIDEND_W'({peak_q.frame_len, 1'b0});
              alias_stage <= 1'b0;
            end else begin
              dividend <= DIVIDEND_W'(absolute(cordic_angle)) << 15;
              divisor  <= measure_carrier ? DIVISOR_W'(distance) : DIVISOR_W'(coarse_q.delay);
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
          dividend <= dividend * DIVIDEND_W'(alias_reports);
          divisor  <= DIVISOR_W'(alias_span);
          engine   <= ENG_DIVIDE;
        end

        // Remove the share of the old word from the pair phase, one multiply and one add a cycle
        ENG_SPAN_PRODUCT: begin
          span_low  <= SPAN_TERM_W'($signed({1'b0, span}) * $signed({1'b0, change[15:0]}));
          span_high <= SPAN_TERM_W'($signed({1'b0, span}) * $signed(change[CHANGE_W-1:16]));
          engine    <= ENG_SPAN_SUM;
        end

        ENG_SPAN_SUM: begin
          span_term <= (span_high <<< 16) + span_low;
          engine    <= ENG_SPAN_ADD;
        end

        ENG_SPAN_ADD: begin
          fine_num <= ($signed(FINE_NUM_W'(angle)) <<< 15) + FINE_NUM_W'(span_term);
          engine   <= ENG_SPAN_ABS;
        end

        ENG_SPAN_ABS: begin
          negative <= fine_num[FINE_NUM_W-1];
          dividend <= DIVIDEND_W'(fine_num[FINE_NUM_W-1] ? -fine_num : fine_num);
          engine   <= ENG_DIVIDE;
        end

        ENG_DIVIDE: begin
          if (div_count == COUNT_W'(DIVIDEND_W)) begin
            signed_quotient <= negative ? -$signed({1'b0, quotient}) : $signed({1'b0, quotient});
            if (work == WORK_ALIAS) begin
              engine <= alias_stage ? ENG_ALIAS_APPLY : ENG_ALIAS_K;
            end else begin
              engine <= (work == WORK_PEAK && engine_timing) ? ENG_TIMING_CLIP : ENG_CARRIER;
            end
          end else begin
            div_count <= div_count + 1'b1;
            dividend  <= dividend << 1;
            if (!trial[DIVISOR_W+1]) begin
              remainder <= trial[DIVISOR_W-1:0];
              quotient  <= {quotient[DIVIDEND_W-2:0], 1'b1};
            end else begin
              remainder <= {remainder[DIVISOR_W-2:0], dividend[DIVIDEND_W-1]};
              quotient  <= {quotient[DIVIDEND_W-2:0], 1'b0};
            end
          end
        end

        ENG_CARRIER: begin
          if (in_time) begin
            carrier_before     <= carrier_word;
            carrier_word       <= carrier_word + carrier_step;
            cnco_valid         <= 1'b1;
            cnco_upd.freq      <= carrier_word + carrier_step;
            cnco_upd.apply_at  <= apply_at;
            carrier_applied    <= 1'b1;
            carrier_applied_at <= apply_at;
            // The first drift update takes the error that the single-path pairs left, and the
            // settled count starts again from it
            if (drift_first) begin
              settled_updates <= '0;
              drift_started   <= 1'b1;
            end else if (measure_carrier && carrier_wide) begin
              fine_wide_left <= fine_wide_left - 1'b1;
            end else if (measure_carrier && (settled_updates != '1)) begin
              settled_updates <= settled_updates + 1'b1;
            end
          end else begin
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
          timing_num <= '0;
          antenna    <= '0;
          engine     <= (cfg.timing_enable && timing_fresh) ? ENG_TIMING_PRODUCT : ENG_FINISH;
        end

        ENG_TIMING_PRODUCT: begin
          timing_part_re <= (2 * IQ_W + 1)'(short16(
              peak_q.value[antenna].re
          )) * (2 * IQ_W + 1)'(spread(
              peak_q.value_late[antenna].re, peak_q.value_early[antenna].re
          ));
          timing_part_im <= (2 * IQ_W + 1)'(short16(
              peak_q.value[antenna].im
          )) * (2 * IQ_W + 1)'(spread(
              peak_q.value_late[antenna].im, peak_q.value_early[antenna].im
          ));
          engine <= ENG_TIMING_SUM;
        end

        ENG_TIMING_SUM: begin
          timing_num <= timing_num + TIMING_NUM_W'(timing_part_re) + TIMING_NUM_W'(timing_part_im);
          if (32'(antenna) + 1 >= ANT) begin
            engine <= ENG_TIMING_SETUP;
          end else begin
            antenna <= antenna + 1'b1;
            engine  <= ENG_TIMING_PRODUCT;
          end
        end

        ENG_TIMING_SETUP: begin
          if (power_on == '0) begin
            signed_quotient <= '0;
            engine          <= ENG_TIMING_CLIP;
          end else begin
            negative  <= timing_num_short[TIMING_NUM_W-1];
            dividend  <= DIVIDEND_W'(absolute_num(timing_num_short)) * DIVIDEND_W'(TED_GAIN);
            divisor   <= DIVISOR_W'(power_on);
            remainder <= '0;
            div_count <= '0;
            engine    <= ENG_DIVIDE;
          end
        end

        ENG_TIMING_CLIP: begin
          if (signed_quotient > (DIVIDEND_W + 1)'(32767)) begin
            timing_error <= (ANGLE_W + 1)'(32767);
          end else if (signed_quotient < -(DIVIDEND_W + 1)'(32768)) begin
            timing_error <= -(ANGLE_W + 1)'(32768);
          end else begin
            timing_error <= (ANGLE_W + 1)'(signed_quotient);
          end
          engine <= ENG_TIMING_GAIN;
        end

        ENG_TIMING_GAIN: begin
          // The first measurement after reset or a coarse correction aligns the phase only
          integral_q <= (timing_wide_left == WIDE_W'(WIDE_TIMING_REPORTS)) ? timing_integral
              : integral_next;
          if (proportional > (TNCO_W + 2)'(2 ** TNCO_FRAC_W - 1)) begin
            phase_step <= (TNCO_FRAC_W + 1)'(2 ** TNCO_FRAC_W - 1);
          end else if (proportional < -(TNCO_W + 2)'(2 ** TNCO_FRAC_W)) begin
            phase_step <= -(TNCO_FRAC_W + 1)'(2 ** TNCO_FRAC_W);
          end else begin
            phase_step <= (TNCO_FRAC_W + 1)'(proportional);
          end
          engine <= ENG_TIMING_APPLY;
        end

        ENG_TIMING_APPLY: begin
          if (in_time) begin
            timing_integral     <= integral_q;
            tnco_valid          <= 1'b1;
            tnco_upd.rate       <= tnco_nominal + TNCO_W'(integral_q);
            tnco_upd.phase_step <= phase_step;
            tnco_upd.apply_at   <= apply_at;
            timing_applied      <= 1'b1;
            timing_applied_at   <= apply_at;
            if (wide_report && (timing_wide_left != '0)) begin
              timing_wide_left <= timing_wide_left - 1'b1;
            end
          end else begin
            deadline_miss  <= 1'b1;
            deadline_error <= 1'b1;
          end
          engine <= ENG_FINISH;
        end

        ENG_ALIAS_K: begin
          alias_multiple <= ALIAS_K_W'((quotient + DIVIDEND_W'(2 ** 15)) >> 16);
          dividend       <= DIVIDEND_W'(2 ** 31);
          divisor        <= DIVISOR_W'(peak_q.frame_len);
          remainder      <= '0;
          div_count      <= '0;
          alias_stage    <= 1'b1;
          engine         <= ENG_DIVIDE;
        end

        ENG_ALIAS_APPLY: begin
          alias_x <= '0;
          alias_y <= '0;
          if ((alias_multiple != '0) && in_time) begin
            carrier_before     <= carrier_word;
            carrier_word       <= carrier_word + alias_step;
            cnco_valid         <= 1'b1;
            cnco_upd.freq      <= carrier_word + alias_step;
            cnco_upd.apply_at  <= apply_at;
            carrier_applied    <= 1'b1;
            carrier_applied_at <= apply_at;
          end else if (alias_multiple != '0) begin
            deadline_miss  <= 1'b1;
            deadline_error <= 1'b1;
          end
          engine <= ENG_IDLE;
        end

        ENG_DRIFT_DONE: begin
          have_drift   <= 1'b1;
          drift_locked <= peak_q.pair;
          drift_pos    <= peak_q.pos;
          if (!peak_q.pair) begin
            drift_started <= 1'b0;
          end
          engine <= ENG_IDLE;
        end

        ENG_FINISH: begin
          have_prev  <= 1'b1;
          prev_value <= peak_q.value_next;
          prev_pos   <= peak_q.pos_next;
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

  function automatic logic signed [CHANGE_W-1:0] clip_change(logic signed [CNCO_W-1:0] value);
    if (value > CNCO_W'(2 ** (CHANGE_W - 1) - 1)) begin
      return CHANGE_W'(2 ** (CHANGE_W - 1) - 1);
    end else if (value < -CNCO_W'(2 ** (CHANGE_W - 1))) begin
      return -CHANGE_W'(2 ** (CHANGE_W - 1));
    end
    return CHANGE_W'(value);
  endfunction

  function automatic logic signed [IQ_W-1:0] short16(logic signed [CORR_ACC_W-1:0] value);
    return IQ_W'(value >>> (CORR_ACC_W - IQ_W));
  endfunction

  function automatic logic [ANGLE_W:0] absolute(logic signed [ANGLE_W-1:0] value);
    return (value < 0) ?
        (ANGLE_W + 1)'(-$signed({value[ANGLE_W-1], value})) : (ANGLE_W + 1)'(value);
  endfunction

  function automatic logic signed [IQ_W:0] spread(logic signed [CORR_ACC_W-1:0] late_value,
                                                  logic signed [CORR_ACC_W-1:0] early_value);
    return (IQ_W + 1)'(short16(late_value)) - (IQ_W + 1)'(short16(early_value));
  endfunction

  function automatic logic [TIMING_NUM_W-1:0] absolute_num(logic signed [TIMING_NUM_W-1:0] value);
    return (value < 0) ? -value : value;
  endfunction

  assign status.cfo = carrier_word;
  assign status.sco = timing_integral;

`ifndef SYNTHESIS
  a_cordic_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine == ENG_VECTOR |-> cordic_wait <= ($bits(
      cordic_wait
  ))'(CORDIC_LATENCY + 1))
  else $error("hfs_trk CORDIC result did not arrive");

  a_one_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_coarse && take_peak))
  else $error("hfs_trk took two measurements at once");

  a_taken_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (engine == ENG_IDLE) && (held_coarse_valid || held_peak_valid) |=> engine != ENG_IDLE
      || (!held_coarse_valid && !held_peak_valid) || cfg.nco_hold)
  else $error("hfs_trk left a held measurement waiting while idle");

  a_coarse_answered :
  assert property (@(posedge clk) disable iff (!rst_n) coarse_valid |-> coarse_room)
  else $error("hfs_trk coarse measurement arrived with one still unanswered");

  a_divisor_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) engine == ENG_DIVIDE |-> divisor != '0)
  else $error("hfs_trk divide by zero");
`endif

endmodule
