// Testbench of hfs_corr, hfs_acq and hfs_trk on generated frames, both loops closed
module tb_sync;
  import hfs_pkg::*;

`ifdef SYNC_TWO_ANTENNAS
  localparam hfs_cfg_t CFG = HFS_CFG_LARGE;
`else
  localparam hfs_cfg_t CFG = HFS_CFG_SMALL;
`endif
  localparam int unsigned ANT = CFG.antennas;
  localparam int unsigned MAX_SAMPLES = 200000;
  localparam int unsigned SINC_HALF = 12;
  localparam longint unsigned TNCO_NOMINAL = 64'd2158843244;
  localparam real SYMBOL_RATE = 7.56e6;
  localparam real HALF_RATE = 15.12e6;
  localparam real PI = 3.14159265358979;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Test mode and generated stimulus
  string  mode;
  string  gen_dir;
  string  seeds_base;
  int     max_cycles;
  int     max_frames;
  int     gen_degree;
  int     gen_taps;
  int     gen_base;
  int     gen_pre;
  int     gen_post;
  int     table_state;
  int     table_shift;
  int     gen_lead;
  real    gen_cfo;
  real    gen_sco;
  real    gen_timing;
  int     sample_count;
  int     sample_re       [ANT] [MAX_SAMPLES];
  int     sample_im       [ANT] [MAX_SAMPLES];
  longint head_tx         [  $];
  int     checks;
  int     failures;
  int     expected_checks;

  // Signed values for the vector files
  function automatic int wide(logic signed [CORR_ACC_W-1:0] value);
    return int'(value);
  endfunction

  function automatic longint long_value(logic signed [31:0] value);
    return longint'(value);
  endfunction

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      $display("CHECK FAILED: %s", what);
    end else begin
      $display("check ok: %s", what);
    end
  endtask

  task automatic read_stimulus();
    int     fd;
    int     code;
    string  line;
    string  key;
    real    value;
    int     frame;
    int     phase;
    int     shift;
    longint t0;
    int     re;
    int     im;
    int     values;

    fd = $fopen({gen_dir, "/config.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/config.txt", gen_dir);
    code = $fgets(line, fd);
    code = $fscanf(fd, "%d %d %d %d %d", gen_degree, gen_taps, gen_base, gen_pre, gen_post);
    $fclose(fd);

    fd = $fopen({gen_dir, "/phases.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/phases.txt", gen_dir);
    code = $fgets(line, fd);
    code = $fscanf(fd, "%d %d %d", phase, table_state, table_shift);
    $fclose(fd);

    fd = $fopen({gen_dir, "/params.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/params.txt", gen_dir);
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%s %f", key, value) == 2) begin
        if (key == "lead") gen_lead = int'(value);
        if (key == "cfo_hz") gen_cfo = value;
        if (key == "sco_ppm") gen_sco = value;
        if (key == "timing") gen_timing = value;
      end
    end
    $fclose(fd);

    fd = $fopen({gen_dir, "/frames.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/frames.txt", gen_dir);
    code = $fgets(line, fd);
    while ($fscanf(
        fd, "%d %d %d %d", frame, phase, shift, t0
    ) == 4) begin
      head_tx.push_back(t0);
    end
    $fclose(fd);

    fd = $fopen({gen_dir, "/sym.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/sym.txt", gen_dir);
    code         = $fgets(line, fd);
    sample_count = 0;
    values       = 2;
    while ((sample_count < MAX_SAMPLES) && (values == 2)) begin
      for (int a = 0; a < ANT; a++) begin
        values                     = $fscanf(fd, "%d %d", re, im);
        sample_re[a][sample_count] = re;
        sample_im[a][sample_count] = im;
      end
      if (values == 2) sample_count++;
    end
    $fclose(fd);
    $display("stimulus: %0d samples, %0d heads, cfo %.1f Hz, sco %.1f ppm", sample_count,
             head_tx.size(), gen_cfo, gen_sco);
  endtask

  // Configuration
  hfs_acq_cfg_t acq_cfg;
  hfs_trk_cfg_t trk_cfg;

  task automatic set_config();
    int taps_override;
    int window;
    acq_cfg               = '0;
    acq_cfg.mode.degree   = PN_DEG_W'(gen_degree);
    acq_cfg.mode.pre_len  = AMBLE_W'(gen_pre);
    acq_cfg.mode.post_len = AMBLE_W'(gen_post);
    acq_cfg.pn_taps       = PN_MAX_DEG'(gen_taps);
    if ($value$plusargs("taps=%d", taps_override)) acq_cfg.pn_taps = PN_MAX_DEG'(taps_override);
    acq_cfg.pn_base            = PN_MAX_DEG'(gen_base);
    acq_cfg.phase_count        = 1;
    acq_cfg.margin             = 40;
    acq_cfg.settle_syms        = 100;
    acq_cfg.coarse_bypass      = 1'b0;
    acq_cfg.coarse_d1          = 10;
    acq_cfg.coarse_d2          = 50;
    acq_cfg.coarse_avg         = 1;
    acq_cfg.wrap_dist          = 1000;
    acq_cfg.search_eta         = 64;
    acq_cfg.search_adapt_shift = 2;
    acq_cfg.search_timeout     = 4;
    acq_cfg.confirm_count      = 1;
    if (!$value$plusargs("bsw=%d", window)) window = 8;
    acq_cfg.bsw = HEAD_LEN_W'(window);
    if (!$value$plusargs("fsw=%d", window)) window = 24;
    acq_cfg.fsw           = HEAD_LEN_W'(window);
    acq_cfg.switch_margin = 64;
    acq_cfg.switch_frames = 3;
    acq_cfg.path_thr      = 32;
    acq_cfg.thr_floor     = 16;
    acq_cfg.thr_avg_shift = 2;
    acq_cfg.loss_count    = 3;
    acq_cfg.reacq_limit   = 2;
    if ($value$plusargs("alias_heads=%d", window)) acq_cfg.alias_heads = 3'(window);
    if ($value$plusargs("alias_exit=%d", window)) acq_cfg.alias_exit = 4'(window);

    trk_cfg               = '0;
    trk_cfg.fine_enable   = 1'b1;
    trk_cfg.timing_enable = 1'b1;
    trk_cfg.dpll_shift    = 1;
    trk_cfg.kp_shift      = 1;
    trk_cfg.ki_shift      = 14;
    trk_cfg.apply_offset  = 64;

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

  // Devices under test
  logic                         sym_valid;
  hfs_sym_meta_t                sym_meta;
  hfs_cplx_t          [ANT-1:0] sym;
  logic                         off_valid;
  hfs_cplx_t          [ANT-1:0] off;
  hfs_cplx_t          [ANT-1:0] off_sent;
  logic                         corr_req_valid;
  logic                         corr_req_ready;
  hfs_corr_req_t                corr_req;
  logic                         corr_flush;
  logic                         corr_rsp_valid;
  hfs_corr_rsp_t                corr_rsp;
  hfs_acc_t           [ANT-1:0] corr_value;
  logic                         corr_busy;
  logic                         corr_overrun;
  hfs_tbl_rd_t                  tbl_rd;
  hfs_tbl_rsp_t                 tbl_rsp;
  logic                         coarse_valid;
  hfs_coarse_meas_t             coarse;
  logic                         coarse_done;
  hfs_coarse_result_t           coarse_result;
  logic                         peak_valid;
  hfs_peak_t                    peak;
  logic                         frame_valid;
  hfs_frame_event_t             frame_event;
  hfs_acq_status_t              acq_status;
  logic                         lock_gained;
  logic                         lock_lost;
  logic                         boundary_move;
  logic                         trk_busy;
  logic                         cnco_valid;
  hfs_cnco_upd_t                cnco_upd;
  logic                         tnco_valid;
  hfs_tnco_upd_t                tnco_upd;
  hfs_trk_status_t              trk_status;
  logic                         deadline_miss;
  logic                         deadline_error;

  always_comb begin
    tbl_rsp       = '0;
    tbl_rsp.state = PN_MAX_DEG'(table_state);
    tbl_rsp.shift = PN_LEN_W'(table_shift);
  end

  hfs_corr #(
      .CFG(CFG)
  ) u_corr (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (acq_cfg),
      .sym_valid(sym_valid),
      .sym_meta (sym_meta),
      .sym      (sym),
      .off_valid(off_valid),
      .off      (off),
      .flush    (corr_flush),
      .req_valid(corr_req_valid),
      .req_ready(corr_req_ready),
      .req      (corr_req),
      .rsp_valid(corr_rsp_valid),
      .rsp      (corr_rsp),
      .rsp_value(corr_value),
      .busy     (corr_busy),
      .overrun  (corr_overrun)
  );

  hfs_acq #(
      .CFG(CFG)
  ) u_acq (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (acq_cfg),
      .sym_valid     (sym_valid),
      .sym_meta      (sym_meta),
      .corr_req_valid(corr_req_valid),
      .corr_req_ready(corr_req_ready),
      .corr_req      (corr_req),
      .corr_flush    (corr_flush),
      .corr_rsp_valid(corr_rsp_valid),
      .corr_rsp      (corr_rsp),
      .corr_value    (corr_value),
      .tbl_rd        (tbl_rd),
      .tbl_rsp       (tbl_rsp),
      .slip_rd       (),
      .slip_rsp      ('0),
      .mode_commit   (1'b0),
      .mer_valid     (1'b0),
      .mer_frame     ('0),
      .mer           ('0),
      .coarse_valid  (coarse_valid),
      .coarse        (coarse),
      .coarse_done   (coarse_done),
      .coarse_result (coarse_result),
      .peak_valid    (peak_valid),
      .peak          (peak),
      .frame_valid   (frame_valid),
      .frame_event   (frame_event),
      .status        (acq_status),
      .lock_gained   (lock_gained),
      .lock_lost     (lock_lost),
      .boundary_move (boundary_move),
      .false_lock    (),
      .ident_retry   (),
      .ident_fail    (),
      .long_echo     (),
      .span_echo     (),
      .echo_far      ()
  );

  hfs_trk #(
      .CFG(CFG)
  ) u_trk (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (trk_cfg),
      .tnco_nominal  (TNCO_W'(TNCO_NOMINAL)),
      .sym_valid     (sym_valid),
      .sym_meta      (sym_meta),
      .coarse_valid  (coarse_valid),
      .coarse        (coarse),
      .coarse_done   (coarse_done),
      .coarse_result (coarse_result),
      .peak_valid    (peak_valid),
      .peak          (peak),
      .busy          (trk_busy),
      .cnco_valid    (cnco_valid),
      .cnco_upd      (cnco_upd),
      .tnco_valid    (tnco_valid),
      .tnco_upd      (tnco_upd),
      .status        (trk_status),
      .deadline_miss (deadline_miss),
      .deadline_error(deadline_error)
  );

  // Behavioural NCOs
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
  int              late_updates;
  int              sym_index;

  function automatic real sinc_weight(real x);
    real window;
    if (x == 0.0) return 1.0;
    window = 0.5 + 0.5 * $cos(PI * x / real'(SINC_HALF + 1));
    return window * $sin(PI * x) / (PI * x);
  endfunction

  // Interpolated and derotated symbol at the present NCO state
  task automatic make_symbol(input int antenna, output hfs_cplx_t value);
    make_sample(antenna, timing_pos, carrier_phase, value);
  endtask

  task automatic make_sample(input int antenna, input real pos, input longint phase,
                             output hfs_cplx_t value);
    int  base;
    real frac;
    real acc_re;
    real acc_im;
    real angle;
    real out_re;
    real out_im;
    base   = int'($floor(pos));
    frac   = pos - real'(base);
    acc_re = 0.0;
    acc_im = 0.0;
    for (int k = -int'(SINC_HALF) + 1; k <= int'(SINC_HALF); k++) begin
      int  index = base + k;
      real weight = sinc_weight(frac - real'(k));
      if (index >= 0 && index < sample_count) begin
        acc_re += weight * real'(sample_re[antenna][index]);
        acc_im += weight * real'(sample_im[antenna][index]);
      end
    end
    angle    = 2.0 * PI * real'(phase) / 4294967296.0;
    out_re   = acc_re * $cos(angle) - acc_im * $sin(angle);
    out_im   = acc_re * $sin(angle) + acc_im * $cos(angle);
    value.re = IQ_W'(clip16(out_re));
    value.im = IQ_W'(clip16(out_im));
  endtask

  function automatic int clip16(real v);
    int q = int'(v);
    if (q > 32767) return 32767;
    if (q < -32768) return -32768;
    return q;
  endfunction

  // Advance both NCOs to symbol sym_index
  real    off_pos;
  longint off_phase;

  task automatic advance_ncos();
    longint first_half;
    longint second_half;
    real    step_symbols;
    first_half = carrier_freq;
    off_phase  = (carrier_phase - longint'(first_half)) & 64'hFFFF_FFFF;
    if (carrier_pending && (carrier_apply == sym_index)) begin
      carrier_freq    = carrier_next_freq;
      carrier_pending = 0;
    end
    second_half   = carrier_freq;
    carrier_phase = (carrier_phase - longint'(first_half) - longint'(second_half)) & 64'hFFFF_FFFF;

    step_symbols  = 0.0;
    first_half    = timing_rate;
    if (timing_pending && (timing_apply == sym_index)) begin
      timing_rate    = timing_next_rate;
      step_symbols   = real'(timing_next_step) / 2147483648.0;
      timing_pending = 0;
    end
    off_pos = timing_pos + real'(first_half) / (2.0 * real'(TNCO_NOMINAL));
    timing_pos += (real'(first_half) + real'(timing_rate)) / (2.0 * real'(TNCO_NOMINAL))
        + step_symbols;
  endtask

  always @(posedge clk) begin
    if (cnco_valid) begin
      if (longint'(cnco_upd.apply_at) <= sym_index) late_updates++;
      carrier_next_freq = longint'($signed(cnco_upd.freq));
      carrier_apply     = longint'(cnco_upd.apply_at);
      carrier_pending   = 1;
    end
    if (tnco_valid) begin
      if (longint'(tnco_upd.apply_at) <= sym_index) late_updates++;
      timing_next_rate = longint'(tnco_upd.rate);
      timing_next_step = longint'($signed(tnco_upd.phase_step));
      timing_apply     = longint'(tnco_upd.apply_at);
      timing_pending   = 1;
    end
  end

  // Vector files
  int    fd_sym;
  int    fd_rsp;
  int    fd_frame;
  int    fd_trace;
  int    fd_cnco;
  int    fd_tnco;
  int    fd_trk_in;
  int    fd_miss;
  int    req_seq;
  int    req_open    [$];
  string req_text    [$];
  bit    req_flushed [$];
  int    measure_seq;
  int    last_engine;
  int    req_lag;
  int    rsp_lag;
  int    rsp_re;
  int    rsp_im;

  task automatic open_vectors();
    int fd;
    fd = $fopen("trk_cfg.txt", "w");
    $fwrite(fd, "# fine_enable timing_enable dpll_shift kp_shift ki_shift nco_hold");
    $fdisplay(fd, " nco_hold_freq apply_offset tnco_nominal");
    $fdisplay(fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d", trk_cfg.fine_enable, trk_cfg.timing_enable,
              trk_cfg.dpll_shift, trk_cfg.kp_shift, trk_cfg.ki_shift, trk_cfg.nco_hold, long_value(
              trk_cfg.nco_hold_freq), trk_cfg.apply_offset, TNCO_NOMINAL);
    $fclose(fd);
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
    fd = $fopen("cfg.txt", "w");
    $fdisplay(fd, "# degree pre_len post_len pn_taps pn_base margin antennas");
    $fdisplay(fd, "%0d %0d %0d %0d %0d %0d %0d", acq_cfg.mode.degree, acq_cfg.mode.pre_len,
              acq_cfg.mode.post_len, acq_cfg.pn_taps, acq_cfg.pn_base, acq_cfg.margin, ANT);
    $fclose(fd);
    fd_sym = $fopen("sym.txt", "w");
    fd_rsp = $fopen("corr_rsp.txt", "w");
    if (ANT == 2) begin
      $fdisplay(fd_sym, "# idx brk re0 im0 re1 im1 hre0 him0 hre1 him1");
      $fdisplay(fd_rsp, "# seq pass lag frame last energy re0 im0 re1 im1 hre0 him0 hre1 him1");
    end else begin
      $fdisplay(fd_sym, "# idx brk re0 im0 hre0 him0");
      $fdisplay(fd_rsp, "# seq pass lag frame last energy re0 im0 hre0 him0");
    end
    fd_frame = $fopen("frame.txt", "w");
    $fdisplay(fd_frame, "# t0 frame phase locked move discard");
    fd_trace = $fopen("acq_trace.txt", "w");
    $fdisplay(fd_trace, "# idx state");
    fd_cnco = $fopen("cnco.txt", "w");
    $fdisplay(fd_cnco, "# apply_at freq");
    fd_tnco = $fopen("tnco.txt", "w");
    $fdisplay(fd_tnco, "# apply_at rate phase_step");
    fd_trk_in = $fopen("trk_in.txt", "w");
    $fwrite(fd_trk_in, "# seq kind last_idx pair pos pos_next early on_time late delay down");
    $fdisplay(fd_trk_in,
              " re0 im0 re1 im1 nre0 nim0 nre1 nim1 ere0 eim0 ere1 eim1 lre0 lim0 lre1 lim1");
    fd_miss = $fopen("trk_miss.txt", "w");
    $fdisplay(fd_miss, "# seq kind n");
  endtask

  task automatic close_vectors();
    int fd;
    fd = $fopen("corr_req.txt", "w");
    $fdisplay(fd, "# seq pass first lag_first lags delay state frame flushed");
    foreach (req_text[i]) $fdisplay(fd, "%s %0d", req_text[i], req_flushed[i]);
    $fclose(fd);
    $fclose(fd_sym);
    $fclose(fd_rsp);
    $fclose(fd_frame);
    $fclose(fd_trace);
    $fclose(fd_cnco);
    $fclose(fd_tnco);
    $fclose(fd_trk_in);
    $fclose(fd_miss);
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
    if (!rst_n) begin
      foreach (req_open[i]) req_flushed[req_open[i]] = 1;
      req_open.delete();
    end
  end

  // True head position in receiver symbols: the generator's file index of a head
  function automatic real head_file_pos(int k);
    real step;
    step = 1.0 / (1.0 + gen_sco * 1e-6);
    return (real'(head_tx[k]) - gen_timing) / step;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // Correlator requests and beats
      if (corr_rsp_valid) begin
        if (req_open.size() == 0) begin
          failures++;
          $display("CHECK FAILED: correlator beat without an open request");
        end else begin
          rsp_lag = int'(corr_rsp.lag);
          $fwrite(fd_rsp, "%0d %0d %0d %0d %0d %0d", req_open[0], corr_rsp.pass, rsp_lag,
                  corr_rsp.frame, corr_rsp.last, corr_rsp.energy);
          for (int a = 0; a < ANT; a++) begin
            rsp_re = int'(corr_value[a].re);
            rsp_im = int'(corr_value[a].im);
            $fwrite(fd_rsp, " %0d %0d", rsp_re, rsp_im);
          end
          for (int a = 0; a < ANT; a++) begin
            $fwrite(fd_rsp, " %0d %0d", int'(corr_rsp.half[a].re), int'(corr_rsp.half[a].im));
          end
          $fdisplay(fd_rsp, "");
          if (corr_rsp.last) void'(req_open.pop_front());
        end
      end
      if (corr_flush) begin
        foreach (req_open[i]) req_flushed[req_open[i]] = 1;
        req_open.delete();
      end
      if (corr_req_valid && corr_req_ready && !corr_flush) begin
        req_lag = int'(corr_req.lag_first);
        req_text.push_back($sformatf(
                           "%0d %0d %0d %0d %0d %0d %0d %0d",
                           req_seq,
                           corr_req.pass,
                           corr_req.first,
                           req_lag,
                           corr_req.lags,
                           corr_req.delay,
                           corr_req.state,
                           corr_req.frame
                           ));
        req_flushed.push_back(0);
        req_open.push_back(req_seq);
        req_seq++;
      end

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
        $fdisplay(
            fd_frame, "%0d %0d %0d %0d %0d %0d", frame_event.t0, frame_event.frame,
            frame_event.phase, frame_event.locked,
            (frame_event.move == HFS_MOVE_LATE) ? 1 : (frame_event.move == HFS_MOVE_EARLY) ? -1 : 0,
            frame_event.discard);
        event_t0.push_back(longint'(frame_event.t0) + longint'(index_base));
        if (seed_first_t0 < 0) seed_first_t0 = int'(frame_event.t0);
        if (reset_done) events_after_reset++;
        else events_before_reset++;
      end

      // Peak reports and the metric
      if (peak_valid && peak.alias_pair) begin
        $display("alias report at %0d first %0d last %0d", peak.pos, peak.pair, peak.alias_last);
        $fdisplay(
            fd_trk_in,
            "%0d 3 %0d %0d %0d %0d %0d 0 %0d 0 %0d %0d %0d %0d %0d %0d %0d %0d %0d 0 0 0 0 0 0 0 0",
            measure_seq, peak.last_idx, peak.pair, peak.pos, peak.pos_next, peak.frame_len,
            peak.head_len, peak.alias_last, wide(peak.value[0].re), wide(peak.value[0].im), wide(
            peak.value[1].re), wide(peak.value[1].im), wide(peak.value_next[0].re), wide(
            peak.value_next[0].im), wide(peak.value_next[1].re), wide(peak.value_next[1].im));
      end else if (peak_valid) begin
        real metric;
        metric = real'(acq_status.peak_r2) * 65536.0 /
            (real'((1 << gen_degree) - 1) * real'(acq_status.window_energy));
        metric_sum += metric;
        metric_count++;
        $display("peak at %0d pair %0d metric %.4f", peak.pos, peak.pair, metric);
        $fdisplay(
            fd_trk_in,
            "%0d 2 %0d %0d %0d %0d %0d %0d %0d 0 0 %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
            measure_seq, peak.last_idx, peak.pair, peak.pos, peak.pos_next, peak.early,
            peak.on_time, peak.late, wide(peak.value[0].re), wide(peak.value[0].im), wide(
            peak.value[1].re), wide(peak.value[1].im), wide(peak.value_next[0].re), wide(
            peak.value_next[0].im), wide(peak.value_next[1].re), wide(peak.value_next[1].im), wide(
            peak.value_early[0].re), wide(peak.value_early[0].im), wide(peak.value_early[1].re),
            wide(peak.value_early[1].im), wide(peak.value_late[0].re), wide(peak.value_late[0].im),
            wide(peak.value_late[1].re), wide(peak.value_late[1].im));
      end
      if (peak_valid) begin
        measure_seq++;
      end
      if (coarse_valid) begin
        $display("coarse measurement D=%0d wrap %0d sum %0d %0d peak at %0d", coarse.delay,
                 coarse.wrap, long_value(coarse.re), long_value(coarse.im), u_acq.best_pos);
        $fdisplay(fd_trk_in, "%0d %0d %0d 0 0 0 0 0 0 %0d %0d %0d %0d 0 0 0 0 0 0 0 0 0 0 0 0 0 0",
                  measure_seq, coarse.wrap ? 1 : 0, coarse.last_idx, coarse.delay, coarse.down,
                  long_value(coarse.re), long_value(coarse.im));
        measure_seq++;
      end

      // NCO updates
      if (cnco_valid) begin
        real residual;
        $fdisplay(fd_cnco, "%0d %0d", cnco_upd.apply_at, long_value(cnco_upd.freq));
        residual = gen_cfo - real'($signed(cnco_upd.freq)) * HALF_RATE / 4294967296.0;
        $display("carrier update at %0d: residual %.2f Hz", cnco_upd.apply_at, residual);
        if (acq_status.state == HFS_ACQ_LOCKED) residual_hz.push_back(residual);
        cnco_updates++;
      end
      if (tnco_valid) begin
        $fdisplay(fd_tnco, "%0d %0d %0d", tnco_upd.apply_at, tnco_upd.rate, long_value(
                  TNCO_W'(tnco_upd.phase_step)));
      end
      if (coarse_done) begin
        $display("coarse result angle %0d apply %0d skipped %0d", $signed(coarse_result.angle),
                 coarse_result.apply_at, coarse_result.skipped);
      end
      if (deadline_miss) begin
        $fdisplay(fd_miss, "%0d %0d %0d", measure_seq - 1, (last_engine == 6) ? 0 : 1, sym_index);
        miss_count++;
      end
      last_engine = int'(u_trk.engine);
    end
  end

  longint event_t0     [$];
  real    event_offsets[$];

  task automatic check_event(longint t0);
    real best;
    best = 1e9;
    foreach (head_tx[k]) begin
      real distance = real'(t0) - receiver_pos(head_file_pos(k));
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

  // Receiver symbol index of a file position, from the NCO track
  real track_pos[$];

  function automatic real receiver_pos(real file_pos);
    for (int n = 1; n < track_pos.size(); n++) begin
      if (track_pos[n] >= file_pos) begin
        return real'(n - 1) + (file_pos - track_pos[n-1]) / (track_pos[n] - track_pos[n-1]);
      end
    end
    return 1e9;
  endfunction

  // Stimulus and end of test
  int  symbols_to_run;
  real metric_mean;
  real metric_theory;
  real rms;
  int  accumulate;
  int  sample_out_re;
  int  sample_out_im;

  initial begin
    sym_valid          = 1'b0;
    off_valid          = 1'b0;
    sym_meta           = '0;
    sym                = '0;
    checks             = 0;
    failures           = 0;
    req_seq            = 0;
    measure_seq        = 0;
    late_updates       = 0;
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
    last_engine        = 0;
    carrier_phase      = 0;
    carrier_freq       = 0;
    carrier_pending    = 0;
    timing_rate        = longint'(TNCO_NOMINAL);
    timing_pending     = 0;
    timing_pos         = 0.0;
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
    read_stimulus();
    set_config();
    frame_len      = gen_pre + gen_post + (1 << gen_degree) - 1 + int'(BODY_LEN);
    symbols_to_run = max_frames * frame_len;
    if (symbols_to_run > sample_count - 64) symbols_to_run = sample_count - 64;
    if (mode == "seeds") symbols_to_run = 20 * 12 * frame_len;
    max_cycles = symbols_to_run * 52 + 10000;
    open_vectors();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Symbols every 50 or 51 cycles, 50.79 on average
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

  // Cycle watchdog
  initial begin
    static int cycles = 0;
    wait (max_cycles > 0);
    while (cycles < max_cycles + 20000) begin
      @(posedge clk);
      cycles++;
    end
    $display("RESULT: FAIL watchdog after %0d cycles", cycles);
    close_vectors();
    $finish;
  end

  task automatic wait_symbol();
    accumulate += 5079;
    repeat (accumulate / 100 - 1) @(posedge clk);
    accumulate = accumulate % 100;
  endtask

  task automatic deliver_symbol();
    hfs_cplx_t value;
    advance_ncos();
    track_pos.push_back(timing_pos);
    for (int a = 0; a < ANT; a++) begin
      make_sample(a, off_pos, off_phase, value);
      off[a] <= value;
      off_sent[a] = value;
    end
    off_valid <= 1'b1;
    @(posedge clk);
    off_valid    <= 1'b0;
    sym_valid    <= 1'b1;
    sym_meta.idx <= SYM_IDX_W'(sym_index);
    sym_meta.brk <= (sym_index == break_at);
    $fwrite(fd_sym, "%0d %0d", sym_index, (sym_index == break_at) ? 1 : 0);
    for (int a = 0; a < ANT; a++) begin
      make_symbol(a, value);
      sym[a] <= value;
      sample_out_re = int'(value.re);
      sample_out_im = int'(value.im);
      $fwrite(fd_sym, " %0d %0d", sample_out_re, sample_out_im);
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
      gen_dir = $sformatf("%s/s%0d", seeds_base, k);
      head_tx.delete();
      read_stimulus();
      timing_pos = 0.0;
      core_reset();
      seed_first_t0 = -1;
      while ((sym_index < 12 * frame_len) && (sym_index < sample_count - 64)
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
    carrier_phase   = 0;
    carrier_freq    = 0;
    carrier_pending = 0;
    timing_rate     = longint'(TNCO_NOMINAL);
    timing_pending  = 0;
    index_base += sym_index;
    sym_index  = 0;
    reset_done = 1;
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
             1e6 * real'(trk_status.sco) / real'(TNCO_NOMINAL), gen_sco);
    check(!corr_overrun, "correlator ring never overrun");
    check(late_updates == 0, "no NCO update arrived after its symbol");
    expected_checks = 2;

    if (mode == "acquire") begin
      check(locked_events >= 3, "locked with at least three frame events");
      check(real'(first_locked_t0) < 10.4 * real'(frame_len),
            "first locked head within 10.4 frames, leaving 1.6 for processing");
      check(bad_boundary == 0, "every frame event within one symbol of the true head");
      check(bad_spacing == 0, "consecutive frame events one frame plus at most one apart");
      check(!deadline_error, "no deadline miss");
      check(residual_hz.size() > 0 && (residual_hz[$] < 900.0 && residual_hz[$] > -900.0),
            "residual carrier offset inside the fine range");
      check(
          search_cycles > 0 && real'(search_busy_cycles) / real'(search_cycles) <
            ((gen_degree == 8) ? 0.25 : 0.46),
          "search occupancy within the budget (23% at L = 255, 44% at L = 511)");
      check(last_offsets_within(0.1), "last four locked heads sampled within 0.1 symbol");
      expected_checks += 8;
    end else if (mode == "fade") begin
      $display("lock lost %0d times, path level %0d at the end", lock_losses, u_acq.path_level);
      check(locked_events >= 10, "locked through the fading run");
      check(lock_losses == 0, "the lock held while the path faded");
      check(bad_boundary == 0, "every frame event within one symbol of the true head");
      expected_checks += 3;
    end else if (mode == "unconfigured") begin
      check(req_seq == 0, "no correlator request with zero coarse delays");
      check(acq_status.state == HFS_ACQ_SETTLE, "acquisition held in settle");
      expected_checks += 2;
    end else if (mode == "seeds") begin
      $display("%0d of %0d seeds locked by 10.4 frames", seeds_in_time, seed_count);
      check(seeds_in_time >= seed_count - seed_count / 20,
            "first locked head within 10.4 frames in 19 of 20 seeds");
      expected_checks += 1;
    end else if (mode == "reset") begin
      check(events_before_reset >= 2, "locked before the reset");
      check(events_after_reset >= 2, "locked again after the reset");
      check(bad_boundary == 0, "every frame event within one symbol of the true head");
      check(bad_spacing == 0, "consecutive frame events one frame plus at most one apart");
      expected_checks += 4;
    end else if (mode == "break") begin
      check(lock_losses == 1, "the stream break dropped the lock once");
      check(state_entries[HFS_ACQ_SETTLE] >= 1, "the break restarted from AGC settle");
      check(events_after_break >= 2, "locked again after the break");
      check(discard_events == 1, "exactly the first event after the break marks discard");
      check(bad_boundary == 0, "every frame event within one symbol of the true head");
      expected_checks += 5;
    end else if (mode == "prepath") begin
      check(locked_events >= 3, "locked on the two-path channel");
      check(bad_boundary == 0, "every frame event within one symbol of the earliest path");
      check(bad_spacing == 0, "consecutive frame events one frame plus at most one apart");
      check(acq_status.main_path == LAG_W'(100), "reference path on the stronger later path");
      expected_checks += 4;
    end else if (mode == "wrap") begin
      check(locked_events >= 2, "locked after trying the wrap candidates");
      check(bad_boundary == 0, "every frame event within one symbol of the true head");
      check(longest_state < 8 * frame_len, "no state held for eight frames");
      check(residual_hz.size() > 0 && (residual_hz[$] < 900.0 && residual_hz[$] > -900.0),
            "residual carrier offset inside the fine range");
      expected_checks += 4;
    end else if (mode == "timeout") begin
      check(locked_events == 0, "no lock on a foreign polynomial");
      check(state_entries[HFS_ACQ_SEARCH] >= 2, "code search entered at least twice");
      check(state_entries[HFS_ACQ_COARSE1] >= 2, "search timeout returned to coarse stage 1");
      check(longest_state < 8 * frame_len, "no state held for eight frames");
      expected_checks += 4;
    end else if (mode == "metric") begin
      real x;
      metric_mean = metric_sum / real'((metric_count > 0) ? metric_count : 1);
      x = PI * gen_cfo / SYMBOL_RATE;
      metric_theory = $sin(x * real'((1 << gen_degree) - 1)) /
          (real'((1 << gen_degree) - 1) * $sin(x));
      $display("metric mean %.5f (%.3f dB) over %0d peaks, theory %.3f dB", metric_mean,
               10.0 * $log10(metric_mean), metric_count, 20.0 * $log10(metric_theory));
      check(metric_count >= 8, "at least eight peaks measured");
      check((10.0 * $log10(metric_mean) - 20.0 * $log10(metric_theory) < 0.5) && (10.0 * $log10(
            metric_mean) - 20.0 * $log10(metric_theory) > -0.5),
            "metric mean within 0.5 dB of the sinc ratio");
      expected_checks += 2;
    end else if (mode == "deadline") begin
      check(deadline_error, "sticky deadline error raised");
      check(miss_count >= 2, "every late update skipped and counted");
      check(cnco_updates == 0, "no carrier update issued");
      check(trk_status.cfo == 0, "carrier word unchanged");
      expected_checks += 4;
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
      check(!deadline_error, "no deadline miss");
      check(residual_hz.size() >= 20, "at least twenty locked carrier updates");
      check(rms <= 3.0, "residual carrier offset at most 3 Hz RMS");
      expected_checks += 3;
    end else begin
      check(0, {"unknown mode ", mode});
      expected_checks += 1;
    end

    if (failures == 0 && checks == expected_checks) begin
      $display("RESULT: PASS (%0d checks)", checks);
    end else begin
      $display("RESULT: FAIL (%0d of %0d checks failed, %0d expected)", failures, checks,
               expected_checks);
    end
    $finish;
  endtask

endmodule
