// Confirmation, locked head tracking, frame timer and peak reports of hfs_acq.
//
// We place the expected head start from the confirmed window, step it by one frame
// per head and let it slew by one symbol when the earliest path stays early or late
// for the hysteresis count. The frame timer raises one frame event per locked head,
// or one unlocked discard event on a mode commit. The MER reports and the alias readings
// decide a false lock. Events stay unlocked, so nothing is delivered, until the alias
// check of the lock has sent its last report and the long-echo scan has settled. Every
// search window with a peak and every confirmed or locked head that is hit also gives
// hfs_trk one peak report.
module hfs_acq_lock
  import hfs_pkg::*;
#(
    parameter  hfs_cfg_t    CFG     = HFS_CFG_BUILD,
    localparam int unsigned FRAME_W = 13,
    localparam int unsigned AVG_W   = ENERGY_W,
    localparam int unsigned COUNT_W = 8
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  hfs_acq_cfg_t                        cfg,
    input  logic                                sym_valid,
    input  logic             [   SYM_IDX_W-1:0] sym_idx,
    input  logic             [   SYM_IDX_W-1:0] latest,
    input  hfs_acq_state_e                      state,
    input  hfs_acq_state_e                      state_next,
    input  logic                                state_change,
    input  logic                                stream_break,
    input  logic                                commit,
    input  logic                                mode_restart,
    input  logic                                rotating,
    input  logic             [     FRAME_W-1:0] frame_len,
    input  logic             [      PN_LEN_W:0] seq_len,
    input  logic             [    HEAD_LEN_W:0] head_len,
    input  logic             [      PN_LEN_W:0] base_offset,
    input  logic                                mer_valid,
    input  logic             [ FRAME_IDX_W-1:0] mer_frame,
    input  logic             [       MER_W-1:0] mer,
    input  logic             [   SYM_IDX_W-1:0] window_start,
    input  logic                                window_close,
    input  logic                                paired,
    input  logic                                confirm_hit,
    input  logic                                head_hit,
    input  logic                                best_found,
    input  logic             [   SYM_IDX_W-1:0] best_pos,
    input  logic signed      [       LAG_W-1:0] best_lag,
    input  logic             [PEAK_POWER_W-1:0] best_power,
    input  hfs_acc_t         [CFG.antennas-1:0] best_value,
    input  logic             [PEAK_POWER_W-1:0] best_early,
    input  hfs_acc_t         [CFG.antennas-1:0] best_early_value,
    input  hfs_acc_t         [CFG.antennas-1:0] best_late_value,
    input  logic             [PEAK_POWER_W-1:0] best_late,
    input  logic                                best_late_found,
    input  logic             [    ENERGY_W-1:0] best_energy,
    input  logic                                earliest_found,
    input  logic signed      [       LAG_W-1:0] earliest_lag,
    input  hfs_acc_t         [CFG.antennas-1:0] ref_value,
    input  logic             [PEAK_POWER_W-1:0] ref_early,
    input  hfs_acc_t         [CFG.antennas-1:0] ref_early_value,
    input  hfs_acc_t         [CFG.antennas-1:0] ref_late_value,
    input  logic             [PEAK_POWER_W-1:0] ref_power,
    input  logic             [PEAK_POWER_W-1:0] ref_late,
    input  logic                                ref_significant,
    input  logic                                ref_late_found,
    input  logic                                ident_lookup,
    input  logic                                ident_done,
    input  logic                                ident_hit,
    input  logic             [ PHASE_IDX_W-1:0] ident_index,
    input  logic             [   SYM_IDX_W-1:0] ident_t0,
    input  logic             [PEAK_POWER_W-1:0] ident_power,
    input  logic signed      [      PN_LEN_W:0] ident_slip,
    input  logic                                alias_beat,
    input  hfs_acc_t         [CFG.antennas-1:0] beat_value,
    input  logic                                alias_report,
    input  logic                                alias_reading,
    input  logic                                alias_hit,
    input  logic                                alias_first,
    input  logic                                alias_closing,
    input  logic                                alias_exit,
    input  logic                                scan_settled,
    input  logic             [   SYM_IDX_W-1:0] alias_t0,
    input  logic             [      PN_LEN_W:0] alias_offset,
    input  logic                                alias_early,
    input  logic             [    HEAD_LEN_W:0] alias_early_span,
    input  logic             [    HEAD_LEN_W:0] alias_late_span,
    output logic             [             3:0] confirms,
    output logic             [     COUNT_W-1:0] misses,
    output logic                                false_lock_hit,
    output logic                                alias_exit_hit,
    output logic             [   SYM_IDX_W-1:0] head_t0,
    output logic             [   SYM_IDX_W-1:0] alias_origin,
    output logic             [ PHASE_IDX_W-1:0] phase,
    output logic             [       AVG_W-1:0] path_level,
    output logic signed      [       LAG_W-1:0] ref_lag,
    output logic                                frame_due,
    output logic                                frame_valid,
    output hfs_frame_event_t                    frame_event,
    output logic                                boundary_move,
    output logic                                false_lock,
    output logic                                peak_valid,
    output hfs_peak_t                           peak,
    output hfs_acq_status_t                     status
);

  localparam int unsigned ANT = CFG.antennas;

  logic prev_hit;
  logic switch_now;

  function automatic logic [PHASE_IDX_W-1:0] phase_after(logic [PHASE_IDX_W-1:0] index);
    return (PHASE_COUNT_W'(index) + 1'b1 >= cfg.phase_count) ? '0 : index + 1'b1;
  endfunction

  // Limits from the configuration
  logic [7:0] mer_limit;
  logic [8:0] switch_factor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mer_limit     <= '0;
      switch_factor <= 9'd256;
    end else begin
      mer_limit     <= cfg.mer_frames;
      switch_factor <= 9'(cfg.switch_margin) + 9'd256;
    end
  end

  // Frames below the MER floor while locked
  logic [            7:0] mer_low_count;
  logic [FRAME_IDX_W-1:0] lock_frame;
  logic [FRAME_IDX_W-1:0] frame_index;
  logic [FRAME_IDX_W-1:0] mer_age;
  logic                   mer_counts;
  logic                   mer_low;
  logic                   in_flight;

  // The report is registered before it can change the state, to keep the MER port off
  // the request and flush outputs.
  logic                   mer_valid_q;
  logic                   mer_recent_q;

  assign mer_age = mer_frame - lock_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mer_valid_q  <= 1'b0;
      mer_recent_q <= 1'b0;
      mer_low      <= 1'b0;
    end else begin
      mer_valid_q  <= mer_valid;
      mer_recent_q <= !mer_age[FRAME_IDX_W-1];
      mer_low      <= (mer < cfg.mer_floor);
    end
  end

  assign mer_counts = mer_valid_q && mer_recent_q && (state == HFS_ACQ_LOCKED);
  assign false_lock_hit = (mer_counts && mer_low && (mer_limit != '0)
      && ({1'b0, mer_low_count} + 9'd1 >= {1'b0, mer_limit})) || alias_exit_hit;

  // Head start predicted from a paired search window
  logic signed [ PN_LEN_W+1:0] peak_offset;
  logic signed [ PN_LEN_W+1:0] early_offset;
  logic        [SYM_IDX_W-1:0] predicted_t0;

  assign early_offset = $signed({1'b0, base_offset}) - $signed({1'b0, seq_len});
  assign predicted_t0 = best_pos - SYM_IDX_W'(peak_offset) + SYM_IDX_W'(frame_len);

  // The base-sequence peak lies (L - s) mod L after the head start, or L earlier when that
  // window overlaps more of the head. The table index is steady through code search.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_offset <= '0;
    end else begin
      peak_offset <= ((HEAD_LEN_W + 1)'(base_offset) << 1 > head_len) ? early_offset :
          $signed({1'b0, base_offset});
    end
  end

  // Before lock the boundary may jump to the earliest path of the confirmed head
  logic signed [LAG_W-1:0] boundary_lag;

  assign boundary_lag = earliest_found ? earliest_lag : best_lag;

  // Locked head decisions
  logic        [PEAK_POWER_W+8:0] switch_lhs;
  logic        [PEAK_POWER_W+8:0] switch_rhs;
  logic        [             3:0] switch_count;
  logic        [             3:0] early_count;
  logic        [             3:0] late_count;
  logic        [             3:0] hysteresis;
  logic signed [             1:0] move;
  logic signed [             1:0] move_reported;
  logic        [   SYM_IDX_W-1:0] next_t0;
  logic        [ PHASE_IDX_W-1:0] next_phase;
  logic signed [         AVG_W:0] level_step;
  logic                           discard_pending;
  logic                           alias_done;
  logic                           deliver;

  // Frames of a lock are delivered once the alias check has sent its last report and the
  // long-echo scan has placed its far paths, so no frame uses a circular image.
  assign deliver    = alias_done && scan_settled;

  assign hysteresis = (cfg.switch_frames == '0) ? 4'd1 : cfg.switch_frames;

  // The earliest path seen since lock bounds how far the boundary may slew late
  logic signed [LAG_W-1:0] anchor_lag;
  logic signed [LAG_W-1:0] anchor_seen;
  logic signed [LAG_W-1:0] late_limit;

  assign late_limit  = -LAG_W'(cfg.margin >> 1);
  assign anchor_seen = (earliest_found && (earliest_lag < anchor_lag)) ? earliest_lag : anchor_lag;

  // Window-close operands, registered in the cycle before the close
  logic switch_greater;

  assign switch_lhs = (PEAK_POWER_W + 9)'(best_power) << 8;
  assign switch_rhs = (PEAK_POWER_W + 9)'(ref_power) * (PEAK_POWER_W + 9)'(switch_factor);
  assign switch_now = head_hit && (best_lag != ref_lag) && switch_greater
      && (switch_count + 1'b1 >= hysteresis);

  always_ff @(posedge clk) begin
    switch_greater <= (switch_lhs > switch_rhs);
    level_step <= ($signed(
        {1'b0, AVG_W'(best_power)}
    ) - $signed(
        {1'b0, path_level}
    )) >>> cfg.thr_avg_shift;
  end

  always_comb begin
    move = '0;
    if (head_hit && earliest_found) begin
      if ((earliest_lag < 0) && (early_count + 1'b1 >= hysteresis)) begin
        move = -2'sd1;
      end else if ((earliest_lag > 0) && (late_count + 1'b1 >= hysteresis)
          && (anchor_lag > late_limit)) begin
        move = 2'sd1;
      end
    end
  end

  // Head position and boundary tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_t0         <= '0;
      next_t0         <= '0;
      path_level      <= '0;
      confirms        <= '0;
      misses          <= '0;
      discard_pending <= 1'b0;
      prev_hit        <= 1'b0;
      switch_count    <= '0;
      early_count     <= '0;
      late_count      <= '0;
      boundary_move   <= 1'b0;
      phase           <= '0;
      next_phase      <= '0;
      mer_low_count   <= '0;
      lock_frame      <= '0;
      false_lock      <= 1'b0;
      move_reported   <= '0;
      ref_lag         <= '0;
      anchor_lag      <= '0;
    end else begin
      boundary_move <= 1'b0;
      false_lock    <= false_lock_hit && !stream_break && !mode_restart;

      if (stream_break) begin
        discard_pending <= 1'b1;
      end else if (frame_due && deliver) begin
        discard_pending <= 1'b0;
      end

      case (state)
        HFS_ACQ_CONFIRM: begin
          if (window_close && confirm_hit) begin
            confirms <= confirms + 1'b1;
            head_t0  <= head_t0 + SYM_IDX_W'($signed(boundary_lag)) + SYM_IDX_W'(frame_len);
            phase    <= phase_after(phase);
          end
        end

        HFS_ACQ_LOCKED: begin
          if (frame_due) begin
            head_t0       <= next_t0;
            next_t0       <= next_t0 + SYM_IDX_W'(frame_len);
            move_reported <= '0;
            phase         <= next_phase;
            next_phase    <= phase_after(next_phase);
          end
          if (mer_counts) begin
            mer_low_count <= !mer_low ? '0 : (mer_low_count == 8'hFF) ? mer_low_count
                : mer_low_count + 1'b1;
          end
          if (window_close) begin
            path_level <= AVG_W'($signed({1'b0, path_level}) + level_step);
            if (head_hit) begin
              misses <= '0;
              if (switch_now) begin
                ref_lag      <= best_lag - LAG_W'(move);
                switch_count <= '0;
              end else begin
                ref_lag <= ref_lag - LAG_W'(move);
                switch_count <= ((best_lag != ref_lag) && switch_greater) ?
                    switch_count + 1'b1 : '0;
              end
              anchor_lag    <= anchor_seen - LAG_W'(move);
              early_count   <= (earliest_lag < 0) ? early_count + 1'b1 : '0;
              late_count    <= (earliest_lag > 0) ? late_count + 1'b1 : '0;
              next_t0       <= next_t0 + SYM_IDX_W'($signed(move));
              move_reported <= move;
              boundary_move <= (move != 0);
            end else begin
              misses      <= misses + 1'b1;
              early_count <= '0;
              late_count  <= '0;
            end
            prev_hit <= head_hit;
          end
        end

        default: begin
        end
      endcase

      // Entry into confirmation or lock
      if (state_change) begin
        case (state_next)
          HFS_ACQ_CONFIRM: begin
            head_t0    <= rotating ? ident_t0 + SYM_IDX_W'(frame_len) : predicted_t0;
            confirms   <= '0;
            phase      <= rotating ? phase_after(ident_index) : '0;
            path_level <= AVG_W'(rotating ? ident_power : best_power);
          end
          HFS_ACQ_LOCKED: begin
            misses        <= '0;
            prev_hit      <= 1'b1;
            path_level    <= AVG_W'(best_power);
            ref_lag       <= best_lag - boundary_lag;
            anchor_lag    <= '0;
            switch_count  <= '0;
            early_count   <= '0;
            late_count    <= '0;
            next_t0       <= head_t0 + SYM_IDX_W'($signed(boundary_lag)) + SYM_IDX_W'(frame_len);
            move_reported <= '0;
            next_phase    <= phase_after(phase);
            mer_low_count <= '0;
            lock_frame    <= frame_index;
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Reference path of the head whose alias windows go out next. The confirmed head
  // starts on its earliest path, and its strongest lag becomes the reference.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alias_origin <= '0;
    end else if (state_change && (state_next == HFS_ACQ_LOCKED)) begin
      alias_origin <= head_t0 + SYM_IDX_W'($signed(best_lag));
    end else if ((state == HFS_ACQ_LOCKED) && frame_due) begin
      alias_origin <= next_t0 + SYM_IDX_W'($signed(ref_lag));
    end
  end

  // Frame timer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_due <= 1'b0;
    end else begin
      frame_due <= (state == HFS_ACQ_LOCKED) && !state_change && sym_valid
          && (sym_idx == next_t0 - 1'b1);
    end
  end

  // A mode commit sends one unlocked event with discard set, which empties the
  // frame jobs, and takes no frame index.
  logic mode_discard_now;

  assign mode_discard_now = commit && in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid <= 1'b0;
      frame_index <= '0;
      frame_event <= '0;
      in_flight   <= 1'b0;
    end else begin
      frame_valid <= (frame_due && !state_change) || mode_discard_now;
      if (mode_discard_now || stream_break) begin
        in_flight <= 1'b0;
      end else if (frame_due && !state_change) begin
        in_flight <= 1'b1;
      end

      if (frame_due && !state_change) begin
        frame_index <= frame_index + 1'b1;
        frame_event.t0 <= next_t0;
        frame_event.frame <= frame_index;
        frame_event.phase <= next_phase;
        frame_event.mode <= cfg.mode;
        frame_event.locked <= deliver;
        frame_event.move <= (move_reported > 0) ? HFS_MOVE_LATE
            : (move_reported < 0) ? HFS_MOVE_EARLY : HFS_MOVE_NONE;
        frame_event.discard <= discard_pending && deliver;
      end

      // The restart of a mode commit flushes, so this never meets a locked event
      if (mode_discard_now) begin
        frame_event.t0      <= latest + 1'b1;
        frame_event.frame   <= frame_index;
        frame_event.phase   <= '0;
        frame_event.mode    <= cfg.mode;
        frame_event.locked  <= 1'b0;
        frame_event.move    <= HFS_MOVE_NONE;
        frame_event.discard <= 1'b1;
      end
    end
  end

  // Last index of the first confirmation when its window is counted from the search close.
  // The peak register still holds the last search report until the confirmation replaces it.
  logic [SYM_IDX_W-1:0] window_span;
  logic [SYM_IDX_W-1:0] window_tail;
  logic [SYM_IDX_W-1:0] window_last;
  logic [SYM_IDX_W-1:0] late_last;
  logic [SYM_IDX_W-1:0] late_lead;
  logic                 late_window;

  assign late_lead = late_last - window_last;

  always_ff @(posedge clk) begin
    window_span <= SYM_IDX_W'(cfg.bsw) + SYM_IDX_W'(cfg.fsw) + SYM_IDX_W'(seq_len) - 1'b1;
    window_tail <= SYM_IDX_W'(cfg.mode.pre_len) + SYM_IDX_W'(cfg.fsw) + SYM_IDX_W'(seq_len) - 1'b1;
    window_last <= head_t0 + window_tail;
    late_last   <= peak.last_idx + window_span;
    late_window <= $signed(late_lead) > 0;
  end

  // Peak reports
  logic                     report_held;
  logic                     search_reported;
  logic     [          1:0] alias_beats;
  hfs_acc_t [      ANT-1:0] alias_prev_value;
  hfs_acc_t [      ANT-1:0] alias_value;
  logic     [ ENERGY_W-1:0] last_peak_r2;
  logic     [ ENERGY_W-1:0] last_energy;

  // The alias report waits until the place of the late window, t0 + b + 2L - 1, has been
  // received, even for an early pair. Sent at once, its update could be presented while
  // the tracking update of the same head still waits in the NCO, and the NCO holds one.
  logic                     alias_wait;
  logic                     alias_due;
  logic     [ PN_LEN_W+1:0] alias_reach;
  logic     [SYM_IDX_W-1:0] alias_due_idx;
  logic     [SYM_IDX_W-1:0] alias_lead;

  // Every alias report also waits for the head's own reading. With the exit rule on, a
  // head past the alias check that reads an alias reports as well, so hfs_trk sums the
  // run. The head that completes the run closes that sum, hfs_trk moves the held carrier
  // by the multiple of the frame rate that was read, and the lock ends with that report.
  // For an early pair the exit therefore waits up to about a head length.
  logic                     reading_seen;
  logic                     first_held;
  logic                     closing_held;
  logic                     run_held;
  logic                     run_reported;
  logic                     exit_held;
  logic                     alias_send;

  assign alias_send = (alias_wait || run_held) && alias_due && reading_seen
      && !(window_close && head_hit);
  assign alias_exit_hit = alias_send && exit_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_seen <= 1'b0;
      first_held   <= 1'b0;
      closing_held <= 1'b0;
      run_held     <= 1'b0;
      exit_held    <= 1'b0;
      run_reported <= 1'b0;
    end else if (state_change) begin
      reading_seen <= 1'b0;
      first_held   <= 1'b0;
      closing_held <= 1'b0;
      run_held     <= 1'b0;
      exit_held    <= 1'b0;
      run_reported <= 1'b0;
    end else if (frame_due || alias_send) begin
      reading_seen <= 1'b0;
      first_held   <= 1'b0;
      closing_held <= 1'b0;
      run_held     <= 1'b0;
      exit_held    <= 1'b0;
      if (alias_send && !alias_wait) begin
        run_reported <= 1'b1;
      end
    end else begin
      if (alias_reading) begin
        reading_seen <= 1'b1;
        first_held   <= alias_first;
        closing_held <= alias_closing;
        run_held     <= alias_hit && (cfg.alias_exit != '0) && !alias_wait;
        if (!alias_hit) begin
          run_reported <= 1'b0;
        end
      end
      if (alias_exit && (state == HFS_ACQ_LOCKED)) begin
        exit_held <= 1'b1;
      end
    end
  end

  assign alias_lead = latest - alias_due_idx;

  always_ff @(posedge clk) begin
    alias_reach   <= (PN_LEN_W + 2)'(alias_offset) + (PN_LEN_W + 2)'({seq_len, 1'b0}) - 1'b1;
    alias_due_idx <= alias_t0 + SYM_IDX_W'(alias_reach);
    alias_due     <= !alias_lead[SYM_IDX_W-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_valid       <= 1'b0;
      peak             <= '0;
      report_held      <= 1'b0;
      search_reported  <= 1'b0;
      alias_beats      <= '0;
      alias_done       <= 1'b0;
      alias_wait       <= 1'b0;
      alias_prev_value <= '0;
      alias_value      <= '0;
      last_peak_r2     <= '0;
      last_energy      <= '0;
    end else begin
      peak_valid <= 1'b0;

      case (state)
        HFS_ACQ_SEARCH, HFS_ACQ_IDENT: begin
          if (window_close && best_found) begin
            send_search_report();
            // With rotating heads the report waits for the lookup, which sets its pair bit
            if (ident_lookup) begin
              peak_valid  <= 1'b0;
              report_held <= 1'b1;
            end
          end
          if (ident_done) begin
            peak_valid <= report_held;
            peak.pair <= ident_hit;
            peak.distance <= ident_hit ? (FRAME_LEN_W + 1)'(frame_len)
                + (FRAME_LEN_W + 1)'(ident_slip) : '0;
            report_held <= 1'b0;
          end
        end

        HFS_ACQ_CONFIRM: begin
          if (window_close && confirm_hit) begin
            send_track_report(1'b1);
          end
        end

        HFS_ACQ_LOCKED: begin
          if (frame_due) begin
            alias_beats <= '0;
          end else if (alias_beat) begin
            alias_beats <= alias_beats + 1'b1;
            if (alias_beats == '0) begin
              alias_prev_value <= beat_value;
            end else begin
              alias_value <= beat_value;
              alias_wait  <= alias_report;
            end
          end

          // A tracking report in the same cycle goes first
          if (window_close && head_hit) begin
            send_track_report(prev_hit);
          end else if (alias_send) begin
            alias_wait <= 1'b0;
            send_alias_report();
            if (alias_wait && closing_held) begin
              alias_done <= 1'b1;
            end
          end
        end

        default: begin
        end
      endcase

      if (state_change) begin
        report_held <= 1'b0;
        alias_beats <= '0;
        alias_wait  <= 1'b0;
        alias_done  <= (cfg.alias_heads == '0);
      end
    end
  end

  task automatic send_search_report();
    peak_valid      <= 1'b1;
    peak            <= '0;
    peak.pair       <= paired;
    peak.distance   <= rotating ? '0 : (FRAME_LEN_W + 1)'(frame_len);
    peak.pos        <= best_pos;
    search_reported <= 1'b1;
    peak.pos_next   <= best_pos;
    peak.last_idx   <= window_start + SYM_IDX_W'(frame_len) + SYM_IDX_W'(seq_len) - SYM_IDX_W'(2);
    for (int a = 0; a < ANT; a++) begin
      peak.value[a]      <= best_value[a];
      peak.value_next[a] <= best_value[a];
    end
    if (best_late_found) begin
      send_timing(best_early, best_power, best_late, best_early_value, best_late_value);
    end
    last_peak_r2 <= ENERGY_W'(best_power);
    last_energy  <= best_energy;
  endtask

  // Reports of a run past the check form a check of their own, which the exit closes
  task automatic send_alias_report();
    peak_valid      <= 1'b1;
    peak            <= '0;
    peak.alias_pair <= 1'b1;
    peak.alias_last <= exit_held || (alias_wait && closing_held);
    peak.pair       <= alias_wait ? first_held : !run_reported;
    peak.frame_len  <= frame_len;
    peak.head_len   <= alias_early ? alias_early_span : alias_late_span;
    peak.pos        <= alias_t0;
    peak.pos_next   <= alias_t0;
    peak.last_idx   <= alias_due_idx;
    for (int a = 0; a < ANT; a++) begin
      peak.value[a]      <= alias_value[a];
      peak.value_next[a] <= alias_prev_value[a];
    end
  endtask

  task automatic send_track_report(logic pair);
    logic [SYM_IDX_W-1:0] origin;
    origin = head_t0 + SYM_IDX_W'(cfg.mode.pre_len);
    last_peak_r2 <= ENERGY_W'(best_power);
    last_energy <= best_energy;
    peak_valid <= 1'b1;
    peak <= '0;
    peak.pair <= pair;
    peak.last_idx <= origin + SYM_IDX_W'(cfg.fsw) + SYM_IDX_W'(seq_len) - 1'b1;

    // A search peak lies o_k past its head start and a tracked one pre_len + lag past it
    peak.distance <= search_reported ? (FRAME_LEN_W + 1)'(origin - peak.pos)
        : (FRAME_LEN_W + 1)'(frame_len);
    search_reported <= 1'b0;

    // The request of the first confirmation goes out at the search window close, which can
    // come after its window began. The correlator then reads the ring back to back and closes
    // late, so the report counts its window from the close to keep its update in time.
    if (search_reported && late_window) begin
      peak.last_idx <= late_last;
    end
    if (state == HFS_ACQ_CONFIRM) begin
      peak.pos      <= origin + SYM_IDX_W'($signed(best_lag));
      peak.pos_next <= origin + SYM_IDX_W'($signed(best_lag));
      for (int a = 0; a < ANT; a++) begin
        peak.value[a]      <= best_value[a];
        peak.value_next[a] <= best_value[a];
      end
      if (best_late_found) begin
        send_timing(best_early, best_power, best_late, best_early_value, best_late_value);
      end
    end else begin
      peak.pos      <= origin + SYM_IDX_W'($signed(ref_lag));
      peak.pos_next <= origin + SYM_IDX_W'($signed(switch_now ? best_lag : ref_lag));
      for (int a = 0; a < ANT; a++) begin
        peak.value[a]      <= ref_value[a];
        peak.value_next[a] <= switch_now ? best_value[a] : ref_value[a];
      end
      // Timing fields stay 0 unless the reading measures the path that the loop follows. After
      // a switch the loop follows the new reference, and a faded old one reads mostly noise.
      if (ref_significant && ref_late_found && !switch_now) begin
        send_timing(ref_early, ref_power, ref_late, ref_early_value, ref_late_value);
      end
    end
  endtask

  // Powers and half-symbol values around the lag that the timing loop measures
  task automatic send_timing(logic [PEAK_POWER_W-1:0] early, logic [PEAK_POWER_W-1:0] on_time,
                             logic [PEAK_POWER_W-1:0] late, hfs_acc_t [ANT-1:0] early_value,
                             hfs_acc_t [ANT-1:0] late_value);
    peak.early   <= early;
    peak.on_time <= on_time;
    peak.late    <= late;
    for (int a = 0; a < ANT; a++) begin
      peak.value_early[a] <= early_value[a];
      peak.value_late[a]  <= late_value[a];
    end
  endtask

  always_comb begin
    status               = '0;
    status.state         = state;
    status.peak_r2       = last_peak_r2;
    status.window_energy = last_energy;
    status.phase         = phase;
    status.main_path     = ref_lag;
  end

`ifndef SYNTHESIS
  a_locked_move :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_valid && (state == HFS_ACQ_LOCKED) |-> frame_event.t0 == head_t0)
  else $error("hfs_acq frame event and head disagree");

  a_exit_within_head :
  assert property (@(posedge clk) disable iff (!rst_n) exit_held |-> !frame_due)
  else $error("hfs_acq alias exit still waiting at the next head");

  a_switch_untimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      peak_valid && !peak.alias_pair && (peak.pos_next != peak.pos) |-> (peak.on_time == '0)
      && (peak.early == '0) && (peak.late == '0))
  else $error("hfs_acq switching head reported a timing reading");

  a_false_lock_locked :
  assert property (@(posedge clk) disable iff (!rst_n) false_lock |-> $past(
      state == HFS_ACQ_LOCKED
  ))
  else $error("hfs_acq false lock outside the locked state");

  a_held_before_alias :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_valid && !frame_event.locked && !frame_event.discard |-> $past(
      (state == HFS_ACQ_LOCKED) && !deliver
  ))
  else $error("hfs_acq unlocked frame event without discard after the alias check and scan");
`endif

endmodule
