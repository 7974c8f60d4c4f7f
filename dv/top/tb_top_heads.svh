// Rotating heads, head-mode commits and the MER loss rule

localparam logic [15:0] HFS_TABLE_STATUS_OFFSET = 16'h0010;
localparam logic [15:0] HFS_ACQ_ALIAS_OFFSET = 16'h026C;
localparam logic [15:0] HFS_TRK_HOLD_FREQ_OFFSET = 16'h02C4;
localparam logic [15:0] HFS_TRK_NARROW_OFFSET = 16'h02CC;
localparam logic [15:0] HFS_ACQ_ALIAS_EXIT_OFFSET = 16'h0278;
localparam logic [15:0] HFS_ACQ_MER_OFFSET = 16'h0270;
localparam logic [15:0] HFS_MER_OFFSET = 16'h0868;
localparam logic [15:0] HFS_ACQ_IDENT_OFFSET = 16'h0274;
localparam logic [15:0] HFS_LOSS_COUNT_OFFSET = 16'h088C;
localparam logic [15:0] HFS_FALSE_LOCK_COUNT_OFFSET = 16'h0898;
localparam logic [15:0] HFS_MODE_DISCARD_COUNT_OFFSET = 16'h08A4;
localparam logic [31:0] HFS_IRQ_FALSE_LOCK = 32'h0000_4000;

localparam real CNCO_LSB_PER_HZ = 4294967296.0 / 15.12e6;
localparam real FRAME_RATE_HZ = 1800.0;
localparam real ADC_PER_SYMBOL = 30.4 / 7.56;
localparam int MAX_SEGMENTS = 4;

// 12 dB in the MER register's 1/256 octave, between a lock one frame rate off and 20 dB
localparam int MER_THRESHOLD = 1021;
localparam real MER_DB_PER_LSB = 0.011759;

int                               heads_marks_file;
int                               heads_wraps;
logic                             heads_have_last;
logic           [PHASE_IDX_W-1:0] heads_last_phase;
logic           [FRAME_IDX_W-1:0] heads_last_index;
int                               heads_alias_held;
hfs_axis_user_t                   heads_user;

// Table wraps seen on the stream
always @(posedge clk_core) begin
  heads_user = m_axis_tuser;
  if (!rst_core_n) begin
    heads_have_last = 1'b0;
  end else if (m_axis_tvalid && m_axis_tready && m_axis_tlast) begin
    if (heads_have_last && heads_user.frame == heads_last_index + 1'b1 &&
          heads_user.phase < heads_last_phase)
      heads_wraps++;
    heads_have_last  = 1'b1;
    heads_last_phase = heads_user.phase;
    heads_last_index = heads_user.frame;
  end
end

task automatic heads_mark(input int kind);
  $fwrite(heads_marks_file, "%0d %0d\n", kind, cycle);
  $fflush(heads_marks_file);
endtask

function automatic int heads_frame_symbols();
  return pre_len + post_len + (1 << degree) - 1 + CARRIERS;
endfunction

function automatic longint heads_frame_cycles();
  return longint'(FRAME_CYCLES) * longint'(heads_frame_symbols()) / 4200;
endfunction

function automatic real heads_residual_hz(input real cfo_hz, input logic [31:0] word);
  return cfo_hz - real'($signed(word)) / CNCO_LSB_PER_HZ;
endfunction

task automatic heads_commit(input string what, output logic [31:0] status);
  int polls;
  reg_write(HFS_COMMIT_OFFSET, 1);
  polls = 0;
  do begin
    serve(256);
    reg_read(HFS_COMMIT_STATUS_OFFSET, status);
    polls++;
  end while (status[0] && polls < 2000);
  score::check(!status[0], {what, ": commit still busy after 2000 polls"});
  score::check(!status[8], $sformatf("%s: commit rejected, status 0x%08h", what, status));
endtask

