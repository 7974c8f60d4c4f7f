// Testbench of the acquisition controller: rotating heads, false lock and mode commits
module tb_acq;
  import hfs_pkg::*;

  localparam hfs_cfg_t CFG = HFS_CFG_SMALL;
  localparam int unsigned ANT = CFG.antennas;
  localparam int unsigned MAX_SAMPLES = 240000;
  localparam int unsigned MAX_PHASES = 256;
  localparam int unsigned SINC_HALF = 12;
  localparam longint unsigned TNCO_NOMINAL = 64'd2158843244;
  localparam real HALF_RATE = 15.12e6;
  localparam real PI = 3.14159265358979;
  localparam int unsigned MER_GOOD = 6000;
  localparam int unsigned MER_BAD = 400;
  localparam int unsigned MER_FLOOR = 2000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Test mode and generated stimulus
  string  mode;
  string  gen_dir;
  int     max_cycles;
  int     max_frames;
  int     gen_degree;
  int     gen_taps;
  int     gen_base;
  int     gen_pre;
  int     gen_post;
  int     gen_phases;
  int     table_state     [ MAX_PHASES];
  int     table_shift     [ MAX_PHASES];
  int     gen_lead;
  real    gen_cfo;
  real    gen_sco;
  real    gen_timing;
  int     sample_count;
  int     sample_re       [MAX_SAMPLES];
  int     sample_im       [MAX_SAMPLES];
  longint head_tx         [          $];
  int     head_phase      [          $];
  int     checks;
  int     failures;
  int     expected_checks;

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
    int     state;
    int     shift;
    longint t0;
    int     re;
    int     im;

    fd = $fopen({gen_dir, "/config.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/config.txt", gen_dir);
    code = $fgets(line, fd);
    code = $fscanf(fd, "%d %d %d %d %d %d", gen_degree, gen_taps, gen_base, gen_pre, gen_post,
                   gen_phases);
    $fclose(fd);

    fd = $fopen({gen_dir, "/phases.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/phases.txt", gen_dir);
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
      head_phase.push_back(phase);
    end
    $fclose(fd);

    fd = $fopen({gen_dir, "/sym.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/sym.txt", gen_dir);
    code         = $fgets(line, fd);
    sample_count = 0;
    while ((sample_count < MAX_SAMPLES) && ($fscanf(
        fd, "%d %d", re, im
    ) == 2)) begin
      sample_re[sample_count] = re;
      sample_im[sample_count] = im;
      sample_count++;
    end
    $fclose(fd);
    $display("stimulus: %0d samples, %0d heads, %0d phases, cfo %.1f Hz, sco %.1f ppm",
             sample_count, head_tx.size(), gen_phases, gen_cfo, gen_sco);
  endtask

  // Configuration
  hfs_acq_cfg_t acq_cfg;
  hfs_trk_cfg_t trk_cfg;

  task automatic set_config();
    int value;
    acq_cfg                    = '0;
    acq_cfg.mode.degree        = PN_DEG_W'(gen_degree);
    acq_cfg.mode.pre_len       = AMBLE_W'(gen_pre);
    acq_cfg.mode.post_len      = AMBLE_W'(gen_post);
    acq_cfg.pn_taps            = PN_MAX_DEG'(gen_taps);
    acq_cfg.pn_base            = PN_MAX_DEG'(gen_base);
    acq_cfg.phase_count        = PHASE_COUNT_W'(gen_phases);
    acq_cfg.margin             = 40;
    acq_cfg.settle_syms        = 100;
    acq_cfg.coarse_d1          = 10;
    acq_cfg.coarse_d2          = 50;
    acq_cfg.coarse_avg         = 1;
    acq_cfg.wrap_dist          = 1000;
    acq_cfg.search_eta         = 64;
    acq_cfg.search_adapt_shift = 2;
    acq_cfg.search_timeout     = 4;
    acq_cfg.confirm_count      = 1;
    acq_cfg.bsw                = 8;
    acq_cfg.fsw                = 24;
    acq_cfg.switch_margin      = 64;
    acq_cfg.switch_frames      = 3;
    acq_cfg.path_thr           = 32;
    acq_cfg.thr_floor          = 16;
    acq_cfg.thr_avg_shift      = 2;
    acq_cfg.loss_count         = 3;
    acq_cfg.reacq_limit        = 2;
    if ($value$plusargs("alias_heads=%d", value)) acq_cfg.alias_heads = 3'(value);
    if ($value$plusargs("alias_exit=%d", value)) acq_cfg.alias_exit = 4'(value);
    if ($value$plusargs("ident_retries=%d", value)) acq_cfg.ident_retries = 4'(value);
    if ($value$plusargs("search_timeout=%d", value)) acq_cfg.search_timeout = 8'(value);
    if ($value$plusargs("loss_count=%d", value)) acq_cfg.loss_count = 8'(value);
    if ($value$plusargs("mer_frames=%d", value)) begin
      acq_cfg.mer_frames = 8'(value);
      acq_cfg.mer_floor  = MER_W'(MER_FLOOR);
    end

    trk_cfg               = '0;
    trk_cfg.fine_enable   = 1'b1;
    trk_cfg.timing_enable = 1'b1;
    trk_cfg.dpll_shift    = 1;
    trk_cfg.kp_shift      = 1;
    trk_cfg.ki_shift      = 14;
    trk_cfg.apply_offset  = 64;
  endtask

  // Devices under test
  logic                         sym_valid;
  hfs_sym_meta_t                sym_meta;
  hfs_cplx_t          [ANT-1:0] sym;
  logic                         off_valid;
  hfs_cplx_t          [ANT-1:0] off;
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
  hfs_slip_rd_t                 slip_rd;
  hfs_slip_rsp_t                slip_rsp;
  logic                         mode_commit;
  logic                         mer_valid;
  logic               [   15:0] mer_frame;
  logic               [   15:0] mer;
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
  logic                         false_lock;
  logic                         ident_retry;
  logic                         ident_fail;
  logic                         trk_busy;
  logic                         cnco_valid;
  hfs_cnco_upd_t                cnco_upd;
  logic                         tnco_valid;
  hfs_tnco_upd_t                tnco_upd;
  hfs_trk_status_t              trk_status;
  logic                         deadline_miss;
  logic                         deadline_error;

  // Phase table and slip map as hfs_regs builds them, read one cycle after the address
  hfs_slip_rsp_t                slip_map       [PN_MAX_LEN];

  task automatic build_slip_map();
    int len;
    len = (1 << gen_degree) - 1;
    foreach (slip_map[d]) slip_map[d] = '0;
    for (int i = 0; i < gen_phases; i++) begin
      int next = (i + 1) % gen_phases;
      int diff = ((table_shift[next] - table_shift[i]) % len + len) % len;
      if (slip_map[diff].hit) begin
        slip_map[diff].ambiguous = 1'b1;
      end else begin
        slip_map[diff].hit   = 1'b1;
        slip_map[diff].index = PHASE_IDX_W'(next);
      end
    end
  endtask

  always_ff @(posedge clk) begin
    tbl_rsp.state <= PN_MAX_DEG'(table_state[tbl_rd.index]);
    tbl_rsp.shift <= PN_LEN_W'(table_shift[tbl_rd.index]);
    slip_rsp <= (slip_rd.diff < PN_LEN_W'((1 << gen_degree) - 1)) ? slip_map[slip_rd.diff] : '0;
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
      .slip_rd       (slip_rd),
      .slip_rsp      (slip_rsp),
      .mode_commit   (mode_commit),
      .mer_valid     (mer_valid),
      .mer_frame     (mer_frame),
      .mer           (mer),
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
      .false_lock    (false_lock),
      .ident_retry   (ident_retry),
      .ident_fail    (ident_fail),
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

  function automatic int clip16(real v);
    int q = int'(v);
    if (q > 32767) return 32767;
    if (q < -32768) return -32768;
    return q;
  endfunction

  // Interpolated and derotated symbol at the present NCO state
  task automatic make_symbol(output hfs_cplx_t value);
    make_sample(timing_pos, carrier_phase, value);
  endtask

  task automatic make_sample(input real pos, input longint phase, output hfs_cplx_t value);
    int  base;
    real frac;
    real acc_re;
    real acc_im;
    real angle;
    base   = int'($floor(pos));
    frac   = pos - real'(base);
    acc_re = 0.0;
    acc_im = 0.0;
    for (int k = -int'(SINC_HALF) + 1; k <= int'(SINC_HALF); k++) begin
      int  index = base + k;
      real weight = sinc_weight(frac - real'(k));
      if (index >= 0 && index < sample_count) begin
        acc_re += weight * real'(sample_re[index]);
        acc_im += weight * real'(sample_im[index]);
      end
    end
    angle    = 2.0 * PI * real'(phase) / 4294967296.0;
    value.re = IQ_W'(clip16(acc_re * $cos(angle) - acc_im * $sin(angle)));
    value.im = IQ_W'(clip16(acc_re * $sin(angle) + acc_im * $cos(angle)));
  endtask

  // Advance both NCOs to symbol sym_index, and to the off-time sample half a symbol before it
  real    off_pos;
  longint off_phase;

  task automatic advance_ncos();
    longint first_half;
    real    step_symbols;
    first_half = carrier_freq;
    off_phase  = (carrier_phase - longint'(first_half)) & 64'hFFFF_FFFF;
    if (carrier_pending && (carrier_apply == sym_index)) begin
      carrier_freq    = carrier_next_freq;
      carrier_pending = 0;
    end
    carrier_phase = (carrier_phase - longint'(first_half) - longint'(carrier_freq)) & 64'hFFFF_FFFF;

    step_symbols = 0.0;
    first_half = timing_rate;
    if (timing_pending && (timing_apply == sym_index)) begin
      timing_rate    = timing_next_rate;
      step_symbols   = real'(timing_next_step) / 2147483648.0;
      timing_pending = 0;
    end
    off_pos = timing_pos + real'(first_half) / (2.0 * real'(TNCO_NOMINAL));
    timing_pos += (real'(first_half) + real'(timing_rate)) / (2.0 * real'(TNCO_NOMINAL))
        + step_symbols;
  endtask

  function automatic real residual_now();
    return gen_cfo - real'(carrier_freq) * HALF_RATE / 4294967296.0;
  endfunction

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

  // Vector files for the correlator and acquisition checkers
  int    fd_sym;
  int    fd_rsp;
  int    fd_frame;
  int    fd_trk_in;
  int    req_seq;
  int    req_open    [$];
  string req_text    [$];
  bit    req_flushed [$];
  int    measure_seq;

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
    fd = $fopen("cfg.txt", "w");
    $fdisplay(fd, "# degree pre_len post_len pn_taps pn_base margin antennas");
    $fdisplay(fd, "%0d %0d %0d %0d %0d %0d %0d", acq_cfg.mode.degree, acq_cfg.mode.pre_len,
              acq_cfg.mode.post_len, acq_cfg.pn_taps, acq_cfg.pn_base, acq_cfg.margin, ANT);
    $fclose(fd);
    fd = $fopen("phases.txt", "w");
    $fdisplay(fd, "# index state shift");
    for (int k = 0; k < gen_phases; k++) begin
      $fdisplay(fd, "%0d %0d %0d", k, table_state[k], table_shift[k]);
    end
    $fclose(fd);
    fd_sym = $fopen("sym.txt", "w");
    $fdisplay(fd_sym, "# idx brk re0 im0 hre0 him0");
    fd_rsp = $fopen("corr_rsp.txt", "w");
    $fdisplay(fd_rsp, "# seq pass lag frame last energy re0 im0 hre0 him0");
    fd_frame = $fopen("frame.txt", "w");
    $fdisplay(fd_frame, "# t0 frame phase locked move discard");
    fd_trk_in = $fopen("trk_in.txt", "w");
    $fwrite(fd_trk_in, "# seq kind last_idx pair pos pos_next early on_time late delay down");
    $fdisplay(fd_trk_in,
              " re0 im0 re1 im1 nre0 nim0 nre1 nim1 ere0 eim0 ere1 eim1 lre0 lim0 lre1 lim1");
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

  event_t         events              [$];
  int             state_entries       [8];
  int             coarse_after_commit;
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
  int             frame_len;
  int             mer_pending         [$];
  real            mer_residual        [$];
  real            worst_carrier;
  longint         lost_at;
  longint         relock_at;
  int             fade_end;

  // A reset of the unit starts the frame index again at 0
  always @(negedge rst_n) next_frame_index = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      // Correlator requests and beats
      if (corr_rsp_valid) begin
        if (req_open.size() == 0) begin
          failures++;
          $display("CHECK FAILED: correlator beat without an open request");
        end else begin
          $fdisplay(fd_rsp, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", req_open[0], corr_rsp.pass,
                    int'(corr_rsp.lag), corr_rsp.frame, corr_rsp.last, corr_rsp.energy,
                    int'(corr_value[0].re), int'(corr_value[0].im), int'(corr_rsp.half[0].re),
                    int'(corr_rsp.half[0].im));
          if (corr_rsp.last) void'(req_open.pop_front());
        end
      end
      if (corr_flush) begin
        foreach (req_open[i]) req_flushed[req_open[i]] = 1;
        req_open.delete();
      end
      if (corr_req_valid && corr_req_ready && !corr_flush) begin
        req_text.push_back($sformatf(
                           "%0d %0d %0d %0d %0d %0d %0d %0d",
                           req_seq,
                           corr_req.pass,
                           corr_req.first,
                           int'(corr_req.lag_first),
                           corr_req.lags,
                           corr_req.delay,
                           corr_req.state,
                           corr_req.frame
                           ));
        req_flushed.push_back(0);
        req_open.push_back(req_seq);
        req_seq++;
      end

      // State trace
      if (acq_status.state != last_state) begin
        $display("symbol %0d: state %s", sym_index, acq_status.state.name());
        state_entries[acq_status.state]++;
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
      if ((real'(carrier_freq) * HALF_RATE / 4294967296.0 > worst_carrier)
          || (-real'(carrier_freq) * HALF_RATE / 4294967296.0 > worst_carrier)) begin
        worst_carrier = ((carrier_freq < 0) ? -real'(carrier_freq) : real'(carrier_freq))
            * HALF_RATE / 4294967296.0;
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
          failures++;
          $display("CHECK FAILED: frame event index %0d, expected %0d", frame_event.frame,
                   next_frame_index);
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
        $fdisplay(
            fd_frame, "%0d %0d %0d %0d %0d %0d", frame_event.t0, frame_event.frame,
            frame_event.phase, frame_event.locked,
            (frame_event.move == HFS_MOVE_LATE) ? 1 : (frame_event.move == HFS_MOVE_EARLY) ? -1 : 0,
            frame_event.discard);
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
      if (peak_valid && peak.alias_pair) begin
        $fdisplay(
            fd_trk_in,
            "%0d 3 %0d %0d %0d %0d %0d 0 %0d 0 %0d %0d %0d %0d %0d %0d %0d %0d %0d 0 0 0 0 0 0 0 0",
            measure_seq, peak.last_idx, peak.pair, peak.pos, peak.pos_next, peak.frame_len,
            peak.head_len, peak.alias_last, wide(peak.value[0].re), wide(peak.value[0].im), wide(
            peak.value[1].re), wide(peak.value[1].im), wide(peak.value_next[0].re), wide(
            peak.value_next[0].im), wide(peak.value_next[1].re), wide(peak.value_next[1].im));
      end else if (peak_valid) begin
        $display("peak at %0d pair %0d", peak.pos, peak.pair);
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
      if (cnco_valid) begin
        $display("carrier update at %0d: residual %.1f Hz", cnco_upd.apply_at,
                 gen_cfo - real'($signed(cnco_upd.freq)) * HALF_RATE / 4294967296.0);
      end
      if (coarse_done) begin
        $display("coarse result angle %0d apply %0d skipped %0d", $signed(coarse_result.angle),
                 coarse_result.apply_at, coarse_result.skipped);
      end
      if (coarse_valid) begin
        $fdisplay(fd_trk_in, "%0d %0d %0d 0 0 0 0 0 0 %0d %0d %0d %0d 0 0 0 0 0 0 0 0 0 0 0 0 0 0",
                  measure_seq, coarse.wrap ? 1 : 0, coarse.last_idx, coarse.delay, coarse.down,
                  long_value(coarse.re), long_value(coarse.im));
        measure_seq++;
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
    end
    if (rst_n && lock_lost) begin
      mer_pending.delete();
      mer_residual.delete();
    end
  end

  // True head position in receiver symbols
  real track_pos[$];

  function automatic real head_file_pos(int k);
    return (real'(head_tx[k]) - gen_timing) * (1.0 + gen_sco * 1e-6);
  endfunction

  function automatic real receiver_pos(real file_pos);
    for (int n = 1; n < track_pos.size(); n++) begin
      if (track_pos[n] >= file_pos) begin
        return real'(n - 1) + (file_pos - track_pos[n-1]) / (track_pos[n] - track_pos[n-1]);
      end
    end
    return 1e9;
  endfunction

  // Offset of an event from the nearest true head, and that head's phase
  task automatic nearest_head(input longint t0, output real offset, output int phase);
    offset = 1e9;
    phase  = -1;
    foreach (head_tx[k]) begin
      real distance = real'(t0) - receiver_pos(head_file_pos(k));
      if ((distance < 0 ? -distance : distance) < (offset < 0 ? -offset : offset)) begin
        offset = distance;
        phase  = head_phase[k];
      end
    end
  endtask

  // Stimulus
  int accumulate;

  task automatic wait_symbol();
    accumulate += 5079;
    repeat (accumulate / 100 - 1) @(posedge clk);
    accumulate = accumulate % 100;
  endtask

  task automatic deliver_symbol();
    hfs_cplx_t value;
    hfs_cplx_t half;
    advance_ncos();
    track_pos.push_back(timing_pos);
    make_sample(off_pos, off_phase, half);
    off[0]    <= half;
    off_valid <= 1'b1;
    @(posedge clk);
    off_valid <= 1'b0;
    make_symbol(value);
    sym_valid    <= 1'b1;
    sym_meta.idx <= SYM_IDX_W'(sym_index);
    sym_meta.brk <= 1'b0;
    sym[0]       <= value;
    $fdisplay(fd_sym, "%0d 0 %0d %0d %0d %0d", sym_index, int'(value.re), int'(value.im),
              int'(half.re), int'(half.im));
    if ((commit_at >= 0) && (sym_index == commit_at)) begin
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
    checks              = 0;
    failures            = 0;
    req_seq             = 0;
    measure_seq         = 0;
    late_updates        = 0;
    carrier_phase       = 0;
    carrier_freq        = 0;
    carrier_pending     = 0;
    timing_rate         = longint'(TNCO_NOMINAL);
    timing_pending      = 0;
    timing_pos          = 0.0;
    sym_index           = 0;
    accumulate          = 0;
    last_state          = HFS_ACQ_SETTLE;
    lock_losses         = 0;
    false_locks         = 0;
    next_frame_index    = 0;
    false_lock_gained   = 0;
    ident_retries       = 0;
    ident_fails         = 0;
    mode_discards       = 0;
    commits             = 0;
    coarse_after_commit = 0;
    worst_carrier       = 0.0;
    lost_at             = -1;
    relock_at           = -1;

    if (!$value$plusargs("mode=%s", mode)) mode = "rotate";
    if (!$value$plusargs("fade_end=%d", fade_end)) fade_end = 0;
    if (!$value$plusargs("gen=%s", gen_dir)) gen_dir = "gen";
    if (!$value$plusargs("frames=%d", max_frames)) max_frames = 20;
    if (!$value$plusargs("commit_at=%d", commit_at)) commit_at = -1;
    read_stimulus();
    build_slip_map();
    set_config();
    frame_len      = gen_pre + gen_post + (1 << gen_degree) - 1 + int'(BODY_LEN);
    symbols_to_run = max_frames * frame_len;
    if (symbols_to_run > sample_count - 64) symbols_to_run = sample_count - 64;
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

    close_vectors();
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
      if (offset > 1.0 || offset < -1.0) begin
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

    check(!corr_overrun, "correlator ring never overrun");
    check(late_updates == 0, "no NCO update arrived after its symbol");
    check(off_head == 0, "every locked frame event within one symbol of a true head");
    check(wrong_phase == 0, "every locked frame event carries the phase index of its head");
    check((locked_events > 0) && (events[$].residual < 900.0) && (events[$].residual > -900.0),
          "carrier residual of the last frame event inside the fine range");
    expected_checks = 5;

    // Frames wait for the alias check, so none leaves with the frame-rate alias. The
    // confirmed head is measured first, so a lock holds back one event fewer than the
    // check measures.
    if (acq_cfg.alias_heads != 0) begin
      check(alias_delivered == 0, "no delivered frame event carries a frame-rate alias");
      expected_checks += 1;
    end
    if (acq_cfg.alias_heads >= 2) begin
      check(held_events >= int'(acq_cfg.alias_heads) - 1,
            "frames held until the alias check decided");
      expected_checks += 1;
    end

    if (mode == "rotate") begin
      check(locked_events >= 9, "locked for at least nine frame events");
      check((first_locked >= 0) && (real'(events[first_locked].t0) < 10.4 * real'(frame_len)),
            "first locked head within 10.4 frames");
      check(wraps >= 1, "the phase index wrapped from the table end to entry 0");
      check(lock_losses == 0, "the lock held");
      expected_checks += 4;
    end else if (mode == "ambiguous") begin
      check(locked_events >= 4, "locked after the ambiguous slips");
      check(ident_retries >= 1, "ambiguous lookups were retried and counted");
      check(state_entries[HFS_ACQ_IDENT] >= 1, "identification waited in IDENT");
      check(ident_fails == 0, "no identification gave up");
      expected_checks += 4;
    end else if (mode == "ident_fail") begin
      check(ident_fails >= 1, "identification gave up and was counted");
      check(state_entries[HFS_ACQ_SEARCH] >= 2, "code search restarted after the failure");
      check(locked_events >= 3, "locked after code search restarted");
      expected_checks += 3;
    end else if (mode == "false_lock" || mode == "alias_exit") begin
      check(false_seen >= 1, "the first lock sat a frame-rate alias away");
      check(false_locks >= 1, "the false lock was dropped");
      if (mode == "false_lock") begin
        check(state_entries[HFS_ACQ_COARSE1] >= 2, "the drop returned to the coarse stages");
      end else begin
        check(state_entries[HFS_ACQ_COARSE1] == 1,
              "the alias exit relocked from code search without a coarse stage");
      end
      check(false_lock_gained >= 1 && relocked_events >= 3, "locked again after the drop");
      check(bad_after_relock == 0, "no frame event after the relock carries the wrong offset");
      expected_checks += 5;
    end else if (mode == "alias") begin
      check(locked_events >= 12, "locked for at least twelve frame events");
      check(lock_losses == 0 && false_locks == 0, "the lock held");
      expected_checks += 2;
    end else if (mode == "fade") begin
      check(lock_losses >= 1, "the deep fade dropped the lock");
      check((relock_at >= 0) && (relock_at < longint'(fade_end + 12) * longint'(frame_len)),
            "locked again within 12 frames of the fade end");
      check(worst_carrier < 250000.0, "carrier NCO stayed inside 250 kHz");
      expected_checks += 3;
    end else if (mode == "mode_commit") begin
      check(commits == 1 && last_before_commit >= 0, "mode commit issued while locked");
      check(unlocked_discards == 1 && discards == 1 && mode_discards == 1,
            "one unlocked discard event");
      check(lock_losses == 1, "the commit dropped the lock once");
      check(coarse_after_commit == 0, "code search restarted without the coarse stages");
      check(first_after_commit == last_before_commit + 1, "the discard event took no frame index");
      expected_checks += 5;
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
