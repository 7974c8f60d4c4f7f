// Testbench of the long-echo scan with the correlator on generated frames
`include "hfs_tb_pkg.svh"

module tb_echo;
  import hfs_pkg::*;
  import hfs_tb_pkg::*;

`ifdef ECHO_TWO_ANTENNAS
  localparam hfs_cfg_t CFG = HFS_CFG_LARGE;
`else
  localparam hfs_cfg_t CFG = HFS_CFG_SMALL;
`endif
  localparam int unsigned ANT = CFG.antennas;
  localparam int unsigned MAX_SAMPLES = 110000;
  localparam int unsigned SYM_PERIOD = 51;
  localparam int unsigned HEAD_LEAD = 64;
  localparam int unsigned MARGIN = 20;
  localparam int unsigned TRACK_BEFORE = 8;
  localparam int unsigned TRACK_AFTER = 24;
  localparam int unsigned MAX_REQUESTS = 1024;
  localparam int unsigned SCAN_BUDGET = 21400;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Generated stimulus
  string                            gen_dir;
  hfs_gen_stimulus                  stimulus = new(ANT, MAX_SAMPLES);
  hfs_tb_tally                      tally = new();
  logic            [PN_MAX_DEG-1:0] head_state;

  // Configuration
  hfs_acq_cfg_t                     acq_cfg;
  int                               seq_len;
  int                               head_len;

  task automatic set_config();
    int value;
    acq_cfg               = '0;
    acq_cfg.mode.degree   = PN_DEG_W'(stimulus.degree);
    acq_cfg.mode.pre_len  = AMBLE_W'(stimulus.pre);
    acq_cfg.mode.post_len = AMBLE_W'(stimulus.post);
    acq_cfg.pn_taps       = PN_MAX_DEG'(stimulus.taps);
    acq_cfg.pn_base       = PN_MAX_DEG'(stimulus.base);
    acq_cfg.phase_count   = 1;
    acq_cfg.margin        = MARGIN_W'(MARGIN);
    acq_cfg.bsw           = HEAD_LEN_W'(TRACK_BEFORE);
    acq_cfg.fsw           = HEAD_LEN_W'(TRACK_AFTER);
    acq_cfg.path_thr      = 32;
    acq_cfg.scan_enable   = 1'b1;
    if ($value$plusargs("path_thr=%d", value)) acq_cfg.path_thr = 8'(value);
    seq_len  = stimulus.seq_len();
    head_len = stimulus.pre + seq_len + stimulus.post;
  endtask

  // Devices under test
  logic                         sym_valid;
  hfs_sym_meta_t                sym_meta;
  hfs_cplx_t     [     ANT-1:0] sym;
  logic                         corr_req_valid;
  logic                         corr_req_ready;
  hfs_corr_req_t                corr_req;
  logic                         corr_rsp_valid;
  hfs_corr_rsp_t                corr_rsp;
  hfs_acc_t      [     ANT-1:0] corr_value;
  logic                         corr_busy;
  logic                         corr_overrun;
  logic                         head_valid;
  logic          [ENERGY_W-1:0] path_level;
  // The acquisition unit's main-path level is an average over heads. A scale of 2 stands for
  // an average twice the present head's power, which fails the main path on every scan.
  int                           level_scale;
  logic                         scan_valid;
  logic                         scan_ready;
  logic signed   [   LAG_W-1:0] scan_lag_first;
  logic          [   LAG_W-1:0] scan_lags;
  logic                         rsp_taken;
  logic                         long_echo;
  logic                         span_echo;
  hfs_echo_far_t                far_paths;
  logic                         settled;
  int                           settled_head = -1;
  int                           publish_head = -1;

  hfs_corr #(
      .CFG(CFG)
  ) u_corr (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (acq_cfg),
      .sym_valid(sym_valid),
      .sym_meta (sym_meta),
      .sym      (sym),
      .flush    (1'b0),
      .req_valid(corr_req_valid),
      .req_ready(corr_req_ready),
      .req      (corr_req),
      .rsp_valid(corr_rsp_valid),
      .rsp      (corr_rsp),
      .rsp_value(corr_value),
      .busy     (corr_busy),
      .overrun  (corr_overrun)
  );

  hfs_acq_echo #(
      .CFG(CFG)
  ) u_echo (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (acq_cfg),
      .clear         (1'b0),
      .head_valid    (head_valid),
      .path_level    (path_level),
      .scan_valid    (scan_valid),
      .scan_ready    (scan_ready),
      .scan_lag_first(scan_lag_first),
      .scan_lags     (scan_lags),
      .rsp_valid     (corr_rsp_valid),
      .rsp           (corr_rsp),
      .rsp_value     (corr_value),
      .rsp_taken     (rsp_taken),
      .long_echo     (long_echo),
      .span_echo     (span_echo),
      .far_paths     (far_paths),
      .settled       (settled)
  );

  // Channel estimate on the same beats, with the published delays
  hfs_chest_cfg_t   chest_cfg;
  logic             frame_valid;
  hfs_frame_event_t frame_event;
  logic             tap_valid;
  hfs_tap_beat_t    tap;
  logic             cir_done_valid;
  hfs_cir_done_t    cir_done;
  logic             chest_busy;
  logic             chest_overrun;

  hfs_chest #(
      .CFG(CFG)
  ) u_chest (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (chest_cfg),
      .margin        (MARGIN_W'(MARGIN)),
      .pn_taps       (acq_cfg.pn_taps),
      .frame_valid   (frame_valid),
      .frame_event   (frame_event),
      .lock_gained   (1'b0),
      .long_echo     (long_echo),
      .span_echo     (span_echo),
      .far_paths     (far_paths),
      .cir_req_valid (corr_req_valid && corr_req_ready && (corr_req.pass == HFS_PASS_CIR)),
      .cir_req_state (corr_req.state),
      .corr_rsp_valid(corr_rsp_valid),
      .corr_rsp      (corr_rsp),
      .corr_value    (corr_value),
      .tap_valid     (tap_valid),
      .tap           (tap),
      .cir_done_valid(cir_done_valid),
      .cir_done      (cir_done),
      .busy          (chest_busy),
      .overrun       (chest_overrun)
  );

  always_comb begin
    frame_event         = '0;
    frame_event.frame   = FRAME_IDX_W'(head_index);
    frame_event.t0      = SYM_IDX_W'(head_t0);
    frame_event.mode    = acq_cfg.mode;
    frame_event.locked  = 1'b1;
    frame_event.move    = HFS_MOVE_NONE;
    frame_event.discard = 1'b0;
  end

  // Head requests in the order hfs_acq issues them: tracking window, CIR, then the scan
  logic   issue_track;
  logic   issue_cir;
  longint head_t0;
  int     head_index;

  always_comb begin
    corr_req       = '0;
    corr_req.state = head_state;
    corr_req.frame = FRAME_IDX_W'(head_index);
    corr_req.pass  = HFS_PASS_TRACK;
    corr_req.first = SYM_IDX_W'(head_t0 + stimulus.pre);
    corr_req_valid = 1'b0;
    scan_ready     = 1'b0;
    if (issue_track) begin
      corr_req.lag_first = -LAG_W'(TRACK_BEFORE);
      corr_req.lags      = LAG_W'(TRACK_BEFORE + TRACK_AFTER + 1);
      corr_req_valid     = 1'b1;
    end else if (issue_cir) begin
      corr_req.pass      = HFS_PASS_CIR;
      corr_req.first     = SYM_IDX_W'(head_t0 + stimulus.pre + stimulus.post - MARGIN);
      corr_req.lag_first = -LAG_W'(MARGIN);
      corr_req.lags      = LAG_W'(seq_len);
      corr_req_valid     = 1'b1;
    end else if (scan_valid) begin
      corr_req.lag_first = scan_lag_first;
      corr_req.lags      = scan_lags;
      corr_req_valid     = 1'b1;
      scan_ready         = corr_req_ready;
    end
  end

  // Vector files
  int                        fd_sym;
  int                        fd_req;
  int                        fd_rsp;
  int                        fd_head;
  int                        fd_out;
  int                        request_count;
  int                        request_lags    [MAX_REQUESTS];
  bit                        request_scan    [MAX_REQUESTS];
  int                        beat_request;
  int                        beat_in_request;
  int                        taken_errors;
  int                        scan_requests;
  int                        scan_cycles;
  int                        scan_cycles_max;
  int                        fd_chest_pass;
  int                        fd_chest_chips;
  logic     [PN_MAX_DEG-1:0] cir_state_taken;
  int                        fd_chest_beats;
  int                        fd_chest_far;
  int                        fd_chest_out;
  int                        chest_seq;
  bit                        in_cir_pass;
  bit                        previous_last;
  int                        measures_busy;
  int                        heads_estimated;
  hfs_tap_t                  head_taps       [           $];
  hfs_tap_t                  last_taps       [           $];
  int                        last_noise;

  // Main-path level as hfs_acq forms it, from the tracking beat at lag 0
  function automatic longint unsigned beat_power();
    longint unsigned total = 0;
    for (int a = 0; a < ANT; a++) begin
      longint re = longint'(corr_value[a].re >>> 8);
      longint im = longint'(corr_value[a].im >>> 8);
      total += longint'(re * re + im * im);
    end
    return total;
  endfunction

  task automatic record_outputs(int index);
    $fwrite(fd_out, "%0d %0d %0d", index, long_echo, span_echo);
    for (int f = 0; f < ECHO_FAR_SLOTS; f++) begin
      $fwrite(fd_out, " %0d %0d", far_paths.valid[f], far_paths.delay[f]);
    end
    $fwrite(fd_out, "\n");
    count_far_scan(index);
  endtask

  // With +far_true, every result after the first complete scan must hold a far path within
  // one lag of that delay, and at the same lag as the result before it
  real far_true;
  int  far_scans;
  int  far_misses;
  int  far_moves;
  int  far_last = -1;

  task automatic count_far_scan(int index);
    int held;
    if (!$value$plusargs("far_true=%f", far_true)) return;
    if (index < ((seq_len > 11 * CORR_LANES) ? 2 : 1)) return;
    held = -1;
    for (int f = 0; f < ECHO_FAR_SLOTS; f++) begin
      if (far_paths.valid[f] && (real'(far_paths.delay[f]) - far_true) ** 2 < 1.0) begin
        held = int'(far_paths.delay[f]);
      end
    end
    far_scans++;
    if (held < 0) far_misses++;
    if (held >= 0 && far_last >= 0 && held != far_last) far_moves++;
    if (held >= 0) far_last = held;
  endtask

  // Correlator time of the scan, counted while the oldest open request is a scan request
  always @(posedge clk) begin
    if (head_valid) begin
      scan_cycles = 0;
    end else if (rst_n && corr_busy && (beat_request < request_count)
                 && request_scan[beat_request]) begin
      scan_cycles++;
      if (scan_cycles > scan_cycles_max) scan_cycles_max = scan_cycles;
    end
  end

  always @(posedge clk) begin
    if (rst_n && corr_req_valid && corr_req_ready) begin
      if (request_count >= MAX_REQUESTS) $fatal(1, "more than %0d requests", MAX_REQUESTS);
      $fdisplay(fd_req, "%0d %0d %0d %0d %0d %0d %0d %0d 0", request_count, corr_req.pass,
                corr_req.first, int'(corr_req.lag_first), corr_req.lags, corr_req.delay,
                corr_req.state, corr_req.frame);
      if (corr_req.pass == HFS_PASS_CIR) cir_state_taken <= corr_req.state;
      request_lags[request_count] = int'(corr_req.lags);
      request_scan[request_count] = scan_ready;
      if (scan_ready) scan_requests++;
      request_count++;
    end

    // Channel-estimate vectors: passes, CIR beats, measurement beats and output beats
    if (rst_n && corr_rsp_valid && (corr_rsp.pass == HFS_PASS_CIR)) begin
      if (!in_cir_pass) begin
        chest_seq = int'(corr_rsp.frame);
        $fwrite(fd_chest_pass, "%0d %0d %0d %0d %0d %0d %0d %0d %0d 0 0 %0d %0d %0d %0d",
                chest_seq, corr_rsp.frame, stimulus.degree, stimulus.pre, stimulus.post, MARGIN,
                chest_cfg.avg_shift, chest_cfg.thr_factor, chest_cfg.taps, long_echo, ANT,
                CFG.cir_taps, span_echo);
        for (int f = 0; f < ECHO_FAR_SLOTS; f++) begin
          $fwrite(fd_chest_pass, " %0d %0d", far_paths.valid[f], far_paths.delay[f]);
        end
        $fwrite(fd_chest_pass, " 0\n");
        $fdisplay(fd_chest_chips, "%0d %0d %0d", chest_seq, int'(acq_cfg.pn_taps),
                  int'(cir_state_taken));
      end
      in_cir_pass = !corr_rsp.last;
      $fwrite(fd_chest_beats, "%0d %0d", chest_seq, int'(corr_rsp.lag));
      for (int a = 0; a < ANT; a++) begin
        $fwrite(fd_chest_beats, " %0d %0d", wide(corr_value[a].re), wide(corr_value[a].im));
      end
      $fwrite(fd_chest_beats, "\n");
    end
    if (rst_n && corr_rsp_valid && (corr_rsp.pass == HFS_PASS_TRACK)) begin
      if (chest_busy) begin
        // The first beat of a block for a published delay
        for (int f = 0; f < ECHO_FAR_SLOTS; f++) begin
          if (previous_last && far_paths.valid[f]
              && int'(corr_rsp.lag) == int'(far_paths.delay[f]) - int'(FAR_HALF))
            measures_busy++;
        end
      end else begin
        $fwrite(fd_chest_far, "%0d %0d %0d %0d", chest_seq, int'(corr_rsp.lag), previous_last,
                corr_rsp.last);
        for (int a = 0; a < ANT; a++) begin
          $fwrite(fd_chest_far, " %0d %0d", wide(corr_value[a].re), wide(corr_value[a].im));
        end
        $fwrite(fd_chest_far, "\n");
      end
    end
    if (rst_n && corr_rsp_valid) previous_last = corr_rsp.last;
    if (rst_n && tap_valid) begin
      $fdisplay(fd_chest_out, "%0d 0 %0d %0d %0d %0d %0d 0 0 0 0", chest_seq, tap.antenna,
                tap.index, int'(tap.tap.pos), int'(tap.tap.value.re), int'(tap.tap.value.im));
      if (tap.antenna == 1'b0) begin
        if (tap.index == '0) head_taps.delete();
        head_taps.push_back(tap.tap);
      end
    end
    if (rst_n && cir_done_valid) begin
      $fdisplay(fd_chest_out, "%0d 1 %0d 0 0 0 0 %0d %0d %0d %0d", chest_seq, cir_done.antenna,
                cir_done.noise_var, cir_done.taps, cir_done.span_warn, cir_done.long_echo);
      if (cir_done.antenna == 1'b0) begin
        if (cir_done.taps == '0) head_taps.delete();
        last_taps  = head_taps;
        last_noise = int'(cir_done.noise_var);
        heads_estimated++;
      end
    end

    if (rst_n && corr_rsp_valid) begin
      $fwrite(fd_rsp, "%0d %0d %0d %0d %0d %0d", beat_request, corr_rsp.pass, int'(corr_rsp.lag),
              corr_rsp.frame, corr_rsp.last, corr_rsp.energy);
      for (int a = 0; a < ANT; a++) begin
        $fwrite(fd_rsp, " %0d %0d", wide(corr_value[a].re), wide(corr_value[a].im));
      end
      $fwrite(fd_rsp, "\n");
      if (rsp_taken != request_scan[beat_request]) begin
        taken_errors++;
        if (taken_errors <= 5) begin
          $display("rsp_taken %0d on a beat of request %0d (scan %0d)", rsp_taken, beat_request,
                   request_scan[beat_request]);
        end
      end
      if ((corr_rsp.pass == HFS_PASS_TRACK) && (corr_rsp.lag == 0) && !rsp_taken) begin
        path_level <= ENERGY_W'(level_scale * beat_power());
      end
      if ((corr_rsp.pass == HFS_PASS_CIR) && corr_rsp.last) begin
        $fdisplay(fd_head, "%0d %0d %0d %0d", head_index, head_t0, path_level, acq_cfg.scan_enable);
      end
      beat_in_request++;
      if (beat_in_request == request_lags[beat_request]) begin
        beat_in_request = 0;
        beat_request++;
      end
    end
  end

  // Symbol feed and head events
  initial begin
    int                  last_head;
    int                  disable_at;
    hfs_cplx_t [ANT-1:0] symbols;

    if (!$value$plusargs("gen=%s", gen_dir)) gen_dir = "gen";
    if (!$value$plusargs("disable_at=%d", disable_at)) disable_at = -1;
    if (!$value$plusargs("level_scale=%d", level_scale)) level_scale = 1;
    stimulus.read(gen_dir);
    head_state = PN_MAX_DEG'(stimulus.table_state[0]);
    set_config();

    fd_sym         = $fopen("sym.txt", "w");
    fd_req         = $fopen("corr_req.txt", "w");
    fd_rsp         = $fopen("corr_rsp.txt", "w");
    fd_head        = $fopen("echo_head.txt", "w");
    fd_out         = $fopen("echo_out.txt", "w");
    fd_chest_pass  = $fopen("chest_pass.txt", "w");
    fd_chest_chips = $fopen("chest_chips.txt", "w");
    $fdisplay(fd_chest_chips, "# seq taps state");
    fd_chest_beats = $fopen("chest_beats.txt", "w");
    fd_chest_far   = $fopen("chest_far.txt", "w");
    fd_chest_out   = $fopen("chest_out.txt", "w");
    $fwrite(fd_chest_pass, "# seq frame degree pre post margin avg_shift thr_factor taps move ");
    $fwrite(fd_chest_pass, "discard long_echo antennas cir_taps span_echo");
    for (int f = 0; f < ECHO_FAR_SLOTS; f++) $fwrite(fd_chest_pass, " valid%0d delay%0d", f, f);
    $fwrite(fd_chest_pass, " lock\n");
    $fwrite(fd_chest_beats, "# seq lag");
    $fwrite(fd_chest_far, "# seq lag first last");
    for (int a = 0; a < ANT; a++) begin
      $fwrite(fd_chest_beats, " re%0d im%0d", a, a);
      $fwrite(fd_chest_far, " re%0d im%0d", a, a);
    end
    $fwrite(fd_chest_beats, "\n");
    $fwrite(fd_chest_far, "\n");
    $fdisplay(fd_chest_out,
              "# seq kind antenna index pos re im noise_var taps span_warn long_echo");
    chest_cfg            = '0;
    chest_cfg.avg_shift  = 4'd1;
    chest_cfg.thr_factor = 8'd160;
    in_cir_pass          = 1'b0;
    previous_last        = 1'b1;
    measures_busy        = 0;
    heads_estimated      = 0;
    if (ANT == 2) begin
      $fdisplay(fd_sym, "# idx brk re0 im0 re1 im1");
      $fdisplay(fd_rsp, "# seq pass lag frame last energy re0 im0 re1 im1");
    end else begin
      $fdisplay(fd_sym, "# idx brk re0 im0");
      $fdisplay(fd_rsp, "# seq pass lag frame last energy re0 im0");
    end
    $fdisplay(fd_req, "# seq pass first lag_first lags delay state frame flushed");
    $fdisplay(fd_head, "# head t0 level enable");
    $fwrite(fd_out, "# head long_echo span_echo");
    for (int f = 0; f < ECHO_FAR_SLOTS; f++) $fwrite(fd_out, " valid%0d delay%0d", f, f);
    $fwrite(fd_out, "\n");
    write_mode_file("cfg.txt", acq_cfg, ANT);
    begin
      int fd;
      fd = $fopen("echo_cfg.txt", "w");
      $fdisplay(fd, "# path_thr scan_enable");
      $fdisplay(fd, "%0d %0d", acq_cfg.path_thr, acq_cfg.scan_enable);
      $fclose(fd);
    end

    sym_valid   = 1'b0;
    sym_meta    = '0;
    sym         = '0;
    head_valid  = 1'b0;
    frame_valid = 1'b0;
    head_t0     = 0;
    head_index  = 0;
    path_level  = '0;
    last_head   = -1;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    for (int n = 0; n < stimulus.count; n++) begin
      // A head is announced ahead of its first symbol, as the frame timer does
      for (int k = last_head + 1; k < stimulus.head_tx.size(); k++) begin
        if ((stimulus.head_tx[k] == longint'(n + HEAD_LEAD))
            && (stimulus.head_tx[k] + 2 * head_len + 2 * seq_len < longint'(stimulus.count))) begin
          record_outputs(k);
          if (settled && settled_head < 0) settled_head = k;
          if ((far_paths.valid != '0) && publish_head < 0) publish_head = k;
          if (k == disable_at) acq_cfg.scan_enable = 1'b0;
          head_valid  <= 1'b1;
          frame_valid <= 1'b1;
          head_t0     <= stimulus.head_tx[k];
          head_index  <= k;
          last_head = k;
        end
      end

      // One nonblocking write for both antennas, because Verilator 5.052 drops all but the last
      // element write of a loop that reads a class
      $fwrite(fd_sym, "%0d 0", n);
      for (int a = 0; a < ANT; a++) begin
        symbols[a].re = IQ_W'(stimulus.sample_re[a][n]);
        symbols[a].im = IQ_W'(stimulus.sample_im[a][n]);
        $fwrite(fd_sym, " %0d %0d", stimulus.sample_re[a][n], stimulus.sample_im[a][n]);
      end
      $fwrite(fd_sym, "\n");
      sym_valid    <= 1'b1;
      sym_meta.idx <= SYM_IDX_W'(n);
      sym_meta.brk <= 1'b0;
      sym          <= symbols;
      @(posedge clk);
      sym_valid   <= 1'b0;
      head_valid  <= 1'b0;
      frame_valid <= 1'b0;
      repeat (SYM_PERIOD - 1) @(posedge clk);
    end
    repeat (2000) @(posedge clk);
    record_outputs(last_head + 1);

    $fclose(fd_sym);
    $fclose(fd_req);
    $fclose(fd_rsp);
    $fclose(fd_head);
    $fclose(fd_out);
    $fclose(fd_chest_pass);
    $fclose(fd_chest_chips);
    $fclose(fd_chest_beats);
    $fclose(fd_chest_far);
    $fclose(fd_chest_out);

    // The channel of the generator, independent of the model
    begin
      int expect_far;
      int expect_long;
      int expect_span;
      bit found;
      if (!$value$plusargs("expect_far=%d", expect_far)) expect_far = 0;
      if (!$value$plusargs("expect_long=%d", expect_long)) expect_long = 0;
      if (!$value$plusargs("expect_span=%d", expect_span)) expect_span = 0;
      tally.check(taken_errors == 0, $sformatf(
                  "rsp_taken marks exactly the %0d scan requests' beats", scan_requests));
      tally.check(scan_requests >= 2, $sformatf("%0d scan requests were issued", scan_requests));
      tally.check(!corr_overrun, "no correlator overrun");
      tally.check(scan_cycles_max <= SCAN_BUDGET, $sformatf(
                  "scan takes at most %0d correlator cycles per head, budget %0d",
                  scan_cycles_max,
                  SCAN_BUDGET
                  ));
      tally.check(long_echo == 1'(expect_long), $sformatf("long_echo is %0d", expect_long));
      tally.check(span_echo == 1'(expect_span), $sformatf("span_echo is %0d", expect_span));
      found = 1'b0;
      for (int f = 0; f < ECHO_FAR_SLOTS; f++) begin
        if (far_paths.valid[f] && (int'(far_paths.delay[f]) == expect_far)) found = 1'b1;
      end
      if ($value$plusargs("far_true=%f", far_true)) begin
        found = (far_last >= 0);
        tally.check(far_scans >= 4 && far_misses == 0, $sformatf(
                    "far path within one lag of %.2f on %0d of %0d complete scans",
                    far_true,
                    far_scans - far_misses,
                    far_scans
                    ));
        tally.check(far_moves == 0, $sformatf("published far delay moved %0d times", far_moves));
      end
      if (expect_far != 0) begin
        tally.check(found, $sformatf("a path is placed at its true delay %0d", expect_far));
        check_far_tap(expect_far);
      end else begin
        tally.check(far_paths.valid == '0, "no path is placed past L - m");
      end
      check_noise();
      // Delivery waits for settled, which must not rise before every published delay has been
      // measured on FAR_SETTLE heads
      tally.check(!acq_cfg.scan_enable || settled, "settled at the end of the run");
      tally.check(settled_head != 0, "not settled before the first scan");
      if (expect_far != 0) begin
        tally.check(publish_head >= 0 && settled_head >= publish_head + int'(FAR_SETTLE), $sformatf(
                    "settled from head %0d, at least %0d heads after the far paths appeared at head %0d",
                    settled_head,
                    FAR_SETTLE,
                    publish_head
                    ));
      end
    end
    $display("tb_echo: %0d checks, %0d failed", tally.checks, tally.failures);
    if (tally.failures == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL");
    $finish;
  end

  // The last head's noise variance against the generator's noise, sample power / 16
  task automatic check_noise();
    real want;
    int  expect_noise;
    want = stimulus.rms * stimulus.rms / (10.0 ** (stimulus.snr_db / 10.0)) / 16.0;
    $display("last head: noise_var %0d, generator %.0f, ratio %.2f", last_noise, want,
             real'(last_noise) / want);
    // MMSE weights barely move within a factor of two of the true noise
    if ($value$plusargs("expect_noise=%d", expect_noise) && expect_noise != 0) begin
      tally.check(real'(last_noise) > 0.5 * want && real'(last_noise) < 2.0 * want,
                  "noise variance within a factor of two of the generator's noise");
    end
  endtask

  localparam real PI = 3.141592653589793;

  // Raised cosine of roll-off 0.05
  function automatic real pulse(input real t);
    real shape;
    if (t * t < 1e-18) return 1.0;
    shape = 1.0 - (0.1 * t) ** 2;
    if (shape * shape < 1e-18) return PI / 4.0 * $sin(PI * t) / (PI * t);
    return $sin(PI * t) / (PI * t) * $cos(PI * 0.05 * t) / shape;
  endfunction

  // The last head's taps: the echo at its true delay, against the main path, with the
  // generator's gain ratio, and no tap at its circular image
  task automatic check_far_tap(int expect_far);
    int     fd;
    int     code;
    string  line;
    int     frame;
    int     antenna;
    int     path;
    longint head_re;
    longint head_im;
    longint body_re;
    longint body_im;
    int     main_path;
    int     far_path;
    real    main_re;
    real    main_im;
    real    far_re;
    real    far_im;
    real    want_re;
    real    want_im;
    real    ratio_re;
    real    ratio_im;
    real    norm;
    real    error_db;
    int     main_at;
    int     far_at;
    int     image_at;
    real    fraction;
    real    mr;
    real    mi;
    if (!$value$plusargs("main_path=%d", main_path)) main_path = 0;
    if (!$value$plusargs("far_path=%d", far_path)) far_path = 1;
    fd   = stimulus.open("channel.txt");
    code = $fgets(line, fd);
    while ($fscanf(
        fd, "%d %d %d %d %d %d %d", frame, antenna, path, head_re, head_im, body_re, body_im
    ) == 7) begin
      if (antenna == 0 && path == main_path) begin
        main_re = real'(head_re);
        main_im = real'(head_im);
      end
      if (antenna == 0 && path == far_path) begin
        far_re = real'(head_re);
        far_im = real'(head_im);
      end
    end
    $fclose(fd);
    norm     = main_re * main_re + main_im * main_im;
    want_re  = (far_re * main_re + far_im * main_im) / norm;
    want_im  = (far_im * main_re - far_re * main_im) / norm;
    main_at  = -1;
    far_at   = -1;
    image_at = -1;
    foreach (last_taps[t]) begin
      if (int'(last_taps[t].pos) == 0) main_at = t;
      if (int'(last_taps[t].pos) == expect_far) far_at = t;
      if (int'(last_taps[t].pos) == expect_far - seq_len) image_at = t;
    end
    tally.check(
        heads_estimated >= 3 && measures_busy == 0 && !chest_overrun, $sformatf(
        "%0d heads estimated, every measurement beat while the estimate was idle", heads_estimated
        ));
    tally.check(main_at >= 0 && far_at >= 0 && image_at < 0, $sformatf(
                "last head: main tap at 0, echo tap at %0d, none at its image %0d",
                expect_far,
                expect_far - seq_len
                ));
    // An echo between two lags spreads over its neighbours: the far taps against its whole
    // pulse, a raised cosine of roll-off 0.05 as the generator draws it at the symbol rate
    if ($value$plusargs("far_fraction=%f", fraction) && main_at >= 0) begin
      real echo_power;
      real err;
      real pulse_db;
      real gain_re;
      real gain_im;
      mr         = real'(last_taps[main_at].value.re);
      mi         = real'(last_taps[main_at].value.im);
      gain_re    = want_re * mr - want_im * mi;
      gain_im    = want_re * mi + want_im * mr;
      echo_power = 0.0;
      err        = 0.0;
      for (int d = -20; d <= 20; d++) begin
        real er;
        real ei;
        real tr;
        real ti;
        er = gain_re * pulse(real'(d) - fraction);
        ei = gain_im * pulse(real'(d) - fraction);
        tr = 0.0;
        ti = 0.0;
        foreach (last_taps[t]) begin
          if (int'(last_taps[t].pos) == expect_far + d) begin
            tr = real'(last_taps[t].value.re);
            ti = real'(last_taps[t].value.im);
          end
        end
        echo_power += er * er + ei * ei;
        err += (tr - er) ** 2 + (ti - ei) ** 2;
      end
      error_db = 10.0 * $log10(echo_power / (err + 1e-12));
      $display("far taps around %0d: %.1f dB below the echo's pulse at %0d plus %.2f", expect_far,
               error_db, expect_far, fraction);
      if (!$value$plusargs("far_pulse_db=%f", pulse_db)) pulse_db = 8.0;
      tally.check(error_db > pulse_db, $sformatf(
                  "far taps at least %.1f dB below the echo's whole pulse", pulse_db));
    end else if (main_at >= 0 && far_at >= 0) begin
      real tr;
      real ti;
      tr = real'(last_taps[far_at].value.re);
      ti = real'(last_taps[far_at].value.im);
      mr = real'(last_taps[main_at].value.re);
      mi = real'(last_taps[main_at].value.im);
      norm = mr * mr + mi * mi;
      ratio_re = (tr * mr + ti * mi) / norm;
      ratio_im = (ti * mr - tr * mi) / norm;
      error_db = 10.0 * $log10((want_re * want_re + want_im * want_im)
          / ((ratio_re - want_re) ** 2 + (ratio_im - want_im) ** 2 + 1e-12));
      $display(
          "echo tap %0d: gain (%.3f, %.3f) against the main path, channel (%.3f, %.3f), error %.1f dB",
          expect_far, ratio_re, ratio_im, want_re, want_im, error_db);
      tally.check(error_db >= 15.0, "echo tap gain within 15 dB of the channel's");
    end
  endtask

  // Issue flags rise with the head event and clear as their request is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_track <= 1'b0;
      issue_cir   <= 1'b0;
    end else if (head_valid) begin
      issue_track <= 1'b1;
      issue_cir   <= 1'b1;
    end else if (corr_req_valid && corr_req_ready) begin
      if (issue_track) issue_track <= 1'b0;
      else if (issue_cir) issue_cir <= 1'b0;
    end
  end

endmodule
