// Harness shared by the testbenches that run on generator output
`ifndef HFS_TB_PKG_SVH
`define HFS_TB_PKG_SVH

package hfs_tb_pkg;
  import hfs_pkg::*;

  localparam real PI = 3.14159265358979;
  localparam real HALF_RATE = 15.12e6;
  localparam real PHASE_TURN = 4294967296.0;
  localparam int unsigned SINC_HALF = 12;
  localparam int unsigned MAX_PHASES = 256;

  // Signed values for the vector files
  function automatic int wide(logic signed [CORR_ACC_W-1:0] value);
    return int'(value);
  endfunction

  function automatic longint long_value(logic signed [31:0] value);
    return longint'(value);
  endfunction

  function automatic int clip16(real value);
    int rounded = int'(value);
    if (rounded > 32767) return 32767;
    if (rounded < -32768) return -32768;
    return rounded;
  endfunction

  // Hann-windowed sinc of the interpolator
  function automatic real sinc_weight(real x);
    real window;
    if (x == 0.0) return 1.0;
    window = 0.5 + 0.5 * $cos(PI * x / real'(SINC_HALF + 1));
    return window * $sin(PI * x) / (PI * x);
  endfunction

  // Symbols every 50 or 51 cycles, 50.79 on average: cycles to wait before the next one
  function automatic int symbol_gap(ref int accumulate);
    int gap;
    accumulate += 5079;
    gap        = accumulate / 100 - 1;
    accumulate = accumulate % 100;
    return gap;
  endfunction

  // Check tally
  class hfs_tb_tally;
    int checks;
    int failures;
    int expected;

    function new();
      checks   = 0;
      failures = 0;
      expected = 0;
    endfunction

    function void check(bit condition, string what);
      checks++;
      if (!condition) begin
        failures++;
        $display("CHECK FAILED: %s", what);
      end else begin
        $display("check ok: %s", what);
      end
    endfunction

    function void fail(string what);
      failures++;
      $display("CHECK FAILED: %s", what);
    endfunction

    // A run passes only when every check it should have made was made and held
    function void report();
      if (failures == 0 && checks == expected) begin
        $display("RESULT: PASS (%0d checks)", checks);
      end else begin
        $display("RESULT: FAIL (%0d of %0d checks failed, %0d expected)", failures, checks,
                 expected);
      end
    endfunction
  endclass

  typedef int samples_t[];

  // Generator output: mode, phase table, parameters, heads and symbols
  class hfs_gen_stimulus;
    string    dir;
    int       degree;
    int       taps;
    int       base;
    int       pre;
    int       post;
    int       phases;
    int       table_state[MAX_PHASES];
    int       table_shift[MAX_PHASES];
    int       lead;
    real      cfo;
    real      sco;
    real      timing;
    real      rms;
    real      snr_db;
    int       count;
    samples_t sample_re  [        ];
    samples_t sample_im  [        ];
    longint   head_tx    [         $];
    int       head_phase [         $];

    function new(int antennas, int max_samples);
      sample_re = new[antennas];
      sample_im = new[antennas];
      foreach (sample_re[a]) begin
        sample_re[a] = new[max_samples];
        sample_im[a] = new[max_samples];
      end
    endfunction

    function int open(string name);
      int fd;
      fd = $fopen({dir, "/", name}, "r");
      if (fd == 0) $fatal(1, "cannot open %s/%s", dir, name);
      return fd;
    endfunction

    function void read(string from);
      int     fd;
      int     code;
      string  line;
      string  key;
      real    value;
      int     frame;
      int     phase;
      int     state;
      int     shift;
      longint t0;
      int     re;
      int     im;
      int     values;

      dir  = from;
      fd   = open("config.txt");
      code = $fgets(line, fd);
      code = $fscanf(fd, "%d %d %d %d %d %d", degree, taps, base, pre, post, phases);
      $fclose(fd);

      fd   = open("phases.txt");
      code = $fgets(line, fd);
      foreach (table_state[k]) begin
        table_state[k] = 0;
        table_shift[k] = 0;
      end
      while ($fscanf(
          fd, "%d %d %d", phase, state, shift
      ) == 3) begin
        table_state[phase] = state;
        table_shift[phase] = shift;
      end
      $fclose(fd);

      fd = open("params.txt");
      while ($fgets(
          line, fd
      ) != 0) begin
        if ($sscanf(line, "%s %f", key, value) == 2) begin
          if (key == "lead") lead = int'(value);
          if (key == "cfo_hz") cfo = value;
          if (key == "sco_ppm") sco = value;
          if (key == "timing") timing = value;
          if (key == "rms") rms = value;
          if (key == "snr_db") snr_db = value;
        end
      end
      $fclose(fd);

      head_tx.delete();
      head_phase.delete();
      fd   = open("frames.txt");
      code = $fgets(line, fd);
      while ($fscanf(
          fd, "%d %d %d %d", frame, phase, shift, t0
      ) == 4) begin
        head_tx.push_back(t0);
        head_phase.push_back(phase);
      end
      $fclose(fd);

      // One line per symbol, one pair per antenna
      fd     = open("sym.txt");
      code   = $fgets(line, fd);
      count  = 0;
      values = 2;
      while ((count < sample_re[0].size()) && (values == 2)) begin
        foreach (sample_re[a]) begin
          values              = $fscanf(fd, "%d %d", re, im);
          sample_re[a][count] = re;
          sample_im[a][count] = im;
        end
        if (values == 2) count++;
      end
      $fclose(fd);
      $display("stimulus: %0d symbols, %0d heads, %0d phases, cfo %.1f Hz, sco %.1f ppm", count,
               head_tx.size(), phases, cfo, sco);
    endfunction

    function int seq_len();
      return (1 << degree) - 1;
    endfunction

    // Head k in the generator's sample index, before the receiver's timing
    function real head_file_pos(int k);
      return (real'(head_tx[k]) - timing) * (1.0 + sco * 1e-6);
    endfunction
  endclass

  // Behavioural resampler: timing and carrier NCOs that take the updates of hfs_trk at
  // their symbol index, and the interpolated, derotated symbols they select
  class hfs_tb_ncos;
    longint          nominal;
    longint unsigned carrier_phase;
    longint          carrier_freq;
    longint          carrier_next_freq;
    longint          carrier_apply;
    bit              carrier_pending;
    real             timing_pos;
    longint          timing_rate;
    longint          timing_next_rate;
    longint          timing_next_step;
    longint          timing_apply;
    bit              timing_pending;
    real             off_pos;
    longint          off_phase;
    int              late_updates;
    real             track_pos         [$];

    function new(longint nominal);
      this.nominal = nominal;
      restart();
      timing_pos   = 0.0;
      late_updates = 0;
    endfunction

    // A core reset of hfs_rsmp: both words back to nominal, the position kept
    function void restart();
      carrier_phase   = 0;
      carrier_freq    = 0;
      carrier_pending = 0;
      timing_rate     = nominal;
      timing_pending  = 0;
    endfunction

    function void carrier_update(hfs_cnco_upd_t update, int sym_index);
      if (longint'(update.apply_at) <= sym_index) late_updates++;
      carrier_next_freq = longint'($signed(update.freq));
      carrier_apply     = longint'(update.apply_at);
      carrier_pending   = 1;
    endfunction

    function void timing_update(hfs_tnco_upd_t update, int sym_index);
      if (longint'(update.apply_at) <= sym_index) late_updates++;
      timing_next_rate = longint'(update.rate);
      timing_next_step = longint'($signed(update.phase_step));
      timing_apply     = longint'(update.apply_at);
      timing_pending   = 1;
    endfunction

    // Step both NCOs to symbol sym_index, and to the off-time sample half a symbol before it
    function void advance(int sym_index);
      longint first_half;
      real    step_symbols;
      first_half = carrier_freq;
      off_phase  = (carrier_phase - longint'(first_half)) & 64'hFFFF_FFFF;
      if (carrier_pending && (carrier_apply == sym_index)) begin
        carrier_freq    = carrier_next_freq;
        carrier_pending = 0;
      end
      carrier_phase = (carrier_phase - longint'(first_half) - longint'(carrier_freq)) &
          64'hFFFF_FFFF;

      step_symbols = 0.0;
      first_half = timing_rate;
      if (timing_pending && (timing_apply == sym_index)) begin
        timing_rate    = timing_next_rate;
        step_symbols   = real'(timing_next_step) / 2147483648.0;
        timing_pending = 0;
      end
      off_pos = timing_pos + real'(first_half) / (2.0 * real'(nominal));
      timing_pos += (real'(first_half) + real'(timing_rate)) / (2.0 * real'(nominal))
          + step_symbols;
      track_pos.push_back(timing_pos);
    endfunction

    function hfs_cplx_t sample (hfs_gen_stimulus stimulus, int antenna, real pos, longint phase);
      hfs_cplx_t value;
      int        base;
      real       frac;
      real       acc_re;
      real       acc_im;
      real       angle;
      base   = int'($floor(pos));
      frac   = pos - real'(base);
      acc_re = 0.0;
      acc_im = 0.0;
      for (int k = -int'(SINC_HALF) + 1; k <= int'(SINC_HALF); k++) begin
        int  index = base + k;
        real weight = sinc_weight(frac - real'(k));
        if (index >= 0 && index < stimulus.count) begin
          acc_re += weight * real'(stimulus.sample_re[antenna][index]);
          acc_im += weight * real'(stimulus.sample_im[antenna][index]);
        end
      end
      angle    = 2.0 * PI * real'(phase) / PHASE_TURN;
      value.re = IQ_W'(clip16(acc_re * $cos(angle) - acc_im * $sin(angle)));
      value.im = IQ_W'(clip16(acc_re * $sin(angle) + acc_im * $cos(angle)));
      return value;
    endfunction

    function hfs_cplx_t symbol(hfs_gen_stimulus stimulus, int antenna);
      return sample (stimulus, antenna, timing_pos, carrier_phase);
    endfunction

    function hfs_cplx_t half(hfs_gen_stimulus stimulus, int antenna);
      return sample (stimulus, antenna, off_pos, off_phase);
    endfunction

    function real carrier_hz();
      return real'(carrier_freq) * HALF_RATE / PHASE_TURN;
    endfunction

    // Receiver symbol index of a generator sample index, from the timing track
    function real receiver_pos(real file_pos);
      for (int n = 1; n < track_pos.size(); n++) begin
        if (track_pos[n] >= file_pos) begin
          return real'(n - 1) + (file_pos - track_pos[n-1]) / (track_pos[n] - track_pos[n-1]);
        end
      end
      return 1e9;
    endfunction
  endclass

  // Correlator requests in issue order; a flush or a reset closes the open ones
  class hfs_corr_log;
    int    next_seq;
    int    open     [$];
    string text     [$];
    bit    flushed  [$];

    function new();
      next_seq = 0;
    endfunction

    function void request(hfs_corr_req_t req);
      text.push_back($sformatf(
                     "%0d %0d %0d %0d %0d %0d %0d %0d",
                     next_seq,
                     req.pass,
                     req.first,
                     int'(req.lag_first),
                     req.lags,
                     req.delay,
                     req.state,
                     req.frame
                     ));
      flushed.push_back(0);
      open.push_back(next_seq);
      next_seq++;
    endfunction

    function void flush();
      foreach (open[i]) flushed[open[i]] = 1;
      open.delete();
    endfunction

    function void write(string path);
      int fd;
      fd = $fopen(path, "w");
      $fdisplay(fd, "# seq pass first lag_first lags delay state frame flushed");
      foreach (text[i]) $fdisplay(fd, "%s %0d", text[i], flushed[i]);
      $fclose(fd);
    endfunction
  endclass

  // Vector-file records read by the C checkers
  function automatic void write_mode_file(string path, hfs_acq_cfg_t cfg, int antennas);
    int fd;
    fd = $fopen(path, "w");
    $fdisplay(fd, "# degree pre_len post_len pn_taps pn_base margin antennas");
    $fdisplay(fd, "%0d %0d %0d %0d %0d %0d %0d", cfg.mode.degree, cfg.mode.pre_len,
              cfg.mode.post_len, cfg.pn_taps, cfg.pn_base, cfg.margin, antennas);
    $fclose(fd);
  endfunction

  function automatic string beat_prefix(int seq, hfs_corr_rsp_t rsp);
    return $sformatf("%0d %0d %0d %0d %0d %0d", seq, rsp.pass, int'(rsp.lag), rsp.frame, rsp.last,
                     rsp.energy);
  endfunction

  function automatic string frame_record(hfs_frame_event_t event_in);
    return $sformatf(
        "%0d %0d %0d %0d %0d %0d",
        event_in.t0,
        event_in.frame,
        event_in.phase,
        event_in.locked,
        (event_in.move == HFS_MOVE_LATE) ? 1 : (event_in.move == HFS_MOVE_EARLY) ? -1 : 0,
        event_in.discard
    );
  endfunction

  localparam string TRK_IN_HEADER = {
    "# seq kind last_idx pair pos pos_next early on_time late delay down",
    " re0 im0 re1 im1 nre0 nim0 nre1 nim1 ere0 eim0 ere1 eim1 lre0 lim0 lre1 lim1"
  };

  // Real and imaginary parts of both antennas
  function automatic string antenna_columns(hfs_acc_t [MAX_ANTENNAS-1:0] values);
    string columns = "";
    for (int a = 0; a < MAX_ANTENNAS; a++) begin
      columns = {columns, $sformatf(" %0d %0d", wide(values[a].re), wide(values[a].im))};
    end
    return columns;
  endfunction

  // Kind 2 is a peak report, with its distance in the delay column. Kind 3 is an alias pair,
  // which puts the frame length in the early column, the head length in the late column and the
  // last alias index in the down column.
  function automatic string peak_record(int seq, hfs_peak_t peak);
    string fields;
    if (peak.alias_pair) begin
      fields = $sformatf(
          "%0d 3 %0d %0d %0d %0d %0d 0 %0d 0 %0d",
          seq,
          peak.last_idx,
          peak.pair,
          peak.pos,
          peak.pos_next,
          peak.frame_len,
          peak.head_len,
          peak.alias_last
      );
      return {
        fields, antenna_columns(peak.value), antenna_columns(peak.value_next), " 0 0 0 0 0 0 0 0"
      };
    end
    fields = $sformatf(
        "%0d 2 %0d %0d %0d %0d %0d %0d %0d %0d 0",
        seq,
        peak.last_idx,
        peak.pair,
        peak.pos,
        peak.pos_next,
        peak.early,
        peak.on_time,
        peak.late,
        peak.distance
    );
    return {
      fields,
      antenna_columns(peak.value),
      antenna_columns(peak.value_next),
      antenna_columns(peak.value_early),
      antenna_columns(peak.value_late)
    };
  endfunction

  // Kind 0 is a coarse measurement and kind 1 one at the wrap candidate
  function automatic string coarse_record(int seq, hfs_coarse_meas_t coarse);
    longint re = long_value(coarse.re);
    longint im = long_value(coarse.im);
    return {
      $sformatf(
          "%0d %0d %0d 0 0 0 0 0 0 %0d %0d %0d %0d",
          seq,
          coarse.wrap ? 1 : 0,
          coarse.last_idx,
          coarse.delay,
          coarse.down,
          re,
          im
      ),
      " 0 0 0 0 0 0 0 0 0 0 0 0 0 0"
    };
  endfunction

  // Tracking vector files for the acquisition checker: configuration and measurements. The
  // updates are checked over DPI as they leave the unit.
  class hfs_trk_vectors;
    int fd_in;

    function void open(hfs_trk_cfg_t cfg, longint nominal);
      int fd;
      fd = $fopen("trk_cfg.txt", "w");
      $fwrite(fd, "# fine_enable timing_enable dpll_shift kp_shift ki_shift nco_hold");
      $fwrite(fd, " nco_hold_freq apply_offset tnco_nominal");
      $fdisplay(fd, " narrow_shift narrow_after drift_enable");
      $fdisplay(fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cfg.fine_enable,
                cfg.timing_enable, cfg.dpll_shift, cfg.kp_shift, cfg.ki_shift, cfg.nco_hold,
                long_value(cfg.nco_hold_freq), cfg.apply_offset, nominal, cfg.narrow_shift,
                cfg.narrow_after, cfg.drift_enable);
      $fclose(fd);
      fd_in = $fopen("trk_in.txt", "w");
      $fdisplay(fd_in, TRK_IN_HEADER);
    endfunction

    function void measurement(string record);
      $fdisplay(fd_in, "%s", record);
    endfunction

    function void close();
      $fclose(fd_in);
    endfunction
  endclass

  // Settings the loop testbenches share; each test changes what it exercises
  function automatic hfs_acq_cfg_t loop_acq_cfg(hfs_gen_stimulus stimulus);
    hfs_acq_cfg_t cfg;
    int           value;
    cfg                    = '0;
    cfg.mode.degree        = PN_DEG_W'(stimulus.degree);
    cfg.mode.pre_len       = AMBLE_W'(stimulus.pre);
    cfg.mode.post_len      = AMBLE_W'(stimulus.post);
    cfg.pn_taps            = PN_MAX_DEG'(stimulus.taps);
    cfg.pn_base            = PN_MAX_DEG'(stimulus.base);
    cfg.phase_count        = 1;
    cfg.margin             = 40;
    cfg.settle_syms        = 100;
    cfg.coarse_d1          = 10;
    cfg.coarse_d2          = 50;
    cfg.coarse_avg         = 1;
    cfg.wrap_dist          = 1000;
    cfg.search_eta         = 64;
    cfg.search_adapt_shift = 2;
    cfg.search_timeout     = 4;
    cfg.confirm_count      = 1;
    cfg.bsw                = 8;
    cfg.fsw                = 24;
    cfg.switch_margin      = 64;
    cfg.switch_frames      = 3;
    cfg.path_thr           = 32;
    cfg.thr_floor          = 16;
    cfg.thr_avg_shift      = 2;
    cfg.loss_count         = 3;
    cfg.reacq_limit        = 2;
    if ($value$plusargs("alias_heads=%d", value)) cfg.alias_heads = 3'(value);
    if ($value$plusargs("alias_exit=%d", value)) cfg.alias_exit = 4'(value);
    return cfg;
  endfunction

  function automatic hfs_trk_cfg_t loop_trk_cfg();
    hfs_trk_cfg_t cfg;
    cfg               = '0;
    cfg.fine_enable   = 1'b1;
    cfg.timing_enable = 1'b1;
    cfg.dpll_shift    = 1;
    cfg.kp_shift      = 1;
    cfg.ki_shift      = 14;
    cfg.apply_offset  = 64;
    return cfg;
  endfunction

endpackage

`endif