// Head mode and table of another generator run into the shadow set and staging bank
task automatic heads_program_mode(input string dir);
  string saved;
  saved   = gen_dir;
  gen_dir = dir;
  read_generator();
  gen_dir = saved;
  reg_write(HFS_ACQ_MODE_OFFSET, 32'(degree) | 32'(pre_len << 8) | 32'(post_len << 20));
  reg_write(HFS_ACQ_PN_OFFSET, 32'(pn_taps) | 32'(pn_base << 16));
  reg_write(HFS_ACQ_PHASE_OFFSET, 32'(phase_count) | 32'(cir_margin << 16));
  for (int k = 0; k < phase_count; k++)
    reg_write(HFS_PHASE_STAGE_OFFSET + 16'(4 * k), phase_state[k]);
endtask

// Alias check on, and identification may wait out the longest ambiguous run
task automatic heads_setup();
  logic [31:0] value;
  int          retries;
  int          alias_heads;
  if (!$value$plusargs("alias_heads=%d", alias_heads)) alias_heads = 2;
  heads_alias_held = alias_heads > 1 ? alias_heads - 1 : 0;
  reg_read(HFS_TABLE_STATUS_OFFSET, value);
  retries = int'(value[8:0]) + 1 > 4 ? int'(value[8:0]) + 1 : 4;
  if (retries > 15) retries = 15;
  void'($value$plusargs("ident_retries=%d", retries));
  $display("TOP: %0d-entry table, longest ambiguous run %0d, no unique difference %0d, %0d retries",
           phase_count, value[8:0], value[16], retries);
  reg_write(HFS_ACQ_ALIAS_OFFSET, alias_heads);
  reg_write(HFS_ACQ_IDENT_OFFSET, retries);
  heads_commit("setup commit", value);
endtask

// First valid frame, then every frame until the stimulus ends
task automatic heads_rotating(output string figure);
  logic   [31:0] value;
  longint        frame_cycles;
  int            wraps_wanted;
  frame_cycles = heads_frame_cycles();
  heads_setup();

  while (frames_delivered == 0 && cycle - core_reset_cycle <= 12 * frame_cycles) serve(4096);
  $display("TOP-ACQ %0d %0d", seed,
           first_frame_cycle == 0 ? -1 : longint'(first_frame_cycle - core_reset_cycle));

  while (!stim_done && cycle - core_reset_cycle <= longint'(max_frames) * FRAME_CYCLES) serve(4096);
  score::check(lock_count > 0, "lock never reached");
  score::check(frames_delivered >= frames_wanted, $sformatf(
               "%0d of %0d frames delivered", frames_delivered, frames_wanted));
  if ($value$plusargs("wraps=%d", wraps_wanted))
    score::check(heads_wraps >= wraps_wanted, $sformatf(
                 "%0d table wraps on the stream, %0d wanted", heads_wraps, wraps_wanted));
  figure = $sformatf(
      "top_rotating: seed %0d, %0d-entry table, first valid frame after %.3f frames, %0d delivered, %0d wraps",
      seed,
      phase_count,
      first_frame_cycle == 0 ? -1.0 :
            real'(first_frame_cycle - core_reset_cycle) / real'(frame_cycles),
      frames_delivered,
      heads_wraps
  );
endtask

// Commit of non-mode fields while locked
task automatic heads_quiet_commit();
  logic [31:0] losses;
  logic [31:0] drops;
  logic [31:0] value;
  int          gaps;
  int          target;
  reg_read(HFS_LOSS_COUNT_OFFSET, losses);
  reg_read(HFS_DROP_COUNT_OFFSET, drops);
  gaps = frame_gaps;
  score::check(was_locked, "not locked before the non-mode commit");
  reg_write(HFS_EQ_CTRL_OFFSET, 32'(2) | 32'(40 << 8));
  reg_write(HFS_ACQ_LOSS_OFFSET, 32'(5) | 32'(2 << 8));
  heads_commit("non-mode commit", value);
  score::check(value[2], "derived tables invalid after a non-mode commit");
  heads_mark(2);

  target = frames_delivered + 3;
  while (frames_delivered < target && cycle - core_reset_cycle <= longint'(max_frames) * FRAME_CYCLES)
    begin
    serve(4096);
    score::check(was_locked, $sformatf(
                 "lock lost after the non-mode commit (state %0d)", acq_state[2:0]));
  end
  score::check(frames_delivered >= target, "fewer than 3 frames after the non-mode commit");
  reg_read(HFS_LOSS_COUNT_OFFSET, value);
  score::check(value == losses, $sformatf(
               "LOSS_COUNT %0d to %0d over the non-mode commit", losses, value));
  reg_read(HFS_DROP_COUNT_OFFSET, value);
  score::check(value == drops, $sformatf(
               "DROP_COUNT %0d to %0d over the non-mode commit", drops, value));
  score::check(frame_gaps == gaps, $sformatf(
               "frame index gaps %0d to %0d over the non-mode commit", gaps, frame_gaps));
endtask

// Mode commits at the seams between generator runs, half a frame ahead of each seam
task automatic heads_mode_change(output string figure);
  int                     file;
  int                     segments;
  string                  dir          [MAX_SEGMENTS];
  longint                 seam         [MAX_SEGMENTS];
  logic            [31:0] value;
  logic            [31:0] drops;
  logic            [31:0] discards;
  int                     gaps;
  int                     locks;
  int                     held;
  int                     delivered;
  longint                 lead;
  longint unsigned        commit_cycle;
  string                  relocks;
  int                     segment_file [MAX_SEGMENTS];
  int unsigned            timed;
  file = $fopen({gen_dir, "/seams.txt"}, "r");
  score::check(file != 0, {"no seams.txt in ", gen_dir});
  if (file == 0) return;
  segments = 0;
  while (segments < MAX_SEGMENTS && $fscanf(
      file, " %s %d", dir[segments], seam[segments]
  ) == 2)
    segments++;
  $fclose(file);
  score::check(segments >= 2, "fewer than two stimulus segments");
  stream_broken = 1'b1;
  relocks       = "";
  foreach (segment_file[i]) segment_file[i] = 0;
  heads_setup();

  wait_frames(2);
  heads_quiet_commit();

  for (int s = 1; s < segments; s++) begin
    lead = longint'(0.5 * ADC_PER_SYMBOL * real'(heads_frame_symbols()));
    while (stim_samples < seam[s-1] - lead &&
             cycle - core_reset_cycle <= longint'(max_frames) * FRAME_CYCLES)
    serve(4096);
    score::check(was_locked, $sformatf("not locked before the commit of segment %0d", s));
    segment_carriers_file = 0;
    reg_read(HFS_DROP_COUNT_OFFSET, drops);
    reg_read(HFS_MODE_DISCARD_COUNT_OFFSET, discards);
    gaps  = frame_gaps;
    locks = lock_count;
    heads_program_mode(dir[s]);
    heads_commit($sformatf("mode commit of segment %0d", s), value);
    commit_cycle = cycle;
    heads_mark(1);
    $display("TOP: segment %0d (%0d-entry table, degree %0d) committed at cycle %0d", s,
             phase_count, degree, cycle);

    // Relock and three frames of the new mode. Every frame from the relock to the next commit
    // belongs to this segment and goes to a file of its own for the MER.
    delivered = -1;
    timed     = timing_checks;
    while ((delivered < 0 || frames_delivered < delivered + 3) &&
             cycle - commit_cycle <= 14 * heads_frame_cycles() &&
             cycle - core_reset_cycle <= longint'(max_frames) * FRAME_CYCLES) begin
      serve(4096);
      if (delivered < 0 && lock_count > locks) begin
        delivered       = frames_delivered;
        segment_file[s] = $fopen($sformatf("top_carriers_seg%0d.txt", s), "w");
        $fwrite(segment_file[s], "# frame k i q csi exponent\n");
        segment_carriers_file = segment_file[s];
      end
    end
    score::check(
        timing_checks >= timed + 3, $sformatf(
        "timing error of %0d locked frames checked in segment %0d", timing_checks - timed, s));
    score::check(lock_count > locks, $sformatf("no relock after the commit of segment %0d", s));
    score::check(delivered >= 0 && frames_delivered >= delivered + 3, $sformatf(
                 "fewer than 3 frames after the relock in segment %0d", s));
    relocks = {relocks, $sformatf(" %.2f", real'(cycle - commit_cycle) / heads_frame_cycles())};

    // Every frame missing on the stream was dropped or discarded by the commit
    reg_read(HFS_DROP_COUNT_OFFSET, value);
    drops = value - drops;
    reg_read(HFS_MODE_DISCARD_COUNT_OFFSET, value);
    discards = value - discards;
    // The first events of every lock wait for the alias check and take indices
    held     = (lock_count - locks) * heads_alias_held;
    $display(
        "TOP: segment %0d: %0d index gaps, %0d drops, %0d discards, %0d held by the alias check",
        s, frame_gaps - gaps, drops, discards, held);
    score::check(discards >= 1, $sformatf("the commit of segment %0d discarded nothing", s));
    score::check(frame_gaps - gaps == int'(drops + discards) + held, $sformatf(
                 "segment %0d: %0d frames missing, %0d drops, %0d discards and %0d held counted",
                 s,
                 frame_gaps - gaps,
                 drops,
                 discards,
                 held
                 ));
  end
  // An unrelated commit after the last table commit must leave the new table in force
  if ($test$plusargs("quiet_after")) heads_quiet_commit();

  // The last segment runs to the end of its stimulus like the others run to the next commit
  while (!stim_done && cycle - core_reset_cycle <= longint'(max_frames) * FRAME_CYCLES) serve(4096);
  segment_carriers_file = 0;
  while (in_frame) @(posedge clk_core);
  for (int s = 1; s < segments; s++) if (segment_file[s] != 0) $fclose(segment_file[s]);
  figure = $sformatf(
      "top_mode_change: %0d mode commits, frames from commit to three new frames:%s",
      segments - 1,
      relocks
  );
endtask

// Relock after a dropped false lock. The alias rule moves the held carrier word by the
// frame-rate multiple it read, and the MER rule leaves it. Code search follows an alias exit
// below the re-acquisition limit, and coarse stage 1 follows the MER rule and the exit that
// reaches the limit, so the word and the count tell which path the relock must take.
task automatic heads_relock(input real cfo_hz, input longint limit, input string what,
                            input logic at_limit);
  logic  [31:0] word;
  real          residual;
  logic         moved;
  logic         coarse_wanted;
  logic         coarse_seen;
  int           locks;
  string        path;
  reg_read(HFS_TRK_CFO_OFFSET, word);
  residual      = heads_residual_hz(cfo_hz, word);
  moved         = residual < FRAME_RATE_HZ / 4 && residual > -FRAME_RATE_HZ / 4;
  coarse_wanted = !moved || at_limit;
  if (coarse_wanted) path = "through the coarse stages";
  else path = "by code search";
  $display("TOP: carrier word %.1f Hz off after dropping %s, %s, relock %s", residual, what,
           at_limit ? "re-acquisition limit reached" : "below the re-acquisition limit", path);
  coarse_seen = 1'b0;
  locks       = lock_count;
  while (lock_count == locks && cycle - core_reset_cycle <= limit) begin
    serve(4096);
    if (acq_state[2:0] == 3'(HFS_ACQ_COARSE1) || acq_state[2:0] == 3'(HFS_ACQ_COARSE2))
      coarse_seen = 1'b1;
  end
  if (coarse_wanted)
    score::check(coarse_seen, {"no coarse stage between dropping ", what, " and the relock"});
  else score::check(!coarse_seen, {"coarse stage after ", what, " with the word corrected"});
  score::check(lock_count > locks, {"no relock after ", what});
endtask

// Carrier NCO held one frame rate above the offset with the coarse stages bypassed and the
// alias check off, so the next lock lands on the alias
task automatic heads_hold_alias(input real cfo_hz, input string what);
  logic [31:0] word;
  logic [31:0] value;
  word = 32'(longint'($floor((cfo_hz + FRAME_RATE_HZ) * CNCO_LSB_PER_HZ + 0.5)));
  reg_write(HFS_ACQ_COARSE_OFFSET, 32'(1) | 32'(10 << 8) | 32'(50 << 16) | 32'(1 << 24));
  reg_write(HFS_TRK_HOLD_FREQ_OFFSET, word);
  reg_write(HFS_TRK_CTRL_OFFSET,
            32'(3) | 32'(4) | 32'(dpll_shift << 8) | 32'(kp_shift << 16) | 32'(ki_shift << 24));
  reg_write(HFS_ACQ_ALIAS_OFFSET, 0);
  heads_commit(what, value);
endtask

task automatic heads_release_hold(input string what);
  logic [31:0] value;
  reg_write(HFS_ACQ_COARSE_OFFSET, 32'(0) | 32'(10 << 8) | 32'(50 << 16) | 32'(1 << 24));
  reg_write(HFS_TRK_CTRL_OFFSET,
            32'(3) | 32'(dpll_shift << 8) | 32'(kp_shift << 16) | 32'(ki_shift << 24));
  heads_commit(what, value);
endtask

// Starts on the frame-rate alias in a row, each left by the alias rule, then the right lock.
// Every exit counts toward the re-acquisition limit, so an exit below it goes to code search
// and the one that reaches it goes to coarse stage 1, with the word moved either way.
task automatic heads_alias_rounds(output string figure);
  real                   cfo_hz;
  real                   residual;
  real                   square_sum;
  real                   rms;
  logic           [31:0] value;
  logic           [31:0] false_locks;
  logic           [31:0] losses;
  logic           [31:0] reports_lost;
  logic           [31:0] deadlines;
  logic                  at_limit;
  int                    rounds;
  int                    reacq_limit;
  int                    since_coarse;
  int                    heads;
  int                    heads_seen;
  int                    exits;
  int                    locks;
  longint                limit;
  string                 exits_at;
  string                 states;
  hfs_acq_state_e        exit_state;
  if (!$value$plusargs("cfo_hz=%f", cfo_hz)) cfo_hz = 0.0;
  if (!$value$plusargs("alias_rounds=%d", rounds)) rounds = 2;
  if (!$value$plusargs("reacq_limit=%d", reacq_limit)) reacq_limit = 2;
  stream_broken = 1'b1;
  limit         = longint'(max_frames) * FRAME_CYCLES;
  exits_at      = "";
  states        = "";
  since_coarse  = 0;
  at_limit      = 1'b0;
  reg_write(HFS_IRQ_ENABLE_OFFSET, 32'h3FFF | HFS_IRQ_FALSE_LOCK);
  reg_write(HFS_ACQ_LOSS_OFFSET, 32'(4) | 32'(reacq_limit << 8));

  // Every hold after the first is set while unlocked, right after the drop before it, so it
  // applies at once and the relock by code search lands on the alias again
  for (int round = 1; round <= rounds; round++) begin
    locks = lock_count;
    heads_hold_alias(cfo_hz, $sformatf("hold commit %0d", round));
    reg_read(HFS_FALSE_LOCK_COUNT_OFFSET, false_locks);
    reg_read(HFS_LOSS_COUNT_OFFSET, losses);
    while (lock_count == locks && cycle - core_reset_cycle <= limit) serve(4096);
    score::check(lock_count == locks + 1 && was_locked, $sformatf(
                 "no lock with the NCO held, round %0d", round));
    reg_read(HFS_TRK_CFO_OFFSET, value);
    residual = heads_residual_hz(cfo_hz, value);
    $display("TOP: held lock %0d at cycle %0d, residual %.1f Hz", round, cycle, residual);
    score::check(residual < -FRAME_RATE_HZ + 200.0 && residual > -FRAME_RATE_HZ - 200.0, $sformatf(
                 "held lock %0d %.1f Hz off, not one frame rate", round, residual));

    // Released while locked, the alias rule must drop it
    exits = lock_exits;
    heads_release_hold($sformatf("release commit %0d", round));
    while (lock_exits == exits && cycle - core_reset_cycle <= limit) serve(4096);
    score::check(lock_exits == exits + 1, $sformatf("alias lock %0d never left", round));
    exits_at = {exits_at, $sformatf(" %.2f", real'(cycle - core_reset_cycle) / FRAME_CYCLES)};

    // State of the first poll after the exit, then the counters and the flag
    since_coarse++;
    at_limit   = since_coarse >= (reacq_limit > 0 ? reacq_limit : 1);
    exit_state = hfs_acq_state_e'(acq_state[2:0]);
    states     = {states, " ", exit_state.name()};
    if (at_limit)
      score::check(acq_state[2:0] == 3'(HFS_ACQ_COARSE1), $sformatf(
                   "state %0d after exit %0d at the re-acquisition limit %0d, COARSE1 wanted",
                   acq_state[2:0],
                   round,
                   reacq_limit
                   ));
    else
      score::check(acq_state[2:0] == 3'(HFS_ACQ_SEARCH), $sformatf(
                   "state %0d after exit %0d below the re-acquisition limit %0d, SEARCH wanted",
                   acq_state[2:0],
                   round,
                   reacq_limit
                   ));
    reg_read(HFS_FALSE_LOCK_COUNT_OFFSET, value);
    score::check(value == false_locks + 1, $sformatf(
                 "FALSE_LOCK_COUNT %0d to %0d over drop %0d", false_locks, value, round));
    reg_read(HFS_LOSS_COUNT_OFFSET, value);
    score::check(value == losses + 1, $sformatf(
                 "LOSS_COUNT %0d to %0d over drop %0d", losses, value, round));
    reg_read(HFS_IRQ_STATUS_OFFSET, value);
    score::check((value & HFS_IRQ_FALSE_LOCK) != 0, $sformatf(
                 "IRQ_STATUS 0x%08h without FALSE_LOCK after drop %0d", value, round));
    reg_write(HFS_IRQ_STATUS_OFFSET, HFS_IRQ_FALSE_LOCK);

    // The tracking unit ignores reports while the hold is set, so the exit's carrier update
    // must be out before the hold comes back
    serve(2048);
    reg_read(HFS_TRK_CFO_OFFSET, value);
    residual = heads_residual_hz(cfo_hz, value);
    reg_read(HFS_REPORT_LOST_COUNT_OFFSET, reports_lost);
    reg_read(HFS_DEADLINE_COUNT_OFFSET, deadlines);
    $display("TOP: exit %0d: state %s, word %.1f Hz off, %0d reports lost, %0d deadlines missed",
             round, exit_state.name(), residual, reports_lost, deadlines);
    score::check(
        residual < FRAME_RATE_HZ / 4 && residual > -FRAME_RATE_HZ / 4, $sformatf(
        "carrier word %.1f Hz off after drop %0d, not moved by the frame rate", residual, round));
    if (at_limit) since_coarse = 0;
  end

  heads_relock(cfo_hz, limit, $sformatf("alias lock %0d", rounds), at_limit);
  heads_mark(4);

  // Residual of every locked head of the final lock, which must hold to the end
  exits      = lock_exits;
  heads      = 0;
  square_sum = 0.0;
  heads_seen = int'(locked_events);
  while (heads < 8 && cycle - core_reset_cycle <= limit) begin
    serve(4096);
    if (int'(locked_events) != heads_seen && was_locked) begin
      heads_seen = int'(locked_events);
      reg_read(HFS_TRK_CFO_OFFSET, value);
      residual = heads_residual_hz(cfo_hz, value);
      square_sum += residual * residual;
      heads++;
    end
  end
  rms = heads > 0 ? $sqrt(square_sum / heads) : 0.0;
  score::check(heads == 8, $sformatf("%0d locked heads after the final lock, 8 wanted", heads));
  score::check(lock_exits == exits, "the final lock was left");
  score::check(rms <= 3.0, $sformatf(
               "final lock %.3f Hz RMS off over %0d locked heads (limit 3)", rms, heads));
  figure = $sformatf(
      {
        "top_%s: %0d alias locks left at frames%s, states after the exits%s, ",
        "re-acquisition limit %0d, final lock %.3f Hz RMS over %0d heads (limit 3)"
      },
      test_name,
      rounds,
      exits_at,
      states,
      reacq_limit,
      rms,
      heads
  );
endtask

// A lock one frame rate off, caught by the MER rule, then the right lock
task automatic heads_false_lock(output string figure);
  real           cfo_hz;
  real           residual;
  real           worst;
  logic   [31:0] value;
  logic   [31:0] false_locks;
  logic   [31:0] word;
  int            mer_frames;
  int            target;
  longint        limit;
  real           drop_frame;
  if (!$value$plusargs("cfo_hz=%f", cfo_hz)) cfo_hz = 0.0;
  if (!$value$plusargs("mer_frames=%d", mer_frames)) mer_frames = 3;
  stream_broken = 1'b1;
  limit         = longint'(max_frames) * FRAME_CYCLES;

  // Carrier NCO held one frame rate above the offset, coarse stages bypassed
  word          = 32'(longint'($floor((cfo_hz + FRAME_RATE_HZ) * CNCO_LSB_PER_HZ + 0.5)));
  reg_write(HFS_ACQ_COARSE_OFFSET, 32'(1) | 32'(10 << 8) | 32'(50 << 16) | 32'(1 << 24));
  reg_write(HFS_TRK_HOLD_FREQ_OFFSET, word);
  reg_write(HFS_TRK_CTRL_OFFSET,
            32'(3) | 32'(4) | 32'(dpll_shift << 8) | 32'(kp_shift << 16) | 32'(ki_shift << 24));
  reg_write(HFS_ACQ_ALIAS_OFFSET, 0);
  reg_write(HFS_ACQ_MER_OFFSET, 32'(MER_THRESHOLD) | 32'(mer_frames << 16));
  reg_write(HFS_IRQ_ENABLE_OFFSET, 32'h3FFF | HFS_IRQ_FALSE_LOCK);
  heads_commit("hold commit", value);
  reg_read(HFS_FALSE_LOCK_COUNT_OFFSET, false_locks);

  while (lock_count == 0 && cycle - core_reset_cycle <= limit) serve(4096);
  score::check(lock_count == 1, "no lock with the NCO held");
  reg_read(HFS_TRK_CFO_OFFSET, value);
  residual = heads_residual_hz(cfo_hz, value);
  $display("TOP: held lock at cycle %0d, residual %.1f Hz", cycle, residual);
  score::check(residual < -FRAME_RATE_HZ + 200.0 && residual > -FRAME_RATE_HZ - 200.0, $sformatf(
               "held lock %.1f Hz off, not one frame rate", residual));

  // Release the hold and the bypass while locked, with the alias check still off
  reg_write(HFS_ACQ_COARSE_OFFSET, 32'(0) | 32'(10 << 8) | 32'(50 << 16) | 32'(1 << 24));
  reg_write(HFS_TRK_CTRL_OFFSET,
            32'(3) | 32'(dpll_shift << 8) | 32'(kp_shift << 16) | 32'(ki_shift << 24));
  heads_commit("release commit", value);

  // The MER rule drops the lock and returns to the coarse stages
  while (was_locked && cycle - core_reset_cycle <= limit) begin
    serve(4096);
    if (cycle % (FRAME_CYCLES / 4) < 4096) begin
      reg_read(HFS_MER_OFFSET, value);
      $display("TOP: MER register %0d (%.1f dB) at frame %.2f", value[15:0],
               real'(value[15:0]) * MER_DB_PER_LSB, real'(cycle - core_reset_cycle) / FRAME_CYCLES);
    end
  end
  score::check(!was_locked, "the false lock was never dropped");
  heads_mark(3);
  drop_frame = real'(cycle - core_reset_cycle) / FRAME_CYCLES;
  $display("TOP: false lock dropped at cycle %0d (frame %.2f)", cycle,
           real'(cycle - core_reset_cycle) / FRAME_CYCLES);
  reg_read(HFS_FALSE_LOCK_COUNT_OFFSET, value);
  score::check(value == false_locks + 1, $sformatf(
               "FALSE_LOCKS %0d to %0d over the drop", false_locks, value));
  reg_read(HFS_IRQ_STATUS_OFFSET, value);
  score::check((value & HFS_IRQ_FALSE_LOCK) != 0, $sformatf(
               "IRQ_STATUS 0x%08h without FALSE_LOCK after the drop", value));
  score::check(irq, "irq low with FALSE_LOCK set and enabled");
  reg_write(HFS_IRQ_STATUS_OFFSET, HFS_IRQ_FALSE_LOCK);

  heads_relock(cfo_hz, limit, "the false lock", 1'b0);
  heads_mark(4);

  // Every locked estimate after the relock sits within a fraction of the frame rate
  worst  = 0.0;
  target = frames_delivered + 3;
  while (frames_delivered < target && cycle - core_reset_cycle <= limit) begin
    serve(4096);
    if (was_locked) begin
      reg_read(HFS_TRK_CFO_OFFSET, value);
      residual = heads_residual_hz(cfo_hz, value);
      if (residual > worst || -residual > worst) worst = residual < 0 ? -residual : residual;
      score::check(residual < FRAME_RATE_HZ / 4 && residual > -FRAME_RATE_HZ / 4, $sformatf(
                   "residual %.1f Hz after the relock", residual));
    end
  end
  score::check(frames_delivered >= target, "fewer than 3 frames after the relock");
  figure = $sformatf(
      "top_false_lock: dropped at frame %.2f, worst residual %.1f Hz after the relock",
      drop_frame,
      worst
  );
endtask

// A lock one frame rate off with the drift reports carrying the carrier loop, left by the alias
// rule. With the head shifted so that its alias windows take the early side, the CIR pass of the
// exit head is done before its alias reading, so that head's drift update waits in the carrier
// NCO when the closing alias report comes. The probe at the tracking unit sorts the updates.
task automatic heads_alias_drift(output string figure);
  real           cfo_hz;
  real           residual;
  real           moved;
  real           square_sum;
  real           rms;
  logic   [31:0] value;
  logic   [31:0] deadlines;
  int            narrow_shift;
  int            alias_exit;
  int            heads;
  int            heads_seen;
  int            exits;
  int            locks;
  longint        limit;
  real           exit_frame;
  if (!$value$plusargs("cfo_hz=%f", cfo_hz)) cfo_hz = 0.0;
  if (!$value$plusargs("narrow_shift=%d", narrow_shift)) narrow_shift = 0;
  if (!$value$plusargs("alias_exit=%d", alias_exit)) alias_exit = 6;
  stream_broken = 1'b1;
  limit         = longint'(max_frames) * FRAME_CYCLES;
  reg_write(HFS_IRQ_ENABLE_OFFSET, 32'h3FFF | HFS_IRQ_FALSE_LOCK);
  reg_write(HFS_TRK_NARROW_OFFSET, 32'(narrow_shift) | 32'(4 << 8) | 32'(1 << 16));

  // The tracking unit ignores drift reports under the hold, so the rule waits long enough for
  // the reports after the release to form a pair
  reg_write(HFS_ACQ_ALIAS_EXIT_OFFSET, alias_exit);

  locks = lock_count;
  heads_hold_alias(cfo_hz, "hold commit");
  while (lock_count == locks && cycle - core_reset_cycle <= limit) serve(4096);
  score::check(lock_count == locks + 1 && was_locked, "no lock with the NCO held");
  reg_read(HFS_TRK_CFO_OFFSET, value);
  residual = heads_residual_hz(cfo_hz, value);
  $display("TOP: held lock at cycle %0d, residual %.1f Hz", cycle, residual);
  score::check(residual < -FRAME_RATE_HZ + 200.0 && residual > -FRAME_RATE_HZ - 200.0, $sformatf(
               "held lock %.1f Hz off, not one frame rate", residual));

  // Released while locked, so the drift reports drive the word until the alias rule drops it
  exits = lock_exits;
  heads_release_hold("release commit");
  while (lock_exits == exits && cycle - core_reset_cycle <= limit) serve(4096);
  score::check(lock_exits == exits + 1, "the alias lock was never left");
  exit_frame = real'(cycle - core_reset_cycle) / FRAME_CYCLES;
  score::check(acq_state[2:0] == 3'(HFS_ACQ_SEARCH), $sformatf(
               "state %0d after the alias exit below the re-acquisition limit, SEARCH wanted",
               acq_state[2:0]));
  reg_read(HFS_IRQ_STATUS_OFFSET, value);
  score::check((value & HFS_IRQ_FALSE_LOCK) != 0, $sformatf(
               "IRQ_STATUS 0x%08h without FALSE_LOCK after the alias exit", value));
  reg_write(HFS_IRQ_STATUS_OFFSET, HFS_IRQ_FALSE_LOCK);
  serve(2048);
  reg_read(HFS_TRK_CFO_OFFSET, value);
  moved = heads_residual_hz(cfo_hz, value);
  reg_read(HFS_DEADLINE_COUNT_OFFSET, deadlines);
  $display("TOP: alias exit at frame %.2f, word %.1f Hz off after the move, %0d deadlines missed",
           exit_frame, moved, deadlines);
  score::check(moved < FRAME_RATE_HZ / 4 && moved > -FRAME_RATE_HZ / 4, $sformatf(
               "carrier word %.1f Hz off after the alias exit, not moved by the frame rate", moved));

  heads_relock(cfo_hz, limit, "the alias lock", 1'b0);
  heads_mark(4);

  // Residual of the first 16 locked heads of the relock, which must hold to the end
  exits      = lock_exits;
  heads      = 0;
  square_sum = 0.0;
  heads_seen = int'(locked_events);
  while (heads < 16 && cycle - core_reset_cycle <= limit) begin
    serve(4096);
    if (int'(locked_events) != heads_seen && was_locked) begin
      heads_seen = int'(locked_events);
      reg_read(HFS_TRK_CFO_OFFSET, value);
      residual = heads_residual_hz(cfo_hz, value);
      square_sum += residual * residual;
      heads++;
    end
  end
  rms = heads > 0 ? $sqrt(square_sum / heads) : 0.0;
  score::check(heads == 16, $sformatf("%0d locked heads after the relock, 16 wanted", heads));
  score::check(lock_exits == exits, "the relock was left");
  score::check(rms <= 3.0, $sformatf(
               "relock %.3f Hz RMS off over %0d locked heads (limit 3)", rms, heads));

  // The exit's move must have met a drift update, and the NCO holds one update at a time
  $display("TOP: %0d alias moves, %0d drift updates, %0d reports met a waiting update of the other kind, %0d updates reached the NCO while another waited",
           cnco_moves, cnco_drifts, cnco_collisions, cnco_overwrites);
  $display("TOP: closest move and drift update %0d cycles (%0d symbols) apart", cnco_gap_cycles,
           cnco_gap_symbols);
  score::check(cnco_moves >= 1 && cnco_drifts >= 1, $sformatf(
               "%0d alias moves and %0d drift updates", cnco_moves, cnco_drifts));
  score::check(cnco_collisions >= 1, $sformatf(
               "no closing alias report met a waiting drift update, nor the reverse (closest updates %0d cycles apart)",
               cnco_gap_cycles));
  score::check(cnco_overwrites == 0, $sformatf(
               "%0d carrier updates reached the NCO before the one ahead of them applied",
               cnco_overwrites));
  figure = $sformatf(
      {
        "top_alias_drift: alias exit at frame %.2f, word %.1f Hz off after the move, ",
        "%0d move and drift meetings, %0d NCO overwrites, closest %0d cycles, ",
        "relock %.3f Hz RMS over %0d heads (limit 3)"
      },
      exit_frame,
      moved,
      cnco_collisions,
      cnco_overwrites,
      cnco_gap_cycles,
      rms,
      heads
  );
endtask

task automatic heads_scenario(output string figure);
  heads_marks_file = $fopen("top_marks.txt", "w");
  $fwrite(heads_marks_file, "# kind cycle\n");
  heads_wraps     = 0;
  heads_have_last = 1'b0;
  case (test_name)
    "rotating": heads_rotating(figure);
    "mode_change": heads_mode_change(figure);
    "false_lock": heads_false_lock(figure);
    "alias_twice", "alias_limit": heads_alias_rounds(figure);
    "alias_drift": heads_alias_drift(figure);
    default: score::check(1'b0, {"unknown test ", test_name});
  endcase
  $fclose(heads_marks_file);
endtask
