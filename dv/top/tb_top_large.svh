// Register, reset-value, front-end and two-antenna scenarios of tb_top

// Register access with the answer checked
task automatic large_refused_write(input logic [15:0] addr, input logic [31:0] value,
                                   input string what);
  logic [31:0] unused;
  logic        error;
  apb_access(1'b1, addr, value, unused, error);
  score::check(error, {what, " was not refused while the commit was busy"});
endtask

task automatic large_wait_idle(input int limit, output int polls);
  logic [31:0] status;
  polls = 0;
  do begin
    reg_read(HFS_COMMIT_STATUS_OFFSET, status);
    polls++;
    if (status[0] && polls % 16 == 0) serve(2048);
  end while (status[0] && polls < limit);
  score::check(!status[0], "commit still busy");
endtask

task automatic large_irq_flag(input int bit_index, input string name);
  logic [31:0] value;
  reg_read(HFS_IRQ_STATUS_OFFSET, value);
  score::check(value[bit_index], {name, " not raised by its cause"});
  reg_write(HFS_IRQ_STATUS_OFFSET, 32'(1) << bit_index);
  reg_read(HFS_IRQ_STATUS_OFFSET, value);
  $display("TOP: %s checked and cleared", name);
  irq_seen[bit_index] = 1'b1;
endtask

// Flags whose cause can come back at once are cleared and checked right after
task automatic large_irq_cleared(input int bit_index, input string name);
  logic [31:0] value;
  reg_write(HFS_IRQ_STATUS_OFFSET, 32'(1) << bit_index);
  reg_read(HFS_IRQ_STATUS_OFFSET, value);
  score::check(!value[bit_index], {name, " still set after its write-one-to-clear"});
endtask

logic [13:0] irq_seen;

// Reset values from the register description
int reset_offset[$];
int reset_value[$];
string reset_name[$];

task automatic large_load_resets();
  string path;
  int    file;
  int    got;
  int    offset;
  int    value;
  int    writable;
  int    frozen;
  string name;
  string line;
  if (!$value$plusargs("resets=%s", path)) path = "reset_values.txt";
  file = $fopen(path, "r");
  score::check(file != 0, {"no reset values in ", path});
  if (file == 0) return;
  got = $fgets(line, file);
  while (!$feof(
      file
  )) begin
    got = $fscanf(file, " %d %d %d %d %s", offset, value, writable, frozen, name);
    if (got != 5) break;
    reset_offset.push_back(offset);
    reset_value.push_back(value);
    reset_name.push_back(name);
  end
  $fclose(file);
  score::check(reset_offset.size() > 700, $sformatf("%0d reset values read", reset_offset.size()));
endtask

// A core reset flushes the FIFO, so the flush it causes is counted once the ADC side answers
function automatic bit large_adc_status(input string name);
  return name.substr(0, 6) == "FE_GAIN" || name.substr(0, 7) == "FE_LEVEL" ||
      name == "FLUSH_COUNT" || name == "IRQ_STATUS";
endfunction

// Every register against its reset value; the ADC-side status only when that side is in reset
task automatic large_check_resets(input string when, input bit adc_live);
  logic [31:0] value;
  int          mismatches;
  mismatches = 0;
  for (int n = 0; n < reset_offset.size(); n++) begin
    if (adc_live && large_adc_status(reset_name[n])) continue;
    reg_read(16'(reset_offset[n]), value);
    if (value != 32'(reset_value[n])) begin
      mismatches++;
      score::check(
          1'b0, $sformatf(
          "%s: %s reads 0x%08h, reset value 0x%08h", when, reset_name[n], value, reset_value[n]));
    end
  end
  $display("TOP: %s: %0d registers read, %0d differ from their reset values", when,
           reset_offset.size(), mismatches);
endtask

// Gain word and saturation count of each antenna against the ADC side
task automatic large_check_fe_status(input string when);
  logic [     31:0] gain;
  logic [     31:0] level;
  logic [AGC_W-1:0] previous;
  for (int a = 0; a < 2; a++) begin
    previous = a < A ? agc_gain[a] : '0;
    reg_read(HFS_FE_GAIN_OFFSET + 16'(8 * a), gain);
    reg_read(HFS_FE_LEVEL_OFFSET + 16'(8 * a), level);
    if (a < A)
      score::check(gain[11:0] == previous || gain[11:0] == agc_gain[a], $sformatf(
                   "%s: FE_GAIN %0d reads %0d, tuner word %0d", when, a, gain, agc_gain[a]));
    else
      score::check(gain == 0 && level == 0, $sformatf(
                   "%s: antenna %0d not built reads %0h %0h", when, a, gain, level));
  end
endtask

task automatic large_reset_values(output string figure);
  logic [31:0] value;
  logic        error;
  int          flushes;
  wait_frames(2);
  score::check(lock_count > 0, "no lock before the core reset");

  // Core reset alone while the ADC side keeps running
  @(negedge clk_core);
  rst_core_n  = 1'b0;
  reset_cycle = cycle;
  repeat (30) @(posedge clk_core);
  @(negedge clk_core);
  rst_core_n       = 1'b1;
  core_reset_cycle = cycle;
  was_locked       = 1'b0;
  apb_read_now(HFS_ID_OFFSET, value, error);
  large_check_resets("after core reset", 1'b1);
  large_check_fe_status("after core reset");
  reg_read(HFS_FLUSH_COUNT_OFFSET, value);
  score::check(value == 1, $sformatf("FLUSH_COUNT %0d after the flush of one core reset", value));
  reg_read(HFS_IRQ_STATUS_OFFSET, value);
  score::check(value == 32'(1 << 4), $sformatf(
               "IRQ_STATUS 0x%08h after the flush of one core reset", value));
  reg_read(HFS_FLUSH_COUNT_OFFSET, value);
  flushes = int'(value);
  program_config();
  wait_frames(2);
  score::check(lock_count > 1, "no lock after the core reset");

  // ADC reset alone: the configuration stays, the ADC-side status restarts
  @(negedge clk_adc);
  rst_adc_n     = 1'b0;
  stream_broken = 1'b1;
  repeat (20) @(posedge clk_adc);
  for (int a = 0; a < A; a++)
    score::check(agc_gain[a] == AGC_RESET_CODE, $sformatf("AGC word %0d in ADC reset", agc_gain[a]
                 ));
  @(negedge clk_adc);
  rst_adc_n = 1'b1;
  repeat (40) @(posedge clk_core);
  foreach (written[where]) begin
    reg_read(16'(where), value);
    score::check(
        value == written[where], $sformatf(
        "after ADC reset register 0x%04h reads 0x%08h, written 0x%08h", where, value, written[where]
        ));
  end
  for (int a = 0; a < A; a++) begin
    reg_read(HFS_FE_LEVEL_OFFSET + 16'(8 * a), value);
    score::check(int'(value[15:0]) <= int'(railed[a]), $sformatf(
                 "after ADC reset SAT_COUNT %0d of antenna %0d above the %0d railed samples",
                 value[15:0],
                 a,
                 railed[a]
                 ));
  end
  large_check_fe_status("after ADC reset");
  reg_read(HFS_FLUSH_COUNT_OFFSET, value);
  score::check(int'(value) == flushes + 1, $sformatf(
               "FLUSH_COUNT %0d after one ADC reset from %0d", value, flushes));
  wait_frames(2);
  figure = $sformatf(
      "top_reset_values: %0d registers read after power-on and core reset, frames again after the ADC reset",
      reset_offset.size()
  );
endtask

// Mean CSI of one delivered frame, or -1 when it was not delivered
function automatic real large_csi(input int frame);
  return frame_csi.exists(frame) ? frame_csi[frame] : -1.0;
endfunction

// Wait for the next whole frame and compare the frame counter just after its last beat
task automatic large_frame_count(input int base, input string when);
  logic [31:0] value;
  int          target;
  target = frames_delivered + 1;
  while (frames_delivered < target && cycle - core_reset_cycle <= longint'(max_frames) * FRAME_CYCLES)
    @(posedge clk_core);
  repeat (20) @(posedge clk_core);
  reg_read(HFS_FRAME_COUNT_OFFSET, value);
  score::check(int'(value) == frames_delivered - base, $sformatf(
               "%s: FRAME_COUNT %0d, %0d frames delivered", when, value, frames_delivered - base));
endtask

// CIR snapshot of every antenna against the tap beats of its head
task automatic large_snapshot();
  logic [31:0] status;
  int          polls;
  int          key;
  int          count;
  int          snap_file;
  snap_file = $fopen("top_snapshot.txt", "w");
  $fwrite(snap_file, "# frame antenna index pos re im\n");
  for (int a = 0; a < A; a++) begin
    reg_write(HFS_SNAP_CTRL_OFFSET, 32'(1) | 32'(a << 4));
    polls = 0;
    do begin
      serve(2048);
      reg_read(HFS_SNAP_STATUS_OFFSET, status);
      polls++;
    end while (!status[2] && polls < 200);
    score::check(status[2], $sformatf("snapshot of antenna %0d never done, status 0x%08h", a, status
                 ));
    key   = int'(status[31:16]) * 2 + a;
    count = int'(status[10:4]);
    score::check(tap_count.exists(key) && tap_count[key] == count, $sformatf(
                 "snapshot of frame %0d antenna %0d holds %0d taps, the head had %0d",
                 status[31:16],
                 a,
                 count,
                 tap_count.exists(
                     key
                 ) ? tap_count[key] : -1
                 ));
    for (int k = 0; k < CFG.cir_taps; k++) begin
      logic [31:0] pos;
      logic [31:0] re;
      logic [31:0] im;
      reg_read(HFS_SNAP_POS_OFFSET + 16'(4 * k), pos);
      reg_read(HFS_SNAP_RE_OFFSET + 16'(4 * k), re);
      reg_read(HFS_SNAP_IM_OFFSET + 16'(4 * k), im);
      if (k < count)
        $fwrite(
            snap_file,
            "%0d %0d %0d %0d %0d %0d\n",
            status[31:16],
            a,
            k,
            $signed(
                pos[10:0]
            ),
            $signed(
                re[17:0]
            ),
            $signed(
                im[17:0]
            )
        );
      if (k >= count)
        score::check(pos == 0 && re == 0 && im == 0, $sformatf(
                     "snapshot entry %0d above the count %0d not zero", k, count));
      else if (tap_count.exists(key))
        score::check(int'($signed(pos[10:0])) == tap_pos[key][k] && int'($signed(re[17:0]
                     )) == tap_re[key][k] && int'($signed(im[17:0])) == tap_im[key][k], $sformatf(
                     "snapshot tap %0d of antenna %0d reads %0d %0d %0d, the head had %0d %0d %0d",
                     k,
                     a,
                     $signed(
                         pos[10:0]
                     ),
                     $signed(
                         re[17:0]
                     ),
                     $signed(
                         im[17:0]
                     ),
                     tap_pos[key][k],
                     tap_re[key][k],
                     tap_im[key][k]
                     ));
    end
    $display("TOP: snapshot of frame %0d antenna %0d, %0d taps", status[31:16], a, count);
    large_irq_flag(12, "SNAP_DONE");
    large_irq_cleared(12, "SNAP_DONE");
  end
  $fclose(snap_file);
endtask

// Transfers off the map and writes to words without a writable field, whatever the commit
// state: each must answer PSLVERR, read zero and change nothing
task automatic large_refused_by_map();
  logic [31:0] value;
  logic [31:0] saved;
  logic        error;
  int          hole;
  int          fixed;
  hole  = -1;
  fixed = -1;
  for (int address = 16'h0100; address < 16'h0800 && hole < 0; address += 4)
    if (!register_map.exists(address)) hole = address;
  foreach (register_map[address])
    if (fixed < 0 && address != int'(HFS_ID_OFFSET) && (register_map[address] & MAP_WRITABLE) == 0)
      fixed = address;
  score::check(hole >= 0 && fixed >= 0, "no hole or read-only word in the register map");
  if (hole < 0 || fixed < 0) return;
  $display("TOP: refused transfers at the hole 0x%04h, at 0x%04h + 2 and to read-only 0x%04h and ID",
           hole, int'(HFS_EQ_CTRL_OFFSET), fixed);

  apb_access(1'b1, 16'(hole), 32'hFFFF_FFFF, value, error);
  score::check(error, $sformatf("write into the hole 0x%04h was not refused", hole));
  apb_access(1'b0, 16'(hole), '0, value, error);
  score::check(error && value == 0, $sformatf(
               "read of the hole 0x%04h gave 0x%08h, error %0d", hole, value, error));
  reg_read(HFS_EQ_CTRL_OFFSET, saved);
  apb_access(1'b1, HFS_EQ_CTRL_OFFSET + 16'd2, 32'h0000_5A5A, value, error);
  score::check(error, "unaligned write next to EQ_CTRL was not refused");
  apb_access(1'b0, HFS_EQ_CTRL_OFFSET + 16'd2, '0, value, error);
  score::check(error && value == 0, $sformatf(
               "unaligned read next to EQ_CTRL gave 0x%08h, error %0d", value, error));
  reg_read(HFS_EQ_CTRL_OFFSET, value);
  score::check(value == saved, $sformatf(
               "EQ_CTRL 0x%08h to 0x%08h over refused unaligned transfers", saved, value));
  apb_access(1'b1, HFS_ID_OFFSET, 32'h0, value, error);
  score::check(error, "write to ID was not refused");
  reg_read(HFS_ID_OFFSET, value);
  score::check(value == ID_VALUE, $sformatf("ID reads 0x%08h after a refused write", value));
  apb_access(1'b1, 16'(fixed), 32'hFFFF_FFFF, value, error);
  score::check(error, $sformatf("write to the read-only word 0x%04h was not refused", fixed));

  // One past the bound of every bounded field, the other fields as they read
  foreach (limit_offset[n]) begin
    if (limit_max[n] >= limit_mask[n]) continue;
    reg_read(16'(limit_offset[n]), saved);
    value = (saved & ~(32'(limit_mask[n]) << limit_lsb[n])) |
        (32'(limit_max[n] + 1) << limit_lsb[n]);
    apb_access(1'b1, 16'(limit_offset[n]), value, value, error);
    score::check(error, $sformatf("%s set to %0d past its bound %0d was not refused",
                                  limit_name[n], limit_max[n] + 1, limit_max[n]));
    reg_read(16'(limit_offset[n]), value);
    score::check(value == saved, $sformatf("%s reads 0x%08h after a refused write, 0x%08h before",
                                           limit_name[n], value, saved));
  end
endtask

// Commits, refused writes, interrupts and counters under traffic
task automatic large_registers(output string figure);
  logic   [31:0] value;
  logic   [31:0] status;
  int            polls;
  int            frame;
  int            base;
  int            drops;
  int            losses;
  int            deadlines;
  int            owed;
  int            issued;
  int            skips;
  int            count;
  int            previous;
  longint        request_cycle;
  real           csi_old;
  real           csi_new;
  real           csi_before;
  int            overflow_before;
  int            overflow_file;
  irq_seen = '0;

  // Lock and clear every flag raised during the bring-up
  wait_frames(2);
  score::check(lock_count > 0, "lock never reached");
  large_irq_flag(0, "LOCK_GAINED");
  large_irq_flag(10, "COMMIT_DONE");
  large_irq_flag(2, "FRAME_DONE");
  base = 0;
  large_frame_count(base, "locked");

  // A commit while locked waits for the boundary and freezes the shadow set
  previous = int'(commits);
  reg_write(HFS_EQ_CTRL_OFFSET, 32'(2) | 32'(64 << 8));
  request_cycle = longint'(cycle);
  reg_write(HFS_COMMIT_OFFSET, 1);
  large_refused_write(HFS_EQ_CTRL_OFFSET, 32'(2) | 32'(96 << 8), "EQ_CTRL write");
  large_refused_write(HFS_PHASE_STAGE_OFFSET, 32'(phase_state[0]), "staging write");
  large_refused_write(HFS_COMMIT_OFFSET, 1, "second commit request");
  reg_read(HFS_COMMIT_STATUS_OFFSET, status);
  score::check(status[0] && (status[1] || int'(commits) > previous), $sformatf(
               "COMMIT_STATUS 0x%08h while the commit waits for its boundary", status));
  large_wait_idle(4000, polls);
  score::check(int'(commits) == previous + 1, $sformatf(
               "%0d commits for one request", int'(commits) - previous));
  score::check(commit_at_boundary && commit_locked && !commit_mode, $sformatf(
               "locked commit applied %0d cycles after the request, boundary %0d, locked %0d, mode %0d",
               commit_cycle - request_cycle,
               commit_at_boundary,
               commit_locked,
               commit_mode
               ));
  frame = commit_frame;
  reg_read(HFS_EQ_CTRL_OFFSET, value);
  score::check(value == (32'(2) | 32'(64 << 8)), $sformatf(
               "EQ_CTRL 0x%08h after a refused write", value));
  written[int'(HFS_EQ_CTRL_OFFSET)] = value;
  large_irq_flag(10, "COMMIT_DONE");
  large_irq_cleared(10, "COMMIT_DONE");
  large_refused_by_map();

  // The head of the boundary keeps the old scale, the next head is the first with the new one
  while (!frame_csi.exists(
      frame + 1
  ) && cycle - core_reset_cycle <= longint'(max_frames) * FRAME_CYCLES)
    serve(4096);
  csi_before = large_csi(frame - 1);
  csi_old    = large_csi(frame);
  csi_new    = large_csi(frame + 1);
  $display("TOP: CSI scale 32 to 64 at the boundary of frame %0d: mean CSI %.1f, %.1f, %.1f",
           frame, csi_before, csi_old, csi_new);
  score::check(csi_before > 0 && csi_old > 0 && csi_new > 0,
               "frames around the commit not delivered");
  score::check(csi_old < 1.2 * csi_before && csi_old > 0.8 * csi_before, $sformatf(
               "frame %0d of the boundary already changed its CSI", frame));
  score::check(csi_new > 1.6 * csi_old, $sformatf(
               "frame %0d after the boundary kept its CSI", frame + 1));
  large_frame_count(base, "after the commit");

  // Updates due at their own symbol are all skipped and counted as missed deadlines
  owed   = int'(updates_owed);
  issued = int'(updates_issued);
  serve(FRAME_CYCLES);
  score::check(
      int'(updates_owed) - owed > 0 && int'(updates_owed) - owed == int'(updates_issued) - issued,
      $sformatf(
      "%0d updates owed and %0d issued in a locked frame",
      int'(updates_owed) - owed,
      int'(updates_issued) - issued
      ));
  reg_read(HFS_DEADLINE_COUNT_OFFSET, value);
  deadlines = int'(value);
  owed      = int'(updates_owed);
  issued    = int'(updates_issued);
  skips     = int'(coarse_skips);
  reg_write(HFS_TRK_APPLY_OFFSET, 0);
  reg_write(HFS_COMMIT_OFFSET, 1);
  large_wait_idle(4000, polls);
  serve(FRAME_CYCLES + FRAME_CYCLES / 2);
  reg_write(HFS_TRK_APPLY_OFFSET, 32);
  reg_write(HFS_COMMIT_OFFSET, 1);
  large_wait_idle(4000, polls);
  serve(FRAME_CYCLES / 2);
  reg_read(HFS_DEADLINE_COUNT_OFFSET, value);
  count = (int'(updates_owed) - owed) - (int'(updates_issued) - issued) + int'(coarse_skips) - skips;
  $display("TOP: %0d deadline misses counted, %0d updates skipped", int'(value) - deadlines, count);
  score::check(count > 0, "no update skipped with an apply offset of 0");
  score::check(int'(value) - deadlines == count, $sformatf(
               "DEADLINE_COUNT rose by %0d, %0d updates skipped", int'(value) - deadlines, count));
  large_irq_flag(6, "DEADLINE_MISS");
  large_irq_cleared(6, "DEADLINE_MISS");
  large_irq_flag(10, "COMMIT_DONE");

  large_snapshot();

  // A stall past the buffer limit drops frames, each one counted
  reg_read(HFS_DROP_COUNT_OFFSET, value);
  drops = int'(value);
  while (in_frame) @(posedge clk_core);
  stall_cycles      = longint'(2.2 * FRAME_CYCLES);
  stall_first_valid = 0;
  stall_armed       = 1'b1;
  while (stall_armed) serve(4096);

  // The dropped frame is the third after the stalled one, so its gap shows with the fourth
  wait_frames(4);
  reg_read(HFS_DROP_COUNT_OFFSET, value);
  $display("TOP: stall of 2.2 frames dropped %0d frames, %0d index gaps", int'(value) - drops,
           frame_gaps);
  score::check(int'(value) > drops, "a stall of 2.2 frames dropped nothing");
  score::check(int'(value) == frame_gaps, $sformatf(
               "DROP_COUNT %0d against %0d index gaps", value, frame_gaps));
  large_irq_flag(3, "FRAME_DROP");
  large_frame_count(base, "after the drops");

  // Signal gone: lock is lost once, and a commit then applies at once
  reg_read(HFS_LOSS_COUNT_OFFSET, value);
  losses = int'(value);
  large_irq_cleared(0, "LOCK_GAINED");
  adc_quiet = 1'b1;
  polls     = 0;
  do begin
    serve(8192);
    polls++;
  end while (acq_state[2:0] == ACQ_LOCKED && polls < 400);
  score::check(acq_state[2:0] != ACQ_LOCKED, "lock kept without a signal");
  large_irq_flag(1, "LOCK_LOST");
  reg_read(HFS_LOSS_COUNT_OFFSET, value);
  score::check(int'(value) == losses + 1, $sformatf(
               "LOSS_COUNT %0d after one loss from %0d", value, losses));
  previous = int'(commits);
  reg_write(HFS_EQ_CTRL_OFFSET, 32'(2) | 32'(32 << 8));
  request_cycle = longint'(cycle);
  reg_write(HFS_COMMIT_OFFSET, 1);
  large_wait_idle(20, polls);
  score::check(
      int'(commits) == previous + 1 && !commit_at_boundary && !commit_locked &&
        commit_cycle - longint'(request_cycle) < 24,
      $sformatf(
      "unlocked commit applied %0d cycles after the request, boundary %0d, locked %0d",
      commit_cycle - request_cycle,
      commit_at_boundary,
      commit_locked
      ));
  large_irq_flag(10, "COMMIT_DONE");

  // A rejected commit changes nothing
  reg_write(HFS_ACQ_MODE_OFFSET, 32'(5) | 32'(pre_len << 8) | 32'(post_len << 20));
  reg_write(HFS_COMMIT_OFFSET, 1);
  large_wait_idle(20, polls);
  reg_read(HFS_COMMIT_STATUS_OFFSET, status);
  score::check(status[8] && status[9], $sformatf(
               "degree 5 commit not rejected, status 0x%08h", status));
  large_irq_flag(11, "CONFIG_ERROR");
  large_irq_cleared(11, "CONFIG_ERROR");
  reg_write(HFS_ACQ_MODE_OFFSET, 32'(degree) | 32'(pre_len << 8) | 32'(post_len << 20));
  reg_write(HFS_COMMIT_OFFSET, 1);
  large_wait_idle(20, polls);
  reg_read(HFS_COMMIT_STATUS_OFFSET, status);
  score::check(!status[8], $sformatf("restored mode rejected, status 0x%08h", status));
  adc_quiet = 1'b0;
  while (acq_state[2:0] != ACQ_LOCKED && cycle - core_reset_cycle <= longint'(max_frames) *
         FRAME_CYCLES)
    serve(8192);
  large_irq_flag(0, "LOCK_GAINED");
  wait_frames(1);
  large_frame_count(base, "after the relock");

  large_check_saturation();

  // An ADC reset flushes the FIFO once
  reg_read(HFS_FLUSH_COUNT_OFFSET, value);
  previous = int'(value);
  @(negedge clk_adc);
  rst_adc_n     = 1'b0;
  stream_broken = 1'b1;
  repeat (60) @(posedge clk_adc);
  @(negedge clk_adc);
  rst_adc_n = 1'b1;
  serve(FRAME_CYCLES / 8);
  reg_read(HFS_FLUSH_COUNT_OFFSET, value);
  score::check(int'(value) == previous + 1, $sformatf(
               "FLUSH_COUNT %0d after one ADC reset from %0d", value, previous));
  large_irq_flag(4, "FIFO_FLUSH");

  // An ADC clock four times too fast fills the FIFO. The samples of the window are logged, so
  // that the dropped ones can be counted against the popped words after the run. The FIFO and
  // the resampler ring hold about 32 samples, which the filter's 1.6% margin works off in about
  // 2,000 samples, so the window runs 6,000 samples past the fast stretch.
  reg_read(HFS_OVERFLOW_COUNT_OFFSET, value);
  score::check(value == 0, $sformatf("OVERFLOW_COUNT %0d at the nominal clock", value));
  overflow_before = int'(value);
  adc_log_open(2, 8200);
  repeat (200) @(posedge clk_adc);
  adc_half = ADC_HALF / 4;
  repeat (2000) @(posedge clk_adc);
  adc_half = ADC_HALF;
  repeat (6000) @(posedge clk_adc);
  reg_read(HFS_OVERFLOW_COUNT_OFFSET, value);
  $display("TOP: %0d samples lost to overflow with a fourfold ADC clock", value);
  score::check(value > 0, "no overflow counted with a fourfold ADC clock");
  overflow_file = $fopen("top_overflow.txt", "w");
  $fwrite(overflow_file, "# before after\n%0d %0d\n", overflow_before, value);
  $fclose(overflow_file);
  large_irq_flag(5, "FIFO_OVERFLOW");
  large_irq_cleared(2, "FRAME_DONE");
  figure = $sformatf("top_registers: interrupt flags raised and cleared 0x%04h", irq_seen);
endtask

// Code that puts the mean power since the last restart on the AGC target of 4096
function automatic real large_agc_ideal(input int a);
  real mean;
  mean = nominal_power_sum[a] / real'(nominal_power_count > 0 ? nominal_power_count : 1);
  return 2048.0 + 640.0 * $log10(128.0 * 4096.0 / (mean > 0.0 ? mean : 1.0));
endfunction

// Tuner level step on every antenna; the gain word must come within 32 codes of the
// ideal code in 16 blocks and stay there
task automatic large_level_step(input real step_db);
  real ideal;
  real worst;
  @(negedge clk_adc);
  for (int a = 0; a < A; a++) begin
    antenna_db[a] += step_db;
    nominal_power_sum[a] = 0.0;
  end
  nominal_power_count = 0;
  $display("TOP: tuner level step of %.0f dB at cycle %0d (frame %.2f)", step_db, cycle,
           real'(cycle - core_reset_cycle) / FRAME_CYCLES);
  repeat (16 * 256) @(posedge clk_adc);
  for (int a = 0; a < A; a++) begin
    ideal = large_agc_ideal(a);
    $display("TOP: antenna %0d gain word %0d 16 blocks after the step, ideal %.1f", a, agc_gain[a],
             ideal);
    score::check(real'(agc_gain[a]) > ideal - 32.0 && real'(agc_gain[a]) < ideal + 32.0, $sformatf(
                 "antenna %0d gain word %0d 16 blocks after a %.0f dB step, ideal %.1f",
                 a,
                 agc_gain[a],
                 step_db,
                 ideal
                 ));
  end
  worst = 0.0;
  repeat (64) begin
    repeat (256) @(posedge clk_adc);
    for (int a = 0; a < A; a++) begin
      ideal = large_agc_ideal(a);
      if (real'(agc_gain[a]) - ideal > worst) worst = real'(agc_gain[a]) - ideal;
      if (ideal - real'(agc_gain[a]) > worst) worst = ideal - real'(agc_gain[a]);
      score::check(
          real'(agc_gain[a]) > ideal - 32.0 && real'(agc_gain[a]) < ideal + 32.0, $sformatf(
          "antenna %0d gain word %0d left the ideal %.1f after settling", a, agc_gain[a], ideal));
    end
  end
  $display("TOP: gain word within %.1f codes of the ideal over the next 64 blocks", worst);
endtask

// Saturation count against the railed samples, with the input quiet so neither moves
task automatic large_check_saturation();
  logic [31:0] value;
  adc_quiet = 1'b1;
  repeat (400) @(posedge clk_adc);
  for (int a = 0; a < A; a++) begin
    reg_read(HFS_FE_LEVEL_OFFSET + 16'(8 * a), value);
    $display("TOP: antenna %0d saturation count %0d, railed samples %0d", a, value[15:0],
             railed[a]);
    score::check(longint'(value[15:0]) == railed[a] % 65536, $sformatf(
                 "SAT_COUNT %0d of antenna %0d, %0d railed samples", value[15:0], a, railed[a]));
  end
  adc_quiet = 1'b0;
endtask

task automatic large_frontend(output string figure);
  int     steps;
  int     step_up;
  int     step_down;
  int     wanted;
  int     file;
  longint settled;
  if (!$value$plusargs("steps=%d", steps)) steps = 1;
  if (!$value$plusargs("step_up=%d", step_up)) step_up = 9;
  if (!$value$plusargs("step_down=%d", step_down)) step_down = 11;
  if (!$value$plusargs("frames=%d", wanted)) wanted = 8;

  // Frames in output lag their reception by up to two frames, so we skip three after the step
  while (cycle - core_reset_cycle < longint'(step_up) * FRAME_CYCLES) serve(4096);
  if (steps != 0) large_level_step(20.0);
  while (cycle - core_reset_cycle < longint'(step_down) * FRAME_CYCLES) serve(4096);
  if (steps != 0) large_level_step(-20.0);
  settled = longint'(cycle) + 3 * FRAME_CYCLES;
  while (cycle < settled) serve(4096);

  // The frame in output at the settling cycle started before it, so one more is taken
  wait_frames(wanted + 1);
  score::check(frames_delivered >= wanted, $sformatf("%0d frames delivered", frames_delivered));

  file = $fopen("top_settled.txt", "w");
  $fwrite(file, "# cycle\n%0d\n", settled);
  $fclose(file);
  if (steps != 0) large_check_saturation();
  figure = $sformatf(
      "top_frontend: %0d frames after cycle %0d, AGC changes %0d, railed samples %0d",
      frames_delivered,
      settled,
      agc_changes[0],
      railed[0]
  );
endtask

// Boundary moves from an uncorrected clock offset, with the log left unread until it overflows
task automatic large_moves(output string figure);
  logic [31:0] value;
  int          first;
  wait_frames(1);
  score::check(lock_count > 0, "lock never reached");
  reg_write(HFS_IRQ_STATUS_OFFSET, 32'(1 << 9) | 32'(1 << 13));
  move_log_hold = 1'b1;
  poll_status();
  first = int'(moves_seen);
  while (int'(moves_seen) < first + 10 && cycle - core_reset_cycle <= longint'(max_frames) *
         FRAME_CYCLES)
    serve(4096);
  score::check(int'(moves_seen) >= first + 10, $sformatf(
               "%0d boundary moves while the log was held", int'(moves_seen) - first));
  reg_read(HFS_MOVE_LEVEL_OFFSET, value);
  score::check(value[3:0] == 8, $sformatf("MOVE_LEVEL %0d with the log held", value[3:0]));
  moves_lost = int'(moves_seen) - moves_logged - int'(value[3:0]);
  $display("TOP: %0d moves while the log was held, %0d lost", int'(moves_seen) - first, moves_lost);
  large_irq_flag(9, "BOUNDARY_MOVE");
  large_irq_flag(13, "MOVE_LOST");
  large_irq_cleared(13, "MOVE_LOST");
  move_log_hold = 1'b0;
  poll_status();
  figure = $sformatf("top_irq_moves: %0d moves logged, %0d lost to the full log", moves_logged,
                     moves_lost);
endtask

// A flag raised by the channel of the stimulus, checked after a few locked frames
task automatic large_channel_flag(output string figure);
  int    flag;
  string name;
  if (!$value$plusargs("flag=%d", flag)) flag = 7;
  if (!$value$plusargs("flag_name=%s", name)) name = "SPAN_WARN";
  wait_frames(3);
  score::check(lock_count > 0, "lock never reached");
  large_irq_flag(flag, name);
  large_irq_cleared(flag, name);
  figure = $sformatf("top_irq: %s raised by the channel and cleared", name);
endtask

task automatic large_snapshot_test(output string figure);
  wait_frames(1);
  score::check(lock_count > 0, "lock never reached");
  large_snapshot();
  figure = "top_snapshot: snapshot of every antenna read over APB";
endtask
