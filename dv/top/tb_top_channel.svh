// Multipath, fading and echo tests of the top level

localparam logic [15:0] CHANNEL_LOSS_COUNT_OFFSET = 16'h088C;
localparam int CHANNEL_SPAN_WARN = 7;
localparam int CHANNEL_LONG_ECHO = 8;

int channel_file;
int unsigned channel_heads;
logic [31:0] channel_flags;
logic [31:0] channel_losses;

// State, main path, losses and flags after every locked head
task automatic channel_poll();
  logic [31:0] state;
  logic [31:0] flags;
  reg_read(HFS_ACQ_STATE_OFFSET, state);
  reg_read(CHANNEL_LOSS_COUNT_OFFSET, channel_losses);
  reg_read(HFS_IRQ_STATUS_OFFSET, flags);
  channel_flags |= flags;
  $fwrite(channel_file, "%0d %0d %0d %0d %0d %0d %0d\n", cycle, channel_heads, state[2:0],
          $signed(state[26:16]), channel_losses, flags[13:0], irq);
endtask

function automatic bit channel_expired();
  return cycle - core_reset_cycle > longint'(max_frames) * FRAME_CYCLES;
endfunction

task automatic channel_serve();
  serve(4096);
  if (locked_events != channel_heads) begin
    channel_heads = locked_events;
    channel_poll();
  end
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
  channel_poll();
  reg_read(HFS_DROP_COUNT_OFFSET, drops);
  check(lock_count == 1, $sformatf("%0d locks %s", lock_count, when));
  check(channel_losses == 0, $sformatf("LOSS_COUNT %0d %s", channel_losses, when));
  check(was_locked, {"not locked ", when});
  check(drops == 0 && frame_gaps == 0, $sformatf(
        "%0d drops and %0d index gaps %s", drops, frame_gaps, when));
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
  if (scan != 0) reg_write(HFS_ACQ_LOSS_OFFSET, 32'(4) | 32'(2 << 8) | 32'(1 << 16));
  if (alias_heads != 0) reg_write(HFS_ACQ_ALIAS_OFFSET, 32'(alias_heads));
  reg_write(HFS_COMMIT_OFFSET, 1);
  polls = 0;
  do begin
    reg_read(HFS_COMMIT_STATUS_OFFSET, status);
    polls++;
  end while (status[0] && polls < 2000);
  check(!status[0] && !status[8], $sformatf("second commit ended with status 0x%08h", status));
endtask

task automatic channel_test(output string figure);
  int              stop_frame;
  int              delivered;
  longint unsigned relock_cycle;
  if (!$value$plusargs("until=%d", stop_frame)) stop_frame = 0;
  channel_file   = $fopen("top_channel.txt", "w");
  channel_heads  = 0;
  channel_flags  = '0;
  channel_losses = '0;
  $fwrite(channel_file, "# cycle heads state main_path losses flags irq\n");
  channel_configure();

  case (test_name)
    // Static paths, Rayleigh fading and echoes inside the guard
    "multipath", "fading", "echo_guard": begin
      channel_frames(frames_wanted);
      check(frames_delivered >= frames_wanted, $sformatf(
            "%0d of %0d frames delivered", frames_delivered, frames_wanted));
      channel_check_held("over the run");
      check(!channel_flags[CHANNEL_LONG_ECHO], "long-echo flag raised with every path inside G");
      if (test_name == "echo_guard")
        check(channel_flags[CHANNEL_SPAN_WARN], "span warning never raised past the clean span");
      figure = $sformatf(
          "top_%s: %0d frames delivered, lock held, %0d boundary moves",
          test_name,
          frames_delivered,
          moves_seen
      );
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

    // A common fade and a short deep fade keep lock, a long one loses it
    "fade_all": begin
      channel_until(real'(stop_frame));
      channel_check_held("after the common fade and the short deep fade");
      while (lock_count < 2 && !channel_expired()) channel_serve();
      relock_cycle = cycle;
      delivered    = frames_delivered;
      channel_frames(frames_wanted);
      channel_poll();
      check(channel_losses >= 1, "lock never lost in the long deep fade");
      check(lock_count >= 2, $sformatf("%0d locks, no reacquisition", lock_count));
      check(was_locked, "not locked again at the end");
      check(frames_delivered - delivered >= frames_wanted, $sformatf(
            "%0d frames delivered after the reacquisition", frames_delivered - delivered));
      if (lock_count < 2)
        figure = $sformatf("top_fade_all: %0d losses and no second lock", channel_losses);
      else
        figure = $sformatf(
            "top_fade_all: lock held through the short fade, %0d losses, relocked at frame %.2f",
            channel_losses,
            real'(relock_cycle - core_reset_cycle) / FRAME_CYCLES
        );
    end

    // A path past G is flagged and frames keep coming
    "echo_beyond": begin
      channel_frames(frames_wanted);
      channel_check_held("with an echo past G");
      check(frames_delivered >= frames_wanted, $sformatf(
            "%0d of %0d frames delivered", frames_delivered, frames_wanted));
      check(channel_flags[CHANNEL_LONG_ECHO], "long-echo flag never raised");
      check(irq, "irq low with the long-echo flag enabled");
      figure = $sformatf(
          "top_echo_beyond: long-echo flag %0d, %0d frames delivered",
          channel_flags[CHANNEL_LONG_ECHO],
          frames_delivered
      );
    end

    default: check(1'b0, {"unknown channel test ", test_name});
  endcase
  $fclose(channel_file);
endtask
