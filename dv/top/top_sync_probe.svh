// Sampling phase, carrier offset and tap-loss probe, bound into the resampler

module top_sync_probe
  import hfs_pkg::*;
#(
    parameter hfs_cfg_t CFG = HFS_CFG_BUILD
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              pop,
    input hfs_fifo_word_t [CFG.antennas-1:0] fifo_rdata,
    input logic                              issue,
    input logic           [             2:0] place_advance,
    input logic           [            15:0] place_mu,
    input logic                              sym_valid,
    input hfs_sym_meta_t                     sym_meta,
    input logic                              tnco_upd_valid,
    input hfs_tnco_upd_t                     tnco_upd,
    input logic           [      CNCO_W-1:0] cnco_freq,
    input logic           [      TNCO_W-1:0] tnco_rate
);

  localparam int unsigned ALIGN_SKIP = 2048;
  localparam int unsigned ALIGN_LEN = 256;
  localparam int unsigned ALIGN_REACH = 16384;
  localparam int unsigned HISTORY = 256;
  localparam int unsigned MAX_PATHS = 8;
  localparam int unsigned MAX_SEGMENTS = 4;
  localparam int unsigned CIR_SPAN = 256;
  localparam real PI = 3.14159265358979;
  localparam real ADC_RATE = 30.4e6;
  localparam real SYMBOL_RATE = 7.56e6;

  // Group delay of the anti-alias filter between the popped words and the ring, in input samples
  localparam real FILTER_DELAY = 5.0;

  // Generator parameters of the first run
  real    timing;
  real    sco_ppm;
  real    cfo_hz;
  real    rolloff;
  real    step;
  int     paths;
  real    path_delay      [              MAX_PATHS];
  real    path_re         [              MAX_PATHS];
  real    path_im         [              MAX_PATHS];
  int     reference;
  logic   enabled;

  // Runs sent back to back (seams.txt), each timed from its own first sample
  int     segments;
  int     segment_now;
  longint segment_end     [           MAX_SEGMENTS];
  real    segment_timing  [           MAX_SEGMENTS];
  real    segment_sco     [           MAX_SEGMENTS];
  real    segment_cfo     [           MAX_SEGMENTS];
  real    segment_delay   [           MAX_SEGMENTS];

  // Bound on the timing error of every locked frame (+timing_bound, in symbols)
  real    timing_bound;
  logic   bound_given;

  // Stimulus of antenna 0 for the alignment
  real    stim_re         [ALIGN_REACH + ALIGN_LEN];
  real    stim_im         [ALIGN_REACH + ALIGN_LEN];
  int     stim_count;
  real    popped_re       [              ALIGN_LEN];
  real    popped_im       [              ALIGN_LEN];
  longint pops;
  longint offset;

  // Placement of every half sample, in input samples
  longint half_count;
  longint base_sample;
  real    position        [                HISTORY];

  // Per-frame figures
  int     sync_file;
  int     frames_reported;
  int     locked_reported;
  real    error_sum;
  real    error_square;
  int     error_count;
  real    latest_error;

  // Timing, clock error, carrier offset and the delay of the strongest path of one run
  task automatic read_run(input string dir, output real run_timing, output real run_sco,
                          output real run_cfo, output real run_delay, output int run_paths);
    string key;
    int    file;
    int    a;
    int    p;
    real   delay;
    real   gain_re;
    real   gain_im;
    real   value;
    real   strongest;
    run_timing = 0.0;
    run_sco    = 0.0;
    run_cfo    = 0.0;
    run_delay  = 0.0;
    run_paths  = 0;
    strongest  = -1.0;
    file       = $fopen({dir, "/params.txt"}, "r");
    if (file == 0) return;
    while ($fscanf(
        file, " %s", key
    ) == 1) begin
      if (key == "path") begin
        if ($fscanf(file, " %d %d %f %f %f", a, p, delay, gain_re, gain_im) == 5 && a == 0) begin
          if (gain_re ** 2 + gain_im ** 2 > strongest) begin
            strongest = gain_re ** 2 + gain_im ** 2;
            run_delay = delay;
          end
          run_paths++;
        end
      end else if ($fscanf(file, " %f", value) == 1) begin
        if (key == "timing") run_timing = value;
        if (key == "sco_ppm") run_sco = value;
        if (key == "cfo_hz") run_cfo = value;
      end else begin
        void'($fscanf(file, " %s", key));
      end
    end
    $fclose(file);
  endtask

  function automatic real step_of(input real run_sco);
    return 1.0 / (ADC_RATE / SYMBOL_RATE * (1.0 + run_sco * 1e-6));
  endfunction

  initial begin
    string  gen_dir;
    string  key;
    string  name;
    int     file;
    int     a;
    int     p;
    int     re;
    int     im;
    int     count;
    longint sent;
    real    delay;
    real    gain_re;
    real    gain_im;
    real    value;
    enabled      = 1'b0;
    paths        = 0;
    timing       = 0.0;
    sco_ppm      = 0.0;
    cfo_hz       = 0.0;
    rolloff      = 0.05;
    stim_count   = 0;
    offset       = -1;
    bound_given  = $value$plusargs("timing_bound=%f", timing_bound);
    if (!$value$plusargs("gen=%s", gen_dir)) gen_dir = "gen";
    file = $fopen({gen_dir, "/params.txt"}, "r");
    if (file != 0) begin
      while ($fscanf(
          file, " %s", key
      ) == 1) begin
        if (key == "path") begin
          if ($fscanf(
                  file, " %d %d %f %f %f", a, p, delay, gain_re, gain_im
              ) == 5 && a == 0 && paths < MAX_PATHS) begin
            path_delay[paths] = delay;
            path_re[paths]    = gain_re;
            path_im[paths]    = gain_im;
            paths++;
          end
        end else if ($fscanf(file, " %f", value) == 1) begin
          if (key == "timing") timing = value;
          if (key == "sco_ppm") sco_ppm = value;
          if (key == "cfo_hz") cfo_hz = value;
          if (key == "rolloff") rolloff = value;
        end else begin
          void'($fscanf(file, " %s", key));
        end
      end
      $fclose(file);
    end
    step      = step_of(sco_ppm);

    // The strongest path is the one the loops should hold on the on-time sample
    reference = 0;
    for (int n = 1; n < paths; n++)
    if (path_re[n] ** 2 + path_im[n] ** 2 > path_re[reference] ** 2 + path_im[reference] ** 2)
      reference = n;

    segments          = 1;
    segment_now       = 0;
    segment_end[0]    = 64'h3FFF_FFFF_FFFF_FFFF;
    segment_timing[0] = timing;
    segment_sco[0]    = sco_ppm;
    segment_cfo[0]    = cfo_hz;
    segment_delay[0]  = paths > 0 ? path_delay[reference] : 0.0;

    // Joined runs restart the transmitter's time at every seam, so the error is taken
    // against the run that each sample came from
    file = $fopen({gen_dir, "/seams.txt"}, "r");
    if (file != 0) begin
      segments = 0;
      while (segments < int'(MAX_SEGMENTS) && $fscanf(file, " %s %d", name, sent) == 2) begin
        read_run(name, segment_timing[segments], segment_sco[segments], segment_cfo[segments],
                 segment_delay[segments], count);
        if (count == 0) begin
          $display("SYNC: no generator parameters in %s, the probe is off", name);
          paths = 0;
        end
        segment_end[segments] = sent;
        segments++;
      end
      $fclose(file);
      $display("SYNC: %0d runs back to back, each timed from its own first sample", segments);
    end

    file = $fopen({gen_dir, "/adc.txt"}, "r");
    if (file != 0) begin
      void'($fgets(key, file));
      while (stim_count < ALIGN_REACH + ALIGN_LEN && $fscanf(
          file, " %d %d", re, im
      ) == 2) begin
        stim_re[stim_count] = real'(re);
        stim_im[stim_count] = real'(im);
        for (int extra = 1; extra < CFG.antennas; extra++) void'($fscanf(file, " %d %d", re, im));
        stim_count++;
      end
      $fclose(file);
    end
    enabled = paths > 0 && stim_count == ALIGN_REACH + ALIGN_LEN;
    if (!enabled) $display("SYNC: no generator run in %s, the probe is off", gen_dir);
    if (bound_given && !enabled)
      top_tb_pkg::score::check(1'b0, "timing bound given but the sync probe is off");
    sync_file = $fopen("sync.txt", "w");
    $fwrite(sync_file, "# locked timing_usym mean_usym rms_usym cfo_mhz outside_db outside16_db\n");
  end

  // Input sample numbering against the stimulus lines
  always @(posedge clk) begin
    if (!rst_n) begin
      pops   = 0;
      offset = -1;
    end else if (pop && enabled) begin
      if (pops >= ALIGN_SKIP && pops < ALIGN_SKIP + ALIGN_LEN) begin
        popped_re[pops-ALIGN_SKIP] = real'($signed(fifo_rdata[0].iq.re));
        popped_im[pops-ALIGN_SKIP] = real'($signed(fifo_rdata[0].iq.im));
      end
      pops++;
      if (pops == ALIGN_SKIP + ALIGN_LEN) align();
    end
  end

  // The offset is where the popped samples best match the stimulus
  function automatic void align();
    real best;
    real power;
    real sum_re;
    real sum_im;
    real score;
    best = -1.0;
    for (int c = 0; c + ALIGN_SKIP < ALIGN_REACH; c++) begin
      sum_re = 0.0;
      sum_im = 0.0;
      power  = 0.0;
      for (int j = 0; j < ALIGN_LEN; j++) begin
        sum_re += popped_re[j] * stim_re[ALIGN_SKIP+c+j] + popped_im[j] * stim_im[ALIGN_SKIP+c+j];
        sum_im += popped_im[j] * stim_re[ALIGN_SKIP+c+j] - popped_re[j] * stim_im[ALIGN_SKIP+c+j];
        power += stim_re[ALIGN_SKIP+c+j] ** 2 + stim_im[ALIGN_SKIP+c+j] ** 2;
      end
      score = (sum_re ** 2 + sum_im ** 2) / (power + 1.0);
      if (score > best) begin
        best   = score;
        offset = c;
      end
    end
    $display("SYNC: input sample 0 is stimulus line %0d", offset);
  endfunction

  // Half-sample positions
  always @(posedge clk) begin
    if (!rst_n) begin
      half_count  = 0;
      base_sample = 0;
    end else if (issue) begin
      base_sample += longint'(place_advance);
      position[half_count%HISTORY] = real'(base_sample) + real'(place_mu) / 65536.0;
      half_count++;
    end
  end

  // Raised-cosine pulse of the generator and matched filter together
  function automatic real raised_cosine(real t);
    real x;
    real sinc;
    x    = 2.0 * rolloff * t;
    sinc = (t == 0.0) ? 1.0 : $sin(PI * t) / (PI * t);
    if (x * x > 1.0 - 1e-9 && x * x < 1.0 + 1e-9) return PI / 4.0 * sinc;
    return sinc * $cos(PI * rolloff * t) / (1.0 - x * x);
  endfunction

  // Share of the symbol-spaced CIR energy outside the strongest taps
  function automatic real outside_db(real fraction, int taps);
    real power  [2*CIR_SPAN+1];
    real total;
    real kept;
    real tap_re;
    real tap_im;
    real pulse;
    real swap;
    total = 0.0;
    for (int k = -int'(CIR_SPAN); k <= int'(CIR_SPAN); k++) begin
      tap_re = 0.0;
      tap_im = 0.0;
      for (int n = 0; n < paths; n++) begin
        pulse = raised_cosine(real'(k) + fraction - (path_delay[n] - path_delay[reference]));
        tap_re += path_re[n] * pulse;
        tap_im += path_im[n] * pulse;
      end
      power[k+CIR_SPAN] = tap_re ** 2 + tap_im ** 2;
      total += power[k+CIR_SPAN];
    end
    kept = 0.0;
    for (int t = 0; t < taps; t++) begin
      for (int k = t + 1; k < 2 * CIR_SPAN + 1; k++)
      if (power[k] > power[t]) begin
        swap     = power[t];
        power[t] = power[k];
        power[k] = swap;
      end
      kept += power[t];
    end
    return 10.0 * $log10((total - kept) / total + 1e-30);
  endfunction

  // Fractional timing error of the reference path at every symbol
  always @(posedge clk) begin
    real    instant;
    real    error;
    real    line;
    real    start;
    longint centre;
    if (rst_n && sym_valid && enabled && offset >= 0) begin
      centre = 2 * longint'(sym_meta.idx) - 64;
      if (centre >= 0 && centre < half_count && half_count - centre < HISTORY) begin
        line = position[centre%HISTORY] - FILTER_DELAY + real'(offset);
        while (segment_now + 1 < segments && line >= real'(segment_end[segment_now]))
          segment_now++;
        start = segment_now == 0 ? 0.0 : real'(segment_end[segment_now-1]);
        instant = segment_timing[segment_now] + (line - start) * step_of(segment_sco[segment_now])
            - segment_delay[segment_now];
        error = instant - $floor(instant + 0.5);
        latest_error = error;
        error_sum += error;
        error_square += error * error;
        error_count++;
      end
    end
  end

  // Every timing update with the error in force when it arrives
  always @(posedge clk) begin
    if (rst_n && enabled && tnco_upd_valid) begin
      $display(
          "SYNC: timing update at symbol %0d for %0d, rate %0d, step %.4f sym, error now %.4f sym",
          sym_meta.idx, tnco_upd.apply_at, tnco_upd.rate, real'($signed(tnco_upd.phase_step)
          ) / 2147483648.0, latest_error);
    end
  end

  // One line per locked frame
  always @(posedge clk) begin
    real half_rate;
    real residual;
    real mean;
    real rms;
    if (!rst_n) begin
      locked_reported = int'(top_tb_pkg::locked_events);
      error_sum       = 0.0;
      error_square    = 0.0;
      error_count     = 0;
    end else if (enabled && top_tb_pkg::events_seen != frames_reported) begin
      frames_reported = int'(top_tb_pkg::events_seen);
      if (top_tb_pkg::locked_events != locked_reported && error_count > 0) begin
        locked_reported = int'(top_tb_pkg::locked_events);
        half_rate = ADC_RATE * (1.0 + segment_sco[segment_now] * 1e-6) * 1073741824.0 /
            real'(tnco_rate);
        residual = segment_cfo[segment_now] - real'($signed(cnco_freq)) * half_rate / 4294967296.0;
        mean            = error_sum / error_count;
        rms             = $sqrt(error_square / error_count);
        $display(
            "SYNC: locked frame %0d timing %.4f sym (frame mean %.4f rms %.4f) cfo %.3f Hz outside %0d taps %.1f dB 16 taps %.1f dB",
            locked_reported, latest_error, mean, rms, residual, CFG.cir_taps, outside_db(
            latest_error, int'(CFG.cir_taps)), outside_db(latest_error, 16));
        $fwrite(sync_file, "%0d %0d %0d %0d %0d %0d %0d\n", locked_reported,
                longint'(latest_error * 1e6), longint'(mean * 1e6), longint'(rms * 1e6),
                longint'(residual * 1e3), longint'(outside_db(latest_error, int'(CFG.cir_taps))),
                longint'(outside_db(latest_error, 16)));
        $fflush(sync_file);
        if (bound_given) begin
          top_tb_pkg::timing_checks++;
          top_tb_pkg::score::check(latest_error <= timing_bound && latest_error >= -timing_bound,
                                   $sformatf(
                                   "locked frame %0d sampled %.4f symbol off (bound %.2f)",
                                   locked_reported,
                                   latest_error,
                                   timing_bound
                                   ));
        end
      end
      error_sum    = 0.0;
      error_square = 0.0;
      error_count  = 0;
    end
  end

endmodule

bind hfs_rsmp top_sync_probe #(
    .CFG(CFG)
) sync_probe (
    .clk           (clk),
    .rst_n         (rst_n),
    .pop           (pop),
    .fifo_rdata    (fifo_rdata),
    .issue         (issue),
    .place_advance (place_advance),
    .place_mu      (place_mu),
    .sym_valid     (sym_valid),
    .sym_meta      (sym_meta),
    .tnco_upd_valid(tnco_upd_valid),
    .tnco_upd      (tnco_upd),
    .cnco_freq     (cnco_freq),
    .tnco_rate     (tnco_rate)
);
