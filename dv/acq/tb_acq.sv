// Testbench of the acquisition controller: rotating heads, false lock and mode commits
`include "hfs_tb_pkg.svh"

module tb_acq;
  import hfs_pkg::*;
  import hfs_tb_pkg::*;

  localparam hfs_cfg_t CFG = HFS_CFG_SMALL;
  localparam int unsigned ANT = CFG.antennas;
  localparam int unsigned MAX_SAMPLES = 1200000;
  localparam longint unsigned TNCO_NOMINAL = 64'd2158843244;
  localparam int unsigned MER_GOOD = 6000;
  localparam int unsigned MER_BAD = 400;
  localparam int unsigned MER_FLOOR = 2000;

  `include "hfs_tb_loops.svh"

  task automatic set_config();
    int value;
    acq_cfg             = loop_acq_cfg(stimulus);
    acq_cfg.phase_count = PHASE_COUNT_W'(stimulus.phases);
    if ($value$plusargs("ident_retries=%d", value)) acq_cfg.ident_retries = 4'(value);
    if ($value$plusargs("search_timeout=%d", value)) acq_cfg.search_timeout = 8'(value);
    if ($value$plusargs("loss_count=%d", value)) acq_cfg.loss_count = 8'(value);
    if ($value$plusargs("reacq_limit=%d", value)) acq_cfg.reacq_limit = 4'(value);
    if ($value$plusargs("coarse_avg=%d", value)) acq_cfg.coarse_avg = 4'(value);
    if ($value$plusargs("margin=%d", value)) acq_cfg.margin = 8'(value);
    if ($value$plusargs("bsw=%d", value)) acq_cfg.bsw = HEAD_LEN_W'(value);
    if ($value$plusargs("fsw=%d", value)) acq_cfg.fsw = HEAD_LEN_W'(value);
    if ($value$plusargs("switch_margin=%d", value)) acq_cfg.switch_margin = 8'(value);
    if ($value$plusargs("switch_frames=%d", value)) acq_cfg.switch_frames = 4'(value);
    if ($value$plusargs("mer_frames=%d", value)) begin
      acq_cfg.mer_frames = 8'(value);
      acq_cfg.mer_floor  = MER_W'(MER_FLOOR);
    end
    trk_cfg = loop_trk_cfg();
    if ($value$plusargs("apply_offset=%d", value)) trk_cfg.apply_offset = 10'(value);
    if (mode == "alias_twice" || mode == "alias_limit" || mode == "mer_bypass"
        || mode == "mer_saturate" || mode == "alias_below") begin
      acq_cfg.coarse_bypass = 1'b1;
      trk_cfg.nco_hold      = 1'b1;
      trk_cfg.nco_hold_freq = alias_word();
    end
    if (mode == "alias_below") trk_cfg.nco_hold_freq = CNCO_W'(2 * carrier_word() - alias_word());
    if (mode == "mer_saturate") acq_cfg.mer_floor = MER_W'(MER_FLOOR);
    if (mode == "coarse_hold") begin
      trk_cfg.nco_hold      = 1'b1;
      trk_cfg.nco_hold_freq = carrier_word();
    end
  endtask

  // Carrier word of the stimulus offset
  function automatic logic [CNCO_W-1:0] carrier_word();
    return CNCO_W'(longint'(stimulus.cfo * PHASE_TURN / HALF_RATE));
  endfunction

  // Carrier word one frame rate above the stimulus offset
  function automatic logic [CNCO_W-1:0] alias_word();
    real frame_rate;
    frame_rate = HALF_RATE / 2.0
        / real'(stimulus.pre + stimulus.post + stimulus.seq_len() + int'(BODY_LEN));
    return CNCO_W'(longint'((stimulus.cfo + frame_rate) * PHASE_TURN / HALF_RATE));
  endfunction

  // Phase table and slip map as hfs_regs builds them, read one cycle after the address
  hfs_slip_rsp_t slip_map[PN_MAX_LEN];

  task automatic build_slip_map();
    int len;
    len = stimulus.seq_len();
    foreach (slip_map[d]) slip_map[d] = '0;
    for (int i = 0; i < stimulus.phases; i++) begin
      int next = (i + 1) % stimulus.phases;
      int diff = ((stimulus.table_shift[next] - stimulus.table_shift[i]) % len + len) % len;
      if (slip_map[diff].hit) begin
        slip_map[diff].ambiguous = 1'b1;
      end else begin
        slip_map[diff].hit   = 1'b1;
        slip_map[diff].index = PHASE_IDX_W'(next);
      end
    end
  endtask

  always @(posedge clk) begin
    tbl_rsp.state <= PN_MAX_DEG'(stimulus.table_state[tbl_rd.index]);
    tbl_rsp.shift <= PN_LEN_W'(stimulus.table_shift[tbl_rd.index]);
    slip_rsp      <= (slip_rd.diff < PN_LEN_W'(stimulus.seq_len())) ? slip_map[slip_rd.diff] : '0;
  end

  function automatic real residual_now();
    return stimulus.cfo - ncos.carrier_hz();
  endfunction

  // Vector files for the correlator and acquisition checkers
  int fd_trk_in;
  int measure_seq;

  task automatic open_vectors();
    int fd;
    fd = $fopen("acq_cfg.txt", "w");
    $fwrite(fd, "# bsw fsw switch_margin switch_frames path_thr thr_floor thr_avg_shift");
    $fwrite(fd, " loss_count coarse_avg search_eta search_adapt_shift phase_count alias_heads");
    $fdisplay(fd, " alias_exit");
    $fdisplay(fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", acq_cfg.bsw,
              acq_cfg.fsw, acq_cfg.switch_margin, acq_cfg.switch_frames, acq_cfg.path_thr,
              acq_cfg.thr_floor, acq_cfg.thr_avg_shift, acq_cfg.loss_count, acq_cfg.coarse_avg,
              acq_cfg.search_eta, acq_cfg.search_adapt_shift, acq_cfg.phase_count,
              acq_cfg.alias_heads, acq_cfg.alias_exit);
    $fclose(fd);
    write_mode_file("cfg.txt", acq_cfg, ANT);
    fd = $fopen("phases.txt", "w");
    $fdisplay(fd, "# index state shift");
    for (int k = 0; k < stimulus.phases; k++) begin
      $fdisplay(fd, "%0d %0d %0d", k, stimulus.table_state[k], stimulus.table_shift[k]);
    end
    $fclose(fd);
    open_loop_files();
    fd_trk_in = $fopen("trk_in.txt", "w");
    $fdisplay(fd_trk_in, TRK_IN_HEADER);
  endtask

  task automatic close_vectors();
    close_loop_files();
    $fclose(fd_trk_in);
  endtask

  // Observations
  typedef struct {
    longint t0;
    int     frame;
    int     phase;
    bit     locked;
    bit     discard;
    real    residual;
    int     after_false_locks;
    int     after_commits;
  } event_t;

  event_t         events               [$];
  int             state_entries        [8];
  int             moves                [8] [8];
  int             coarse_after_commit;
  int             coarse_exits;
  hfs_acq_state_e last_state;
  int             lock_losses;
  int             false_locks;
  int             false_lock_gained;
  int             ident_retries;
  int             ident_fails;
  int             mode_discards;
  int             next_frame_index;
  int             commits;
  int             commit_at;
  hfs_acq_state_e commit_state;
  int             frame_len;
  int             mer_low_reports;
  int             mer_pending          [$];
  real            mer_residual         [$];
  real            worst_carrier;
  longint         lost_at;
  longint         relock_at;
  int             fade_end;

  // Timing updates of the lock: steps in symbols and the drift word against the last update
  // before the fade, counted from the fade on. The switching head's own update and the one of
  // the report after it are kept apart, because that one may realign on the new path.
  int             step_from;
  int             steps_seen;
  real            worst_step;
  real            worst_drift;
  longint         rate_before;
  bit             rate_known;
  int             unpaired_locked;
  int             switch_distance      [$];
  int             reports_after_switch;
  real            switch_step;
  real            align_step;
  real            align_expected;

  always @(posedge clk) begin
    if (rst_n && tnco_valid && (acq_status.state == HFS_ACQ_LOCKED)) begin
      real step;
      real drift;
      step = real'($signed(tnco_upd.phase_step)) / 2.0 ** 31;
      $display("symbol %0d: timing step %.4f symbol for symbol %0d, rate %0d", sym_index, step,
               tnco_upd.apply_at, tnco_upd.rate);
      if ((step_from >= 0) && (int'(tnco_upd.apply_at) < step_from)) begin
        rate_before = longint'(tnco_upd.rate);
        rate_known  = 1'b1;
      end else if (step_from >= 0) begin
        steps_seen++;
        drift = rate_known ? real'(longint'(tnco_upd.rate) - rate_before)
            / real'(TNCO_NOMINAL) * 1.0e6 : 1.0e6;
        if ((drift > worst_drift) || (-drift > worst_drift)) begin
          worst_drift = (drift < 0.0) ? -drift : drift;
        end
        if (reports_after_switch == 0) begin
          switch_step = step;
        end else if (reports_after_switch == 1) begin
          align_step = step;
        end
        if ((reports_after_switch != 1) && ((step > worst_step) || (-step > worst_step))) begin
          worst_step = (step < 0.0) ? -step : step;
        end
      end
    end
    if (rst_n && peak_valid && !peak.alias_pair && (acq_status.state == HFS_ACQ_LOCKED)) begin
      if (reports_after_switch >= 0) reports_after_switch++;
      if (!peak.pair) begin
        unpaired_locked++;
        $display("symbol %0d: unpaired locked report at %0d", sym_index, peak.pos);
      end
      if (peak.pos_next != peak.pos) begin
        switch_distance.push_back(int'(peak.pos_next - peak.pos));
        if (switch_distance.size() == 1) reports_after_switch = 0;
        $display("symbol %0d: reference moves by %0d symbols", sym_index,
                 int'(peak.pos_next - peak.pos));
      end
    end
  end

  // Timing loop at the start of the first lock: updates skipped before it, and the integral
  // at its first frame event
  int     misses_before_lock;
  longint lock_integral;
  bit     lock_integral_seen;

  always @(posedge clk) begin
    if (rst_n && deadline_miss && !lock_integral_seen) begin
      misses_before_lock++;
      $display("symbol %0d: update skipped for its deadline before lock", sym_index);
    end
    if (rst_n && frame_valid && !lock_integral_seen) begin
      lock_integral      = longint'($signed(trk_status.sco));
      lock_integral_seen = 1'b1;
    end
  end

  // A reset of the unit starts the frame index again at 0
  always @(negedge rst_n) next_frame_index = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      // State trace
      if (acq_status.state != last_state) begin
        $display("symbol %0d: state %s", sym_index, acq_status.state.name());
        state_entries[acq_status.state]++;
        moves[last_state][acq_status.state]++;
        if ((acq_status.state == HFS_ACQ_COARSE1) && (coarse_exits < 0)) begin
          coarse_exits = false_locks + (false_lock ? 1 : 0);
        end
        if ((commits > 0) && ((acq_status.state == HFS_ACQ_COARSE1)
            || (acq_status.state == HFS_ACQ_COARSE2))) begin
          coarse_after_commit++;
        end
        last_state = acq_status.state;
      end

      if (lock_lost) begin
        lock_losses++;
        if (lost_at < 0) lost_at = sym_index;
      end
      if (lock_gained && (lost_at >= 0) && (relock_at < 0)) relock_at = sym_index;
      if ((ncos.carrier_hz() > worst_carrier) || (-ncos.carrier_hz() > worst_carrier)) begin
        worst_carrier = (ncos.carrier_hz() < 0.0) ? -ncos.carrier_hz() : ncos.carrier_hz();
      end
      if (false_lock) begin
        false_locks++;
        $display("symbol %0d: false lock dropped, residual %.1f Hz", sym_index, residual_now());
      end
      if (ident_retry) ident_retries++;
      if (ident_fail) ident_fails++;
      if (lock_gained && (false_locks > 0)) false_lock_gained++;

      // Frame events, and the MER of each locked frame two events later
      if (frame_valid) begin
        event_t record;
        if (int'(frame_event.frame) != next_frame_index) begin
          tally.fail($sformatf(
                     "frame event index %0d, expected %0d", frame_event.frame, next_frame_index));
        end
        if (frame_event.locked || !frame_event.discard) begin
          next_frame_index = int'(frame_event.frame) + 1;
        end
        record.t0                = longint'(frame_event.t0);
        record.frame             = int'(frame_event.frame);
        record.phase             = int'(frame_event.phase);
        record.locked            = frame_event.locked;
        record.discard           = frame_event.discard;
        record.residual          = residual_now();
        record.after_false_locks = false_locks;
        record.after_commits     = commits;
        events.push_back(record);
        $fdisplay(fd_frame, "%s", frame_record(frame_event));
        $display("frame event t0 %0d frame %0d phase %0d locked %0d discard %0d residual %.1f Hz",
                 frame_event.t0, frame_event.frame, frame_event.phase, frame_event.locked,
                 frame_event.discard, record.residual);
        if (frame_event.discard && !frame_event.locked) mode_discards++;
        if (frame_event.locked) begin
          mer_pending.push_back(int'(frame_event.frame));
          mer_residual.push_back(record.residual);
        end
      end

      // Peak reports and coarse measurements
      if (peak_valid && !peak.alias_pair) $display("peak at %0d pair %0d", peak.pos, peak.pair);
      if (peak_valid) begin
        $fdisplay(fd_trk_in, "%s", peak_record(measure_seq, peak));
        measure_seq++;
      end
      if (cnco_valid) begin
        $display("carrier update at %0d: residual %.1f Hz", cnco_upd.apply_at,
                 stimulus.cfo - real'($signed(cnco_upd.freq)) * HALF_RATE / PHASE_TURN);
      end
      if (coarse_done) begin
        $display("coarse result angle %0d apply %0d skipped %0d", $signed(coarse_result.angle),
                 coarse_result.apply_at, coarse_result.skipped);
      end
      if (coarse_valid) begin
        $fdisplay(fd_trk_in, "%s", coarse_record(measure_seq, coarse));
        measure_seq++;
      end
    end
  end

  // Two locks on the frame-rate alias in a row. The carrier is held one frame rate off, with
  // the coarse stages bypassed, until a lock is gained. After the first exit has moved the
  // word into the fine range, it is held at the alias again for the second lock. The hold
  // waits for that update, because hfs_trk leaves reports alone while it holds.
  int  holds_left;
  bit  hold_due;
  real exit_residual[$];

  function automatic real update_residual(hfs_cnco_upd_t update);
    return stimulus.cfo - real'($signed(update.freq)) * HALF_RATE / PHASE_TURN;
  endfunction

  always @(posedge clk) begin
    real moved;
    if (rst_n && (mode == "alias_twice" || mode == "alias_limit" || mode == "alias_below")) begin
      moved = cnco_valid ? update_residual(cnco_upd) : 1e9;
      if (lock_gained && trk_cfg.nco_hold) begin
        trk_cfg.nco_hold      <= 1'b0;
        acq_cfg.coarse_bypass <= 1'b0;
        $display("symbol %0d: carrier hold released in lock", sym_index);
      end
      if (false_lock) begin
        exit_residual.push_back(residual_now());
        hold_due = (holds_left > 0);
      end else if (hold_due && (moved < 900.0) && (moved > -900.0)) begin
        hold_due = 1'b0;
        holds_left--;
        trk_cfg.nco_hold      <= 1'b1;
        acq_cfg.coarse_bypass <= 1'b1;
        $display("symbol %0d: carrier held at the alias again", sym_index);
      end
    end
  end

  // A lock on the alias dropped by the MER rule with the coarse stages bypassed. The carrier
  // is held one frame rate off until the first lock, and the bypass stays on until the first
  // drop, so that drop must go to code search. The loops keep the alias word, so the next
  // lock sits there too, and its drop goes to coarse stage 1, which measures afresh.
  hfs_acq_state_e bypass_exit_state;
  bit             bypass_exit_due;

  always @(posedge clk) begin
    if (rst_n && mode == "mer_bypass") begin
      if (lock_gained && trk_cfg.nco_hold) begin
        trk_cfg.nco_hold <= 1'b0;
        $display("symbol %0d: carrier hold released in lock", sym_index);
      end
      if (false_lock && acq_cfg.coarse_bypass) begin
        bypass_exit_due = 1'b1;
        acq_cfg.coarse_bypass <= 1'b0;
      end else if (bypass_exit_due && acq_status.state != HFS_ACQ_LOCKED) begin
        bypass_exit_due   = 1'b0;
        bypass_exit_state = acq_status.state;
      end
    end
  end

  // A lock on the alias kept for mer_rule_after MER reports below the floor with the MER rule
  // off, then the rule turned on with mer_frames = 3. The reports were below the floor all
  // along, so the lock must be dropped within three more reports.
  int mer_rule_after;
  int mer_rule_on_at;
  int events_at_rule;
  int false_at_rule;
  int drop_events;

  always @(posedge clk) begin
    if (rst_n && mode == "mer_saturate") begin
      if (lock_gained && trk_cfg.nco_hold) begin
        trk_cfg.nco_hold      <= 1'b0;
        acq_cfg.coarse_bypass <= 1'b0;
        $display("symbol %0d: carrier hold released in lock", sym_index);
      end
      if (mer_rule_on_at < 0 && mer_low_reports >= mer_rule_after) begin
        mer_rule_on_at = sym_index;
        events_at_rule = events.size();
        false_at_rule  = false_locks;
        acq_cfg.mer_frames <= 8'd3;
        $display("symbol %0d: MER rule on after %0d low reports", sym_index, mer_low_reports);
      end
      if (false_lock && mer_rule_on_at >= 0 && drop_events < 0) begin
        drop_events = events.size() - events_at_rule;
      end
    end
  end

  // Coarse stage 1 runs while the carrier NCO is held at the stimulus offset. Each coarse
  // measurement must be answered as skipped and the stage must run again, so the hold is
  // released after three of them.
  int coarse_held;
  int coarse_held_used;
  int coarse2_under_hold;

  always @(posedge clk) begin
    if (rst_n && mode == "coarse_hold") begin
      if (trk_cfg.nco_hold && acq_status.state == HFS_ACQ_COARSE2) coarse2_under_hold++;
      if (coarse_done && trk_cfg.nco_hold) begin
        coarse_held++;
        if (!coarse_result.skipped || coarse_result.angle != '0) coarse_held_used++;
        if (coarse_held == 3) begin
          trk_cfg.nco_hold <= 1'b0;
          $display("symbol %0d: carrier hold released", sym_index);
        end
      end
    end
  end

  // The equalizer stand-in reports the MER of frame k when the event of frame k+2
  // arrives: good while the carrier residual is inside the fine range, else bad.
  always @(posedge clk) begin
    mer_valid <= 1'b0;
    if (rst_n && frame_valid && frame_event.locked && (mer_pending.size() >= 2)) begin
      real residual;
      residual = mer_residual.pop_front();
      mer_valid <= 1'b1;
      mer_frame <= 16'(mer_pending.pop_front());
      mer       <= (residual < 900.0 && residual > -900.0) ? 16'(MER_GOOD) : 16'(MER_BAD);
      if (!(residual < 900.0 && residual > -900.0)) mer_low_reports++;
    end
    if (rst_n && lock_lost) begin
      mer_pending.delete();
      mer_residual.delete();
    end
  end

  // Offset of an event from the nearest true head, and that head's phase
  task automatic nearest_head(input longint t0, output real offset, output int phase);
    offset = 1e9;
    phase  = -1;
    foreach (stimulus.head_tx[k]) begin
      real distance = real'(t0) - ncos.receiver_pos(stimulus.head_file_pos(k));
      if ((distance < 0 ? -distance : distance) < (offset < 0 ? -offset : offset)) begin
        offset = distance;
        phase  = stimulus.head_phase[k];
      end
    end
  endtask

  // Stimulus
  task automatic deliver_symbol();
    hfs_cplx_t value;
    hfs_cplx_t half;
    ncos.advance(sym_index);
    half = ncos.half(stimulus, 0);
    off[0]    <= half;
    off_valid <= 1'b1;
    @(posedge clk);
    off_valid <= 1'b0;
    value = ncos.symbol(stimulus, 0);
    sym_valid    <= 1'b1;
    sym_meta.idx <= SYM_IDX_W'(sym_index);
    sym_meta.brk <= 1'b0;
    sym[0]       <= value;
    $fdisplay(fd_sym, "%0d 0 %0d %0d %0d %0d", sym_index, int'(value.re), int'(value.im),
              int'(half.re), int'(half.im));
    if ((commit_at >= 0) && (sym_index == commit_at)) begin
      commit_state = acq_status.state;
      mode_commit <= 1'b1;
      commits++;
      $display("symbol %0d: mode commit", sym_index);
    end
    @(posedge clk);
    sym_valid   <= 1'b0;
    mode_commit <= 1'b0;
    sym_index++;
  endtask

  initial begin
    int symbols_to_run;
    sym_valid           = 1'b0;
    off_valid           = 1'b0;
    sym_meta            = '0;
    sym                 = '0;
    mode_commit         = 1'b0;
    mer_valid           = 1'b0;
    mer_frame           = '0;
    mer                 = '0;
    measure_seq         = 0;
    sym_index           = 0;
    accumulate          = 0;
    last_state          = HFS_ACQ_SETTLE;
    commit_state        = HFS_ACQ_SETTLE;
    lock_losses         = 0;
    false_locks         = 0;
    next_frame_index    = 0;
    false_lock_gained   = 0;
    ident_retries       = 0;
    ident_fails         = 0;
    mode_discards       = 0;
    commits             = 0;
    coarse_after_commit = 0;
    coarse_exits        = -1;
    worst_carrier       = 0.0;
    lost_at             = -1;
    relock_at           = -1;
    holds_left          = 1;
    hold_due            = 1'b0;
    bypass_exit_state   = HFS_ACQ_SETTLE;
    mer_low_reports     = 0;
    mer_rule_on_at      = -1;
    events_at_rule      = 0;
    false_at_rule       = 0;
    drop_events         = -1;
    coarse_held         = 0;
    coarse_held_used    = 0;
    coarse2_under_hold  = 0;
    bypass_exit_due     = 1'b0;
    misses_before_lock  = 0;
    lock_integral       = 0;
    lock_integral_seen  = 1'b0;

    foreach (moves[from, to]) moves[from][to] = 0;

    if (!$value$plusargs("mode=%s", mode)) mode = "rotate";
    if (!$value$plusargs("fade_end=%d", fade_end)) fade_end = 0;
    if (!$value$plusargs("fade_at=%d", step_from)) step_from = -1;
    if (!$value$plusargs("align_step=%f", align_expected)) align_expected = 0.0;
    steps_seen           = 0;
    worst_step           = 0.0;
    worst_drift          = 0.0;
    rate_before          = 0;
    rate_known           = 1'b0;
    unpaired_locked      = 0;
    reports_after_switch = -1;
    switch_step          = 1.0;
    align_step           = 1.0;
    if (!$value$plusargs("gen=%s", gen_dir)) gen_dir = "gen";
    if (!$value$plusargs("frames=%d", max_frames)) max_frames = 20;
    if (!$value$plusargs("commit_at=%d", commit_at)) commit_at = -1;
    if (!$value$plusargs("mer_rule_after=%d", mer_rule_after)) mer_rule_after = 260;
    stimulus.read(gen_dir);
    build_slip_map();
    set_config();
    frame_len = stimulus.pre + stimulus.post + stimulus.seq_len() + int'(BODY_LEN);
    if (step_from >= 0) step_from = step_from * frame_len + stimulus.lead;
    symbols_to_run = max_frames * frame_len;
    if (symbols_to_run > stimulus.count - 64) symbols_to_run = stimulus.count - 64;
    max_cycles = symbols_to_run * 52 + 10000;
    open_vectors();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    while (sym_index < symbols_to_run) begin
      wait_symbol();
      deliver_symbol();
    end
    repeat (2000) @(posedge clk);
    finish_test();
  end

  // End of test
  task automatic finish_test();
    int  locked_events;
    int  wrong_phase;
    int  off_head;
    int  wraps;
    int  discards;
    int  unlocked_discards;
    int  bad_after_relock;
    int  relocked_events;
    int  first_locked;
    int  last_before_commit;
    int  first_after_commit;
    int  false_seen;
    int  held_events;
    int  alias_delivered;
    real offset;
    int  phase;
    real head_slack;

    close_vectors();
    // With the first path faded the boundary slews late by up to half the margin
    head_slack         = (mode == "switch_fade") ? real'(acq_cfg.margin >> 1) + 1.0 : 1.0;
    locked_events      = 0;
    wrong_phase        = 0;
    off_head           = 0;
    wraps              = 0;
    discards           = 0;
    unlocked_discards  = 0;
    bad_after_relock   = 0;
    relocked_events    = 0;
    first_locked       = -1;
    last_before_commit = -1;
    first_after_commit = -1;
    false_seen         = 0;
    held_events        = 0;
    alias_delivered    = 0;
    // Events of a lock are delivered (locked) or held for the alias check (neither flag)
    foreach (events[i]) begin
      if (events[i].discard) discards++;
      if (events[i].discard && !events[i].locked) unlocked_discards++;
      if (events[i].discard && !events[i].locked) continue;
      if (!events[i].locked) held_events++;
      if (events[i].locked && (events[i].residual > 900.0 || events[i].residual < -900.0)) begin
        alias_delivered++;
        $display("event %0d: delivered with residual %.1f Hz", i, events[i].residual);
      end
      locked_events++;
      if (first_locked < 0) first_locked = i;
      nearest_head(events[i].t0, offset, phase);
      if (offset > head_slack || offset < -head_slack) begin
        off_head++;
        $display("event %0d: t0 %0d is %.2f symbols off the nearest head", i, events[i].t0, offset);
      end
      if (phase != events[i].phase) begin
        wrong_phase++;
        $display("event %0d: phase %0d, head carries %0d", i, events[i].phase, phase);
      end
      if ((i > 0) && !events[i-1].discard && (events[i].phase == 0) && (events[i-1].phase != 0))
      begin
        wraps++;
      end
      if (events[i].residual > 900.0 || events[i].residual < -900.0) false_seen++;
      if ((events[i].after_false_locks == false_locks) && (false_locks > 0)) begin
        relocked_events++;
        if (events[i].residual > 900.0 || events[i].residual < -900.0) bad_after_relock++;
      end
      if (events[i].after_commits == 0) last_before_commit = events[i].frame;
      else if (first_after_commit < 0) first_after_commit = events[i].frame;
    end
    $display("locked events %0d, first locked head at symbol %0d (%.2f frames)", locked_events,
             (first_locked >= 0) ? events[first_locked].t0 : -1,
             (first_locked >= 0) ? real'(events[first_locked].t0) / real'(frame_len) : -1.0);
    $display("ident retries %0d, ident failures %0d, false locks %0d, mode discards %0d",
             ident_retries, ident_fails, false_locks, mode_discards);
    $display("held events %0d, largest carrier NCO offset %.0f Hz", held_events, worst_carrier);

    tally.check(!corr_overrun, "correlator ring never overrun");
    tally.check(ncos.late_updates == 0, "no NCO update arrived after its symbol");
    tally.check(off_head == 0, (head_slack > 1.0) ? $sformatf(
                "every locked frame event within %0.0f symbols of a true head", head_slack
                ) : "every locked frame event within one symbol of a true head");
    tally.check(wrong_phase == 0, "every locked frame event carries the phase index of its head");
    tally.check(
        (locked_events > 0) && (events[$].residual < 900.0) && (events[$].residual > -900.0),
        "carrier residual of the last frame event inside the fine range");
    tally.expected = 5;

    // Frames wait for the alias check, so none leaves with the frame-rate alias. The
    // confirmed head is measured first, so a lock holds back one event fewer than the
    // check measures.
    if (acq_cfg.alias_heads != 0) begin
      tally.check(alias_delivered == 0, "no delivered frame event carries a frame-rate alias");
      tally.expected += 1;
    end
    if (acq_cfg.alias_heads >= 2) begin
      tally.check(held_events >= int'(acq_cfg.alias_heads) - 1,
                  "frames held until the alias check decided");
      tally.expected += 1;
    end

    if (mode == "rotate") begin
      tally.check(locked_events >= 9, "locked for at least nine frame events");
      tally.check((first_locked >= 0) && (real'(events[first_locked].t0) < 10.4 * real'(frame_len)),
                  "first locked head within 10.4 frames");
      tally.check(wraps >= 1, "the phase index wrapped from the table end to entry 0");
      tally.check(lock_losses == 0, "the lock held");
      tally.expected += 4;
    end else if (mode == "rotate_late") begin
      real lock_share;
      lock_share = real'(lock_integral) / (stimulus.sco * 1.0e-6 * real'(TNCO_NOMINAL));
      $display("integral at the first frame event %0d, %.3f of the clock error", lock_integral,
               lock_share);
      tally.check(locked_events >= 6, "locked for at least six frame events");
      tally.check(lock_losses == 0, "the lock held");
      tally.check(misses_before_lock == 0, "no update skipped for its deadline before lock");
      tally.check(lock_share > 0.5 && lock_share < 1.5,
                  "integral at the first frame event within half the clock error of it");
      tally.expected += 4;
    end else if (mode == "ambiguous") begin
      tally.check(locked_events >= 4, "locked after the ambiguous slips");
      tally.check(ident_retries >= 1, "ambiguous lookups were retried and counted");
      tally.check(state_entries[HFS_ACQ_IDENT] >= 1, "identification waited in IDENT");
      tally.check(ident_fails == 0, "no identification gave up");
      tally.expected += 4;
    end else if (mode == "ident_fail") begin
      tally.check(ident_fails >= 1, "identification gave up and was counted");
      tally.check(state_entries[HFS_ACQ_SEARCH] >= 2, "code search restarted after the failure");
      tally.check(locked_events >= 3, "locked after code search restarted");
      tally.expected += 3;
    end else if (mode == "false_lock" || mode == "alias_exit") begin
      tally.check(false_seen >= 1, "the first lock sat a frame-rate alias away");
      tally.check(false_locks >= 1, "the false lock was dropped");
      if (mode == "false_lock") begin
        tally.check(state_entries[HFS_ACQ_COARSE1] >= 2, "the drop returned to the coarse stages");
      end else begin
        tally.check(state_entries[HFS_ACQ_COARSE1] == 1,
                    "the alias exit relocked from code search without a coarse stage");
      end
      tally.check(false_lock_gained >= 1 && relocked_events >= 3, "locked again after the drop");
      tally.check(bad_after_relock == 0,
                  "no frame event after the relock carries the wrong offset");
      tally.expected += 5;
    end else if (mode == "alias_twice") begin
      int first_lock_events;
      int second_lock_events;
      first_lock_events  = 0;
      second_lock_events = 0;
      foreach (events[i]) begin
        if (events[i].after_false_locks == 0) first_lock_events++;
        if (events[i].after_false_locks == 1) second_lock_events++;
      end
      tally.check(false_locks == 2 && lock_losses == 2, "both locks on the alias were left once");
      tally.check(
          exit_residual.size() == 2 && exit_residual[0] < -900.0 && exit_residual[1] < -900.0,
          "each dropped lock sat a frame rate off");
      tally.check(
          first_lock_events <= int'(acq_cfg.alias_exit) - 1
                  && second_lock_events <= int'(acq_cfg.alias_exit) - 1,
          "each alias lock was left after alias_exit heads");
      tally.check(state_entries[HFS_ACQ_LOCKED] == 3, "locked three times");
      tally.check(state_entries[HFS_ACQ_COARSE1] == 0, "every relock came from code search");
      tally.check(relocked_events >= 8 && bad_after_relock == 0,
                  "the last lock held eight frame events inside the fine range");
      tally.expected += 6;
    end else if (mode == "alias_below") begin
      tally.check(false_locks == 2 && lock_losses == 2, "both locks on the alias were left once");
      tally.check(exit_residual.size() == 2 && exit_residual[0] > 900.0 && exit_residual[1] > 900.0,
                  "each dropped lock sat a frame rate below the offset");
      tally.check(state_entries[HFS_ACQ_LOCKED] == 3, "locked three times");
      tally.check(state_entries[HFS_ACQ_COARSE1] == 0, "every relock came from code search");
      tally.check(relocked_events >= 8 && bad_after_relock == 0,
                  "the last lock held eight frame events inside the fine range");
      tally.expected += 5;
    end else if (mode == "alias_limit") begin
      int last_lock_events;
      last_lock_events = 0;
      foreach (events[i]) begin
        if (events[i].after_false_locks == 2) last_lock_events++;
      end
      tally.check(false_locks == 2 && lock_losses == 2, "both locks on the alias were left once");
      tally.check(
          exit_residual.size() == 2 && exit_residual[0] < -900.0 && exit_residual[1] < -900.0,
          "each dropped lock sat a frame rate off");
      tally.check(state_entries[HFS_ACQ_COARSE1] == 1 && coarse_exits == 2,
                  "the second alias exit reached the limit and went to coarse stage 1");
      tally.check(state_entries[HFS_ACQ_LOCKED] == 3, "locked three times");
      tally.check(last_lock_events >= 8 && bad_after_relock == 0,
                  "the lock after the coarse stages held eight frame events inside the fine range");
      tally.expected += 5;
    end else if (mode == "mer_bypass") begin
      tally.check(false_seen >= 1, "the first lock sat a frame-rate alias away");
      tally.check(false_locks >= 2, "both locks on the alias were dropped by the MER rule");
      tally.check(bypass_exit_state == HFS_ACQ_SEARCH,
                  "the drop with the coarse stages bypassed went to code search");
      tally.check(moves[HFS_ACQ_LOCKED][HFS_ACQ_COARSE1] >= 1,
                  "the drop without the bypass went to coarse stage 1");
      tally.check(bad_after_relock == 0 && relocked_events >= 3,
                  "locked inside the fine range after the coarse stages");
      tally.expected += 5;
    end else if (mode == "mer_saturate") begin
      tally.check(
          mer_rule_on_at >= 0 && false_at_rule == 0, $sformatf(
          "the alias lock held through %0d low MER reports with the rule off", mer_rule_after));
      tally.check(
          drop_events >= 0 && drop_events <= 5, $sformatf(
          "with the rule on the lock was dropped within 5 frame events (after %0d)", drop_events));
      tally.expected += 2;
    end else if (mode == "coarse_hold") begin
      tally.check(coarse_held == 3 && coarse_held_used == 0, $sformatf(
                  "%0d coarse measurements under the hold, %0d of them not answered as skipped",
                  coarse_held,
                  coarse_held_used
                  ));
      tally.check(coarse2_under_hold == 0 && state_entries[HFS_ACQ_COARSE1] == 1,
                  "coarse stage 1 ran again after each skipped correction");
      tally.check(state_entries[HFS_ACQ_COARSE2] == 1, "coarse stage 2 followed the release");
      tally.check(lock_losses == 0 && locked_events >= 5, "locked after the release and held");
      tally.expected += 4;
    end else if (mode == "switch_fade") begin
      // One head carries about 0.003 symbol of timing noise at 20 dB, and a drift pair of two
      // heads a frame apart about 1 ppm. The switching head has no timing reading and steps
      // nothing, and the head after it aligns on the new path by its offset from the old one.
      // That step may read up to about 0.03 symbol low, because the interpolator of this bench
      // resamples a symbol-rate stimulus whose excess band aliases.
      $display("timing updates from the fade %0d, switching head step %.4f, aligning step %.4f",
               steps_seen, switch_step, align_step);
      $display("largest other step %.4f symbol, largest drift move %.2f ppm, unpaired reports %0d",
               worst_step, worst_drift, unpaired_locked);
      tally.check(lock_losses == 0 && locked_events >= 12,
                  "locked for twelve frame events and held");
      tally.check((switch_distance.size() == 1) && (switch_distance[0] == 100),
                  "the reference switched once, from the first path to the later one");
      tally.check(steps_seen >= 8, "timing updates went out through the fade");
      tally.check(switch_step == 0.0, $sformatf(
                  "the switching head stepped nothing (step %.4f)", switch_step));
      tally.check(
          (align_step - align_expected <= 0.05) && (align_expected - align_step <= 0.05), $sformatf(
          "the next head stepped by %.4f symbol, within 0.05 of %.4f", align_step, align_expected));
      tally.check(
          worst_step <= 0.05, $sformatf(
          "no other timing step above 0.05 symbol from the fade on (largest %.4f)", worst_step));
      tally.check(
          worst_drift <= 4.0, $sformatf(
          "the drift word moved by at most 4 ppm from the fade on (largest %.2f)", worst_drift));
      tally.expected += 7;
    end else if (mode == "ref_edge") begin
      // The reference sits on the last lag of the tracking window, where the late half value
      // is missing, so its reports carry no timing reading and the sampling stays put
      $display("timing updates from frame %0d %0d, largest step %.4f, largest drift move %.2f ppm",
               (step_from - stimulus.lead) / frame_len, steps_seen, worst_step, worst_drift);
      tally.check(lock_losses == 0 && locked_events >= 12,
                  "locked for twelve frame events and held");
      tally.check(switch_distance.size() == 0, "the reference stayed on the later path");
      tally.check(steps_seen >= 8, "timing updates went out through the lock");
      tally.check(worst_step <= 0.05, $sformatf(
                  "no timing step above 0.05 symbol in the lock (largest %.4f)", worst_step));
      tally.check(worst_drift <= 4.0, $sformatf(
                  "the drift word moved by at most 4 ppm in the lock (largest %.2f)", worst_drift));
      tally.expected += 5;
    end else if (mode == "alias") begin
      tally.check(locked_events >= 12, "locked for at least twelve frame events");
      tally.check(lock_losses == 0 && false_locks == 0, "the lock held");
      tally.expected += 2;
    end else if (mode == "fade") begin
      tally.check(lock_losses >= 1, "the deep fade dropped the lock");
      tally.check((relock_at >= 0) && (relock_at < longint'(fade_end + 12) * longint'(frame_len)),
                  "locked again within 12 frames of the fade end");
      tally.check(worst_carrier < 250000.0, "carrier NCO stayed inside 250 kHz");
      tally.expected += 3;
    end else if (mode == "fade_reacq") begin
      tally.check(lock_losses >= 1, "the deep fade dropped the lock");
      tally.check(moves[HFS_ACQ_LOCKED][HFS_ACQ_COARSE1] >= 1,
                  "the loss at the re-acquisition limit went back to coarse stage 1");
      tally.check(moves[HFS_ACQ_LOCKED][HFS_ACQ_SEARCH] == 0, "no loss went to code search");
      tally.check(relock_at >= 0, "locked again after the coarse stages");
      tally.expected += 4;
    end else if (mode == "confirm_fade") begin
      tally.check(moves[HFS_ACQ_CONFIRM][HFS_ACQ_SEARCH] >= 1,
                  "a missed confirmation went back to code search");
      tally.check(state_entries[HFS_ACQ_CONFIRM] >= 2 && state_entries[HFS_ACQ_LOCKED] >= 1,
                  "confirmed again after the miss and locked");
      tally.check(lock_losses == 0, "the lock held once gained");
      tally.check(locked_events >= 5, "locked for at least five frame events");
      tally.expected += 4;
    end else if (mode == "coarse_avg") begin
      tally.check(state_entries[HFS_ACQ_COARSE1] == 1 && state_entries[HFS_ACQ_COARSE2] == 1,
                  "each coarse stage ran once");
      tally.check(lock_losses == 0, "the lock held");
      tally.check(locked_events >= 5, "locked for at least five frame events");
      tally.expected += 3;
    end else if (mode == "commit_coarse") begin
      tally.check(commits == 1 && commit_state == HFS_ACQ_COARSE1,
                  "mode commit issued in coarse stage 1");
      tally.check(
          moves[HFS_ACQ_COARSE1][HFS_ACQ_COARSE2] == 1
                  && moves[HFS_ACQ_COARSE1][HFS_ACQ_SEARCH] == 0,
          "the commit kept the unit in coarse stage 1");
      tally.check(discards == 0 && mode_discards == 0,
                  "no discard event, because nothing was locked before the commit");
      tally.check(lock_losses == 0 && locked_events >= 5, "locked after the commit and held");
      tally.expected += 4;
    end else if (mode == "mode_commit") begin
      tally.check(commits == 1 && last_before_commit >= 0, "mode commit issued while locked");
      tally.check(unlocked_discards == 1 && discards == 1 && mode_discards == 1,
                  "one unlocked discard event");
      tally.check(lock_losses == 1, "the commit dropped the lock once");
      tally.check(coarse_after_commit == 0, "code search restarted without the coarse stages");
      tally.check(first_after_commit == last_before_commit + 1,
                  "the discard event took no frame index");
      tally.expected += 5;
    end else begin
      tally.check(0, {"unknown mode ", mode});
      tally.expected += 1;
    end

    tally.report();
    $finish;
  endtask

endmodule
