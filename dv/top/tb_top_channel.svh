// Multipath, fading and echo tests of the top level

localparam logic [15:0] CHANNEL_LOSS_COUNT_OFFSET = 16'h088C;
localparam int CHANNEL_SPAN_WARN = 7;
localparam int CHANNEL_LONG_ECHO = 8;

int channel_file;
int unsigned channel_heads;
int unsigned channel_span_head;
logic [31:0] channel_flags;
logic [31:0] channel_losses;

// Span warnings and CIR snapshots head by head on a clean channel. The warning is cleared
// after every poll, so each poll that finds it set counts one head. A snapshot is armed again as
// soon as the last one is read, which captures about every other head.
localparam int CHANNEL_OWN_REACH = 2;

// Noise lags inside the clean span that pass T by chance over the snapshots: mean and limit. With
// F taken over K off-window lags, a noise lag passes T = F thr_factor / 16 with probability
// (1 + thr_factor / (16 K))^-K, and we allow three standard deviations and one more.
function automatic int channel_stray_limit(input int snapshots);
  int  lags;
  int  off_window;
  int  floor_lags;
  real expected;
  lags       = pre_len + post_len - (2 * CHANNEL_OWN_REACH + 1);
  off_window = (1 << degree) - pre_len - post_len - 2;
  floor_lags = off_window >= 64 ? 64 : off_window >= 32 ? 32 : off_window >= 16 ? 16 : 8;
  expected   = real'(snapshots * lags) * (1.0 + real'(thr_factor) / 16.0 / floor_lags) ** (-floor_lags);
  return int'($floor(expected + 3.0 * $sqrt(expected) + 1.0));
endfunction

int channel_warn_heads;
int channel_snapshots;
int channel_snapshot_taps;
int channel_stray_taps;
int channel_stray_heads;
logic channel_snap_armed;
int channel_snap_file;

