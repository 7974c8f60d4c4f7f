// Channel estimation testbench: circular correlations of generated heads
`include "hfs_tb_check_pkg.svh"

module tb_chest;
  import hfs_pkg::*;
  import hfs_tb_check_pkg::*;

  parameter int ANTENNAS = 1;
  parameter int TAPS = 32;
  parameter int DEGREE = 8;
  parameter int PASSES = 10;

  localparam hfs_cfg_t CFG = '{antennas: ANTENNAS, cir_taps: TAPS};
  localparam int L = (1 << DEGREE) - 1;
  localparam int PRE = (DEGREE == 8) ? 82 : 217;
  localparam int POST = (DEGREE == 8) ? 83 : 217;
  localparam int G = PRE + L + POST;
  localparam int MARGIN = 20;
  localparam int PATHS = 3;
  localparam int SPAN_END = G - L - MARGIN;
  localparam int FAR_DELAY = SPAN_END + 15;
  // An echo past L - m, seen in full only by the linear measurements around it
  localparam int ECHO_DELAY = L - MARGIN + 40;
  localparam real TRUE_GAIN = 0.5;
  // The echo lies between two lags, so its pulse covers several of the block
  localparam real ECHO_FRACTION = 0.3;
  localparam int FIT_WAIT = 1000;
  localparam real PI = 3.14159265358979;
  localparam real AMPLITUDE = 3000.0;
  localparam real SNR_DB = 20.0;
  localparam int WATCHDOG = 400000;
  localparam int CLEAN_HEADS = 40;
  // An echo past L - m whose first head chips reach the end of the CIR window
  localparam int SHARE_DELAY = (DEGREE == 8) ? 300 : 800;
  localparam real SHARE_GAIN = 0.5;
  localparam int SHARE_HEADS = 10;
  localparam real SHARE_MAIN_DB = 40.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  hfs_chest_cfg_t                    cfg;
  logic             [  MARGIN_W-1:0] margin;
  logic                              frame_valid;
  hfs_frame_event_t                  frame_event;
  logic                              lock_gained;
  logic                              long_echo;
  logic                              span_echo;
  hfs_echo_far_t                     far_paths;
  logic             [PN_MAX_DEG-1:0] pn_taps;
  logic                              cir_req_valid;
  logic             [PN_MAX_DEG-1:0] cir_req_state;
  logic                              corr_rsp_valid;
  hfs_corr_rsp_t                     corr_rsp;
  hfs_acc_t         [  ANTENNAS-1:0] corr_value;
  logic                              tap_valid;
  hfs_tap_beat_t                     tap;
  logic                              cir_done_valid;
  hfs_cir_done_t                     cir_done;
  logic                              busy;
  logic                              overrun;

  hfs_chest #(
      .CFG(CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .margin        (margin),
      .frame_valid   (frame_valid),
      .frame_event   (frame_event),
      .lock_gained   (lock_gained),
      .long_echo     (long_echo),
      .span_echo     (span_echo),
      .far_paths     (far_paths),
      .pn_taps       (pn_taps),
      .cir_req_valid (cir_req_valid),
      .cir_req_state (cir_req_state),
      .corr_rsp_valid(corr_rsp_valid),
      .corr_rsp      (corr_rsp),
      .corr_value    (corr_value),
      .tap_valid     (tap_valid),
      .tap           (tap),
      .cir_done_valid(cir_done_valid),
      .cir_done      (cir_done),
      .busy          (busy),
      .overrun       (overrun)
  );

  // Our own m-sequence: x^8 + x^4 + x^3 + x^2 + 1 or x^9 + x^4 + 1
  int chip    [L];
  int chip_bit[L];

  task automatic make_sequence();
    int bits[2*L];
    for (int t = 0; t < DEGREE; t++) bits[t] = (t == 0) ? 1 : 0;
    for (int t = 0; t + DEGREE < L; t++) begin
      if (DEGREE == 8) bits[t+8] = bits[t+4] ^ bits[t+3] ^ bits[t+2] ^ bits[t];
      else bits[t+9] = bits[t+4] ^ bits[t];
    end
    for (int t = 0; t < L; t++) begin
      chip[t]     = 1 - 2 * bits[t];
      chip_bit[t] = bits[t];
    end
  endtask

  // LFSR state of head chip 0: the beats pair window sample n with chip[n - lag],
  // which is head chip n - lag + G - L - m
  function automatic int head_state();
    int state;
    int g;
    g     = pre_len + L + post_len;
    state = 0;
    for (int k = 0; k < DEGREE; k++) begin
      state |= chip_bit[((k-g+L+MARGIN)%L+L)%L] << k;
    end
    return state;
  endfunction

  // Channel: pre-echo, main path and a later echo, per antenna
  int  path_delay      [ PATHS+1] = '{-6, 0, 25, FAR_DELAY};
  real path_gain       [ PATHS+1] = '{0.5, 1.0, 0.3, 0.0};
  real path_phase      [ANTENNAS]                           [PATHS+1];
  int  span_seen       [ANTENNAS];
  int  pre_len = PRE;
  int  post_len = POST;
  // Ambles so long that fewer than 8 off-window lags remain, unless +long_amble asks for a
  // length that leaves a short floor of 8, 16 or 32 lags
  localparam int LONG_AMBLE = (DEGREE == 8) ? 125 : 252;
  real sigma2;
  int  long_amble;
  bit  move_clip;
  bit  relock;
  bit  clean_floor;
  bit  far_fraction;
  bit  window_share;
  real share_gain;
  bit  lock_open;
  // The published echo and a second one, and whether the echo's circular part is its whole
  // pulse (+far_at, +far_offset) rather than one lag
  int  true_delay = ECHO_DELAY;
  int  true_other = ECHO_DELAY + 30;
  real true_fraction = ECHO_FRACTION;
  bit  far_spread;
  bit  far_tails;
  bit  far_border;
  // A second fractional echo whose sent lags overlap those of the first (+far_other_at)
  real other_fraction = 0.0;
  bit  far_overlap;

  int  fd_pass;
  int  fd_beats;
  int  fd_out;
  int  fd_far;
  real pulse_db;
  int  fd_chips;
  real true_phase                    [ANTENNAS];
  real true_part;
  int  cycle;
  int  seq;
  int  taps_seen                     [ANTENNAS];
  int  done_seen                     [ANTENNAS];
  int  tap_pos                       [ANTENNAS] [$];
  real tap_re                        [ANTENNAS] [$];
  real tap_im                        [ANTENNAS] [$];
  int  noise_seen                    [ANTENNAS];
  int  noise_held                    [ANTENNAS];
  int  bad_position;
  int  bad_order;
  int  last_antenna;

  // Output capture
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (rst_n && tap_valid) begin
      int a;
      a = int'(tap.antenna);
      $fdisplay(fd_out, "%0d 0 %0d %0d %0d %0d %0d 0 0 0 0", seq, a, int'(tap.index),
                int'(tap.tap.pos), int'(tap.tap.value.re), int'(tap.tap.value.im));
      if ((int'(tap.tap.pos) < -MARGIN || int'(tap.tap.pos) >= L - MARGIN)
          && (int'(tap.tap.pos) < true_delay - int'(FAR_SENT_HALF)
              || int'(tap.tap.pos) > true_delay + int'(FAR_SENT_HALF))
          && (int'(tap.tap.pos) < true_other - int'(FAR_SENT_HALF)
              || int'(tap.tap.pos) > true_other + int'(FAR_SENT_HALF))
          && (int'(tap.tap.pos) < SHARE_DELAY - int'(FAR_SENT_HALF)
              || int'(tap.tap.pos) > SHARE_DELAY + int'(FAR_SENT_HALF)))
        bad_position++;
      if (int'(tap.index) != taps_seen[a] || a < last_antenna) bad_order++;
      tap_pos[a].push_back(int'(tap.tap.pos));
      tap_re[a].push_back(real'(tap.tap.value.re) / 4.0);
      tap_im[a].push_back(real'(tap.tap.value.im) / 4.0);
      taps_seen[a] = taps_seen[a] + 1;
      last_antenna = a;
    end
    if (rst_n && cir_done_valid) begin
      int a;
      a = int'(cir_done.antenna);
      $fdisplay(fd_out, "%0d 1 %0d 0 0 0 0 %0d %0d %0d %0d", seq, a, int'(cir_done.noise_var),
                int'(cir_done.taps), int'(cir_done.span_warn), int'(cir_done.long_echo));
      if (int'(cir_done.taps) != taps_seen[a] || int'(cir_done.taps) > TAPS) bad_order++;
      noise_seen[a] = int'(cir_done.noise_var);
      span_seen[a]  = int'(cir_done.span_warn);
      done_seen[a]  = done_seen[a] + 1;
      last_antenna  = a;
    end
    if (cycle > WATCHDOG * PASSES) begin
      $display("RESULT: FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // One frame event
  task automatic send_event(input int frame, input hfs_move_e move, input bit discard,
                            input bit at_once = 1'b0);
    if (!at_once) @(negedge clk);
    frame_event               = '0;
    frame_event.frame         = FRAME_IDX_W'(frame);
    frame_event.mode.degree   = PN_DEG_W'(DEGREE);
    frame_event.mode.pre_len  = AMBLE_W'(pre_len);
    frame_event.mode.post_len = AMBLE_W'(post_len);
    frame_event.locked        = 1'b1;
    frame_event.move          = move;
    frame_event.discard       = discard;
    frame_valid               = 1'b1;
    @(negedge clk);
    frame_valid = 1'b0;
  endtask

  // Entry of hfs_acq into the locked state
  task automatic send_lock();
    @(negedge clk);
    lock_gained = 1'b1;
    lock_open   = 1'b1;
    @(negedge clk);
    lock_gained = 1'b0;
  endtask

  // One CIR pass of head `frame`, with boundary offset `shift` and phase `rotation`
  task automatic send_pass(input int frame, input int shift, input real rotation, input bit record,
                           input int move_sum, input bit discard, input int beats = L);
    real window_re[ANTENNAS][L];
    real window_im[ANTENNAS][L];
    // The CIR request comes well before its beats
    @(negedge clk);
    cir_req_state = PN_MAX_DEG'(head_state());
    cir_req_valid = 1'b1;
    @(negedge clk);
    cir_req_valid = 1'b0;
    repeat (4) @(negedge clk);
    if (record) begin
      $fdisplay(fd_chips, "%0d %0d %0d", seq, int'(pn_taps), head_state());
      $fwrite(fd_pass, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", seq, frame,
              DEGREE, pre_len, post_len, MARGIN, int'(cfg.avg_shift), int'(cfg.thr_factor),
              int'(cfg.taps), move_sum, int'(discard), int'(long_echo), ANTENNAS, TAPS,
              int'(span_echo));
      for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
        $fwrite(fd_pass, " %0d %0d", int'(far_paths.valid[j]), int'(far_paths.delay[j]));
      end
      $fwrite(fd_pass, " %0d\n", int'(lock_open));
      lock_open = 1'b0;
    end
    for (int a = 0; a < ANTENNAS; a++) begin
      for (int j = 0; j < L; j++) begin
        window_re[a][j] = gauss() * $sqrt(sigma2 / 2.0);
        window_im[a][j] = gauss() * $sqrt(sigma2 / 2.0);
      end
      for (int p = 0; p <= PATHS; p++) begin
        real gr;
        real gi;
        int  delay;
        gr    = AMPLITUDE * path_gain[p] * $cos(path_phase[a][p] + rotation);
        gi    = AMPLITUDE * path_gain[p] * $sin(path_phase[a][p] + rotation);
        delay = path_delay[p] - shift;
        for (int j = 0; j < L; j++) begin
          int c;
          c = chip[((j-delay)%L+L)%L];
          window_re[a][j] += gr * real'(c);
          window_im[a][j] += gi * real'(c);
        end
      end
      // Only the part of the echo's head inside the CIR window reaches its image, at the
      // echo's lag or over its whole pulse
      if (true_part > 0.0) begin
        for (int d = far_spread ? -20 : 0; d <= (far_spread ? 20 : 0); d++) begin
          real gr;
          real gi;
          real shape;
          shape = far_spread ? pulse(real'(d) - true_fraction) : 1.0;
          gr    = AMPLITUDE * TRUE_GAIN * true_part * shape * $cos(true_phase[a] + rotation);
          gi    = AMPLITUDE * TRUE_GAIN * true_part * shape * $sin(true_phase[a] + rotation);
          for (int j = 0; j < L; j++) begin
            int c;
            c = chip[((j-(true_delay+d-L-shift))%L+L)%L];
            window_re[a][j] += gr * real'(c);
            window_im[a][j] += gi * real'(c);
          end
        end
      end
      // Head chips of the echo at SHARE_DELAY, which fill only the end of the window. Its
      // previous body stays silent, so the main tap meets those chips and the noise alone.
      if (share_gain > 0.0) begin
        real gr;
        real gi;
        gr = AMPLITUDE * share_gain * $cos(true_phase[a] + rotation);
        gi = AMPLITUDE * share_gain * $sin(true_phase[a] + rotation);
        for (int j = SHARE_DELAY - shift - SPAN_END; j < L; j++) begin
          int c;
          c = chip[((j-(SHARE_DELAY-shift))%L+L)%L];
          window_re[a][j] += gr * real'(c);
          window_im[a][j] += gi * real'(c);
        end
      end
      for (int j = 0; j < L; j++) begin
        window_re[a][j] = $floor(window_re[a][j] + 0.5);
        window_im[a][j] = $floor(window_im[a][j] + 0.5);
      end
    end
    for (int lag = -MARGIN; lag < beats - MARGIN; lag++) begin
      int sums_re[ANTENNAS];
      int sums_im[ANTENNAS];
      for (int a = 0; a < ANTENNAS; a++) begin
        real sr;
        real si;
        sr = 0.0;
        si = 0.0;
        for (int j = 0; j < L; j++) begin
          int w;
          w = ((j + lag) % L + L) % L;
          sr += real'(chip[j]) * window_re[a][w];
          si += real'(chip[j]) * window_im[a][w];
        end
        sums_re[a] = int'(sr);
        sums_im[a] = int'(si);
      end
      // Gaps between beats, as the correlator's blocks of 24 make them
      @(negedge clk);
      if ($urandom_range(7, 0) == 0) begin
        corr_rsp_valid = 1'b0;
        repeat ($urandom_range(3, 1)) @(negedge clk);
      end
      // Beats of other passes are ignored
      if ($urandom_range(15, 0) == 0) begin
        corr_rsp       = '0;
        corr_rsp.pass  = HFS_PASS_TRACK;
        corr_rsp.lag   = LAG_W'(lag);
        corr_value     = '1;
        corr_rsp_valid = 1'b1;
        @(negedge clk);
      end
      corr_rsp       = '0;
      corr_rsp.pass  = HFS_PASS_CIR;
      corr_rsp.lag   = LAG_W'(lag);
      corr_rsp.frame = FRAME_IDX_W'(frame);
      corr_rsp.last  = (lag == L - MARGIN - 1);
      for (int a = 0; a < ANTENNAS; a++) begin
        corr_value[a].re = CORR_ACC_W'(sums_re[a]);
        corr_value[a].im = CORR_ACC_W'(sums_im[a]);
      end
      corr_rsp_valid = 1'b1;
      if (record) begin
        $fwrite(fd_beats, "%0d %0d", seq, lag);
        for (int a = 0; a < ANTENNAS; a++) $fwrite(fd_beats, " %0d %0d", sums_re[a], sums_im[a]);
        $fwrite(fd_beats, "\n");
      end
    end
    @(negedge clk);
    corr_rsp_valid = 1'b0;
  endtask

  // Raised-cosine pulse of the matched-filter chain (roll-off 0.05)
  function automatic real pulse(input real t);
    real shape;
    if (t * t < 1e-18) return 1.0;
    shape = 1.0 - (0.1 * t) ** 2;
    if (shape * shape < 1e-18) return PI / 4.0 * $sin(PI * t) / (PI * t);
    return $sin(PI * t) / (PI * t) * $cos(PI * 0.05 * t) / shape;
  endfunction

  // One far measurement: the linear correlations of the FAR_LAGS lags around `delay`, as the
  // correlator answers the scan's request, for an echo at `delay + fraction`. Without `whole`
  // an extra beat leads the block, so its first beat does not follow a last one.
  task automatic send_measure(input int delay, input real fraction, input real gain,
                              input real rotation, input bit whole);
    bit previous_last;
    previous_last = 1'b1;
    if (!whole) begin
      @(negedge clk);
      corr_rsp       = '0;
      corr_rsp.pass  = HFS_PASS_TRACK;
      corr_rsp.lag   = LAG_W'(delay - FAR_HALF - 1);
      corr_value     = '0;
      corr_rsp_valid = 1'b1;
      $fwrite(fd_far, "%0d %0d 1 0", seq, delay - FAR_HALF - 1);
      for (int a = 0; a < ANTENNAS; a++) $fwrite(fd_far, " 0 0");
      $fwrite(fd_far, "\n");
      previous_last = 1'b0;
    end
    for (int k = 0; k < FAR_LAGS; k++) begin
      int  sums_re[ANTENNAS];
      int  sums_im[ANTENNAS];
      real shape;
      shape = pulse(real'(k - int'(FAR_HALF)) - fraction);
      for (int a = 0; a < ANTENNAS; a++) begin
        real sr;
        real si;
        sr = real'(L) * AMPLITUDE * gain * shape * $cos(true_phase[a] + rotation) +
            gauss() * $sqrt(real'(L) * sigma2 / 2.0);
        si = real'(L) * AMPLITUDE * gain * shape * $sin(true_phase[a] + rotation) +
            gauss() * $sqrt(real'(L) * sigma2 / 2.0);
        sums_re[a] = int'(sr);
        sums_im[a] = int'(si);
      end
      @(negedge clk);
      corr_rsp      = '0;
      corr_rsp.pass = HFS_PASS_TRACK;
      corr_rsp.lag  = LAG_W'(delay - int'(FAR_HALF) + k);
      corr_rsp.last = (k == FAR_LAGS - 1);
      for (int a = 0; a < ANTENNAS; a++) begin
        corr_value[a].re = CORR_ACC_W'(sums_re[a]);
        corr_value[a].im = CORR_ACC_W'(sums_im[a]);
      end
      corr_rsp_valid = 1'b1;
      $fwrite(fd_far, "%0d %0d %0d %0d", seq, delay - int'(FAR_HALF) + k, previous_last,
              corr_rsp.last);
      for (int a = 0; a < ANTENNAS; a++) $fwrite(fd_far, " %0d %0d", sums_re[a], sums_im[a]);
      $fwrite(fd_far, "\n");
      previous_last = corr_rsp.last;
    end
    @(negedge clk);
    corr_rsp_valid = 1'b0;
    // Leave the last beat of a request behind, as every correlator request ends
    corr_rsp.last  = 1'b1;
    // The block enters its slot a few cycles after its last beat, and its pulse fit takes
    // about 880 cycles more, which the next head leaves it in operation
    repeat (FIT_WAIT) @(negedge clk);
  endtask

  // Reset between heads, then a lock and the first head after it with its discard. The lock
  // also tells the checker that the far slots and the held variance are gone.
  task automatic restart_after_reset(input int frame);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    send_lock();
    seq = seq + 1;
    for (int a = 0; a < ANTENNAS; a++) taps_seen[a] = 0;
    last_antenna = 0;
    send_event(frame, HFS_MOVE_NONE, 1'b1, 1'b1);
    send_pass(frame, 0, 0.0, 1'b1, 0, 1'b1);
    wait_output();
    for (int a = 0; a < ANTENNAS; a++) begin
      tap_pos[a].delete();
      tap_re[a].delete();
      tap_im[a].delete();
    end
  endtask

  task automatic wait_output();
    int guard;
    guard = 0;
    while (busy && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    @(posedge clk);
    check(!busy, "head processed within 20,000 cycles");
  endtask

  // Retained taps against the true channel of the last head
  task automatic check_channel(input int shift, input real rotation, input bit final_pass);
    for (int a = 0; a < ANTENNAS; a++) begin
      real err;
      real ref_power;
      int  found;
      err       = 0.0;
      ref_power = 0.0;
      found     = 0;
      for (int p = 0; p < PATHS; p++) begin
        real gr;
        real gi;
        int  hit;
        gr = AMPLITUDE * path_gain[p] * $cos(path_phase[a][p] + rotation);
        gi = AMPLITUDE * path_gain[p] * $sin(path_phase[a][p] + rotation);
        ref_power += gr * gr + gi * gi;
        hit = -1;
        foreach (tap_pos[a][t]) if (tap_pos[a][t] == path_delay[p] - shift) hit = t;
        if (hit >= 0) begin
          found++;
          err += (tap_re[a][hit] - gr) ** 2 + (tap_im[a][hit] - gi) ** 2;
        end
      end
      if (final_pass) begin
        $display(
            "antenna %0d: %0d of %0d paths retained, %0d taps, tap error %.1f dB below the paths, noise_var %0d for %0d",
            a, found, PATHS, tap_pos[a].size(), 10.0 * $log10(ref_power / (err + 1e-9)),
            noise_seen[a], int'(sigma2 / 16.0));
        check(found == PATHS, "every path retained at its position");
        check(span_seen[a] == 0, "no span warning with every path inside the clean span");
        check(10.0 * $log10(ref_power / (err + 1e-9)) > 25.0, "tap error 25 dB below the paths");
        check(
            real'(noise_seen[a]) > 0.6 * sigma2 / 16.0 && real'(noise_seen[a]) < 1.4 * sigma2 / 16.0,
            "noise variance within 40% of the applied noise");
      end
      tap_pos[a].delete();
      tap_re[a].delete();
      tap_im[a].delete();
    end
  endtask

  initial begin
    int  shift;
    int  move_sum;
    real rotation;
    bit  discard;
    void'($urandom(DEGREE * 100 + ANTENNAS * 10 + 3));
    if (!$value$plusargs("long_amble=%d", long_amble)) long_amble = LONG_AMBLE;
    if (!$value$plusargs("far_pulse_db=%f", pulse_db)) pulse_db = 9.0;
    move_clip    = $test$plusargs("move_clip");
    relock       = $test$plusargs("relock");
    clean_floor  = $test$plusargs("clean_floor");
    far_fraction = $test$plusargs("far_fraction");
    window_share = $test$plusargs("window_share");
    far_tails    = $test$plusargs("far_tails");
    far_border   = $test$plusargs("far_border");
    far_overlap  = $value$plusargs("far_other_at=%d", true_other);
    if (far_overlap) true_other = true_delay + true_other;
    void'($value$plusargs("far_other_offset=%f", other_fraction));
    if ($value$plusargs("far_at=%d", true_delay)) true_other = true_delay + 30;
    void'($value$plusargs("far_offset=%f", true_fraction));
    far_spread = far_tails || far_border;
    make_sequence();
    fd_pass  = $fopen("chest_pass.txt", "w");
    fd_beats = $fopen("chest_beats.txt", "w");
    fd_out   = $fopen("chest_out.txt", "w");
    fd_far   = $fopen("chest_far.txt", "w");
    fd_chips = $fopen("chest_chips.txt", "w");
    $fdisplay(fd_chips, "# seq taps state");
    if (ANTENNAS == 2) $fdisplay(fd_far, "# seq lag first last re0 im0 re1 im1");
    else $fdisplay(fd_far, "# seq lag first last re0 im0");
    $fdisplay(
        fd_pass,
        "# seq frame degree pre post margin avg_shift thr_factor taps move discard long_echo antennas cir_taps span_echo valid0 delay0 valid1 delay1 valid2 delay2 valid3 delay3 lock");
    if (ANTENNAS == 2) $fdisplay(fd_beats, "# seq lag re0 im0 re1 im1");
    else $fdisplay(fd_beats, "# seq lag re0 im0");
    $fdisplay(fd_out, "# seq kind antenna index pos re im noise_var taps span_warn long_echo");
    for (int a = 0; a < ANTENNAS; a++) begin
      for (int p = 0; p <= PATHS; p++) path_phase[a][p] = 2.0 * PI * uniform();
      true_phase[a] = 2.0 * PI * uniform();
      taps_seen[a]  = 0;
      done_seen[a]  = 0;
    end
    sigma2         = AMPLITUDE * AMPLITUDE / (10.0 ** (SNR_DB / 10.0));
    cycle          = 0;
    bad_position   = 0;
    bad_order      = 0;
    last_antenna   = 0;
    frame_valid    = 1'b0;
    corr_rsp_valid = 1'b0;
    corr_rsp       = '0;
    corr_value     = '0;
    frame_event    = '0;
    lock_gained    = 1'b0;
    lock_open      = 1'b0;
    long_echo      = 1'b0;
    pn_taps        = (DEGREE == 8) ? PN_MAX_DEG'(9'h1D) : PN_MAX_DEG'(9'h11);
    cir_req_valid  = 1'b0;
    cir_req_state  = '0;
    span_echo      = 1'b0;
    far_paths      = '0;
    true_part      = 0.0;
    share_gain     = 0.0;
    margin         = MARGIN_W'(MARGIN);
    cfg.avg_shift  = 4'd2;
    cfg.thr_factor = 8'd160;
    cfg.taps       = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // Heads with a residual frequency offset, a boundary move at pass 4 and a discard at pass 7
    shift    = 0;
    rotation = 0.0;
    for (int k = 0; k < PASSES; k++) begin
      hfs_move_e move;
      move    = (k == 4) ? HFS_MOVE_LATE : (k == 6) ? HFS_MOVE_EARLY : HFS_MOVE_NONE;
      discard = (k == 7);
      if (k == 4) shift = 1;
      if (k == 6) shift = -1;
      move_sum  = (k == 4) ? 1 : (k == 6) ? -2 : 0;
      long_echo = (k == 8);
      span_echo = (k == 3);
      if (k == PASSES - 1) cfg.taps = TAP_IDX_W'(2);
      rotation += 0.3;
      seq = k;
      for (int a = 0; a < ANTENNAS; a++) begin
        taps_seen[a] = 0;
      end
      last_antenna = 0;
      // Two moves before one pass at pass 6, and no averaging at pass 5
      if (k == 6) send_event(k + 200, HFS_MOVE_EARLY, 1'b0);
      cfg.avg_shift = (k == 5) ? 4'd0 : 4'd2;
      send_event(k, move, discard);
      // A pass cut short by a correlator flush is abandoned when the next one starts
      if (k == 4) send_pass(k + 100, shift, rotation, 1'b0, 0, 1'b0, L / 2);
      send_pass(k, shift, rotation, 1'b1, move_sum, discard);
      wait_output();
      for (int a = 0; a < ANTENNAS; a++) begin
        check(done_seen[a] == k + 1, $sformatf("pass %0d: one cir_done for antenna %0d", k, a));
        if (k == PASSES - 1) check(taps_seen[a] <= 2, "programmed tap limit of 2 respected");
        if (k == 3) begin
          check(span_seen[a] == 1, "span warning from the long-echo scan");
          $display("antenna %0d: window-residual noise_var %0d for %0d", a, noise_seen[a],
                   int'(sigma2 / 16.0));
          // Sixteen samples give about 25% RMS, and MMSE weights barely move within a factor of two
          check(
              real'(noise_seen[a]) > 0.5 * sigma2 / 16.0
                && real'(noise_seen[a]) < 2.0 * sigma2 / 16.0,
              "window-residual noise variance within a factor of two of the applied noise");
        end
      end
      check_channel(shift, rotation, k == PASSES - 2);
    end

    // A pass arriving while a head is processed is dropped whole and flagged
    cfg.taps = '0;
    seq      = PASSES;
    for (int a = 0; a < ANTENNAS; a++) taps_seen[a] = 0;
    last_antenna = 0;
    send_event(PASSES, HFS_MOVE_NONE, 1'b0);
    send_pass(PASSES, shift, rotation, 1'b1, 0, 1'b0);
    check(!overrun, "no overrun before the early pass");
    send_event(PASSES + 1, HFS_MOVE_NONE, 1'b0);
    send_pass(PASSES + 1, shift, rotation, 1'b0, 0, 1'b0);
    check(overrun, "overrun raised by a pass during processing");
    wait_output();
    for (int a = 0; a < ANTENNAS; a++) begin
      check(done_seen[a] == PASSES + 1, "the dropped pass produced no output");
    end

    // Reset while a head is processed, then an event in the first cycle after it
    send_event(PASSES + 2, HFS_MOVE_NONE, 1'b0);
    send_pass(PASSES + 2, shift, rotation, 1'b0, 0, 1'b0);
    repeat (200) @(negedge clk);
    check(busy, "head in processing before the reset");
    rst_n = 1'b0;
    @(negedge clk);
    check(!busy && !tap_valid && !cir_done_valid && !overrun, "reset drops the head at once");
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    seq   = PASSES + 1;
    for (int a = 0; a < ANTENNAS; a++) taps_seen[a] = 0;
    last_antenna     = 0;
    path_gain[PATHS] = 0.4;
    send_event(PASSES + 3, HFS_MOVE_NONE, 1'b1, 1'b1);
    send_pass(PASSES + 3, shift, rotation, 1'b1, 0, 1'b1);
    wait_output();
    for (int a = 0; a < ANTENNAS; a++) begin
      check(done_seen[a] == PASSES + 2, "a head after the reset is processed from a fresh average");
      check(span_seen[a] == 1, "span warning for a path past the clean span");
    end

    // A mode without off-window lags: no noise floor, every nonzero lag is a candidate
    seq = PASSES + 2;
    for (int a = 0; a < ANTENNAS; a++) taps_seen[a] = 0;
    last_antenna = 0;
    pre_len      = long_amble;
    post_len     = long_amble;
    send_event(PASSES + 4, HFS_MOVE_NONE, 1'b0);
    send_pass(PASSES + 4, shift, rotation, 1'b1, 0, 1'b0);
    wait_output();
    for (int a = 0; a < ANTENNAS; a++) begin
      if (L - 2 * long_amble - 1 < 8) begin
        check(done_seen[a] == PASSES + 3 && noise_seen[a] == 1 && taps_seen[a] == TAPS,
              "without a floor the noise variance is 1 and the register fills");
      end else begin
        check(done_seen[a] == PASSES + 3 && noise_seen[a] > 1, $sformatf(
              "a floor over %0d off-window lags gives a noise variance", L - 2 * long_amble - 1));
      end
    end

    // Echoes past L - m: measured between heads and sent at their true delays
    pre_len            = PRE;
    post_len           = POST;
    shift              = 0;
    true_part          = real'(G - MARGIN - true_delay) / real'(L);
    path_gain[PATHS]   = 0.0;
    far_paths          = '0;
    far_paths.valid[1] = 1'b1;
    far_paths.delay[1] = LAG_W'(true_delay);
    far_paths.valid[3] = 1'b1;
    far_paths.delay[3] = LAG_W'(true_other);
    for (int k = 0; k < 6; k++) begin
      seq = PASSES + 3 + k;
      rotation += 0.3;
      for (int a = 0; a < ANTENNAS; a++) taps_seen[a] = 0;
      last_antenna = 0;
      // Slot 3 is dropped from the scan at pass 4, and at pass 5 the tap limit leaves no room
      // for the lags of slot 1
      if (k == 4) far_paths.valid[3] = 1'b0;
      cfg.taps = (k == 5) ? TAP_IDX_W'(2) : '0;
      send_event(PASSES + 5 + k, HFS_MOVE_NONE, 1'b0);
      send_pass(PASSES + 5 + k, shift, rotation, 1'b1, 0, 1'b0);
      wait_output();
      for (int a = 0; a < ANTENNAS; a++) begin
        int at_true;
        int at_image;
        int at_other;
        at_true  = -1;
        at_image = -1;
        at_other = -1;
        foreach (tap_pos[a][t]) begin
          if (tap_pos[a][t] == true_delay - shift) at_true = t;
          if (tap_pos[a][t] == true_delay - L - shift) at_image = t;
          if (tap_pos[a][t] == true_other - shift) at_other = t;
        end
        // The sent pulse must have the table fraction nearest the echo's
        if (far_fraction && k >= 1 && k <= 4) begin
          int  sent_fraction;
          real best_fit;
          sent_fraction = -1;
          best_fit      = -1.0;
          for (int j = 0; j < 64; j++) begin
            real fit_re;
            real fit_im;
            real energy;
            fit_re = 0.0;
            fit_im = 0.0;
            energy = 0.0;
            for (int d = -int'(FAR_HALF); d <= int'(FAR_HALF); d++) begin
              real shape;
              shape = pulse(real'(d) - real'(j - 32) / 64.0);
              energy += shape * shape;
              foreach (tap_pos[a][t]) begin
                if (tap_pos[a][t] == true_delay + d - shift) begin
                  fit_re += shape * tap_re[a][t];
                  fit_im += shape * tap_im[a][t];
                end
              end
            end
            if ((fit_re * fit_re + fit_im * fit_im) / energy > best_fit) begin
              best_fit      = (fit_re * fit_re + fit_im * fit_im) / energy;
              sent_fraction = j;
            end
          end
          $display("antenna %0d, pass %0d: far pulse sent at fraction %0d/64", a, k,
                   sent_fraction - 32);
          check(sent_fraction == 32 + int'($floor(64.0 * true_fraction + 0.5)), $sformatf(
                "pass %0d: far pulse at the table fraction nearest %.2f", k, true_fraction));
        end
        if (k == 0) begin
          check(at_true < 0 && at_image >= 0,
                "before its first measurement the echo shows at its image");
        end else if (k == 3) begin
          real echo_power;
          real err;
          int  near_lags;
          // The whole pulse of the echo at true_delay + true_fraction against the far taps
          echo_power = 0.0;
          err        = 0.0;
          near_lags  = 0;
          // With a second echo above it, only the lags that the first slot sends are its own
          for (int d = -20; d <= (far_overlap ? int'(FAR_SENT_HALF) : 20); d++) begin
            real gr;
            real gi;
            int  hit;
            gr = AMPLITUDE * TRUE_GAIN * pulse(real'(d) - true_fraction) *
                $cos(true_phase[a] + rotation);
            gi = AMPLITUDE * TRUE_GAIN * pulse(real'(d) - true_fraction) *
                $sin(true_phase[a] + rotation);
            echo_power += gr * gr + gi * gi;
            hit = -1;
            foreach (tap_pos[a][t]) if (tap_pos[a][t] == true_delay + d - shift) hit = t;
            if (hit >= 0 && (d == 0 || d == 1)) near_lags++;
            err += (hit >= 0) ? (tap_re[a][hit] - gr) ** 2 + (tap_im[a][hit] - gi) ** 2
                : gr * gr + gi * gi;
          end
          $display("antenna %0d: echo at %.2f, far taps %.1f dB below the echo", a,
                   real'(true_delay) + true_fraction, 10.0 * $log10(echo_power / (err + 1e-9)));
          check(near_lags == 2 && at_image < 0 && at_other >= 0 && span_seen[a] == 1,
                "far taps at the lags of the echo's pulse in place of the image, span warning");
          check(10.0 * $log10(echo_power / (err + 1e-9)) > pulse_db, $sformatf(
                "far taps within %.1f dB of the echo's whole pulse", pulse_db));
          // A fitted fractional pulse goes out on every sent lag up to G, past the 13 it measures
          if (far_tails) begin
            int sent_lags;
            sent_lags = 0;
            for (int d = -int'(FAR_SENT_HALF); d <= int'(FAR_SENT_HALF); d++) begin
              foreach (tap_pos[a][t]) if (tap_pos[a][t] == true_delay + d - shift) sent_lags++;
            end
            $display("antenna %0d: %0d far taps within %0d lags of the echo", a, sent_lags,
                     FAR_SENT_HALF);
            check(sent_lags == int'(FAR_SENT), "a fitted fractional pulse sent on all its lags");
          end
          // Below L - m the slot owns the lags of its pulse, so each comes once, among the far
          // taps in ascending lag right before the slot's centre tap
          if (far_border) begin
            int owned_lags;
            owned_lags = 0;
            for (int d = -int'(FAR_SENT_HALF); d < 0; d++) begin
              int seen;
              int last_seen;
              seen      = 0;
              last_seen = -1;
              foreach (tap_pos[a][t]) begin
                if (tap_pos[a][t] == true_delay + d - shift) begin
                  seen++;
                  last_seen = t;
                end
              end
              if (seen == 1 && at_true >= 0 && last_seen == at_true + d && true_delay + d < L - MARGIN)
                owned_lags++;
            end
            $display("antenna %0d: %0d lags below %0d sent by the far slot", a, owned_lags,
                     L - MARGIN);
            check(
                owned_lags == int'(FAR_SENT_HALF) && true_delay - int'(FAR_SENT_HALF) < L - MARGIN,
                "the far slot sends the lags of its pulse below L - m, each once");
          end
          // Where the sent lags of two slots overlap, the lower slot sends them alone
          if (far_overlap) begin
            int twice;
            int other_lags;
            twice      = 0;
            other_lags = 0;
            foreach (tap_pos[a][t]) begin
              foreach (tap_pos[a][u]) if (u > t && tap_pos[a][u] == tap_pos[a][t]) twice++;
              if (t > at_true && tap_pos[a][t] > true_delay + int'(FAR_SENT_HALF)) other_lags++;
            end
            $display("antenna %0d: %0d taps of the second slot past the first, %0d positions twice",
                     a, other_lags, twice);
            check(twice == 0 && other_lags == true_other - true_delay,
                  "overlapping far slots send each lag once, the lower slot its whole span");
          end
        end else if (k == 4) begin
          check(at_true >= 0 && at_other < 0, "a slot dropped by the scan sends no tap");
          // The last head that sends a far tap, so the last one with the window residual
          noise_held[a] = noise_seen[a];
        end else if (k == 5) begin
          check(taps_seen[a] == 2 && at_true < 0,
                "tap limit of 2: a slot with more passing lags than room is not sent");
        end
        tap_pos[a].delete();
        tap_re[a].delete();
        tap_im[a].delete();
      end
      // The scan measures every published delay once per head, after the head's taps
      send_measure(true_delay - shift, true_fraction, TRUE_GAIN, rotation, 1'b1);
      send_measure(true_other - shift, other_fraction, 0.25, rotation, 1'b0);
      send_measure(true_other - shift, other_fraction, 0.25, rotation, 1'b1);
      send_measure(true_delay + 3, 0.0, 0.25, rotation, 1'b1);
    end

    // A published delay past G - m - 16 holds the variance of the last residual head
    cfg.taps           = '0;
    far_paths.valid[2] = 1'b1;
    far_paths.delay[2] = LAG_W'(G - MARGIN - 10);
    for (int k = 0; k < 2; k++) begin
      seq = PASSES + 9 + k;
      rotation += 0.3;
      for (int a = 0; a < ANTENNAS; a++) taps_seen[a] = 0;
      last_antenna = 0;
      send_event(PASSES + 11 + k, HFS_MOVE_NONE, 1'b0);
      send_pass(PASSES + 11 + k, shift, rotation, 1'b1, 0, 1'b0);
      wait_output();
      for (int a = 0; a < ANTENNAS; a++) begin
        check(noise_seen[a] == noise_held[a],
              "a late echo holds the variance of the last residual head");
        tap_pos[a].delete();
        tap_re[a].delete();
        tap_im[a].delete();
      end
      send_measure(true_delay - shift, true_fraction, TRUE_GAIN, rotation, 1'b1);
    end

    // Five moves one way before one pass: the re-index distance stops at 4, then at -4
    if (move_clip) begin
      for (int k = 0; k < 2; k++) begin
        hfs_move_e move;
        int        done_before[ANTENNAS];
        move  = (k == 0) ? HFS_MOVE_LATE : HFS_MOVE_EARLY;
        shift = shift + ((k == 0) ? 5 : -5);
        seq   = PASSES + 11 + k;
        rotation += 0.3;
        for (int a = 0; a < ANTENNAS; a++) begin
          taps_seen[a]   = 0;
          done_before[a] = done_seen[a];
        end
        last_antenna = 0;
        repeat (5) send_event(PASSES + 13 + k, move, 1'b0);
        send_pass(PASSES + 13 + k, shift, rotation, 1'b1, (k == 0) ? 4 : -4, 1'b0);
        wait_output();
        for (int a = 0; a < ANTENNAS; a++) begin
          check(done_seen[a] == done_before[a] + 1, "a pass after five moves completes");
          tap_pos[a].delete();
          tap_re[a].delete();
          tap_im[a].delete();
        end
      end
    end

    // Noise-only heads before a loss of lock, then a new lock on the same channel
    if (relock) begin
      real saved_gain[ PATHS+1];
      int  first_far [ANTENNAS];
      int  second_far[ANTENNAS];
      real lock_error[ANTENNAS];
      int  lock_found[ANTENNAS];
      saved_gain         = path_gain;
      true_part          = 0.0;
      shift              = 0;
      cfg.taps           = '0;
      far_paths          = '0;
      far_paths.valid[1] = 1'b1;
      far_paths.delay[1] = LAG_W'(true_delay);
      restart_after_reset(PASSES + 20);
      for (int k = 0; k < 11; k++) begin
        real measure_gain;
        if (k == 6) path_gain = '{default: 0.0};
        if (k == 9) begin
          path_gain = saved_gain;
          send_lock();
          rotation += 1.7;
        end
        rotation += 0.3;
        seq = seq + 1;
        for (int a = 0; a < ANTENNAS; a++) taps_seen[a] = 0;
        last_antenna = 0;
        send_event(PASSES + 21 + k, HFS_MOVE_NONE, 1'b0);
        send_pass(PASSES + 21 + k, shift, rotation, 1'b1, 0, 1'b0);
        wait_output();
        for (int a = 0; a < ANTENNAS; a++) begin
          int far_tap;
          far_tap = -1;
          foreach (tap_pos[a][t]) if (tap_pos[a][t] == true_delay) far_tap = t;
          if (k == 9) begin
            first_far[a]  = far_tap;
            lock_found[a] = 0;
            lock_error[a] = 0.0;
            begin
              real ref_power;
              ref_power = 0.0;
              for (int p = 0; p < PATHS; p++) begin
                real gr;
                real gi;
                int  hit;
                gr = AMPLITUDE * path_gain[p] * $cos(path_phase[a][p] + rotation);
                gi = AMPLITUDE * path_gain[p] * $sin(path_phase[a][p] + rotation);
                ref_power += gr * gr + gi * gi;
                hit = -1;
                foreach (tap_pos[a][t]) if (tap_pos[a][t] == path_delay[p] - shift) hit = t;
                if (hit >= 0) begin
                  lock_found[a]++;
                  lock_error[a] += (tap_re[a][hit] - gr) ** 2 + (tap_im[a][hit] - gi) ** 2;
                end
              end
              lock_error[a] = 10.0 * $log10(ref_power / (lock_error[a] + 1e-9));
            end
          end
          if (k == 10) second_far[a] = far_tap;
          tap_pos[a].delete();
          tap_re[a].delete();
          tap_im[a].delete();
        end
        measure_gain = (k >= 6 && k < 9) ? 0.0 : TRUE_GAIN;
        send_measure(true_delay - shift, 0.0, measure_gain, rotation, 1'b1);
      end
      for (int a = 0; a < ANTENNAS; a++) begin
        $display("antenna %0d: first head of the new lock, %0d of %0d paths, tap error %.1f dB", a,
                 lock_found[a], PATHS, lock_error[a]);
        check(lock_found[a] == PATHS && lock_error[a] > 15.0,
              "first head of a new lock within 15 dB of the channel");
        check(first_far[a] < 0, "first head of a new lock sends no far tap of the old lock");
        check(second_far[a] >= 0, "the far slot measured in the new lock is sent on its next head");
      end
    end

    // One clean path with the bias and noise of an averaged a16 near 17 LSB and 32 LSB^2
    if (clean_floor) begin
      int warn_heads[ANTENNAS];
      int wide_heads[ANTENNAS];
      int most_taps [ANTENNAS];
      true_part      = 0.0;
      shift          = 0;
      far_paths      = '0;
      cfg.taps       = '0;
      cfg.thr_factor = 8'd128;
      path_gain      = '{0.0, 4300.0 / AMPLITUDE, 0.0, 0.0};
      sigma2         = 4300.0 * 4300.0 / (10.0 ** (25.0 / 10.0));
      restart_after_reset(PASSES + 40);
      for (int a = 0; a < ANTENNAS; a++) begin
        warn_heads[a] = 0;
        wide_heads[a] = 0;
        most_taps[a]  = 0;
      end
      for (int k = 0; k < CLEAN_HEADS; k++) begin
        rotation += 0.3;
        seq = seq + 1;
        for (int a = 0; a < ANTENNAS; a++) taps_seen[a] = 0;
        last_antenna = 0;
        send_event(PASSES + 41 + k, HFS_MOVE_NONE, 1'b0);
        send_pass(PASSES + 41 + k, shift, rotation, 1'b1, 0, 1'b0);
        wait_output();
        for (int a = 0; a < ANTENNAS; a++) begin
          if (k >= 4) begin
            if (span_seen[a] != 0) warn_heads[a]++;
            if (taps_seen[a] >= 8) wide_heads[a]++;
            if (taps_seen[a] > most_taps[a]) most_taps[a] = taps_seen[a];
          end
          tap_pos[a].delete();
          tap_re[a].delete();
          tap_im[a].delete();
        end
      end
      for (int a = 0; a < ANTENNAS; a++) begin
        $display(
            "antenna %0d: clean channel, %0d of %0d heads warned, %0d kept 8 taps or more, at most %0d",
            a, warn_heads[a], CLEAN_HEADS - 4, wide_heads[a], most_taps[a]);
        check(warn_heads[a] == 0, "no span warning on a clean channel");
        // T is 8 times the floor, so a head meets about 0.1 noise lags above it, and 8 or more
        // show a threshold that fell below about a third of the noise
        check(wide_heads[a] == 0, "a clean channel keeps fewer than 8 taps on every head");
      end
    end

    // Main path and a -6 dB echo at 300 (FH420) whose first 100 head chips end the CIR window.
    // They correlate with the main path's lag to -10 chips, which moves an uncorrected main tap
    // by 2% (34 dB) in a fixed direction. The phase alignment passes each head's own noise on to
    // its taps, so a single head can lie 1% off, and we judge the mean error over the heads.
    if (window_share) begin
      real error_re    [ANTENNAS];
      real error_im    [ANTENNAS];
      int  far_missing [ANTENNAS];
      int  main_missing[ANTENNAS];
      true_part          = 0.0;
      shift              = 0;
      cfg.taps           = '0;
      path_gain          = '{0.0, 1.0, 0.0, 0.0};
      share_gain         = SHARE_GAIN;
      far_paths          = '0;
      far_paths.valid[0] = 1'b1;
      far_paths.delay[0] = LAG_W'(SHARE_DELAY);
      restart_after_reset(PASSES + 80);
      rotation = 0.0;
      send_measure(SHARE_DELAY, 0.0, SHARE_GAIN, rotation, 1'b1);
      for (int a = 0; a < ANTENNAS; a++) begin
        error_re[a]     = 0.0;
        error_im[a]     = 0.0;
        far_missing[a]  = 0;
        main_missing[a] = 0;
      end
      for (int k = 0; k < SHARE_HEADS; k++) begin
        rotation += 0.3;
        seq = seq + 1;
        for (int a = 0; a < ANTENNAS; a++) taps_seen[a] = 0;
        last_antenna = 0;
        send_event(PASSES + 81 + k, HFS_MOVE_NONE, 1'b0);
        send_pass(PASSES + 81 + k, shift, rotation, 1'b1, 0, 1'b0);
        wait_output();
        for (int a = 0; a < ANTENNAS; a++) begin
          real gr;
          real gi;
          int  main_tap;
          int  far_tap;
          main_tap = -1;
          far_tap  = -1;
          foreach (tap_pos[a][t]) begin
            if (tap_pos[a][t] == 0) main_tap = t;
            if (tap_pos[a][t] == SHARE_DELAY) far_tap = t;
          end
          gr = AMPLITUDE * $cos(path_phase[a][1] + rotation);
          gi = AMPLITUDE * $sin(path_phase[a][1] + rotation);
          if (far_tap < 0) far_missing[a]++;
          if (main_tap < 0) main_missing[a]++;
          // Error relative to the path, after the first two heads of the average
          if (main_tap >= 0 && k >= 2) begin
            real dr;
            real di;
            dr = tap_re[a][main_tap] - gr;
            di = tap_im[a][main_tap] - gi;
            error_re[a] += (dr * gr + di * gi) / (AMPLITUDE * AMPLITUDE) / real'(SHARE_HEADS - 2);
            error_im[a] += (di * gr - dr * gi) / (AMPLITUDE * AMPLITUDE) / real'(SHARE_HEADS - 2);
          end
          tap_pos[a].delete();
          tap_re[a].delete();
          tap_im[a].delete();
        end
        send_measure(SHARE_DELAY - shift, 0.0, SHARE_GAIN, rotation, 1'b1);
      end
      share_gain = 0.0;
      for (int a = 0; a < ANTENNAS; a++) begin
        real error_db;
        error_db = -10.0 * $log10(error_re[a] ** 2 + error_im[a] ** 2 + 1e-12);
        $display("antenna %0d: echo at %0d, mean main tap error %.1f dB below the path", a,
                 SHARE_DELAY, error_db);
        check(far_missing[a] == 0 && main_missing[a] == 0,
              "main tap and the echo's far tap sent on every aligned head");
        check(error_db > SHARE_MAIN_DB, $sformatf(
              "mean main tap error %.0f dB below the path", SHARE_MAIN_DB));
      end
    end

    check(bad_position == 0, "every tap position inside the lag range");
    check(bad_order == 0, "taps numbered in order, cir_done after them, at most N taps");
    $fclose(fd_pass);
    $fclose(fd_beats);
    $fclose(fd_out);
    $fclose(fd_far);
    $fclose(fd_chips);
    if (failures == 0 && checks == (PASSES + 2) * (1 + ANTENNAS) + ANTENNAS * 16 + 15 +
        (move_clip ? 2 * (1 + ANTENNAS) : 0) + (relock ? 12 + 3 * ANTENNAS : 0) +
        (clean_floor ? CLEAN_HEADS + 1 + 2 * ANTENNAS : 0) + (far_fraction ? 4 * ANTENNAS : 0) +
        (window_share ? SHARE_HEADS + 1 + 2 * ANTENNAS : 0) +
        (far_tails ? ANTENNAS : 0) + (far_border ? ANTENNAS : 0) + (far_overlap ? ANTENNAS : 0)) begin
      $display("RESULT: PASS %0d checks", checks);
    end else begin
      $display("RESULT: FAIL %0d of %0d checks failed", failures, checks);
    end
    $finish;
  end

endmodule
