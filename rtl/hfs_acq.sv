// Acquisition controller and frame timer.
//
// The state machine walks from AGC settle through the D=10 and D=50 coarse
// stages and the sliding code search to confirmation and lock. It keeps the
// correlator fed with frame-length windows of 24-lag requests, or with one
// tracking window and one CIR request per head once locked, and decides on
// the beats as they arrive. Measurements go to hfs_trk, which owns the NCOs.
module hfs_acq
  import hfs_pkg::*;
#(
    parameter hfs_cfg_t CFG   = HFS_CFG_BUILD,
    parameter type      REQ_T = hfs_corr_req_t,
    parameter type      RSP_T = hfs_corr_rsp_t
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  hfs_acq_cfg_t                          cfg,
    input  logic                                  sym_valid,
    input  hfs_sym_meta_t                         sym_meta,
    output logic                                  corr_req_valid,
    input  logic                                  corr_req_ready,
    output REQ_T                                  corr_req,
    output logic                                  corr_flush,
    input  logic                                  corr_rsp_valid,
    input  RSP_T                                  corr_rsp,
    input  hfs_acc_t           [CFG.antennas-1:0] corr_value,
    output hfs_tbl_rd_t                           tbl_rd,
    input  hfs_tbl_rsp_t                          tbl_rsp,
    output logic                                  coarse_valid,
    output hfs_coarse_meas_t                      coarse,
    input  logic                                  coarse_done,
    input  hfs_coarse_result_t                    coarse_result,
    output logic                                  peak_valid,
    output hfs_peak_t                             peak,
    output logic                                  frame_valid,
    output hfs_frame_event_t                      frame_event,
    output hfs_acq_status_t                       status,
    output logic                                  lock_gained,
    output logic                                  lock_lost,
    output logic                                  boundary_move
);

  localparam int unsigned ANT = CFG.antennas;
  localparam int unsigned FRAME_W = 13;
  localparam int unsigned AVG_W = ENERGY_W;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned SEARCH_LAGS = CORR_LANES;

  typedef enum logic [1:0] {
    ISSUE_NONE,
    ISSUE_WINDOWS,
    ISSUE_TRACK,
    ISSUE_HEAD
  } issue_e;

  // Geometry
  logic [  PN_LEN_W:0] seq_len;
  logic [HEAD_LEN_W:0] head_len;
  logic [ FRAME_W-1:0] frame_len;
  logic [  PN_LEN_W:0] base_offset;
  logic [   AMBLE_W:0] cir_offset;
  logic [   LAG_W-1:0] track_lags;

  assign seq_len = (cfg.mode.degree == PN_DEG_W'(8)) ? 10'd255 : 10'd511;
  assign head_len = (HEAD_LEN_W + 1)'(cfg.mode.pre_len) + (HEAD_LEN_W + 1)'(seq_len)
      + (HEAD_LEN_W + 1)'(cfg.mode.post_len);
  assign frame_len = FRAME_W'(head_len) + FRAME_W'(BODY_LEN);
  assign base_offset = (tbl_rsp.shift == '0) ? '0 : seq_len - (PN_LEN_W + 1)'(tbl_rsp.shift);
  logic [AMBLE_W-1:0] track_offset;

  // The request offsets are registered, so no path runs from the configuration
  // inputs through the 32-bit add to the request port in one cycle. They follow
  // a commit one cycle late, long before the next head needs them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cir_offset   <= '0;
      track_offset <= '0;
    end else begin
      cir_offset <= (AMBLE_W + 1)'(cfg.mode.pre_len) + (AMBLE_W + 1)'(cfg.mode.post_len)
          - (AMBLE_W + 1)'(cfg.margin);
      track_offset <= cfg.mode.pre_len;
    end
  end
  assign track_lags = LAG_W'(cfg.bsw) + LAG_W'(cfg.fsw) + 1'b1;

  // Symbol position
  logic [SYM_IDX_W-1:0] latest;
  logic                 stream_break;

  assign stream_break = sym_valid && sym_meta.brk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latest <= '0;
    end else if (sym_valid) begin
      latest <= sym_meta.idx;
    end
  end

  // State
  hfs_acq_state_e                    state;
  hfs_acq_state_e                    state_next;
  logic                              state_change;
  logic                              trk_wait;
  logic           [            15:0] settle_count;
  logic           [             3:0] windows_done;
  logic           [     COUNT_W-1:0] search_windows;
  logic           [             3:0] confirms;
  logic           [     COUNT_W-1:0] misses;
  logic           [             3:0] losses;
  logic                              wrap_pending;
  logic                              wrap_down;
  logic                              wrap_step;
  logic                              discard_pending;
  logic           [ PHASE_IDX_W-1:0] phase;
  logic                              frame_due;
  logic           [             2:0] alias_left;
  logic                              alias_held;
  hfs_acc_t       [CFG.antennas-1:0] alias_head_value;
  logic                              alias_beat;
  logic           [    ENERGY_W-1:0] last_peak_r2;
  logic           [    ENERGY_W-1:0] last_energy;
  logic                              wrap_restart;

  assign corr_flush   = state_change;
  assign tbl_rd.index = (state == HFS_ACQ_SEARCH) ? '0 : phase;

  // Request issue
  issue_e                   issue_mode;
  logic   [  SYM_IDX_W-1:0] issue_first;
  logic   [    FRAME_W-1:0] issue_left;
  logic   [            3:0] issue_windows;
  logic                     issue_track;
  logic                     issue_cir;
  logic                     issue_alias_head;
  logic                     issue_alias_repeat;
  logic   [  SYM_IDX_W-1:0] head_t0;
  logic   [FRAME_IDX_W-1:0] frame_index;
  logic                     req_fire;

  assign req_fire = corr_req_valid && corr_req_ready;

  always_comb begin
    corr_req       = '0;
    corr_req.first = issue_first;
    corr_req.phase = phase;
    corr_req.state = tbl_rsp.state;
    corr_req.frame = frame_event.frame;
    corr_req.delay = (state == HFS_ACQ_COARSE2) ? cfg.coarse_d2 : cfg.coarse_d1;
    corr_req_valid = 1'b0;

    case (issue_mode)
      ISSUE_WINDOWS: begin
        corr_req.pass = (state == HFS_ACQ_SEARCH) ? HFS_PASS_SEARCH : HFS_PASS_COARSE;
        corr_req.lag_first = '0;
        corr_req.lags = (issue_left > FRAME_W'(SEARCH_LAGS)) ? LAG_W'(SEARCH_LAGS)
            : LAG_W'(issue_left);
        corr_req_valid = !state_change;
      end
      ISSUE_TRACK, ISSUE_HEAD: begin
        if (issue_track) begin
          corr_req.pass      = HFS_PASS_TRACK;
          corr_req.first     = head_t0 + SYM_IDX_W'(track_offset);
          corr_req.lag_first = -LAG_W'(cfg.bsw);
          corr_req.lags      = track_lags;
        end else if (issue_cir) begin
          corr_req.pass      = HFS_PASS_CIR;
          corr_req.first     = head_t0 + SYM_IDX_W'(cir_offset);
          corr_req.lag_first = -LAG_W'(cfg.margin);
          corr_req.lags      = LAG_W'(seq_len);
        end else begin
          corr_req.pass      = HFS_PASS_SEARCH;
          corr_req.first     = issue_alias_head ? head_t0 : head_t0 + SYM_IDX_W'(seq_len);
          corr_req.lag_first = '0;
          corr_req.lags      = LAG_W'(1);
        end
        corr_req_valid = (issue_track || issue_cir || issue_alias_head || issue_alias_repeat)
            && !state_change;
      end
      default: begin
      end
    endcase
  end

  // Beat power and tests
  logic     [       AVG_W-1:0] path_level;
  logic     [       AVG_W-1:0] peak_level;
  logic                        peak_level_valid;
  logic                        beat_valid;
  RSP_T                        beat;
  hfs_acc_t [         ANT-1:0] beat_value;
  logic     [PEAK_POWER_W-1:0] beat_power;
  logic                        beat_eta;
  logic                        beat_floor;
  logic                        beat_path;
  logic                        beat_adapt;

  hfs_acq_metric #(
      .CFG  (CFG),
      .RSP_T(RSP_T)
  ) u_metric (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (state_change),
      .degree        (cfg.mode.degree),
      .eta           (cfg.search_eta),
      .floor_ratio   (cfg.thr_floor),
      .path_ratio    (cfg.path_thr),
      .path_level    (path_level),
      .peak_level    (peak_level_valid ? peak_level : '0),
      .in_valid      (corr_rsp_valid && !state_change),
      .in_rsp        (corr_rsp),
      .in_value      (corr_value),
      .out_valid     (beat_valid),
      .out_rsp       (beat),
      .out_value     (beat_value),
      .out_power     (beat_power),
      .out_pass_eta  (beat_eta),
      .out_pass_floor(beat_floor),
      .out_pass_path (beat_path),
      .out_pass_adapt(beat_adapt)
  );

  // Single-lag search beats of a locked head are the frame-rate alias measurement
  assign alias_beat = beat_valid && (state == HFS_ACQ_LOCKED) && (beat.pass == HFS_PASS_SEARCH);

  // Window bookkeeping and the peaks of each window
  logic                           window_close;
  logic        [   SYM_IDX_W-1:0] window_start;
  logic                           best_found;
  logic        [PEAK_POWER_W-1:0] best_power;
  logic        [   SYM_IDX_W-1:0] best_pos;
  logic signed [       LAG_W-1:0] best_lag;
  hfs_acc_t    [         ANT-1:0] best_value;
  logic        [PEAK_POWER_W-1:0] best_early;
  hfs_acc_t    [         ANT-1:0] best_early_value;
  hfs_acc_t    [         ANT-1:0] best_late_value;
  logic        [PEAK_POWER_W-1:0] best_late;
  logic        [    ENERGY_W-1:0] best_energy;
  logic                           best_eta;
  logic                           best_significant;
  logic                           earliest_found;
  logic signed [       LAG_W-1:0] earliest_lag;
  logic signed [       LAG_W-1:0] ref_lag;
  hfs_acc_t    [         ANT-1:0] ref_value;
  logic        [PEAK_POWER_W-1:0] ref_early;
  hfs_acc_t    [         ANT-1:0] ref_early_value;
  hfs_acc_t    [         ANT-1:0] ref_late_value;
  logic        [PEAK_POWER_W-1:0] ref_power;
  logic        [PEAK_POWER_W-1:0] ref_late;

  hfs_acq_peak #(
      .CFG  (CFG),
      .RSP_T(RSP_T)
  ) u_peak (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (state_change),
      .frame_len       (frame_len),
      .window_start    (window_start),
      .ref_lag         (ref_lag),
      .beat_valid      (beat_valid && !alias_beat),
      .beat            (beat),
      .beat_value      (beat_value),
      .beat_power      (beat_power),
      .beat_eta        (beat_eta),
      .beat_floor      (beat_floor),
      .beat_path       (beat_path),
      .beat_adapt      (beat_adapt),
      .window_close    (window_close),
      .best_found      (best_found),
      .best_power      (best_power),
      .best_pos        (best_pos),
      .best_lag        (best_lag),
      .best_value      (best_value),
      .best_early      (best_early),
      .best_early_value(best_early_value),
      .best_late_value (best_late_value),
      .best_late       (best_late),
      .best_energy     (best_energy),
      .best_eta        (best_eta),
      .best_significant(best_significant),
      .earliest_found  (earliest_found),
      .earliest_lag    (earliest_lag),
      .ref_value       (ref_value),
      .ref_early       (ref_early),
      .ref_early_value (ref_early_value),
      .ref_late_value  (ref_late_value),
      .ref_power       (ref_power),
      .ref_late        (ref_late)
  );

  always_ff @(posedge clk) begin
    if (state_change) begin
      window_start <= issue_start();
    end else if ((state == HFS_ACQ_SEARCH) && wrap_step && coarse_done) begin
      window_start <= issue_start();
    end else if (window_close && (state != HFS_ACQ_CONFIRM) && (state != HFS_ACQ_LOCKED)) begin
      window_start <= window_start + SYM_IDX_W'(frame_len);
    end
  end

  // Start of the first window of the state being entered
  function automatic logic [SYM_IDX_W-1:0] issue_start();
    if (coarse_done && !coarse_result.skipped) begin
      return coarse_result.apply_at;
    end
    return latest + 1'b1;
  endfunction

  // Decisions at each window close
  logic        [   SYM_IDX_W-1:0] prev_pos;
  logic                           prev_found;
  logic signed [   SYM_IDX_W-1:0] pair_error;
  logic                           paired;
  logic        [   SYM_IDX_W-1:0] predicted_t0;
  logic signed [COARSE_SUM_W-1:0] sum_re;
  logic signed [COARSE_SUM_W-1:0] sum_im;
  logic signed [COARSE_SUM_W-1:0] window_re;
  logic signed [COARSE_SUM_W-1:0] window_im;
  logic        [             3:0] avg_windows;
  logic        [     COUNT_W-1:0] timeout_windows;
  logic                           timeout;
  logic                           confirm_hit;
  logic        [             3:0] confirm_target;

  assign paired          = best_found && prev_found && (pair_error >= -2) && (pair_error <= 2);
  assign avg_windows     = (cfg.coarse_avg == '0) ? 4'd1 : cfg.coarse_avg;
  assign timeout_windows = (cfg.search_timeout == '0) ? 8'd1 : cfg.search_timeout;
  assign timeout         = (search_windows + 1'b1 >= timeout_windows) && !paired;
  assign confirm_hit     = best_found && best_eta && (best_lag >= -1) && (best_lag <= 1);
  assign confirm_target  = (cfg.confirm_count == '0) ? 4'd1 : cfg.confirm_count;
  assign predicted_t0    = best_pos - SYM_IDX_W'(base_offset) + SYM_IDX_W'(frame_len);

  // Before lock the boundary may jump to the earliest path of the confirmed head
  logic signed [LAG_W-1:0] boundary_lag;

  assign boundary_lag = earliest_found ? earliest_lag : best_lag;

  always_comb begin
    window_re = '0;
    window_im = '0;
    for (int a = 0; a < ANT; a++) begin
      window_re += COARSE_SUM_W'(best_value[a].re);
      window_im += COARSE_SUM_W'(best_value[a].im);
    end
  end

  // Locked head decisions
  logic        [PEAK_POWER_W+8:0] switch_lhs;
  logic        [PEAK_POWER_W+8:0] switch_rhs;
  logic        [             3:0] switch_count;
  logic        [             3:0] early_count;
  logic        [             3:0] late_count;
  logic        [             3:0] hysteresis;
  logic                           switch_now;
  logic signed [             1:0] move;
  logic signed [             1:0] move_reported;
  logic                           head_hit;
  logic                           prev_hit;
  logic        [   SYM_IDX_W-1:0] next_t0;
  logic signed [         AVG_W:0] level_step;

  assign hysteresis = (cfg.switch_frames == '0) ? 4'd1 : cfg.switch_frames;

  // The earliest path seen since lock bounds how far the boundary may slew late
  logic signed [LAG_W-1:0] anchor_lag;
  logic signed [LAG_W-1:0] anchor_seen;
  logic signed [LAG_W-1:0] late_limit;

  assign late_limit  = -LAG_W'(cfg.margin >> 1);
  assign anchor_seen = (earliest_found && (earliest_lag < anchor_lag)) ? earliest_lag : anchor_lag;
  // Window-close operands, registered in the cycle before the close
  logic                  switch_greater;
  logic signed [AVG_W:0] peak_step;

  assign switch_lhs = (PEAK_POWER_W + 9)'(best_power) << 8;
  assign switch_rhs = (PEAK_POWER_W + 9)'(ref_power) * ((PEAK_POWER_W + 9)'(cfg.switch_margin)
      + (PEAK_POWER_W + 9)'(256));
  assign head_hit = best_found && best_significant;
  assign switch_now = head_hit && (best_lag != ref_lag) && switch_greater
      && (switch_count + 1'b1 >= hysteresis);

  always_ff @(posedge clk) begin
    pair_error <= best_pos - prev_pos - SYM_IDX_W'(frame_len);
    switch_greater <= (switch_lhs > switch_rhs);
    level_step <= ($signed(
        {1'b0, AVG_W'(best_power)}
    ) - $signed(
        {1'b0, path_level}
    )) >>> cfg.thr_avg_shift;
    peak_step <= ($signed(
        {1'b0, AVG_W'(best_power)}
    ) - $signed(
        {1'b0, peak_level}
    )) >>> cfg.search_adapt_shift;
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

  // State register and transitions
  // The register reset values (zero base, count and delays) cannot run, so settle holds
  logic config_ready;

  assign config_ready = (cfg.pn_base != '0) && (cfg.phase_count != '0)
      && (cfg.coarse_bypass || ((cfg.coarse_d1 != '0) && (cfg.coarse_d2 != '0)));

  logic bypass_restart;
  logic coarse_restart;
  logic search_timeout_hit;

  assign search_timeout_hit = (state == HFS_ACQ_SEARCH) && window_close && timeout;
  assign wrap_restart = search_timeout_hit && wrap_pending;
  assign bypass_restart = search_timeout_hit && !wrap_pending && cfg.coarse_bypass;
  assign coarse_restart = ((state == HFS_ACQ_COARSE1) || (state == HFS_ACQ_COARSE2))
      && coarse_done && coarse_result.skipped;
  assign state_change = (state_next != state) || stream_break || wrap_restart || coarse_restart;

  always_comb begin
    state_next = state;
    case (state)
      HFS_ACQ_SETTLE: begin
        if (sym_valid && config_ready && (settle_count >= cfg.settle_syms)) begin
          state_next = cfg.coarse_bypass ? HFS_ACQ_SEARCH : HFS_ACQ_COARSE1;
        end
      end
      HFS_ACQ_COARSE1: begin
        if (coarse_done && !coarse_result.skipped) begin
          state_next = HFS_ACQ_COARSE2;
        end
      end
      HFS_ACQ_COARSE2: begin
        if (coarse_done && !coarse_result.skipped) begin
          state_next = HFS_ACQ_SEARCH;
        end
      end
      HFS_ACQ_SEARCH: begin
        if (window_close && paired) begin
          state_next = HFS_ACQ_CONFIRM;
        end else if (search_timeout_hit && !wrap_pending && !cfg.coarse_bypass) begin
          state_next = HFS_ACQ_COARSE1;
        end
      end
      HFS_ACQ_CONFIRM: begin
        if (window_close && !confirm_hit) begin
          state_next = HFS_ACQ_SEARCH;
        end else if (window_close && (confirms + 1'b1 >= confirm_target)) begin
          state_next = HFS_ACQ_LOCKED;
        end
      end
      HFS_ACQ_LOCKED: begin
        if (window_close && !head_hit && (misses + 1'b1 >= loss_target())) begin
          state_next = ((losses + 1'b1 >= reacq_target()) && !cfg.coarse_bypass) ?
              HFS_ACQ_COARSE1 : HFS_ACQ_SEARCH;
        end
      end
      default: begin
        state_next = HFS_ACQ_SETTLE;
      end
    endcase
    if (stream_break) begin
      state_next = HFS_ACQ_SETTLE;
    end
  end

  function automatic logic [COUNT_W-1:0] loss_target();
    return (cfg.loss_count == '0) ? 8'd1 : cfg.loss_count;
  endfunction

  function automatic logic [3:0] reacq_target();
    return (cfg.reacq_limit == '0) ? 4'd1 : cfg.reacq_limit;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state              <= HFS_ACQ_SETTLE;
      alias_head_value   <= '0;
      coarse             <= '0;
      head_t0            <= '0;
      issue_first        <= '0;
      next_t0            <= '0;
      path_level         <= '0;
      peak               <= '0;
      peak_level         <= '0;
      prev_pos           <= '0;
      sum_im             <= '0;
      sum_re             <= '0;
      trk_wait           <= 1'b0;
      settle_count       <= '0;
      windows_done       <= '0;
      search_windows     <= '0;
      confirms           <= '0;
      misses             <= '0;
      losses             <= '0;
      wrap_pending       <= 1'b0;
      wrap_down          <= 1'b0;
      wrap_step          <= 1'b0;
      discard_pending    <= 1'b0;
      prev_found         <= 1'b0;
      prev_hit           <= 1'b0;
      peak_level_valid   <= 1'b0;
      switch_count       <= '0;
      early_count        <= '0;
      late_count         <= '0;
      issue_mode         <= ISSUE_NONE;
      issue_track        <= 1'b0;
      issue_cir          <= 1'b0;
      issue_alias_head   <= 1'b0;
      issue_alias_repeat <= 1'b0;
      alias_left         <= '0;
      alias_held         <= 1'b0;
      issue_left         <= '0;
      issue_windows      <= '0;
      coarse_valid       <= 1'b0;
      peak_valid         <= 1'b0;
      lock_gained        <= 1'b0;
      lock_lost          <= 1'b0;
      boundary_move      <= 1'b0;
      phase              <= '0;
      move_reported      <= '0;
      ref_lag            <= '0;
      anchor_lag         <= '0;
      last_peak_r2       <= '0;
      last_energy        <= '0;
    end else begin
      state <= state_next;
      coarse_valid <= 1'b0;
      peak_valid <= 1'b0;
      lock_gained <= (state_next == HFS_ACQ_LOCKED) && (state != HFS_ACQ_LOCKED);
      lock_lost <= (state == HFS_ACQ_LOCKED) && state_change
          && ((state_next != HFS_ACQ_LOCKED) || stream_break);
      boundary_move <= 1'b0;

      if (stream_break) begin
        discard_pending <= 1'b1;
      end else if (frame_due) begin
        discard_pending <= 1'b0;
      end

      // Request handshakes
      if (req_fire) begin
        if (issue_mode == ISSUE_WINDOWS) begin
          if (issue_left <= FRAME_W'(SEARCH_LAGS)) begin
            issue_left    <= frame_len;
            issue_windows <= issue_windows + 1'b1;
            if ((state != HFS_ACQ_SEARCH) && (issue_windows + 1'b1 >= avg_windows)) begin
              issue_mode <= ISSUE_NONE;
            end
          end else begin
            issue_left <= issue_left - FRAME_W'(SEARCH_LAGS);
          end
          issue_first <= issue_first + SYM_IDX_W'(corr_req.lags);
        end else if (issue_track) begin
          issue_track <= 1'b0;
        end else if (issue_cir) begin
          issue_cir <= 1'b0;
        end else if (issue_alias_head) begin
          issue_alias_head <= 1'b0;
        end else begin
          issue_alias_repeat <= 1'b0;
        end
      end

      // Work of the present state
      case (state)
        HFS_ACQ_SETTLE: begin
          if (sym_valid) begin
            settle_count <= settle_count + 1'b1;
          end
        end

        HFS_ACQ_COARSE1, HFS_ACQ_COARSE2: begin
          if (window_close && !trk_wait) begin
            sum_re       <= sum_re + window_re;
            sum_im       <= sum_im + window_im;
            windows_done <= windows_done + 1'b1;
            if (windows_done + 1'b1 >= avg_windows) begin
              coarse_valid <= 1'b1;
              coarse.wrap <= 1'b0;
              coarse.down <= 1'b0;
              coarse.delay <= corr_req.delay;
              coarse.re <= sum_re + window_re;
              coarse.im <= sum_im + window_im;
              coarse.last_idx <= window_start + SYM_IDX_W'(frame_len) + SYM_IDX_W'(seq_len)
                  - SYM_IDX_W'(2) + SYM_IDX_W'(corr_req.delay);
              trk_wait <= 1'b1;
            end
          end
          if (coarse_done && (state == HFS_ACQ_COARSE1) && !coarse_result.skipped) begin
            wrap_pending <= (absolute_angle(
                coarse_result.angle
            ) >= 17'(32768) - 17'(cfg.wrap_dist[15:0]));
            wrap_down <= (coarse_result.angle > 0);
          end
        end

        HFS_ACQ_SEARCH: begin
          if (coarse_done && wrap_step) begin
            wrap_step   <= 1'b0;
            issue_mode  <= ISSUE_WINDOWS;
            issue_first <= issue_start();
            issue_left  <= frame_len;
          end
          if (window_close) begin
            search_windows <= bypass_restart ? '0 : search_windows + 1'b1;
            prev_found     <= best_found;
            prev_pos       <= best_pos;
            if (best_found) begin
              send_search_report();
              if (!peak_level_valid) begin
                peak_level       <= AVG_W'(best_power);
                peak_level_valid <= 1'b1;
              end else begin
                peak_level <= AVG_W'($signed({1'b0, peak_level}) + peak_step);
              end
            end
          end
        end

        HFS_ACQ_CONFIRM: begin
          if (window_close && confirm_hit) begin
            confirms    <= confirms + 1'b1;
            head_t0     <= head_t0 + SYM_IDX_W'($signed(boundary_lag)) + SYM_IDX_W'(frame_len);
            issue_track <= 1'b1;
            send_track_report(1'b1);
          end
        end

        HFS_ACQ_LOCKED: begin
          if (frame_due) begin
            head_t0       <= next_t0;
            next_t0       <= next_t0 + SYM_IDX_W'(frame_len);
            issue_track   <= 1'b1;
            issue_cir     <= 1'b1;
            move_reported <= '0;
            if (alias_left != '0) begin
              issue_alias_head   <= 1'b1;
              issue_alias_repeat <= 1'b1;
              alias_left         <= alias_left - 1'b1;
            end
            phase <= (PHASE_COUNT_W'(phase) + 1'b1 >= cfg.phase_count) ? '0 : phase + 1'b1;
          end
          if (alias_beat && !alias_held) begin
            alias_held       <= 1'b1;
            alias_head_value <= beat_value;
          end else if (alias_beat) begin
            alias_held <= 1'b0;
            send_alias_report();
          end
          if (window_close) begin
            path_level <= AVG_W'($signed({1'b0, path_level}) + level_step);
            if (head_hit) begin
              misses <= '0;
              send_track_report(prev_hit);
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

      // Entry into the next state, or a restart of the present one
      if (state_change) begin
        trk_wait           <= 1'b0;
        windows_done       <= '0;
        prev_found         <= 1'b0;
        issue_track        <= 1'b0;
        issue_cir          <= 1'b0;
        issue_alias_head   <= 1'b0;
        issue_alias_repeat <= 1'b0;
        alias_held         <= 1'b0;
        settle_count       <= '0;
        issue_left         <= frame_len;
        issue_windows      <= '0;
        issue_first        <= issue_start();
        issue_mode         <= ISSUE_NONE;
        case (state_next)
          HFS_ACQ_COARSE1, HFS_ACQ_COARSE2: begin
            issue_mode <= ISSUE_WINDOWS;
            sum_re     <= '0;
            sum_im     <= '0;
            if ((state_next == HFS_ACQ_COARSE1) && (state != HFS_ACQ_COARSE1)) begin
              losses       <= '0;
              wrap_pending <= 1'b0;
            end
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
            end else begin
              issue_mode <= ISSUE_WINDOWS;
              if (state != HFS_ACQ_CONFIRM) begin
                search_windows <= '0;
              end
            end
            if (state == HFS_ACQ_LOCKED) begin
              losses <= losses + 1'b1;
            end
          end
          HFS_ACQ_CONFIRM: begin
            issue_mode  <= ISSUE_TRACK;
            issue_track <= 1'b1;
            head_t0     <= predicted_t0;
            confirms    <= '0;
            phase       <= '0;
            path_level  <= AVG_W'(best_power);
          end
          HFS_ACQ_LOCKED: begin
            issue_mode    <= ISSUE_HEAD;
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
            alias_left    <= cfg.alias_heads;
          end
          default: begin
          end
        endcase
      end
    end
  end

  function automatic logic [16:0] absolute_angle(logic signed [ANGLE_W-1:0] angle);
    return (angle < 0) ? 17'(-$signed({angle[ANGLE_W-1], angle})) : 17'(angle);
  endfunction

  task automatic send_search_report();
    peak_valid    <= 1'b1;
    peak          <= '0;
    peak.pair     <= paired;
    peak.pos      <= best_pos;
    peak.pos_next <= best_pos;
    peak.last_idx <= window_start + SYM_IDX_W'(frame_len) + SYM_IDX_W'(seq_len) - SYM_IDX_W'(2);
    peak.early    <= best_early;
    peak.on_time  <= best_power;
    peak.late     <= best_late;
    for (int a = 0; a < ANT; a++) begin
      peak.value[a]       <= best_value[a];
      peak.value_next[a]  <= best_value[a];
      peak.value_early[a] <= best_early_value[a];
      peak.value_late[a]  <= best_late_value[a];
    end
    last_peak_r2 <= ENERGY_W'(best_power);
    last_energy  <= best_energy;
  endtask

  task automatic send_alias_report();
    peak_valid      <= 1'b1;
    peak            <= '0;
    peak.alias_pair <= 1'b1;
    peak.alias_last <= (alias_left == '0);
    peak.pair       <= (alias_left == cfg.alias_heads - 1'b1);
    peak.frame_len  <= frame_len;
    peak.head_len   <= head_len;
    peak.pos        <= head_t0;
    peak.pos_next   <= head_t0;
    peak.last_idx   <= head_t0 + SYM_IDX_W'(seq_len) + SYM_IDX_W'(seq_len) - 1'b1;
    for (int a = 0; a < ANT; a++) begin
      peak.value[a]      <= beat_value[a];
      peak.value_next[a] <= alias_head_value[a];
    end
  endtask

  task automatic send_track_report(logic pair);
    logic [SYM_IDX_W-1:0] origin;
    origin = head_t0 + SYM_IDX_W'(cfg.mode.pre_len);
    last_peak_r2  <= ENERGY_W'(best_power);
    last_energy   <= best_energy;
    peak_valid    <= 1'b1;
    peak          <= '0;
    peak.pair     <= pair;
    peak.last_idx <= origin + SYM_IDX_W'(cfg.fsw) + SYM_IDX_W'(seq_len) - 1'b1;
    if (state == HFS_ACQ_CONFIRM) begin
      peak.pos      <= origin + SYM_IDX_W'($signed(best_lag));
      peak.pos_next <= origin + SYM_IDX_W'($signed(best_lag));
      peak.early    <= '0;
      peak.on_time  <= best_power;
      peak.late     <= '0;
      for (int a = 0; a < ANT; a++) begin
        peak.value[a]      <= best_value[a];
        peak.value_next[a] <= best_value[a];
      end
    end else begin
      peak.pos      <= origin + SYM_IDX_W'($signed(ref_lag));
      peak.pos_next <= origin + SYM_IDX_W'($signed(switch_now ? best_lag : ref_lag));
      peak.early    <= ref_early;
      peak.on_time  <= ref_power;
      peak.late     <= ref_late;
      for (int a = 0; a < ANT; a++) begin
        peak.value[a]       <= ref_value[a];
        peak.value_next[a]  <= switch_now ? best_value[a] : ref_value[a];
        peak.value_early[a] <= ref_early_value[a];
        peak.value_late[a]  <= ref_late_value[a];
      end
    end
  endtask

  // Frame timer

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_due <= 1'b0;
    end else begin
      frame_due <= (state == HFS_ACQ_LOCKED) && !state_change && sym_valid
          && (sym_meta.idx == next_t0 - 1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid <= 1'b0;
      frame_index <= '0;
      frame_event <= '0;
    end else begin
      frame_valid <= frame_due && !state_change;
      if (frame_due && !state_change) begin
        frame_index <= frame_index + 1'b1;
        frame_event.t0 <= next_t0;
        frame_event.frame <= frame_index;
        frame_event.phase <= phase;
        frame_event.mode <= cfg.mode;
        frame_event.locked <= 1'b1;
        frame_event.move <= (move_reported > 0) ? HFS_MOVE_LATE
            : (move_reported < 0) ? HFS_MOVE_EARLY : HFS_MOVE_NONE;
        frame_event.discard <= discard_pending;
      end
    end
  end

  always_comb begin
    status               = '0;
    status.state         = state;
    status.peak_r2       = last_peak_r2;
    status.window_energy = last_energy;
    status.phase         = phase;
    status.main_path     = ref_lag;
  end

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || corr_flush)
      corr_req_valid && !corr_req_ready |=> corr_req_valid && $stable(
      corr_req
  ))
  else $error("hfs_acq request changed while waiting");

  a_locked_move :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_valid && (state == HFS_ACQ_LOCKED) |-> frame_event.t0 == head_t0)
  else $error("hfs_acq frame event and head disagree");

  a_one_measurement :
  assert property (@(posedge clk) disable iff (!rst_n) coarse_valid |=> !coarse_valid)
  else $error("hfs_acq coarse measurement longer than one cycle");
`endif

endmodule
