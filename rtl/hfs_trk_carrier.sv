// Carrier loop of hfs_trk: the frequency word, the fine DPLL state and the frame-rate alias move.
//
// The engine of hfs_trk vectors and divides, and this module keeps what the carrier loop needs
// between reports: where the kept peak and drift report that start the next pair lie, where the
// latest update applies, the old word's share of a pair, and the settling and narrowing counts
// that pick the DPLL shift. It also issues the held word while nco_hold is set, and keeps back an
// alias move that finds the previous carrier update still waiting in the NCO until that one has
// applied.
module hfs_trk_carrier
  import hfs_pkg::*;
  import hfs_trk_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // The configuration, symbol and report structs pass whole, and the carrier loop reads its
    // own fields
    input  hfs_trk_cfg_t                         cfg,
    input  hfs_sym_meta_t                        sym_meta,
    input  hfs_peak_t                            peak_q,
    input  logic            [TRK_DIVIDEND_W-1:0] quotient,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                 sym_valid,
    input  hfs_trk_engine_e                      engine,
    input  hfs_trk_work_e                        work,
    input  logic                                 take_coarse,
    input  logic                                 cordic_out_valid,
    input  logic signed     [       ANGLE_W-1:0] cordic_angle,
    input  logic signed     [       ANGLE_W-1:0] angle,
    input  logic signed     [  TRK_DIVIDEND_W:0] signed_quotient,
    input  logic            [     SYM_IDX_W-1:0] apply_at,
    input  logic            [     SYM_IDX_W-1:0] latest,
    input  logic            [     SYM_IDX_W-1:0] soonest,
    input  logic                                 in_time,
    output logic                                 fine_ok,
    output logic            [ TRK_DIVISOR_W-1:0] pair_distance,
    output logic            [ TRK_ALIAS_K_W-1:0] alias_multiple,
    output logic signed     [TRK_FINE_NUM_W-1:0] fine_num,
    output logic                                 cnco_valid,
    output hfs_cnco_upd_t                        cnco_upd,
    output logic                                 move_held,
    output logic signed     [        CNCO_W-1:0] carrier_word
);

  localparam int unsigned MAX_DISTANCE = 8191;
  localparam int unsigned WIDE_W = 2;
  localparam int unsigned WIDE_FINE_REPORTS = 2;
  localparam int unsigned NARROW_W = 4;
  localparam int unsigned WIDE_ANGLE = 2 ** (ANGLE_W - 2);
  localparam int unsigned SPAN_TERM_W = TRK_SPAN_W + TRK_CHANGE_W + 1;

  // Loop state
  logic signed [      CNCO_W-1:0] carrier_before;
  logic                           have_prev;
  logic        [   SYM_IDX_W-1:0] prev_pos;
  logic                           hold_sent;
  logic        [      WIDE_W-1:0] fine_wide_left;
  logic        [    NARROW_W-1:0] settled_updates;
  logic                           narrow;
  logic        [             4:0] dpll_shift;
  logic signed [      CNCO_W-1:0] carrier_step;
  logic                           negative_alias;
  logic signed [      CNCO_W-1:0] alias_step;

  // Where the latest update applies, and whether a report is measured after it
  logic                           carrier_applied;
  logic        [   SYM_IDX_W-1:0] carrier_applied_at;
  logic        [   SYM_IDX_W-1:0] carrier_lead;
  logic                           carrier_wide;

  // Kept drift report. While drift reports arrive in lock the peak pairs leave the carrier alone.
  logic                           have_drift;
  logic                           drift_locked;
  logic        [   SYM_IDX_W-1:0] drift_pos;
  logic        [   SYM_IDX_W-1:0] drift_age;
  logic                           drift_active;
  logic                           drift_started;
  logic                           drift_first;
  logic        [   SYM_IDX_W-1:0] pair_start;
  logic                           measure_carrier;
  logic        [   SYM_IDX_W-1:0] distance;
  logic                           distance_ok;

  // Part of the pair distance that ran under the word before the latest update
  logic        [   SYM_IDX_W-1:0] carrier_span;
  logic signed [      CNCO_W-1:0] carrier_change;
  logic        [  TRK_SPAN_W-1:0] span;
  logic signed [TRK_CHANGE_W-1:0] change;
  logic signed [ SPAN_TERM_W-1:0] span_low;
  logic signed [ SPAN_TERM_W-1:0] span_high;
  logic signed [ SPAN_TERM_W-1:0] span_term;

  assign pair_start      = (work == WORK_DRIFT) ? drift_pos : prev_pos;
  assign measure_carrier = (work == WORK_PEAK) || (work == WORK_DRIFT);
  assign drift_first     = (work == WORK_DRIFT) && !drift_started;
  assign pair_distance   = TRK_DIVISOR_W'(distance);

  // Alias move behind a waiting update. Both tests are registered off the engine path and settle
  // during the divides before the move. A waiting test that lags a new symbol index by a cycle
  // keeps the move back for one cycle only, and the move keeps the same index.
  logic                 carrier_waiting;
  logic [SYM_IDX_W-1:0] wait_at;
  logic                 wait_later;
  logic [SYM_IDX_W-1:0] held_after;
  logic                 held_free;
  logic [SYM_IDX_W-1:0] alias_apply_at;
  logic [SYM_IDX_W-1:0] move_at;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_waiting <= 1'b0;
      wait_at         <= '0;
      wait_later      <= 1'b0;
    end else begin
      carrier_waiting <= carrier_applied && ($signed(carrier_applied_at - latest) > 0);
      wait_at         <= carrier_applied_at + SYM_IDX_W'(1 + UPD_LEAD_SYMS);
      wait_later      <= $signed(wait_at - apply_at) > 0;
    end
  end

  assign held_free = $signed(latest - held_after) >= 0;
  assign alias_apply_at = in_time ? apply_at : soonest;
  assign move_at = !carrier_waiting ? alias_apply_at : wait_later ? wait_at : apply_at;
  assign alias_step = negative_alias ? -CNCO_W'(alias_multiple * quotient[CNCO_W-1:0])
      : CNCO_W'(alias_multiple * quotient[CNCO_W-1:0]);

  // Full gain while settling, and a narrower loop once settled. The shift is registered to keep
  // the configuration port off the barrel shifter, and the counts change many cycles before the
  // next report uses it.
  logic [5:0] narrow_sum;

  assign narrow     = (cfg.narrow_shift != '0) && (settled_updates >= cfg.narrow_after);
  assign narrow_sum = 6'(cfg.dpll_shift) + 6'(cfg.narrow_shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dpll_shift <= '0;
    end else begin
      dpll_shift <= carrier_wide ? '0 : !narrow ? 5'(cfg.dpll_shift)
          : narrow_sum[5] ? 5'd31 : narrow_sum[4:0];
    end
  end

  assign carrier_step = measure_carrier ? CNCO_W'(signed_quotient >>> dpll_shift)
      : CNCO_W'(signed_quotient);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_word       <= '0;
      carrier_before     <= '0;
      cnco_valid         <= 1'b0;
      cnco_upd           <= '0;
      hold_sent          <= 1'b0;
      have_prev          <= 1'b0;
      prev_pos           <= '0;
      carrier_applied    <= 1'b0;
      carrier_applied_at <= '0;
      carrier_lead       <= '0;
      carrier_span       <= '0;
      carrier_change     <= '0;
      span               <= '0;
      change             <= '0;
      span_low           <= '0;
      span_high          <= '0;
      span_term          <= '0;
      fine_num           <= '0;
      distance           <= '0;
      distance_ok        <= 1'b0;
      fine_ok            <= 1'b0;
      carrier_wide       <= 1'b0;
      fine_wide_left     <= WIDE_W'(WIDE_FINE_REPORTS);
      settled_updates    <= '0;
      negative_alias     <= 1'b0;
      move_held          <= 1'b0;
      held_after         <= '0;
      alias_multiple     <= '0;
      have_drift         <= 1'b0;
      drift_locked       <= 1'b0;
      drift_pos          <= '0;
      drift_age          <= '0;
      drift_active       <= 1'b0;
      drift_started      <= 1'b0;
    end else begin
      cnco_valid <= 1'b0;

      // Kept-back alias move, its fields already in cnco_upd
      if (move_held && held_free && !cfg.nco_hold) begin
        cnco_valid <= 1'b1;
        move_held  <= 1'b0;
      end

      // Held carrier word
      if (!cfg.nco_hold) begin
        hold_sent <= 1'b0;
      end else if (sym_valid && !hold_sent && (engine == ENG_IDLE)) begin
        hold_sent          <= 1'b1;
        move_held          <= 1'b0;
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
          if (take_coarse && !cfg.nco_hold) begin
            fine_wide_left  <= WIDE_W'(WIDE_FINE_REPORTS);
            settled_updates <= '0;
            drift_started   <= 1'b0;
          end
        end

        // Freshness and the old word's share, one add per cycle. The engine reads fine_ok and
        // pair_distance from these registers.
        ENG_FRESH_LEAD: begin
          distance       <= peak_q.pos - pair_start;
          carrier_lead   <= peak_q.pos - carrier_applied_at;
          carrier_span   <= carrier_applied_at - pair_start;
          drift_age      <= peak_q.pos - drift_pos;
          carrier_change <= carrier_before - carrier_word;
        end

        ENG_FRESH_NEED: begin
          distance_ok <= (distance != '0) && (distance <= SYM_IDX_W'(MAX_DISTANCE));
          span <= (carrier_applied && ($signed(
              carrier_span
          ) > 0) && (carrier_span < SYM_IDX_W'(2 ** TRK_SPAN_W))) ? TRK_SPAN_W'(carrier_span) : '0;
          change <= clip_change(carrier_change);
          drift_active <= cfg.drift_enable && have_drift && drift_locked && ($signed(
              drift_age
          ) < $signed(
              SYM_IDX_W'(MAX_DISTANCE + 1)
          ));
        end

        ENG_FRESH_TEST: begin
          fine_ok <= cfg.fine_enable && peak_q.pair && distance_ok &&
              (!carrier_applied || ($signed(carrier_lead) >= $signed(SYM_IDX_W'(TRK_SETTLE_SYMS))))
              && ((work == WORK_DRIFT) ?
                  (have_drift && cfg.drift_enable) : (have_prev && !drift_active));
        end

        ENG_VECTOR: begin
          if (cordic_out_valid) begin
            negative_alias <= cordic_angle[ANGLE_W-1];
            carrier_wide <= ((fine_wide_left != '0) || drift_first) && (absolute(
                cordic_angle
            ) < (ANGLE_W + 1)'(WIDE_ANGLE));
          end
        end

        // Remove the share of the old word from the pair phase, one multiply and one add a cycle
        ENG_SPAN_PRODUCT: begin
          span_low  <= SPAN_TERM_W'($signed({1'b0, span}) * $signed({1'b0, change[15:0]}));
          span_high <= SPAN_TERM_W'($signed({1'b0, span}) * $signed(change[TRK_CHANGE_W-1:16]));
        end

        ENG_SPAN_SUM: begin
          span_term <= (span_high <<< 16) + span_low;
        end

        ENG_SPAN_ADD: begin
          fine_num <= ($signed(TRK_FINE_NUM_W'(angle)) <<< 15) + TRK_FINE_NUM_W'(span_term);
        end

        ENG_CARRIER: begin
          if (in_time) begin
            move_held          <= 1'b0;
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
          end
        end

        ENG_ALIAS_K: begin
          alias_multiple <= TRK_ALIAS_K_W'((quotient + TRK_DIVIDEND_W'(2 ** 15)) >> 16);
        end

        ENG_ALIAS_APPLY: begin
          if (alias_multiple != '0) begin
            carrier_before     <= carrier_word;
            carrier_word       <= carrier_word + alias_step;
            cnco_valid         <= !carrier_waiting;
            move_held          <= carrier_waiting;
            held_after         <= carrier_applied_at;
            cnco_upd.freq      <= carrier_word + alias_step;
            cnco_upd.apply_at  <= move_at;
            carrier_applied    <= 1'b1;
            carrier_applied_at <= move_at;
          end
        end

        ENG_DRIFT_DONE: begin
          have_drift   <= 1'b1;
          drift_locked <= peak_q.pair;
          drift_pos    <= peak_q.pos;
          if (!peak_q.pair) begin
            drift_started <= 1'b0;
          end
        end

        ENG_FINISH: begin
          have_prev <= 1'b1;
          prev_pos  <= peak_q.pos_next;
        end

        default: begin
        end
      endcase

      if (cfg.nco_hold) begin
        move_held <= 1'b0;
      end
    end
  end

  function automatic logic signed [TRK_CHANGE_W-1:0] clip_change(logic signed [CNCO_W-1:0] value);
    logic signed [TRK_CHANGE_W-1:0] result;
    result = TRK_CHANGE_W'(value);
    if (value > CNCO_W'(2 ** (TRK_CHANGE_W - 1) - 1)) begin
      result = TRK_CHANGE_W'(2 ** (TRK_CHANGE_W - 1) - 1);
    end else if (value < -CNCO_W'(2 ** (TRK_CHANGE_W - 1))) begin
      result = -TRK_CHANGE_W'(2 ** (TRK_CHANGE_W - 1));
    end
    return result;
  endfunction

  function automatic logic [ANGLE_W:0] absolute(logic signed [ANGLE_W-1:0] value);
    return (value < 0) ?
        (ANGLE_W + 1)'(-$signed({value[ANGLE_W-1], value})) : (ANGLE_W + 1)'(value);
  endfunction

`ifndef SYNTHESIS
  logic word_issued;

  assign word_issued = cnco_valid || move_held;

  a_update_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnco_valid |-> carrier_applied && (carrier_applied_at == cnco_upd.apply_at)
      && (carrier_word == cnco_upd.freq))
  else $error("hfs_trk_carrier issued a word it does not hold");

  a_word_on_update :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(carrier_word) |-> word_issued)
  else $error("hfs_trk_carrier word moved without an update");

  // Index of the latest update issued, kept apart from the loop state
  logic                        issued_any;
  logic        [SYM_IDX_W-1:0] issued_at;
  logic        [SYM_IDX_W-1:0] latest_before;
  logic                        move_out;
  logic                        measured_out;
  logic                        previous_left;
  logic                        held_lead_ok;
  logic signed [SYM_IDX_W-1:0] held_lead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_any <= 1'b0;
      issued_at  <= '0;
    end else if (cnco_valid) begin
      issued_any <= 1'b1;
      issued_at  <= cnco_upd.apply_at;
    end
  end

  always_ff @(posedge clk) begin
    latest_before <= latest;
    move_out <= ((engine == ENG_ALIAS_APPLY) && (alias_multiple != '0) && !carrier_waiting)
        || (move_held && held_free && !cfg.nco_hold);
    measured_out <= (engine == ENG_CARRIER) && in_time && measure_carrier;
  end

  assign previous_left = !issued_any || ($signed(issued_at - latest_before) <= 0);
  assign held_lead     = cnco_upd.apply_at - held_after - 1'b1;
  assign held_lead_ok  = held_lead >= $signed(SYM_IDX_W'(UPD_LEAD_SYMS));

  // A move or a measured update goes out only once the update ahead of it has left the unit
  a_one_update_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnco_valid && (move_out || measured_out) |-> previous_left)
  else $error("hfs_trk_carrier issued an update while the one ahead of it waits");

  a_held_move_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) move_held |-> held_lead_ok)
  else $error("hfs_trk_carrier kept back a move for an index it cannot meet");
`endif

endmodule
