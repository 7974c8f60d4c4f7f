// Acquisition controller of the inner receiver.
//
// The state machine walks from AGC settle through the D=10 and D=50 coarse
// stages, the sliding code search and, for rotating heads, the head-phase
// identification to confirmation and lock. It feeds the window beats to its
// submodules: hfs_acq_search runs the coarse stages and the search bookkeeping,
// hfs_acq_issue feeds the correlator, and hfs_acq_lock tracks the locked heads,
// times the frames and sends the peak reports. Measurements go to hfs_trk, which
// owns the NCOs.
module hfs_acq
  import hfs_pkg::*;
#(
    parameter hfs_cfg_t    CFG          = HFS_CFG_BUILD,
    parameter type         REQ_T        = hfs_corr_req_t,
    parameter type         RSP_T        = hfs_corr_rsp_t,
    parameter type         SLIP_RD_T    = hfs_slip_rd_t,
    parameter type         SLIP_RSP_T   = hfs_slip_rsp_t,
    parameter int unsigned READ_LATENCY = TBL_RD_LAT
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
    output SLIP_RD_T                              slip_rd,
    input  SLIP_RSP_T                             slip_rsp,
    input  logic                                  mode_commit,
    input  logic                                  mer_valid,
    input  logic               [ FRAME_IDX_W-1:0] mer_frame,
    input  logic               [       MER_W-1:0] mer,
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
    output logic                                  boundary_move,
    output logic                                  false_lock,
    output logic                                  ident_retry,
    output logic                                  ident_fail,
    output logic                                  long_echo,
    output logic                                  span_echo,
    output hfs_echo_far_t                         echo_far
);

  localparam int unsigned ANT = CFG.antennas;
  localparam int unsigned FRAME_W = 13;
  localparam int unsigned AVG_W = ENERGY_W;
  localparam int unsigned COUNT_W = 8;

  // Geometry
  logic [  PN_LEN_W:0] seq_len;
  logic [HEAD_LEN_W:0] head_len;
  logic [ FRAME_W-1:0] frame_len;
  logic [  PN_LEN_W:0] base_offset;

  // The geometry is registered, so no path runs from the configuration inputs through
  // its adds into the window arithmetic. It follows a mode commit one cycle late, and
  // every use after a commit waits for the registered commit pulse.
  logic [  PN_LEN_W:0] seq_len_next;
  logic [HEAD_LEN_W:0] head_len_next;

  assign seq_len_next = (cfg.mode.degree == PN_DEG_W'(8)) ? 10'd255 : 10'd511;
  assign head_len_next = (HEAD_LEN_W + 1)'(cfg.mode.pre_len) + (HEAD_LEN_W + 1)'(seq_len_next)
      + (HEAD_LEN_W + 1)'(cfg.mode.post_len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_len   <= '0;
      head_len  <= '0;
      frame_len <= '0;
    end else begin
      seq_len   <= seq_len_next;
      head_len  <= head_len_next;
      frame_len <= FRAME_W'(head_len_next) + FRAME_W'(BODY_LEN);
    end
  end
  // Limits from the configuration, registered so that no path runs from the
  // configuration inputs into the state decision, the flush and the request outputs.
  // The register reset values (zero base, count and delays) cannot run, so settle holds.
  logic               rotating;
  logic               bypass;
  logic               config_ready;
  logic [       15:0] settle_limit;
  logic [        3:0] avg_windows;
  logic [COUNT_W-1:0] timeout_windows;
  logic [        3:0] confirm_target;
  logic [        3:0] ident_target;
  logic [COUNT_W-1:0] loss_target;
  logic [        3:0] reacq_target;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotating        <= 1'b0;
      bypass          <= 1'b0;
      config_ready    <= 1'b0;
      settle_limit    <= '0;
      avg_windows     <= 4'd1;
      timeout_windows <= 8'd1;
      confirm_target  <= 4'd1;
      ident_target    <= 4'd1;
      loss_target     <= 8'd1;
      reacq_target    <= 4'd1;
    end else begin
      rotating <= (cfg.phase_count > PHASE_COUNT_W'(1));
      bypass <= cfg.coarse_bypass;
      config_ready <= (cfg.pn_base != '0) && (cfg.phase_count != '0)
          && (cfg.coarse_bypass || ((cfg.coarse_d1 != '0) && (cfg.coarse_d2 != '0)));
      settle_limit <= cfg.settle_syms;
      avg_windows <= (cfg.coarse_avg == '0) ? 4'd1 : cfg.coarse_avg;
      timeout_windows <= (cfg.search_timeout == '0) ? 8'd1 : cfg.search_timeout;
      confirm_target <= (cfg.confirm_count == '0) ? 4'd1 : cfg.confirm_count;
      ident_target <= (cfg.ident_retries == '0) ? 4'd1 : cfg.ident_retries;
      loss_target <= (cfg.loss_count == '0) ? 8'd1 : cfg.loss_count;
      reacq_target <= (cfg.reacq_limit == '0) ? 4'd1 : cfg.reacq_limit;
    end
  end

  assign base_offset = (tbl_rsp.shift == '0) ? '0 : seq_len - (PN_LEN_W + 1)'(tbl_rsp.shift);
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

  // The answer of hfs_trk is registered, which keeps that input off the flush output.
  // Its correction applies tens of symbols later, so the cycle is of no account.
  logic               trk_done;
  hfs_coarse_result_t trk_result;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_done   <= 1'b0;
      trk_result <= '0;
    end else begin
      trk_done   <= coarse_done;
      trk_result <= coarse_result;
    end
  end

  // State
  hfs_acq_state_e                   state;
  hfs_acq_state_e                   state_target;
  hfs_acq_state_e                   state_next;
  logic                             state_change;
  logic           [           15:0] settle_count;
  logic           [            3:0] confirms;
  logic           [    COUNT_W-1:0] misses;
  logic           [            3:0] losses;
  logic           [            3:0] ident_tries;
  logic                             wrap_pending;
  logic                             wrap_step;
  logic                             wrap_restart;
  logic           [PHASE_IDX_W-1:0] phase;
  logic                             frame_due;
  logic                             alias_report;
  logic                             alias_reading;
  logic                             alias_hit;
  logic                             alias_first;
  logic                             alias_closing;
  logic                             alias_check_open;
  logic                             alias_exit;
  logic                             alias_exit_hit;
  logic           [  SYM_IDX_W-1:0] alias_origin;
  logic                             alias_beat;
  logic           [  SYM_IDX_W-1:0] head_t0;
  logic                             false_lock_hit;
  logic                             settle_done;

  // Code search and identification share the sliding windows
  logic                             searching;

  assign searching  = (state == HFS_ACQ_SEARCH) || (state == HFS_ACQ_IDENT);
  assign corr_flush = state_change;

  // Table reads and request issue
  logic                           ident_tbl_active;
  logic        [ PHASE_IDX_W-1:0] ident_tbl_index;
  logic                           tbl_valid;
  logic        [   SYM_IDX_W-1:0] start_idx;
  logic        [   SYM_IDX_W-1:0] alias_t0;
  logic        [      PN_LEN_W:0] alias_offset;
  logic                           alias_early;
  logic        [    HEAD_LEN_W:0] alias_early_span;
  logic        [    HEAD_LEN_W:0] alias_late_span;

  // Long-echo scan, served after the head's own requests
  logic                           echo_scan_valid;
  logic                           echo_scan_ready;
  logic signed [       LAG_W-1:0] echo_lag_first;
  logic        [       LAG_W-1:0] echo_lags;
  logic                           echo_taken;

  // Beat power and tests
  logic        [       AVG_W-1:0] path_level;
  logic        [       AVG_W-1:0] peak_level;
  logic                           peak_level_valid;
  logic                           beat_valid;
  RSP_T                           beat;
  hfs_acc_t    [         ANT-1:0] beat_value;
  logic        [PEAK_POWER_W-1:0] beat_power;
  logic                           beat_eta;
  logic                           beat_floor;
  logic                           beat_path;
  logic                           beat_adapt;

  // The beats are registered ahead of the metric, which squares them in its first stage.
  // Straight from the port the squarer had only what the input delay leaves of the cycle.
  logic                           corr_valid_q;
  RSP_T                           corr_rsp_q;
  hfs_acc_t    [         ANT-1:0] corr_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_valid_q <= 1'b0;
    end else begin
      corr_valid_q <= corr_rsp_valid && !state_change && !echo_taken;
    end
  end

  always_ff @(posedge clk) begin
    corr_rsp_q   <= corr_rsp;
    corr_value_q <= corr_value;
  end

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
      .in_valid      (corr_valid_q),
      .in_rsp        (corr_rsp_q),
      .in_value      (corr_value_q),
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

  // Alias reading of every locked head for the false-lock rule
  logic [3:0] alias_exit_heads;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alias_exit_heads <= '0;
    end else begin
      alias_exit_heads <= cfg.alias_exit;
    end
  end

  hfs_acq_alias #(
      .CFG(CFG)
  ) u_alias (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (state_change),
      .exit_heads   (alias_exit_heads),
      .check_heads  (cfg.alias_heads),
      .frame_len    (frame_len),
      .seq_len      (seq_len),
      .span         (alias_early ? alias_early_span : alias_late_span),
      .head_start   (frame_due),
      .beat_valid   (alias_beat),
      .beat_value   (beat_value),
      .reading      (alias_reading),
      .reading_alias(alias_hit),
      .reading_first(alias_first),
      .reading_last (alias_closing),
      .check_open   (alias_check_open),
      .exit         (alias_exit)
  );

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
  logic                           ref_significant;
  logic                           ref_late_found;
  logic                           best_late_found;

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
      .best_late_found (best_late_found),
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
      .ref_late        (ref_late),
      .ref_significant (ref_significant),
      .ref_late_found  (ref_late_found)
  );

  always_ff @(posedge clk) begin
    if (state_change) begin
      window_start <= issue_start();
    end else if ((state == HFS_ACQ_SEARCH) && wrap_step && trk_done) begin
      window_start <= issue_start();
    end else if (window_close && (state != HFS_ACQ_CONFIRM) && (state != HFS_ACQ_LOCKED)) begin
      window_start <= window_start + SYM_IDX_W'(frame_len);
    end
  end

  // Start of the first window of the state being entered. The settle exit is taken one
  // cycle after the beat that completes the count, so that symbol is already the latest.
  function automatic logic [SYM_IDX_W-1:0] issue_start();
    logic [SYM_IDX_W-1:0] start;
    start = latest + 1'b1;
    if (trk_done && !trk_result.skipped) begin
      start = trk_result.apply_at;
    end else if (settle_done) begin
      start = latest;
    end
    return start;
  endfunction

  assign start_idx = issue_start();

  // The scan holds delivery until its far paths are in use
  logic echo_settled;

  hfs_acq_echo #(
      .CFG  (CFG),
      .RSP_T(RSP_T)
  ) u_echo (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .clear         (state_change),
      .head_valid    ((state == HFS_ACQ_LOCKED) && frame_due),
      .path_level    (path_level),
      .scan_valid    (echo_scan_valid),
      .scan_ready    (echo_scan_ready),
      .scan_lag_first(echo_lag_first),
      .scan_lags     (echo_lags),
      .rsp_valid     (corr_rsp_valid),
      .rsp           (corr_rsp),
      .rsp_value     (corr_value),
      .rsp_taken     (echo_taken),
      .long_echo     (long_echo),
      .span_echo     (span_echo),
      .far_paths     (echo_far),
      .settled       (echo_settled)
  );

  // Head-phase identification
  logic                           ident_lookup;
  logic                           ident_done;
  logic                           ident_hit;
  logic                           ident_unique;
  logic        [ PHASE_IDX_W-1:0] ident_index;
  logic        [   SYM_IDX_W-1:0] ident_t0;
  logic        [PEAK_POWER_W-1:0] ident_power;
  logic signed [      PN_LEN_W:0] ident_slip;

  hfs_acq_ident #(
      .READ_LATENCY(READ_LATENCY),
      .SLIP_RD_T(SLIP_RD_T),
      .SLIP_RSP_T(SLIP_RSP_T)
  ) u_ident (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (state_change),
      .seq_len     (seq_len),
      .head_len    (head_len),
      .frame_len   (frame_len),
      .window_close(window_close && searching && rotating),
      .window_found(best_found),
      .window_pos  (best_pos),
      .window_early(best_early),
      .window_power(best_power),
      .window_late (best_late),
      .lookup_start(ident_lookup),
      .slip_rd     (slip_rd),
      .slip_rsp    (slip_rsp),
      .tbl_active  (ident_tbl_active),
      .tbl_index   (ident_tbl_index),
      .tbl_valid   (tbl_valid),
      .tbl_shift   (tbl_rsp.shift),
      .done        (ident_done),
      .hit         (ident_hit),
      .unique_hit  (ident_unique),
      .index       (ident_index),
      .head_t0     (ident_t0),
      .power       (ident_power),
      .hit_slip    (ident_slip)
  );

  // Decisions at each window close
  logic paired;
  logic timeout;
  logic confirm_hit;
  logic head_hit;

  assign confirm_hit = best_found && best_eta && (best_lag >= -1) && (best_lag <= 1);
  assign head_hit    = best_found && best_significant;

  // State register and transitions
  logic bypass_restart;
  logic relock_hold;
  logic loss_search;
  logic coarse_restart;
  logic coarse_quiet;
  logic search_timeout_hit;

  assign search_timeout_hit = searching && window_close && timeout;
  assign wrap_restart = search_timeout_hit && wrap_pending;
  assign bypass_restart = search_timeout_hit && !wrap_pending && (bypass || relock_hold);
  assign coarse_restart = ((state == HFS_ACQ_COARSE1) || (state == HFS_ACQ_COARSE2))
      && ((trk_done && trk_result.skipped) || coarse_quiet);
  // Identification starts inside the running search, so entering it flushes nothing
  logic ident_enter;
  logic mode_restart;

  // The commit pulse is registered, so the restart sees the new geometry and the
  // pulse stays off the request and flush outputs.
  logic mode_commit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_commit_q <= 1'b0;
    end else begin
      mode_commit_q <= mode_commit;
    end
  end

  // The settle exit is registered, so neither the symbol strobe nor the commit pulse
  // reaches the flush through the state decision. Only the stream break does.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_done <= 1'b0;
    end else begin
      settle_done <= (state == HFS_ACQ_SETTLE) && !state_change && sym_valid && config_ready
          && !mode_commit && !mode_commit_q && (settle_count >= settle_limit);
    end
  end

  assign ident_enter = (state == HFS_ACQ_SEARCH) && (state_target == HFS_ACQ_IDENT);
  // The alias exit has corrected the held word, so its search keeps it like a search after a loss
  assign loss_search = (state == HFS_ACQ_LOCKED) && (state_next == HFS_ACQ_SEARCH)
      && (!false_lock_hit || alias_exit_hit) && !mode_restart && !stream_break;
  assign mode_restart = mode_commit_q && (state != HFS_ACQ_SETTLE);
  assign state_change = ((state_target != state) && !ident_enter) || stream_break || wrap_restart
      || coarse_restart || mode_restart;

  // Transitions of the state's own rules. The commit and the stream break override them
  // below, and both also force the flush directly.
  always_comb begin
    state_target = state;
    case (state)
      HFS_ACQ_SETTLE: begin
        if (settle_done) begin
          state_target = bypass ? HFS_ACQ_SEARCH : HFS_ACQ_COARSE1;
        end
      end
      HFS_ACQ_COARSE1: begin
        if (trk_done && !trk_result.skipped) begin
          state_target = HFS_ACQ_COARSE2;
        end
      end
      HFS_ACQ_COARSE2: begin
        if (trk_done && !trk_result.skipped) begin
          state_target = HFS_ACQ_SEARCH;
        end
      end
      HFS_ACQ_SEARCH, HFS_ACQ_IDENT: begin
        if (window_close && paired) begin
          state_target = HFS_ACQ_CONFIRM;
        end else if (search_timeout_hit) begin
          state_target = (wrap_pending || bypass || relock_hold) ? HFS_ACQ_SEARCH : HFS_ACQ_COARSE1;
        end else if (ident_done && ident_unique) begin
          state_target = HFS_ACQ_CONFIRM;
        end else if (ident_done && (state == HFS_ACQ_SEARCH)) begin
          state_target = HFS_ACQ_IDENT;
        end else if (ident_done && (ident_tries + 1'b1 >= ident_target)) begin
          state_target = HFS_ACQ_SEARCH;
        end
      end
      HFS_ACQ_CONFIRM: begin
        if (window_close && !confirm_hit) begin
          state_target = HFS_ACQ_SEARCH;
        end else if (window_close && (confirms + 1'b1 >= confirm_target)) begin
          state_target = HFS_ACQ_LOCKED;
        end
      end
      HFS_ACQ_LOCKED: begin
        if (alias_exit_hit) begin
          state_target = ((losses + 1'b1 >= reacq_target) && !bypass) ?
              HFS_ACQ_COARSE1 : HFS_ACQ_SEARCH;
        end else if (false_lock_hit) begin
          state_target = bypass ? HFS_ACQ_SEARCH : HFS_ACQ_COARSE1;
        end else if (window_close && !head_hit && (misses + 1'b1 >= loss_target)) begin
          state_target = ((losses + 1'b1 >= reacq_target) && !bypass) ?
              HFS_ACQ_COARSE1 : HFS_ACQ_SEARCH;
        end
      end
      default: begin
        state_target = HFS_ACQ_SETTLE;
      end
    endcase
  end

  always_comb begin
    state_next = state_target;
    if (mode_restart) begin
      state_next = ((state == HFS_ACQ_COARSE1) || (state == HFS_ACQ_COARSE2)) ? state
          : HFS_ACQ_SEARCH;
    end
    if (stream_break) begin
      state_next = HFS_ACQ_SETTLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= HFS_ACQ_SETTLE;
      settle_count <= '0;
      losses       <= '0;
      lock_gained  <= 1'b0;
      lock_lost    <= 1'b0;
    end else begin
      state <= state_next;
      lock_gained <= (state_next == HFS_ACQ_LOCKED) && (state != HFS_ACQ_LOCKED);
      lock_lost <= (state == HFS_ACQ_LOCKED) && state_change
          && ((state_next != HFS_ACQ_LOCKED) || stream_break);

      if ((state == HFS_ACQ_SETTLE) && sym_valid) begin
        settle_count <= settle_count + 1'b1;
      end

      // Lock losses since the last coarse pass
      if (state_change) begin
        settle_count <= '0;
        if ((state_next == HFS_ACQ_COARSE1) && (state != HFS_ACQ_COARSE1)) begin
          losses <= '0;
        end
        if ((state_next == HFS_ACQ_SEARCH) && (state == HFS_ACQ_LOCKED) && !mode_restart) begin
          losses <= losses + 1'b1;
        end
      end
    end
  end

  hfs_acq_search #(
      .CFG(CFG)
  ) u_search (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .state             (state),
      .state_next        (state_next),
      .state_change      (state_change),
      .wrap_restart      (wrap_restart),
      .loss_search       (loss_search),
      .bypass_restart    (bypass_restart),
      .search_timeout_hit(search_timeout_hit),
      .rotating          (rotating),
      .avg_windows       (avg_windows),
      .timeout_windows   (timeout_windows),
      .ident_target      (ident_target),
      .frame_len         (frame_len),
      .seq_len           (seq_len),
      .latest            (latest),
      .window_start      (window_start),
      .corr_delay        (corr_req.delay),
      .trk_done          (trk_done),
      .trk_skipped       (trk_result.skipped),
      .trk_angle         (trk_result.angle),
      .beat_valid        (beat_valid && (beat.pass == HFS_PASS_COARSE)),
      .beat_power        (beat_power),
      .window_close      (window_close),
      .best_found        (best_found),
      .best_pos          (best_pos),
      .best_power        (best_power),
      .best_value        (best_value),
      .ident_lookup      (ident_lookup),
      .ident_done        (ident_done),
      .ident_unique      (ident_unique),
      .paired            (paired),
      .timeout           (timeout),
      .wrap_pending      (wrap_pending),
      .wrap_step         (wrap_step),
      .ident_tries       (ident_tries),
      .peak_level        (peak_level),
      .peak_level_valid  (peak_level_valid),
      .coarse_quiet      (coarse_quiet),
      .coarse_valid      (coarse_valid),
      .coarse            (coarse),
      .ident_retry       (ident_retry),
      .ident_fail        (ident_fail),
      .relock_hold       (relock_hold)
  );

  hfs_acq_issue #(
      .REQ_T       (REQ_T),
      .READ_LATENCY(READ_LATENCY)
  ) u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .state           (state),
      .state_next      (state_next),
      .state_change    (state_change),
      .searching       (searching),
      .trk_done        (trk_done),
      .wrap_step       (wrap_step),
      .wrap_restart    (wrap_restart),
      .window_close    (window_close),
      .confirm_hit     (confirm_hit),
      .frame_due       (frame_due),
      .start_idx       (start_idx),
      .frame_len       (frame_len),
      .seq_len         (seq_len),
      .head_len        (head_len),
      .base_offset     (base_offset),
      .avg_windows     (avg_windows),
      .phase           (phase),
      .head_t0         (head_t0),
      .alias_origin    (alias_origin),
      .frame           (frame_event.frame),
      .ident_tbl_active(ident_tbl_active),
      .ident_tbl_index (ident_tbl_index),
      .tbl_rd          (tbl_rd),
      .tbl_state       (tbl_rsp.state),
      .tbl_valid       (tbl_valid),
      .echo_scan_valid (echo_scan_valid),
      .echo_scan_ready (echo_scan_ready),
      .echo_lag_first  (echo_lag_first),
      .echo_lags       (echo_lags),
      .corr_req_valid  (corr_req_valid),
      .corr_req_ready  (corr_req_ready),
      .corr_req        (corr_req),
      .alias_check_open(alias_check_open),
      .alias_report    (alias_report),
      .alias_t0        (alias_t0),
      .alias_offset    (alias_offset),
      .alias_early     (alias_early),
      .alias_early_span(alias_early_span),
      .alias_late_span (alias_late_span)
  );

  hfs_acq_lock #(
      .CFG(CFG)
  ) u_lock (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .sym_valid       (sym_valid),
      .sym_idx         (sym_meta.idx),
      .latest          (latest),
      .state           (state),
      .state_next      (state_next),
      .state_change    (state_change),
      .stream_break    (stream_break),
      .commit          (mode_commit_q),
      .mode_restart    (mode_restart),
      .rotating        (rotating),
      .frame_len       (frame_len),
      .seq_len         (seq_len),
      .head_len        (head_len),
      .base_offset     (base_offset),
      .mer_valid       (mer_valid),
      .mer_frame       (mer_frame),
      .mer             (mer),
      .window_start    (window_start),
      .window_close    (window_close),
      .paired          (paired),
      .confirm_hit     (confirm_hit),
      .head_hit        (head_hit),
      .best_found      (best_found),
      .best_pos        (best_pos),
      .best_lag        (best_lag),
      .best_power      (best_power),
      .best_value      (best_value),
      .best_early      (best_early),
      .best_early_value(best_early_value),
      .best_late_value (best_late_value),
      .best_late       (best_late),
      .best_late_found (best_late_found),
      .best_energy     (best_energy),
      .earliest_found  (earliest_found),
      .earliest_lag    (earliest_lag),
      .ref_value       (ref_value),
      .ref_early       (ref_early),
      .ref_early_value (ref_early_value),
      .ref_late_value  (ref_late_value),
      .ref_power       (ref_power),
      .ref_late        (ref_late),
      .ref_significant (ref_significant),
      .ref_late_found  (ref_late_found),
      .ident_lookup    (ident_lookup),
      .ident_done      (ident_done),
      .ident_hit       (ident_hit),
      .ident_index     (ident_index),
      .ident_t0        (ident_t0),
      .ident_power     (ident_power),
      .ident_slip      (ident_slip),
      .alias_beat      (alias_beat),
      .beat_value      (beat_value),
      .alias_report    (alias_report),
      .alias_reading   (alias_reading),
      .alias_hit       (alias_hit),
      .alias_first     (alias_first),
      .alias_closing   (alias_closing),
      .alias_exit      (alias_exit),
      .scan_settled    (echo_settled),
      .alias_t0        (alias_t0),
      .alias_offset    (alias_offset),
      .alias_early     (alias_early),
      .alias_early_span(alias_early_span),
      .alias_late_span (alias_late_span),
      .confirms        (confirms),
      .misses          (misses),
      .false_lock_hit  (false_lock_hit),
      .alias_exit_hit  (alias_exit_hit),
      .head_t0         (head_t0),
      .alias_origin    (alias_origin),
      .phase           (phase),
      .path_level      (path_level),
      .ref_lag         (ref_lag),
      .frame_due       (frame_due),
      .frame_valid     (frame_valid),
      .frame_event     (frame_event),
      .boundary_move   (boundary_move),
      .false_lock      (false_lock),
      .peak_valid      (peak_valid),
      .peak            (peak),
      .status          (status)
  );

`ifndef SYNTHESIS
  a_ident_keeps_windows :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == HFS_ACQ_SEARCH) && (state_next == HFS_ACQ_IDENT) && !stream_break && !mode_restart
      |-> !corr_flush)
  else $error("hfs_acq entering identification flushed the search windows");
`endif

endmodule
