// Coarse stages and code search of hfs_acq.
//
// In the two coarse stages we sum the strongest lag of each window over the averaged
// windows and hand the sum to hfs_trk as one coarse measurement. During code search
// every window close compares the peak with the one a frame earlier, counts the
// windows towards the search timeout and counts the failed identification attempts.
// A coarse angle close to the wrap limit sets a pending wrap step, which is sent in
// place of a coarse pass when the search next times out. A coarse window whose peak
// does not stand out of its own mean power restarts the stage, so no correction is
// ever measured on noise. After a loss of lock the search keeps the carrier word that
// the loops held and restarts itself for as long as its windows hear no head.
module hfs_acq_search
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
    input  hfs_acq_state_e                      state,
    input  hfs_acq_state_e                      state_next,
    input  logic                                state_change,
    input  logic                                wrap_restart,
    input  logic                                loss_search,
    input  logic                                bypass_restart,
    input  logic                                search_timeout_hit,
    input  logic                                rotating,
    input  logic             [             3:0] avg_windows,
    input  logic             [     COUNT_W-1:0] timeout_windows,
    input  logic             [             3:0] ident_target,
    input  logic             [     FRAME_W-1:0] frame_len,
    input  logic             [      PN_LEN_W:0] seq_len,
    input  logic             [   SYM_IDX_W-1:0] latest,
    input  logic             [   SYM_IDX_W-1:0] window_start,
    input  logic             [     DELAY_W-1:0] corr_delay,
    input  logic                                beat_valid,
    input  logic             [PEAK_POWER_W-1:0] beat_power,
    input  logic                                trk_done,
    input  logic                                trk_skipped,
    input  logic signed      [     ANGLE_W-1:0] trk_angle,
    input  logic                                window_close,
    input  logic                                best_found,
    input  logic             [   SYM_IDX_W-1:0] best_pos,
    input  logic             [PEAK_POWER_W-1:0] best_power,
    input  hfs_acc_t         [CFG.antennas-1:0] best_value,
    input  logic                                ident_lookup,
    input  logic                                ident_done,
    input  logic                                ident_unique,
    output logic                                paired,
    output logic                                timeout,
    output logic                                wrap_pending,
    output logic                                wrap_step,
    output logic             [             3:0] ident_tries,
    output logic             [       AVG_W-1:0] peak_level,
    output logic                                peak_level_valid,
    output logic                                coarse_quiet,
    output logic                                coarse_valid,
    output hfs_coarse_meas_t                    coarse,
    output logic                                ident_retry,
    output logic                                ident_fail,
    output logic                                relock_hold
);

  localparam int unsigned ANT = CFG.antennas;

  // Decisions at each window close
  logic        [   SYM_IDX_W-1:0] prev_pos;
  logic                           prev_found;
  logic signed [   SYM_IDX_W-1:0] pair_error;
  logic signed [COARSE_SUM_W-1:0] sum_re;
  logic signed [COARSE_SUM_W-1:0] sum_im;
  logic signed [COARSE_SUM_W-1:0] window_re;
  logic signed [COARSE_SUM_W-1:0] window_im;
  logic        [     COUNT_W-1:0] search_windows;
  logic        [             3:0] windows_done;
  logic                           trk_wait;
  logic                           wrap_down;

  // A search entered from a lost lock restarts on its timeout while no window before the
  // closing one has held a candidate. Coarse windows that straddle the return of a faded
  // signal measured corrections hundreds of kHz off, so only a search timeout with heads
  // heard goes back to the coarse stages. The closing window does not count, because its
  // peak may be the first head back, which the next window pairs.
  logic                           relocking;
  logic                           heard;

  assign relock_hold = relocking && !heard;

  // Power sum of the coarse window. The peak must reach 1/256 of the sum, which is about
  // 16 times the mean beat at F = 4200. Noise alone passes once in about 3,000 windows,
  // and a peak at 0 dB SNR stands near 64 times the mean.
  localparam int unsigned QUIET_SHIFT = 8;
  localparam int unsigned WINDOW_SUM_W = PEAK_POWER_W + FRAME_W;

  logic [WINDOW_SUM_W-1:0] window_sum;
  logic                    window_loud;

  assign window_loud = (WINDOW_SUM_W'(best_power) << QUIET_SHIFT) >= window_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_sum <= '0;
    end else if (state_change || window_close) begin
      window_sum <= '0;
    end else if (beat_valid) begin
      window_sum <= window_sum + WINDOW_SUM_W'(beat_power);
    end
  end

  assign paired  = !rotating && best_found && prev_found && (pair_error >= -2) && (pair_error <= 2);
  assign timeout = (search_windows + 1'b1 >= timeout_windows) && !paired && !ident_lookup;

  always_comb begin
    window_re = '0;
    window_im = '0;
    for (int a = 0; a < ANT; a++) begin
      window_re += COARSE_SUM_W'(best_value[a].re);
      window_im += COARSE_SUM_W'(best_value[a].im);
    end
  end

  // Search window operands, registered in the cycle before the close
  logic signed [AVG_W:0] peak_step;

  always_ff @(posedge clk) begin
    pair_error <= best_pos - prev_pos - SYM_IDX_W'(frame_len);
    peak_step <= ($signed(
        {1'b0, AVG_W'(best_power)}
    ) - $signed(
        {1'b0, peak_level}
    )) >>> cfg.search_adapt_shift;
  end

  function automatic logic [16:0] absolute_angle(logic signed [ANGLE_W-1:0] angle);
    return (angle < 0) ? 17'(-$signed({angle[ANGLE_W-1], angle})) : 17'(angle);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coarse           <= '0;
      coarse_valid     <= 1'b0;
      coarse_quiet     <= 1'b0;
      peak_level       <= '0;
      peak_level_valid <= 1'b0;
      prev_pos         <= '0;
      prev_found       <= 1'b0;
      sum_im           <= '0;
      sum_re           <= '0;
      trk_wait         <= 1'b0;
      windows_done     <= '0;
      search_windows   <= '0;
      wrap_pending     <= 1'b0;
      wrap_down        <= 1'b0;
      wrap_step        <= 1'b0;
      ident_tries      <= '0;
      ident_retry      <= 1'b0;
      ident_fail       <= 1'b0;
      relocking        <= 1'b0;
      heard            <= 1'b0;
    end else begin
      coarse_valid <= 1'b0;
      coarse_quiet <= 1'b0;
      ident_retry  <= 1'b0;
      ident_fail   <= 1'b0;

      case (state)
        HFS_ACQ_COARSE1, HFS_ACQ_COARSE2: begin
          if (window_close && !trk_wait && !state_change && !window_loud) begin
            coarse_quiet <= 1'b1;
            trk_wait     <= 1'b1;
          end else if (window_close && !trk_wait) begin
            sum_re       <= sum_re + window_re;
            sum_im       <= sum_im + window_im;
            windows_done <= windows_done + 1'b1;
            if (windows_done + 1'b1 >= avg_windows) begin
              coarse_valid <= 1'b1;
              coarse.wrap <= 1'b0;
              coarse.down <= 1'b0;
              coarse.delay <= corr_delay;
              coarse.re <= sum_re + window_re;
              coarse.im <= sum_im + window_im;
              coarse.last_idx <= window_start + SYM_IDX_W'(frame_len) + SYM_IDX_W'(seq_len)
                  - SYM_IDX_W'(2) + SYM_IDX_W'(corr_delay);
              trk_wait <= 1'b1;
            end
          end
          if (trk_done && (state == HFS_ACQ_COARSE1) && !trk_skipped) begin
            wrap_pending <= (absolute_angle(trk_angle) >= 17'(32768) - 17'(cfg.wrap_dist[15:0]));
            wrap_down    <= (trk_angle > 0);
          end
        end

        HFS_ACQ_SEARCH, HFS_ACQ_IDENT: begin
          if (trk_done && wrap_step) begin
            wrap_step <= 1'b0;
          end
          if (window_close) begin
            search_windows <= bypass_restart ? '0 : search_windows + 1'b1;
            heard          <= (heard && !bypass_restart) || best_found;
            prev_found     <= best_found;
            prev_pos       <= best_pos;
            if (best_found) begin
              if (!peak_level_valid) begin
                peak_level       <= AVG_W'(best_power);
                peak_level_valid <= 1'b1;
              end else begin
                peak_level <= AVG_W'($signed({1'b0, peak_level}) + peak_step);
              end
            end
          end
          if (ident_done) begin
            if (!ident_unique && !search_timeout_hit) begin
              ident_tries <= (state == HFS_ACQ_SEARCH) ? '0 : ident_tries + 1'b1;
              ident_retry <= (state == HFS_ACQ_SEARCH) || (ident_tries + 1'b1 < ident_target);
              ident_fail  <= (state == HFS_ACQ_IDENT) && (ident_tries + 1'b1 >= ident_target);
            end
          end
        end

        default: begin
        end
      endcase

      // Entry into the next state, or a restart of the present one
      if (state_change) begin
        trk_wait     <= 1'b0;
        windows_done <= '0;
        prev_found   <= 1'b0;
        if ((state_next == HFS_ACQ_SEARCH) && (state != HFS_ACQ_CONFIRM)
            && (state != HFS_ACQ_IDENT)) begin
          heard <= 1'b0;
        end
        if (loss_search) begin
          relocking <= 1'b1;
        end else if ((state_next != HFS_ACQ_SEARCH) && (state_next != HFS_ACQ_IDENT)
            && (state_next != HFS_ACQ_CONFIRM)) begin
          relocking <= 1'b0;
        end
        case (state_next)
          HFS_ACQ_COARSE1, HFS_ACQ_COARSE2: begin
            sum_re <= '0;
            sum_im <= '0;
            if ((state_next == HFS_ACQ_COARSE1) && (state != HFS_ACQ_COARSE1)) begin
              wrap_pending <= 1'b0;
            end
          end
          // The lock settles the wrap question, and a later step would move the held word
          HFS_ACQ_LOCKED: begin
            wrap_pending <= 1'b0;
          end
          HFS_ACQ_SEARCH: begin
            peak_level_valid <= 1'b0;
            if (wrap_restart) begin
              wrap_pending    <= 1'b0;
              wrap_step       <= 1'b1;
              search_windows  <= '0;
              coarse_valid    <= 1'b1;
              coarse.wrap     <= 1'b1;
              coarse.down     <= wrap_down;
              coarse.delay    <= cfg.coarse_d1;
              coarse.re       <= '0;
              coarse.im       <= '0;
              coarse.last_idx <= latest;
            end else if ((state != HFS_ACQ_CONFIRM) && (state != HFS_ACQ_IDENT)) begin
              search_windows <= '0;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  a_one_measurement :
  assert property (@(posedge clk) disable iff (!rst_n) coarse_valid |=> !coarse_valid)
  else $error("hfs_acq coarse measurement longer than one cycle");
`endif

endmodule
