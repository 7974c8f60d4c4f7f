// Testbench of hfs_corr, hfs_acq and hfs_trk on generated frames, both loops closed
`include "hfs_tb_pkg.svh"

module tb_sync;
  import hfs_pkg::*;
  import hfs_tb_pkg::*;
  import hfs_trk_model_pkg::*;

`ifdef SYNC_TWO_ANTENNAS
  localparam hfs_cfg_t CFG = HFS_CFG_LARGE;
`else
  localparam hfs_cfg_t CFG = HFS_CFG_SMALL;
`endif
  localparam int unsigned ANT = CFG.antennas;
  localparam int unsigned MAX_SAMPLES = 200000;
  localparam longint unsigned TNCO_NOMINAL = 64'd2158843244;
  localparam real SYMBOL_RATE = 7.56e6;

  `include "hfs_tb_loops.svh"

  string seeds_base;

  task automatic set_config();
    int taps_override;
    int window;
    acq_cfg = loop_acq_cfg(stimulus);
    if ($value$plusargs("taps=%d", taps_override)) acq_cfg.pn_taps = PN_MAX_DEG'(taps_override);
    if ($value$plusargs("bsw=%d", window)) acq_cfg.bsw = HEAD_LEN_W'(window);
    if ($value$plusargs("fsw=%d", window)) acq_cfg.fsw = HEAD_LEN_W'(window);
    trk_cfg = loop_trk_cfg();
    if ($value$plusargs("narrow_shift=%d", window)) trk_cfg.narrow_shift = 5'(window);
    if ($value$plusargs("narrow_after=%d", window)) trk_cfg.narrow_after = 4'(window);

    if (mode == "metric") begin
      acq_cfg.coarse_bypass = 1'b1;
      trk_cfg.nco_hold      = 1'b1;
      trk_cfg.fine_enable   = 1'b0;
      trk_cfg.timing_enable = 1'b0;
    end
    if (mode == "dpll") begin
      acq_cfg.coarse_bypass = 1'b1;
    end
    if (mode == "unconfigured") begin
      acq_cfg.coarse_d1 = '0;
      acq_cfg.coarse_d2 = '0;
    end
    if (mode == "deadline") begin
      trk_cfg.apply_offset = 0;
    end
  endtask

  // No slip map, mode commit or MER report in these tests
  assign slip_rsp    = '0;
  assign mode_commit = 1'b0;
  assign mer_valid   = 1'b0;
  assign mer_frame   = '0;
  assign mer         = '0;

  // One phase, so the table answers every address with entry 0
  task automatic load_table();
    tbl_rsp       = '0;
    tbl_rsp.state = PN_MAX_DEG'(stimulus.table_state[0]);
    tbl_rsp.shift = PN_LEN_W'(stimulus.table_shift[0]);
  endtask

  // Off-time samples of the symbol in flight
  hfs_cplx_t      [ANT-1:0] off_sent;

  // Vector files
  int                       fd_trace;
  int                       measure_seq;

  hfs_trk_vectors           trk_files = new();

  // The tracking model restarts with the unit, and the symbol index with it
  task automatic start_trk_model();
    start_model(trk_cfg, TNCO_NOMINAL, sym_index);
  endtask

  task automatic open_vectors();
    int fd;
    trk_files.open(trk_cfg, TNCO_NOMINAL);
    start_trk_model();
    fd = $fopen("acq_cfg.txt", "w");
    $fwrite(fd, "# settle_syms coarse_bypass coarse_d1 coarse_d2 coarse_avg wrap_dist search_eta");
    $fwrite(fd, " search_adapt_shift search_timeout confirm_count bsw fsw switch_margin");
    $fwrite(fd, " switch_frames path_thr thr_floor thr_avg_shift loss_count reacq_limit");
    $fdisplay(fd, " phase_count alias_heads alias_exit");
    $fdisplay(
        fd,
        "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
        acq_cfg.settle_syms, acq_cfg.coarse_bypass, acq_cfg.coarse_d1, acq_cfg.coarse_d2,
        acq_cfg.coarse_avg, acq_cfg.wrap_dist, acq_cfg.search_eta, acq_cfg.search_adapt_shift,
        acq_cfg.search_timeout, acq_cfg.confirm_count, acq_cfg.bsw, acq_cfg.fsw,
        acq_cfg.switch_margin, acq_cfg.switch_frames, acq_cfg.path_thr, acq_cfg.thr_floor,
        acq_cfg.thr_avg_shift, acq_cfg.loss_count, acq_cfg.reacq_limit, acq_cfg.phase_count,
        acq_cfg.alias_heads, acq_cfg.alias_exit);
    $fclose(fd);
    write_mode_file("cfg.txt", acq_cfg, ANT);
    open_loop_files();
    fd_trace = $fopen("acq_trace.txt", "w");
    $fdisplay(fd_trace, "# idx state");
  endtask

  task automatic close_vectors();
    close_loop_files();
    $fclose(fd_trace);
    trk_files.close();
  endtask

  // Observations
  int             break_at;
  int             reset_at;
  int             reset_done;
  int             index_base;
  int             events_after_reset;
  int             events_before_reset;
  int             lock_losses;
  int             discard_events;
  int             events_after_break;
  int             seed_first_t0;
  int             locked_events;
  longint         first_locked_t0;
  longint         prev_event_t0;
  int             bad_boundary;
  int             bad_spacing;
  int             state_entries       [8];
  hfs_acq_state_e last_state;
  longint         state_since;
  longint         longest_state;
  int             search_cycles;
  int             search_busy_cycles;
  real            metric_sum;
  int             metric_count;
  int             cnco_updates;
  int             miss_count;
  real            residual_hz         [$];
  int             frame_len;

  // A core reset drops every open correlator request
  always @(posedge clk) begin
    if (!rst_n) requests.flush();
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // State trace and occupancy
      if (acq_status.state != last_state) begin
        $fdisplay(fd_trace, "%0d %0d", sym_index, acq_status.state);
        $display("symbol %0d: state %s", sym_index, acq_status.state.name());
        state_entries[acq_status.state]++;
        last_state  = acq_status.state;
        state_since = sym_index;
      end
      if ((acq_status.state != HFS_ACQ_LOCKED) && (sym_index - state_since > longest_state)) begin
        longest_state = sym_index - state_since;
      end
      if (acq_status.state == HFS_ACQ_SEARCH) begin
        search_cycles++;
        if (corr_busy) search_busy_cycles++;
      end

      if (lock_lost) lock_losses++;

      // Frame events
      if (frame_valid) begin
        if (frame_event.discard) discard_events++;
        if ((break_at >= 0) && (sym_index > break_at)) events_after_break++;
        $fdisplay(fd_frame, "%s", frame_record(frame_event));
        event_t0.push_back(longint'(frame_event.t0) + longint'(index_base));
        if (seed_first_t0 < 0) seed_first_t0 = int'(frame_event.t0);
        if (reset_done) events_after_reset++;
        else events_before_reset++;
      end

      // Peak reports and the metric
      if (peak_valid && peak.alias_pair) begin
        $display("alias report at %0d first %0d last %0d", peak.pos, peak.pair, peak.alias_last);
      end else if (peak_valid) begin
        real metric;
        metric = real'(acq_status.peak_r2) * 65536.0 /
            (real'(stimulus.seq_len()) * real'(acq_status.window_energy));
        metric_sum += metric;
        metric_count++;
        $display("peak at %0d pair %0d metric %.4f", peak.pos, peak.pair, metric);
      end
      if (peak_valid) begin
        trk_files.measurement(peak_record(measure_seq, peak));
        check_offer(peak_record(measure_seq, peak));
        measure_seq++;
      end
      if (coarse_valid) begin
        $display("coarse measurement D=%0d wrap %0d sum %0d %0d peak at %0d", coarse.delay,
                 coarse.wrap, long_value(coarse.re), long_value(coarse.im), u_acq.best_pos);
        trk_files.measurement(coarse_record(measure_seq, coarse));
        check_offer(coarse_record(measure_seq, coarse));
        measure_seq++;
      end

      // NCO updates, each against the tracking model as it leaves the unit
      if (cnco_valid) begin
        real residual;
        check_update(0, cnco_upd.apply_at, long_value(cnco_upd.freq), 0, sym_index);
        residual = stimulus.cfo - real'($signed(cnco_upd.freq)) * HALF_RATE / PHASE_TURN;
        $display("carrier update at %0d: residual %.2f Hz", cnco_upd.apply_at, residual);
        if (acq_status.state == HFS_ACQ_LOCKED) residual_hz.push_back(residual);
        cnco_updates++;
      end
      if (tnco_valid) begin
        check_update(1, tnco_upd.apply_at, longint'(tnco_upd.rate), long_value(
                     TNCO_W'(tnco_upd.phase_step)), sym_index);
      end
      if (coarse_done) begin
        $display("coarse result angle %0d apply %0d skipped %0d", $signed(coarse_result.angle),
                 coarse_result.apply_at, coarse_result.skipped);
      end
      if (deadline_miss) begin
        check_miss(sym_index);
        miss_count++;
      end
      if (report_lost) check_lost(sym_index);
    end
  end

  longint event_t0     [$];
  real    event_offsets[$];

  task automatic check_event(longint t0);
    real best;
    best = 1e9;
    foreach (stimulus.head_tx[k]) begin
      real distance = real'(t0) - ncos.receiver_pos(stimulus.head_file_pos(k));
      if ((distance < 0 ? -distance : distance) < (best < 0 ? -best : best)) best = distance;
    end
    event_offsets.push_back(best);
    if (best > 1.0 || best < -1.0) begin
      bad_boundary++;
      $display("frame event t0 %0d is %.2f symbols off the nearest head", t0, best);
    end
    if (locked_events > 0) begin
      longint spacing = t0 - prev_event_t0;
      // After a break or a reset the next lock leaves a gap of whole frames
      if ((mode == "reset" || mode == "break") && (spacing > frame_len + frame_len / 2)) begin
        spacing = frame_len;
      end
      if (spacing < frame_len - 1 || spacing > frame_len + 1) bad_spacing++;
    end else begin
      first_locked_t0 = t0;
    end
    prev_event_t0 = t0;
    locked_events++;
  endtask

  // Stimulus and end of test
  int  symbols_to_run;
  real metric_mean;
  real metric_theory;
  real rms;

  initial begin
    sym_valid          = 1'b0;
    off_valid          = 1'b0;
    sym_meta           = '0;
    sym                = '0;
    measure_seq        = 0;
    locked_events      = 0;
    bad_boundary       = 0;
    bad_spacing        = 0;
    longest_state      = 0;
    state_since        = 0;
    search_cycles      = 0;
    search_busy_cycles = 0;
    metric_sum         = 0.0;
    metric_count       = 0;
    cnco_updates       = 0;
    miss_count         = 0;
    last_state         = HFS_ACQ_SETTLE;
    sym_index          = 0;
    accumulate         = 0;
    lock_losses        = 0;
    discard_events     = 0;
    events_after_break = 0;

    if (!$value$plusargs("mode=%s", mode)) mode = "acquire";
    if (!$value$plusargs("gen=%s", gen_dir)) gen_dir = "gen";
    if (!$value$plusargs("frames=%d", max_frames)) max_frames = 14;
    if (!$value$plusargs("break_at=%d", break_at)) break_at = -1;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    index_base          = 0;
    reset_done          = 0;
    seed_first_t0       = 0;
    events_after_reset  = 0;
    events_before_reset = 0;
    if (mode == "seeds") begin
      seeds_base = gen_dir;
      gen_dir    = {seeds_base, "/s0"};
    end
    stimulus.read(gen_dir);
    load_table();
    set_config();
    frame_len      = stimulus.pre + stimulus.post + stimulus.seq_len() + int'(BODY_LEN);
    symbols_to_run = max_frames * frame_len;
    if (symbols_to_run > stimulus.count - 64) symbols_to_run = stimulus.count - 64;
    if (mode == "seeds") symbols_to_run = 20 * 12 * frame_len;
    max_cycles = symbols_to_run * 52 + 10000;
    open_vectors();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    if (mode == "seeds") begin
      run_seeds();
    end else begin
      while (index_base + sym_index < symbols_to_run) begin
        if ((reset_at >= 0) && !reset_done && (index_base + sym_index == reset_at)) begin
          core_reset();
        end else begin
          wait_symbol();
        end
        deliver_symbol();
        if (stop_early()) break;
      end
    end
    repeat (2000) @(posedge clk);
    finish_test();
  end

  function automatic bit stop_early();
    if (mode == "metric") return metric_count >= 12;
    return 1'b0;
  endfunction

  // Both antennas go out in one nonblocking write. Verilator 5.052 keeps only the last of
  // several element writes in a loop when the value comes from a class method.
  task automatic deliver_symbol();
    hfs_cplx_t [ANT-1:0] symbols;
    ncos.advance(sym_index);
    for (int a = 0; a < ANT; a++) off_sent[a] = ncos.half(stimulus, a);
    off       <= off_sent;
    off_valid <= 1'b1;
    @(posedge clk);
    for (int a = 0; a < ANT; a++) symbols[a] = ncos.symbol(stimulus, a);
    off_valid    <= 1'b0;
    sym_valid    <= 1'b1;
    sym_meta.idx <= SYM_IDX_W'(sym_index);
    sym_meta.brk <= (sym_index == break_at);
    sym          <= symbols;
    $fwrite(fd_sym, "%0d %0d", sym_index, (sym_index == break_at) ? 1 : 0);
    for (int a = 0; a < ANT; a++) begin
      $fwrite(fd_sym, " %0d %0d", int'(symbols[a].re), int'(symbols[a].im));
    end
    for (int a = 0; a < ANT; a++) begin
      $fwrite(fd_sym, " %0d %0d", int'(off_sent[a].re), int'(off_sent[a].im));
    end
    $fdisplay(fd_sym, "");
    @(posedge clk);
    sym_valid <= 1'b0;
    sym_index++;
  endtask

  // One acquisition per generated seed, each from a core reset, up to the first locked head
  int  seed_count;
  int  seeds_in_time;
  real seed_frames   [$];

  task automatic run_seeds();
    if (!$value$plusargs("seeds=%d", seed_count)) seed_count = 20;
    seeds_in_time = 0;
    for (int k = 0; k < seed_count; k++) begin
      stimulus.read($sformatf("%s/s%0d", seeds_base, k));
      load_table();
      ncos.timing_pos = 0.0;
      core_reset();
      seed_first_t0 = -1;
      while ((sym_index < 12 * frame_len) && (sym_index < stimulus.count - 64)
          && (seed_first_t0 < 0)) begin
        wait_symbol();
        deliver_symbol();
      end
      if (seed_first_t0 >= 0) begin
        seed_frames.push_back(real'(seed_first_t0) / real'(frame_len));
        if (real'(seed_first_t0) < 10.4 * real'(frame_len)) seeds_in_time++;
        $display("seed %0d: first locked head at %.2f frames", k, seed_frames[$]);
      end else begin
        $display("seed %0d: no lock within 12 frames", k);
      end
    end
  endtask

  // Core reset in mid-stream: the symbol index and both NCOs restart as they
  // would in hfs_rsmp, and the first symbol comes in the first cycle after it
  task automatic core_reset();
    rst_n <= 1'b0;
    repeat (20) @(posedge clk);
    ncos.restart();
    index_base += sym_index;
    sym_index  = 0;
    reset_done = 1;
    start_trk_model();
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  function automatic bit last_offsets_within(real limit);
    if (event_offsets.size() < 4) return 1'b0;
    for (int i = event_offsets.size() - 4; i < event_offsets.size(); i++) begin
      if (event_offsets[i] > limit || event_offsets[i] < -limit) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic finish_test();
    close_vectors();
    if (mode != "seeds") begin
      foreach (event_t0[i]) check_event(event_t0[i]);
    end
    $display("search occupancy %.1f%% over %0d cycles",
             100.0 * real'(search_busy_cycles) / real'((search_cycles > 0) ? search_cycles : 1),
             search_cycles);
    $display("locked events %0d, first locked head at symbol %0d (%.2f frames)", locked_events,
             first_locked_t0, real'(first_locked_t0) / real'(frame_len));

    if (event_offsets.size() >= 4) begin
      $display("sampling offset of the last four locked heads: %.3f %.3f %.3f %.3f symbol",
               event_offsets[$-3], event_offsets[$-2], event_offsets[$-1], event_offsets[$]);
    end
    $display("timing integral %0d, SCO estimate %.2f ppm against %.2f ppm", trk_status.sco,
             1e6 * real'(trk_status.sco) / real'(TNCO_NOMINAL), stimulus.sco);
    tally.check(!corr_overrun, "correlator ring never overrun");
    tally.check(ncos.late_updates == 0, "no NCO update arrived after its symbol");
    begin
      int missing;
      missing = hfs_dpi_trk_finish();
      $display("tracking updates equal to the model: %0d, skips %0d", updates_checked,
               skips_checked);
      tally.check(missing == 0, $sformatf(
                  "every update of the tracking model came out (%0d missing)", missing));
    end
    tally.expected = 3;

    if (mode == "acquire") begin
      tally.check(locked_events >= 3, "locked with at least three frame events");
      tally.check(real'(first_locked_t0) < 10.4 * real'(frame_len),
                  "first locked head within 10.4 frames, leaving 1.6 for processing");
      tally.check(bad_boundary == 0, "every frame event within one symbol of the true head");
      tally.check(bad_spacing == 0, "consecutive frame events one frame plus at most one apart");
      tally.check(!deadline_error, "no deadline miss");
      tally.check(residual_hz.size() > 0 && (residual_hz[$] < 900.0 && residual_hz[$] > -900.0),
                  "residual carrier offset inside the fine range");
      tally.check(
          search_cycles > 0 && real'(search_busy_cycles) / real'(search_cycles) <
            ((stimulus.degree == 8) ? 0.25 : 0.46),
          "search occupancy within the budget (23% at L = 255, 44% at L = 511)");
      tally.check(last_offsets_within(0.1), "last four locked heads sampled within 0.1 symbol");
      tally.expected += 8;
    end else if (mode == "fade") begin
      $display("lock lost %0d times, path level %0d at the end", lock_losses, u_acq.path_level);
      tally.check(locked_events >= 10, "locked through the fading run");
      tally.check(lock_losses == 0, "the lock held while the path faded");
      tally.check(bad_boundary == 0, "every frame event within one symbol of the true head");
      tally.expected += 3;
    end else if (mode == "unconfigured") begin
      tally.check(requests.next_seq == 0, "no correlator request with zero coarse delays");
      tally.check(acq_status.state == HFS_ACQ_SETTLE, "acquisition held in settle");
      tally.expected += 2;
    end else if (mode == "seeds") begin
      $display("%0d of %0d seeds locked by 10.4 frames", seeds_in_time, seed_count);
      tally.check(seeds_in_time >= seed_count - seed_count / 20,
                  "first locked head within 10.4 frames in 19 of 20 seeds");
      tally.expected += 1;
    end else if (mode == "reset") begin
      tally.check(events_before_reset >= 2, "locked before the reset");
      tally.check(events_after_reset >= 2, "locked again after the reset");
      tally.check(bad_boundary == 0, "every frame event within one symbol of the true head");
      tally.check(bad_spacing == 0, "consecutive frame events one frame plus at most one apart");
      tally.expected += 4;
    end else if (mode == "break") begin
      tally.check(lock_losses == 1, "the stream break dropped the lock once");
      tally.check(state_entries[HFS_ACQ_SETTLE] >= 1, "the break restarted from AGC settle");
      tally.check(events_after_break >= 2, "locked again after the break");
      tally.check(discard_events == 1, "exactly the first event after the break marks discard");
      tally.check(bad_boundary == 0, "every frame event within one symbol of the true head");
      tally.expected += 5;
    end else if (mode == "prepath") begin
      tally.check(locked_events >= 3, "locked on the two-path channel");
      tally.check(bad_boundary == 0, "every frame event within one symbol of the earliest path");
      tally.check(bad_spacing == 0, "consecutive frame events one frame plus at most one apart");
      tally.check(acq_status.main_path == LAG_W'(100), "reference path on the stronger later path");
      tally.expected += 4;
    end else if (mode == "wrap") begin
      tally.check(locked_events >= 2, "locked after trying the wrap candidates");
      tally.check(bad_boundary == 0, "every frame event within one symbol of the true head");
      tally.check(longest_state < 8 * frame_len, "no state held for eight frames");
      tally.check(residual_hz.size() > 0 && (residual_hz[$] < 900.0 && residual_hz[$] > -900.0),
                  "residual carrier offset inside the fine range");
      tally.expected += 4;
    end else if (mode == "timeout") begin
      tally.check(locked_events == 0, "no lock on a foreign polynomial");
      tally.check(state_entries[HFS_ACQ_SEARCH] >= 2, "code search entered at least twice");
      tally.check(state_entries[HFS_ACQ_COARSE1] >= 2, "search timeout returned to coarse stage 1");
      tally.check(longest_state < 8 * frame_len, "no state held for eight frames");
      tally.expected += 4;
    end else if (mode == "metric") begin
      real x;
      metric_mean   = metric_sum / real'((metric_count > 0) ? metric_count : 1);
      x             = PI * stimulus.cfo / SYMBOL_RATE;
      metric_theory = $sin(x * real'(stimulus.seq_len())) / (real'(stimulus.seq_len()) * $sin(x));
      $display("metric mean %.5f (%.3f dB) over %0d peaks, theory %.3f dB", metric_mean,
               10.0 * $log10(metric_mean), metric_count, 20.0 * $log10(metric_theory));
      tally.check(metric_count >= 8, "at least eight peaks measured");
      tally.check((10.0 * $log10(metric_mean) - 20.0 * $log10(metric_theory
                  ) < 0.5) && (10.0 * $log10(metric_mean) - 20.0 * $log10(metric_theory) > -0.5),
                  "metric mean within 0.5 dB of the sinc ratio");
      tally.expected += 2;
    end else if (mode == "deadline") begin
      tally.check(deadline_error, "sticky deadline error raised");
      tally.check(miss_count >= 2, "every late update skipped and counted");
      tally.check(cnco_updates == 0, "no carrier update issued");
      tally.check(trk_status.cfo == 0, "carrier word unchanged");
      tally.expected += 4;
    end else if (mode == "dpll") begin
      rms = 0.0;
      if (residual_hz.size() >= 20) begin
        for (int i = residual_hz.size() - 16; i < residual_hz.size(); i++) begin
          rms += residual_hz[i] * residual_hz[i];
        end
        rms = $sqrt(rms / 16.0);
      end else begin
        rms = 1e9;
      end
      $display("residual carrier offset %.2f Hz RMS over the last 16 locked updates of %0d", rms,
               residual_hz.size());
      tally.check(!deadline_error, "no deadline miss");
      tally.check(residual_hz.size() >= 20, "at least twenty locked carrier updates");
      tally.check(rms <= 3.0, "residual carrier offset at most 3 Hz RMS");
      tally.expected += 3;
    end else begin
      tally.check(0, {"unknown mode ", mode});
      tally.expected += 1;
    end

    tally.report();
    $finish;
  endtask

endmodule