task automatic channel_floor_snapshot();
  logic [31:0] status;
  logic [31:0] pos;
  logic [31:0] re;
  logic [31:0] im;
  int          count;
  int          position [64];
  real         power    [64];
  int          strongest;
  int          stray;
  reg_read(HFS_SNAP_STATUS_OFFSET, status);
  if (channel_snap_armed && !status[2]) return;
  if (channel_snap_armed) begin
    count     = int'(status[10:4]);
    strongest = 0;
    for (int k = 0; k < count && k < 64; k++) begin
      reg_read(HFS_SNAP_POS_OFFSET + 16'(4 * k), pos);
      reg_read(HFS_SNAP_RE_OFFSET + 16'(4 * k), re);
      reg_read(HFS_SNAP_IM_OFFSET + 16'(4 * k), im);
      position[k] = int'($signed(pos[10:0]));
      power[k] = real'($signed(re[17:0])) ** 2 + real'($signed(im[17:0])) ** 2;
      if (power[k] > power[strongest]) strongest = k;
      $fwrite(channel_snap_file, "%0d %0d %0d %0d %0d\n", status[31:16], k, position[k],
              $signed(re[17:0]), $signed(im[17:0]));
    end
    stray = 0;
    for (int k = 0; k < count && k < 64; k++)
    if (position[k] - position[strongest] > CHANNEL_OWN_REACH ||
        position[strongest] - position[k] > CHANNEL_OWN_REACH)
      stray++;
    channel_snapshots++;
    channel_snapshot_taps += count;
    channel_stray_taps += stray;
    if (stray > 0) channel_stray_heads++;
    $display("TOP: snapshot of frame %0d holds %0d taps, %0d of them more than %0d symbols from the path",
             status[31:16], count, stray, CHANNEL_OWN_REACH);
  end
  reg_write(HFS_SNAP_CTRL_OFFSET, 32'(1));
  channel_snap_armed = 1'b1;
endtask

task automatic channel_floor_head(input logic [31:0] flags);
  if (flags[CHANNEL_SPAN_WARN]) begin
    channel_warn_heads++;
    $display("TOP: span warning at locked head %0d", channel_heads);
    reg_write(HFS_IRQ_STATUS_OFFSET, 32'(1) << CHANNEL_SPAN_WARN);
  end
  channel_floor_snapshot();
endtask

// State, main path, losses and flags after every locked head
task automatic channel_poll();
  logic [31:0] state;
  logic [31:0] flags;
  reg_read(HFS_ACQ_STATE_OFFSET, state);
  reg_read(CHANNEL_LOSS_COUNT_OFFSET, channel_losses);
  reg_read(HFS_IRQ_STATUS_OFFSET, flags);
  channel_flags |= flags;
  if (test_name == "floor_clean") channel_floor_head(flags);
  if (flags[CHANNEL_SPAN_WARN] && channel_span_head == 0) channel_span_head = channel_heads;
  $fwrite(channel_file, "%0d %0d %0d %0d %0d %0d %0d\n", cycle, channel_heads, state[2:0],
          $signed(state[26:16]), channel_losses, flags[13:0], irq);
endtask

function automatic bit channel_expired();
  return cycle - core_reset_cycle > longint'(max_frames) * FRAME_CYCLES;
endfunction

// Residual carrier offset of the first locked heads of the present lock, counted from the
// generator's offset with the timing NCO's rate, as top_cfo takes it
int unsigned channel_residual_lock;
int unsigned channel_residual_heads;
real channel_residual_square;
real channel_cfo_hz;
real channel_sco_ppm;

task automatic channel_residual();
  logic [31:0] word;
  logic [31:0] sco;
  real         half_rate;
  real         residual;
  if (channel_residual_lock != lock_count) begin
    channel_residual_lock   = lock_count;
    channel_residual_heads  = 0;
    channel_residual_square = 0.0;
  end
  if (!was_locked || channel_residual_heads >= 16) return;
  reg_read(HFS_TRK_CFO_OFFSET, word);
  reg_read(HFS_TRK_SCO_OFFSET, sco);
  half_rate = 30.4e6 * (1.0 + channel_sco_ppm * 1e-6) * 1073741824.0 /
      real'(32'd2158845995 + sco);
  residual = channel_cfo_hz - real'($signed(word)) * half_rate / 4294967296.0;
  channel_residual_square += residual * residual;
  channel_residual_heads++;
endtask

task automatic channel_serve();
  serve(4096);
  if (locked_events != channel_heads) begin
    channel_heads = locked_events;
    channel_poll();
    channel_residual();
  end
endtask

// Symbols of the generator's lead-in before its first frame, and its carrier and clock offsets
task automatic channel_lead(output int value);
  int    file;
  string key;
  value           = 0;
  channel_cfo_hz  = 0.0;
  channel_sco_ppm = 0.0;
  file            = $fopen({gen_dir, "/params.txt"}, "r");
  score::check(file != 0, {"no generator parameters in ", gen_dir});
  if (file == 0) return;
  while ($fscanf(
      file, " %s", key
  ) == 1) begin
    if (key == "lead") void'($fscanf(file, " %d", value));
    if (key == "cfo_hz") void'($fscanf(file, " %f", channel_cfo_hz));
    if (key == "sco_ppm") void'($fscanf(file, " %f", channel_sco_ppm));
  end
  $fclose(file);
endtask

// The one exit allowed where the start may land on the frame-rate alias with the alias check
// off: at most two locks, and the exit between them taken by the false-lock rule. The second
// lock must then hold to the end with its first 16 locked heads within 3 Hz RMS.
task automatic channel_check_alias_exit(input string when);
  logic [31:0] drops;
  logic [31:0] false_locks;
  real         rms;
  channel_poll();
  reg_read(HFS_DROP_COUNT_OFFSET, drops);
  reg_read(HFS_FALSE_LOCK_COUNT_OFFSET, false_locks);
  score::check(lock_count >= 1 && lock_count <= 2, $sformatf("%0d locks %s", lock_count, when));
  score::check(lock_exits == lock_count - 1, $sformatf(
               "lock left %0d times in %0d locks %s", lock_exits, lock_count, when));
  score::check(int'(false_locks) == lock_exits && int'(channel_losses) <= lock_exits, $sformatf(
               "%0d exits with FALSE_LOCK_COUNT %0d and LOSS_COUNT %0d %s",
               lock_exits,
               false_locks,
               channel_losses,
               when
               ));
  score::check(was_locked, {"not locked ", when});
  score::check(drops == 0, $sformatf("%0d drops %s", drops, when));
  rms = channel_residual_heads > 0 ? $sqrt(channel_residual_square / channel_residual_heads) : 0.0;
  score::check(channel_residual_heads == 16 && rms <= 3.0, $sformatf(
               "last lock %.3f Hz RMS off over %0d locked heads (16 wanted, limit 3)",
               rms,
               channel_residual_heads
               ));
  $display("TOP: %0d locks, %0d alias exits, last lock %.3f Hz RMS over its first %0d heads",
           lock_count, false_locks, rms, channel_residual_heads);
endtask

// Until a time in frames since the core reset
task automatic channel_until(input real frames);
  while (cycle - core_reset_cycle < longint'(frames * FRAME_CYCLES) && !channel_expired())
    channel_serve();
endtask

task automatic channel_frames(input int count);
  int target;
  target = frames_delivered + count;
  while (frames_delivered < target && !channel_expired()) channel_serve();
endtask

// Lock taken once and held, nothing dropped
task automatic channel_check_held(input string when);
  logic [31:0] drops;
  logic [31:0] false_locks;
  channel_poll();
  reg_read(HFS_DROP_COUNT_OFFSET, drops);
  reg_read(HFS_FALSE_LOCK_COUNT_OFFSET, false_locks);
  score::check(lock_count == 1, $sformatf("%0d locks %s", lock_count, when));
  score::check(lock_exits == 0, $sformatf("lock left %0d times %s", lock_exits, when));
  score::check(channel_losses == 0, $sformatf("LOSS_COUNT %0d %s", channel_losses, when));
  score::check(false_locks == 0, $sformatf("FALSE_LOCK_COUNT %0d %s", false_locks, when));
  score::check(was_locked, {"not locked ", when});
  score::check(drops == 0 && frame_gaps == 0, $sformatf(
               "%0d drops and %0d index gaps %s", drops, frame_gaps, when));
endtask

// Every delay named by +far_delays (colon-separated) published by the scan within one symbol
task automatic channel_check_far();
  string text;
  int    wanted [4];
  int    count;
  int    start;
  logic  found;
  if (!$value$plusargs("far_delays=%s", text)) return;
  count = 0;
  start = 0;
  for (int i = 0; i <= text.len() && count < 4; i++)
  if (i == text.len() || text[i] == ":") begin
    wanted[count] = text.substr(start, i - 1).atoi();
    count++;
    start = i + 1;
  end
  score::check(count >= 1 && start == text.len() + 1, {"unreadable far delays ", text});
  $display("TOP: at most %0d far paths published at once, delays %0d %0d %0d %0d", far_most,
           far_delay[0], far_delay[1], far_delay[2], far_delay[3]);
  score::check(far_most == count, $sformatf(
               "%0d far paths published at once, %0d wanted", far_most, count));
  for (int k = 0; k < count; k++) begin
    found = 1'b0;
    foreach (far_delay[j])
      if (far_delay[j] >= 0 && far_delay[j] - wanted[k] <= 1 && wanted[k] - far_delay[j] <= 1)
        found = 1'b1;
    score::check(found, $sformatf("far path at %0d never published", wanted[k]));
  end
endtask

// Wider search windows, the long-echo scan and the alias check, committed before lock
task automatic channel_configure();
  int          backward;
  int          forward;
  int          scan;
  int          alias_heads;
  int          polls;
  logic        windows;
  logic [31:0] status;
  if (!$value$plusargs("scan=%d", scan)) scan = 0;
  if (!$value$plusargs("alias_heads=%d", alias_heads)) alias_heads = 0;
  windows = $value$plusargs("bsw=%d", backward) && $value$plusargs("fsw=%d", forward);
  if (!windows && scan == 0 && alias_heads == 0) return;
  if (windows) reg_write(HFS_ACQ_WINDOW_OFFSET, 32'(backward) | 32'(forward << 16));
  if (scan != 0) reg_write(HFS_ACQ_LOSS_OFFSET, 32'(loss_count) | 32'(loss_reacq << 8) | 32'(1 << 16));
  if (alias_heads != 0) reg_write(HFS_ACQ_ALIAS_OFFSET, 32'(alias_heads));
  reg_write(HFS_COMMIT_OFFSET, 1);
  polls = 0;
  do begin
    reg_read(HFS_COMMIT_STATUS_OFFSET, status);
    polls++;
  end while (status[0] && polls < 2000);
  score::check(!status[0] && !status[8], $sformatf("second commit ended with status 0x%08h", status
               ));
endtask

task automatic channel_test(output string figure);
  int              stop_frame;
  int              span_heads;
  real             return_frame;
  int              lead;
  longint          return_sample;
  longint unsigned return_cycle;
  longint unsigned first_valid;
  int              delivered;
  longint unsigned relock_cycle;
  if (!$value$plusargs("until=%d", stop_frame)) stop_frame = 0;
  channel_file      = $fopen("top_channel.txt", "w");
  channel_heads     = 0;
  channel_flags     = '0;
  channel_losses    = '0;
  channel_span_head = 0;
  channel_warn_heads    = 0;
  channel_snapshots     = 0;
  channel_snapshot_taps = 0;
  channel_stray_taps    = 0;
  channel_stray_heads   = 0;
  channel_snap_armed    = 1'b0;
  if (test_name == "floor_clean") begin
    channel_snap_file = $fopen("top_snapshot.txt", "w");
    $fwrite(channel_snap_file, "# frame index pos re im\n");
  end
  $fwrite(channel_file, "# cycle heads state main_path losses flags irq\n");
  channel_residual_lock   = 0;
  channel_residual_heads  = 0;
  channel_residual_square = 0.0;
  channel_lead(lead);
  channel_configure();

  case (test_name)
    // Static paths, Rayleigh fading and echoes inside the guard
    "multipath", "fading", "echo_guard", "echo_sweep", "mer_long", "prepath_strong", "span_clean":
    begin
      channel_frames(frames_wanted);
      score::check(frames_delivered >= frames_wanted, $sformatf(
                   "%0d of %0d frames delivered", frames_delivered, frames_wanted));
      if (test_name == "span_clean") channel_check_alias_exit("over the run");
      else channel_check_held("over the run");
      score::check(!channel_flags[CHANNEL_LONG_ECHO],
                   "long-echo flag raised with every path inside G");
      if (test_name == "echo_guard" || test_name == "echo_sweep")
        score::check(channel_flags[CHANNEL_SPAN_WARN],
                     "span warning never raised past the clean span");
      if (test_name == "echo_sweep") channel_check_far();
      if (test_name == "span_clean")
        score::check(!channel_flags[CHANNEL_SPAN_WARN], $sformatf(
                     "span warning raised at locked head %0d with every path inside the clean span",
                     channel_span_head
                     ));
      figure = $sformatf(
          "top_%s: %0d frames delivered, %0d locks, %0d boundary moves",
          test_name,
          frames_delivered,
          lock_count,
          moves_seen
      );
    end

    // One clean path with the channel average on: no span warning on any head, and every
    // snapshot holds only the taps of the path
    "floor_clean": begin
      channel_frames(frames_wanted);
      channel_check_held("on a clean channel");
      score::check(channel_heads >= 16, $sformatf("%0d locked heads, 16 wanted", channel_heads));
      score::check(channel_warn_heads == 0 && !channel_flags[CHANNEL_SPAN_WARN], $sformatf(
                   "span warning on %0d of %0d locked heads of one path", channel_warn_heads,
                   channel_heads));
      score::check(channel_snapshots >= 8, $sformatf("%0d snapshots, 8 wanted", channel_snapshots));
      score::check(channel_stray_taps <= channel_stray_limit(channel_snapshots), $sformatf(
                   "%0d of %0d snapshots hold %0d taps away from the path (limit %0d)",
                   channel_stray_heads, channel_snapshots, channel_stray_taps,
                   channel_stray_limit(channel_snapshots)));
      score::check(!channel_flags[CHANNEL_LONG_ECHO], "long-echo flag raised on one path");
      figure = $sformatf(
          "top_floor_clean: span warning on %0d of %0d locked heads, %0d snapshots with %0d taps, %0d of them away from the path (limit %0d)",
          channel_warn_heads,
          channel_heads,
          channel_snapshots,
          channel_snapshot_taps,
          channel_stray_taps,
          channel_stray_limit(channel_snapshots)
      );
      $fclose(channel_snap_file);
    end

    // Directed fade schedules, run for their whole length in frames
    "prepath_fade", "switch": begin
      channel_until(real'(stop_frame));
      channel_frames(1);
      channel_check_held("through the schedule");
      figure = $sformatf(
          "top_%s: %0d frames delivered, lock held, %0d boundary moves",
          test_name,
          frames_delivered,
          moves_seen
      );
    end

    // A common fade and a short deep fade keep lock, a long one loses it. After the signal
    // returns, the first valid frame must follow within 12 frames, as from a reset.
    "fade_all": begin
      if (!$value$plusargs("return=%f", return_frame)) return_frame = 0.0;
      channel_lead(lead);
      return_sample = longint'((real'(lead) + return_frame * real'(heads_frame_symbols())) *
                               ADC_PER_SYMBOL);
      channel_until(real'(stop_frame));
      channel_check_held("after the common fade and the short deep fade");
      return_cycle = 0;
      relock_cycle = 0;
      first_valid  = 0;
      delivered    = 0;
      while (!channel_expired() && (relock_cycle == 0 || frames_delivered - delivered <
                                    frames_wanted)) begin
        channel_serve();
        if (return_cycle == 0 && stim_samples >= return_sample) return_cycle = cycle;
        if (relock_cycle == 0 && lock_count >= 2) begin
          relock_cycle = cycle;
          delivered    = frames_delivered;
        end
        if (relock_cycle != 0 && first_valid == 0 && frames_delivered > delivered)
          first_valid = frame_first_cycle;
      end
      channel_poll();
      score::check(return_frame > 0.0 && return_cycle != 0,
                   "the signal's return was never reached");
      score::check(channel_losses >= 1, "lock never lost in the long deep fade");
      score::check(lock_count >= 2, $sformatf("%0d locks, no reacquisition", lock_count));
      score::check(was_locked, "not locked again at the end");
      score::check(relock_cycle != 0 && frames_delivered - delivered >= frames_wanted, $sformatf(
                   "%0d frames delivered after the reacquisition",
                   relock_cycle == 0 ? 0 : frames_delivered - delivered
                   ));
      score::check(
          first_valid != 0 && first_valid >= return_cycle &&
            first_valid - return_cycle <= 12 * FRAME_CYCLES,
          $sformatf(
          "first valid frame after the return %.2f frames after it (limit 12)",
          first_valid == 0 ? -1.0 : real'(first_valid - return_cycle) / FRAME_CYCLES
          ));
      if (lock_count < 2)
        figure = $sformatf(
            "top_fade_all: %0d losses and no second lock by frame %.2f, signal back at frame %.2f",
            channel_losses,
            real'(cycle - core_reset_cycle) / FRAME_CYCLES,
            real'(return_cycle - core_reset_cycle) / FRAME_CYCLES
        );
      else
        figure = $sformatf(
            "top_fade_all: %0d losses, relocked at frame %.2f, first valid frame %.2f frames after the signal's return at frame %.2f (limit 12)",
            channel_losses,
            real'(relock_cycle - core_reset_cycle) / FRAME_CYCLES,
            first_valid == 0 ? -1.0 : real'(first_valid - return_cycle) / FRAME_CYCLES,
            real'(return_cycle - core_reset_cycle) / FRAME_CYCLES
        );
    end

    // A path past the clean span is flagged within the stated number of locked heads
    "span_beyond": begin
      if (!$value$plusargs("span_heads=%d", span_heads)) span_heads = 2;
      channel_frames(frames_wanted);
      channel_check_held("with a path past the clean span");
      score::check(channel_flags[CHANNEL_SPAN_WARN],
                   "span warning never raised past the clean span");
      score::check(
          channel_span_head != 0 && channel_span_head <= span_heads, $sformatf(
          "span warning first seen after locked head %0d, limit %0d", channel_span_head, span_heads
          ));
      score::check(!channel_flags[CHANNEL_LONG_ECHO],
                   "long-echo flag raised with every path inside G");
      figure = $sformatf(
          "top_span_beyond: span warning after locked head %0d (limit %0d), %0d frames delivered",
          channel_span_head,
          span_heads,
          frames_delivered
      );
    end

    // A path past G is flagged and frames keep coming
    "echo_beyond": begin
      channel_frames(frames_wanted);
      channel_check_held("with an echo past G");
      score::check(frames_delivered >= frames_wanted, $sformatf(
                   "%0d of %0d frames delivered", frames_delivered, frames_wanted));
      score::check(channel_flags[CHANNEL_LONG_ECHO], "long-echo flag never raised");
      score::check(irq, "irq low with the long-echo flag enabled");
      figure = $sformatf(
          "top_echo_beyond: long-echo flag %0d, %0d frames delivered",
          channel_flags[CHANNEL_LONG_ECHO],
          frames_delivered
      );
    end

    default: score::check(1'b0, {"unknown channel test ", test_name});
  endcase
  $fclose(channel_file);
endtask
