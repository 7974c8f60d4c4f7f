// Front end with a tuner and ADC model: DC step, AGC pull-in, IQ correction, resets, vector dump
`timescale 1ns / 1ps
module tb_hfs_fe;
  import hfs_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam realtime ADC_HALF = 16.447ns;
  localparam realtime CORE_HALF = 1.302ns;
  localparam int FIFO_DEPTH = 16;

  // Bit-true front end of the model: expected gain word and FIFO word of one ADC cycle, with fill
  // set while nothing may be written yet. Returns -1 when n is out of sequence.
  import "DPI-C" function int hfs_dpi_fe_cycle(
    input  int n,
    input  int adc_re,
    input  int adc_im,
    input  int dc_shift,
    input  int agc_enable,
    input  int agc_target,
    input  int agc_attack,
    input  int agc_settle,
    input  int agc_init,
    input  int iq_enable,
    input  int iq_step,
    input  int iq_hold,
    output int gain,
    output int fill,
    output int out_re,
    output int out_im
  );

  logic clk = 1'b0;
  logic core_clk = 1'b0;
  always #(ADC_HALF) clk = ~clk;
  always #(CORE_HALF) core_clk = ~core_clk;

  logic rst_raw_n = 1'b0;
  logic core_rst_raw_n = 1'b0;
  logic rst_n;
  logic core_rst_n;

  hfs_rst_sync u_adc_rst (
      .clk     (clk),
      .rst_n_in(rst_raw_n),
      .rst_n   (rst_n)
  );

  hfs_rst_sync u_core_rst (
      .clk     (core_clk),
      .rst_n_in(core_rst_raw_n),
      .rst_n   (core_rst_n)
  );

  hfs_adc_t                   adc = '0;
  logic           [AGC_W-1:0] agc_gain;
  hfs_fe_cfg_t                cfg;
  logic                       iq_hold = 1'b0;
  hfs_fe_status_t             status;
  logic                       fifo_rvalid;
  logic                       fifo_rready = 1'b0;
  hfs_fifo_word_t             fifo_rdata;
  logic                       fifo_overflow;
  logic                       fifo_flush;

  hfs_fe #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc          (adc),
      .agc_gain     (agc_gain),
      .core_clk     (core_clk),
      .core_rst_n   (core_rst_n),
      .cfg          (cfg),
      .iq_hold      (iq_hold),
      .status       (status),
      .fifo_rvalid  (fifo_rvalid),
      .fifo_rready  (fifo_rready),
      .fifo_rdata   (fifo_rdata),
      .fifo_overflow(fifo_overflow),
      .fifo_flush   (fifo_flush)
  );

  string scenario;
  int    checks = 0;
  int    failures = 0;
  int    expected_checks = 0;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= 10) $display("%t check failed: %s", $realtime, what);
    end
  endtask

  function automatic real fabs(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom_range(1, 1000000))) / 1000001.0;
    u2 = (real'($urandom_range(0, 1000000))) / 1000001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  // Tuner and ADC model
  typedef enum int {
    SIG_TONE,
    SIG_NOISE,
    SIG_TWO_TONES,
    SIG_COUNT,
    SIG_NONE
  } signal_e;

  signal_e signal_kind = SIG_TONE;
  real     level_db = 0.0;
  real     dc_re = 0.0;
  real     dc_im = 0.0;
  real     iq_gain = 1.0;
  real     iq_phase_deg = 0.0;
  real     tone_freq = 1.0 / 64.0;
  real     tone_amp = 500.0;
  real     noise_rms = 512.0;
  longint  sample_seq = 0;
  longint  clipped_since_reset = 0;

  // Frame heads: a real BPSK stretch at the start of every frame, and the hold over each head
  // with a margin either side
  bit      heads_on = 1'b0;
  bit      hold_heads = 1'b0;
  longint  frame_samples = 16890;
  longint  head_samples = 1690;
  longint  hold_margin = 32;
  real     head_amp = 760.0;

  function automatic int quantize(real value, output bit clip);
    int q;
    q    = $rtoi(value + ((value < 0.0) ? -0.5 : 0.5));
    clip = 1'b0;
    if (q >= 2047) begin
      q    = 2047;
      clip = 1'b1;
    end
    if (q <= -2048) begin
      q    = -2048;
      clip = 1'b1;
    end
    return q;
  endfunction

  // The sample for the next edge uses the gain word in force now
  task automatic next_sample();
    real sr;
    real si;
    real scale;
    real phase;
    real vr;
    real vi;
    real phi;
    bit  clip_re;
    bit  clip_im;
    int  qr;
    int  qi;
    phase = 2.0 * PI * tone_freq * real'(sample_seq);
    if (hold_heads) begin
      iq_hold = (sample_seq + hold_margin) % frame_samples < head_samples + 2 * hold_margin;
    end
    case (signal_kind)
      SIG_TONE: begin
        sr = tone_amp * $cos(phase);
        si = tone_amp * $sin(phase);
      end
      SIG_NOISE: begin
        sr = noise_rms * gauss();
        si = noise_rms * gauss();
      end
      SIG_TWO_TONES: begin
        sr = 700.0 * $cos(phase) + 300.0 * $cos(-2.0 * PI * 0.2113 * real'(sample_seq)) +
            30.0 * gauss();
        si = 700.0 * $sin(phase) + 300.0 * $sin(-2.0 * PI * 0.2113 * real'(sample_seq)) +
            30.0 * gauss();
      end
      default: begin
        sr = 0.0;
        si = 0.0;
      end
    endcase
    if (heads_on && sample_seq % frame_samples < head_samples) begin
      sr = ($urandom_range(0, 1) == 1) ? head_amp : -head_amp;
      si = 0.0;
    end
    scale = 10.0 ** (((real'(agc_gain) - 2048.0) / 64.0 + level_db) / 20.0);
    sr    = sr * scale;
    si    = si * scale;

    // Receiver imbalance: I gain g, Q leaking into phase phi
    phi   = iq_phase_deg * PI / 180.0;
    vr    = iq_gain * sr;
    vi    = $sin(phi) * sr + $cos(phi) * si;

    if (signal_kind == SIG_COUNT) begin
      adc.re  = ADC_W'(sample_seq);
      adc.im  = ADC_W'(sample_seq >> ADC_W);
      clip_re = (adc.re == 12'h800) || (adc.re == 12'h7FF);
      clip_im = (adc.im == 12'h800) || (adc.im == 12'h7FF);
    end else begin
      qr     = quantize(vr + dc_re, clip_re);
      qi     = quantize(vi + dc_im, clip_im);
      adc.re = ADC_W'(qr);
      adc.im = ADC_W'(qi);
    end
    if (rst_n && (clip_re || clip_im)) clipped_since_reset++;
    sample_seq++;
  endtask

  // ADC side: sample numbering, model check, vector dump and the words offered to the FIFO
  longint n = 0;
  bit     dump = 1'b0;
  bit     bittrue = 1'b0;
  longint model_cycles = 0;
  longint held_cycles = 0;
  int     vector_file;
  longint seq_at_edge       [$];
  real    out_re;
  real    out_im;
  bit     out_valid = 1'b0;
  longint out_n = 0;
  longint written_count = 0;

  typedef struct {
    hfs_adc_t iq;
    bit brk;
  } word_t;

  word_t written[$];

  always @(negedge clk) begin
    if (!rst_n) begin
      n                   = 0;
      clipped_since_reset = 0;
    end else if (dut.valid_pipe[0]) begin
      if (dut.iq_hold_adc && dut.cfg_adc.iq_enable) held_cycles++;
      if (bittrue) check_cycle();
      if (dump) begin
        logic signed [ADC_W-1:0] in_re;
        logic signed [ADC_W-1:0] in_im;
        logic signed [ADC_W-1:0] word_re;
        logic signed [ADC_W-1:0] word_im;
        in_re   = dut.adc_q.re;
        in_im   = dut.adc_q.im;
        word_re = dut.corrected.re;
        word_im = dut.corrected.im;
        $fdisplay(vector_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                  n, int'(in_re), int'(in_im), dut.cfg_adc.dc_shift, dut.cfg_adc.agc_enable,
                  dut.cfg_adc.agc_target, dut.cfg_adc.agc_attack_shift,
                  dut.cfg_adc.agc_settle_shift, dut.cfg_adc.agc_init, dut.cfg_adc.iq_enable,
                  dut.cfg_adc.iq_step_shift, dut.iq_hold_adc, agc_gain, int'(word_re),
                  int'(word_im), dut.u_fifo.push);
      end
      n++;
    end

    // z(m) at the FIFO port, m = n - 4 in spec numbering
    out_valid = rst_n && dut.valid_pipe[4];
    begin
      logic signed [ADC_W-1:0] word_re;
      logic signed [ADC_W-1:0] word_im;
      word_re = dut.corrected.re;
      word_im = dut.corrected.im;
      out_re  = real'(word_re);
      out_im  = real'(word_im);
    end
    if (dut.u_fifo.push) begin
      written.push_back('{dut.corrected, dut.u_fifo.brk_armed});
      written_count++;
    end
    next_sample();
  end

  // The cycle's inputs, configuration, gain word and FIFO word against the model, read from the
  // same points as the vector dump. The first difference stops the run.
  task automatic check_cycle();
    logic signed [ADC_W-1:0] in_re;
    logic signed [ADC_W-1:0] in_im;
    logic signed [ADC_W-1:0] word_re;
    logic signed [ADC_W-1:0] word_im;
    int                      gain;
    int                      fill;
    int                      model_re;
    int                      model_im;
    int                      status;
    in_re = dut.adc_q.re;
    in_im = dut.adc_q.im;
    word_re = dut.corrected.re;
    word_im = dut.corrected.im;
    status = hfs_dpi_fe_cycle(
        int'(n),
        int'(in_re),
        int'(in_im),
        int'(dut.cfg_adc.dc_shift),
        int'(dut.cfg_adc.agc_enable),
        int'(dut.cfg_adc.agc_target),
        int'(dut.cfg_adc.agc_attack_shift),
        int'(dut.cfg_adc.agc_settle_shift),
        int'(dut.cfg_adc.agc_init),
        int'(dut.cfg_adc.iq_enable),
        int'(dut.cfg_adc.iq_step_shift),
        int'(dut.iq_hold_adc),
        gain,
        fill,
        model_re,
        model_im
    );
    if (status != 0) $fatal(1, "sample %0d out of sequence for the model", n);
    if (int'(agc_gain) != gain) begin
      $fatal(1, "sample %0d: gain word %0d, the model gives %0d", n, agc_gain, gain);
    end
    if (fill && dut.u_fifo.push) $fatal(1, "sample %0d: FIFO written before the pipeline fills", n);
    if (!fill && (int'(word_re) != model_re || int'(word_im) != model_im)) begin
      $fatal(1, "sample %0d: FIFO word %0d %0d, the model gives %0d %0d", n, word_re, word_im,
             model_re, model_im);
    end
    model_cycles++;
  endtask

  // Core side: pops with a random ready, checked against the words written
  int     ready_percent = 70;
  bit     core_stall = 1'b0;
  bit     flushed_since_pop = 1'b0;
  int     flush_pulses = 0;
  int     overflow_pulses = 0;
  longint popped_count = 0;
  word_t  popped                   [$];
  bit     core_seen = 1'b0;
  bit     first_core_cycle = 1'b0;
  int     first_cycle_checks = 0;

  always @(negedge core_clk) begin
    #1ps;
    if (fifo_flush) begin
      flush_pulses++;
      flushed_since_pop = 1'b1;
    end
    if (fifo_overflow) overflow_pulses++;
    if (!core_rst_n) begin
      check(!fifo_rvalid, "FIFO word offered while the core is in reset");
      check(status == '0, "status not cleared by the core reset");
    end
    first_core_cycle = core_rst_n && !core_seen;
    core_seen = core_rst_n;
    fifo_rready = first_core_cycle || (!core_stall && ($urandom_range(1, 100) <= ready_percent));
    if (first_core_cycle) begin
      check(!fifo_rvalid, "FIFO word offered in the first cycle after the core reset");
      first_cycle_checks++;
    end
    if (fifo_rvalid && fifo_rready) begin
      popped.push_back('{fifo_rdata.iq, fifo_rdata.brk});
      popped_count++;
      match_pop(fifo_rdata.iq, fifo_rdata.brk);
    end
  end

  // Popped words follow the written ones; a flush may drop the rest of an old run
  task automatic match_pop(hfs_adc_t iq, bit brk);
    if (written.size() == 0) begin
      check(1'b0, "word popped that was never written");
      return;
    end
    if (flushed_since_pop) begin
      while (written.size() > 1 && !(written[0].iq == iq && written[0].brk)) begin
        void'(written.pop_front());
      end
      check(brk, "first word after a flush without its break mark");
    end
    check(written[0].iq == iq && written[0].brk == brk, $sformatf(
          "popped word %0d,%0d brk %0d, written %0d,%0d brk %0d",
          $signed(
              iq.re
          ),
          $signed(
              iq.im
          ),
          brk,
          $signed(
              written[0].iq.re
          ),
          $signed(
              written[0].iq.im
          ),
          written[0].brk
          ));
    void'(written.pop_front());
    flushed_since_pop = 1'b0;
  endtask

  task automatic adc_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic reset_adc(int cycles);
    @(negedge clk);
    rst_raw_n = 1'b0;
    adc_cycles(cycles);
    rst_raw_n = 1'b1;
  endtask

  task automatic reset_core(int cycles);
    @(negedge core_clk);
    core_rst_raw_n = 1'b0;
    repeat (cycles) @(negedge core_clk);
    core_rst_raw_n = 1'b1;
  endtask

  // Waits until the ADC side has been out of reset for the given cycles
  task automatic wait_samples(longint count);
    longint start;
    start = n;
    while (n < start + count) @(negedge clk);
  endtask

  function automatic hfs_fe_cfg_t cfg_default();
    hfs_fe_cfg_t value;
    value                  = '0;
    value.agc_target       = 16'd4096;
    value.agc_init         = AGC_RESET_CODE;
    value.agc_attack_shift = 4'd1;
    value.agc_settle_shift = 4'd3;
    return value;
  endfunction

  // DC step: mean of the output over whole tone periods
  task automatic run_dc();
    real sum_re;
    real sum_im;
    real amp_re;
    cfg          = cfg_default();
    cfg.dc_shift = 4'd8;
    signal_kind  = SIG_TONE;
    wait_samples(20000);
    dc_re = 200.0;
    dc_im = -150.0;
    wait_samples(4096);
    sum_re = 0.0;
    sum_im = 0.0;
    amp_re = 0.0;
    for (int k = 0; k < 8192; k++) begin
      @(negedge clk);
      #1ps;
      sum_re += out_re;
      sum_im += out_im;
      if (fabs(out_re) > amp_re) amp_re = fabs(out_re);
    end
    $display("DC step (200, -150), k = 8: mean after 4096 samples (%.3f, %.3f) LSB",
             sum_re / 8192.0, sum_im / 8192.0);
    $display("tone amplitude through the DC loop %.1f (input 500)", amp_re);
    check(fabs(sum_re / 8192.0) < 0.5 && fabs(sum_im / 8192.0) < 0.5, "DC residual");
    check(fabs(amp_re - 500.0) < 5.0, "tone passes the DC loop");
    expected_checks += 2;
  endtask

  // AGC pull-in from a level step, checked against the ideal gain code
  task automatic run_agc(real level, int attack, int settle_blocks);
    int                 ideal;
    int                 worst;
    int                 changes;
    real                power;
    longint             blocks_start;
    logic   [AGC_W-1:0] previous;
    signal_kind          = SIG_NOISE;
    level_db             = level;
    ideal                = 2048 - $rtoi(64.0 * level);
    cfg                  = cfg_default();
    cfg.agc_enable       = 1'b1;
    cfg.agc_attack_shift = 4'(attack);
    wait_samples(1);
    blocks_start = n;
    while (n < blocks_start + settle_blocks * 256 + 300) @(negedge clk);
    worst    = 0;
    power    = 0.0;
    changes  = 0;
    previous = agc_gain;
    for (int k = 0; k < 64 * 256; k++) begin
      @(negedge clk);
      #1ps;
      if ((agc_gain > ideal ? agc_gain - ideal : ideal - agc_gain) > worst)
        worst = (agc_gain > ideal) ? agc_gain - ideal : ideal - agc_gain;
      if (k >= 48 * 256) power += out_re * out_re + out_im * out_im;
      if (k >= 32 * 256 && agc_gain != previous) changes++;
      previous = agc_gain;
    end
    power = power / (16.0 * 256.0);
    $display("AGC from %.0f dB, attack %0d: gain %0d, ideal %0d, worst %0d codes after %0d blocks",
             level, attack, agc_gain, ideal, worst, settle_blocks);
    $display("AGC from %.0f dB: output power %.2f dB against the target", level, 10.0 * $log10
             (power / (4096.0 * 128.0)));
    $display("AGC from %.0f dB: %0d gain word changes in the last 32 blocks", level, changes);
    check(worst <= 32, $sformatf("AGC from %.0f dB settles within 32 codes", level));
    check(changes <= 2, $sformatf(
          "AGC from %.0f dB: %0d changes in 32 tracking blocks", level, changes));
    check(fabs(10.0 * $log10(power / (4096.0 * 128.0))) < 0.5, "AGC power on target");
    while (n % 256 != 100) @(negedge clk);
    check(status.agc_gain == agc_gain, "status gain follows the gain word");
    check(longint'(status.sat_count) == (clipped_since_reset & 16'hFFFF), $sformatf(
          "saturation count %0d, model %0d", status.sat_count, clipped_since_reset));
    expected_checks += 5;
  endtask

  // Image rejection of the main tone before and after the LMS loop
  function automatic real image_rejection(real pos_re, real pos_im, real neg_re, real neg_im);
    return 10.0 * $log10((pos_re * pos_re + pos_im * pos_im) / (neg_re * neg_re + neg_im * neg_im));
  endfunction

  task automatic measure_irr(output real irr);
    real    pos_re;
    real    pos_im;
    real    neg_re;
    real    neg_im;
    real    phase;
    longint m;
    pos_re = 0.0;
    pos_im = 0.0;
    neg_re = 0.0;
    neg_im = 0.0;
    for (int k = 0; k < 65536; k++) begin
      @(negedge clk);
      #1ps;
      m     = k;
      phase = 2.0 * PI * tone_freq * real'(m);
      pos_re += out_re * $cos(phase) + out_im * $sin(phase);
      pos_im += out_im * $cos(phase) - out_re * $sin(phase);
      neg_re += out_re * $cos(phase) - out_im * $sin(phase);
      neg_im += out_im * $cos(phase) + out_re * $sin(phase);
    end
    irr = image_rejection(pos_re, pos_im, neg_re, neg_im);
  endtask

  task automatic run_iq();
    real irr_before;
    real irr_after;
    cfg          = cfg_default();
    cfg.dc_shift = 4'd10;
    signal_kind  = SIG_TWO_TONES;
    tone_freq    = 0.0917;
    iq_gain      = 1.03;
    iq_phase_deg = 3.0;
    wait_samples(5000);
    measure_irr(irr_before);
    cfg.iq_enable     = 1'b1;
    cfg.iq_step_shift = 4'd6;
    wait_samples(400000);
    measure_irr(irr_after);
    $display("image rejection with 3 %% and 3 degrees: %.1f dB before, %.1f dB after", irr_before,
             irr_after);
    $display("IQ weight (%0d, %0d) in Q0.15", $signed(dut.u_iq.weight_re),
             $signed(dut.u_iq.weight_im));
    check(irr_before < 35.0, "imbalance visible without correction");
    check(irr_after >= 45.0, "image rejection after convergence");
    expected_checks += 2;
  endtask

  // Heads of real BPSK in 10 % of the samples pull the weight away from the imbalance, unless
  // the hold keeps them out of the update. The first run has no hold and must show the pull, so
  // that the second run's rejection proves the hold. The heads go on while the rejection is
  // measured, because the loop would otherwise pull the weight back within the measurement.
  task automatic run_iq_hold();
    real                irr_free;
    real                irr_held;
    logic signed [31:0] weight_re;
    logic signed [31:0] weight_im;
    longint             start;
    int                 moves;
    cfg          = cfg_default();
    cfg.dc_shift = 4'd10;
    signal_kind  = SIG_TWO_TONES;
    tone_freq    = 0.0917;
    iq_gain      = 1.03;
    iq_phase_deg = 3.0;
    heads_on     = 1'b1;
    wait_samples(5000);
    cfg.iq_enable     = 1'b1;
    cfg.iq_step_shift = 4'd6;
    wait_samples(400000);
    measure_irr(irr_free);

    // Weights cleared, then the same run with the hold
    cfg.iq_enable = 1'b0;
    wait_samples(100);
    heads_on      = 1'b1;
    hold_heads    = 1'b1;
    cfg.iq_enable = 1'b1;
    wait_samples(400000);

    // No weight change inside a held stretch, away from its edges
    while ((sample_seq + hold_margin) % frame_samples != 8) @(negedge clk);
    #1ps;
    weight_re = dut.u_iq.weight_re_acc;
    weight_im = dut.u_iq.weight_im_acc;
    start     = n;
    moves     = 0;
    while (n < start + head_samples) begin
      @(negedge clk);
      #1ps;
      if (dut.u_iq.weight_re_acc != weight_re || dut.u_iq.weight_im_acc != weight_im) moves++;
    end
    measure_irr(irr_held);
    heads_on   = 1'b0;
    hold_heads = 1'b0;
    iq_hold    = 1'b0;
    $display("image rejection with real heads in 10 %% of the samples: %.1f dB free, %.1f dB held",
             irr_free, irr_held);
    $display("%0d weight changes inside a held head", moves);
    check(irr_free < 35.0, "heads pull the free-running loop off the imbalance");
    check(irr_held >= 45.0, "image rejection with the heads held out");
    check(moves == 0, "weight steady while held");
    expected_checks += 3;
  endtask

  // Counting pattern through the transparent path, across resets of each side
  longint last_seq;
  bit     seq_started;

  function automatic longint word_seq(hfs_adc_t iq, longint near);
    longint value;
    value = (longint'($unsigned(iq.im)) << ADC_W) | longint'($unsigned(iq.re));
    value = value & 24'hFFFFFF;
    return value + ((near >> 24) << 24);
  endfunction

  task automatic run_reset();
    longint reset_seq;
    int     gaps;
    int     overflow_before;
    int     pops_before;
    cfg          = cfg_default();
    cfg.agc_init = 12'd1000;
    signal_kind  = SIG_COUNT;
    wait_samples(3000);
    check(agc_gain == 12'd1000 && status.agc_gain == 12'd1000, "gain follows agc_init");

    // ADC reset alone in mid-traffic
    pops_before = popped.size();
    reset_adc(5);
    while (!rst_n) @(negedge clk);
    #1ps;
    check(agc_gain == AGC_RESET_CODE, "gain word returns to its reset code");
    reset_seq = sample_seq;
    wait_samples(2000);
    check(flush_pulses == 2, $sformatf("%0d flush pulses after the ADC reset", flush_pulses));
    check_run(pops_before, reset_seq, "ADC reset");

    // Core reset alone in mid-traffic
    pops_before = popped.size();
    reset_core(40);
    reset_seq = sample_seq;
    wait_samples(2000);
    check(flush_pulses == 3, $sformatf("%0d flush pulses after the core reset", flush_pulses));
    check(status.agc_gain == 12'd1000, "status returns after the core reset");
    check_run(pops_before, reset_seq, "core reset");

    // Core stall: the gap after the stall equals the overflow count
    pops_before     = popped.size();
    overflow_before = overflow_pulses;
    core_stall      = 1'b1;
    adc_cycles(100);
    core_stall = 1'b0;
    adc_cycles(200);
    gaps = 0;
    for (int i = pops_before + 1; i < popped.size(); i++) begin
      longint step;
      step = word_seq(popped[i].iq, sample_seq) - word_seq(popped[i-1].iq, sample_seq);
      if (step != 1) begin
        gaps++;
        check(step - 1 == overflow_pulses - overflow_before, $sformatf(
              "gap of %0d samples, %0d overflow pulses", step - 1, overflow_pulses - overflow_before
              ));
      end
    end
    $display("core stall: %0d overflow pulses, %0d gap", overflow_pulses - overflow_before, gaps);
    check(gaps == 1 && overflow_pulses - overflow_before > 50, "one gap for the stall");
    adc_cycles(100);
    check(longint'(status.sat_count) == (clipped_since_reset & 16'hFFFF), $sformatf(
          "saturation count %0d, model %0d", status.sat_count, clipped_since_reset));

    // An odd number of drops leaves the toggle set; neither reset may count a drop
    leave_toggle_set();
    overflow_before = overflow_pulses;
    reset_adc(5);
    wait_samples(500);
    check(overflow_pulses == overflow_before, $sformatf(
          "%0d overflow pulses from an ADC reset", overflow_pulses - overflow_before));
    leave_toggle_set();
    overflow_before = overflow_pulses;
    reset_core(40);
    wait_samples(500);
    check(overflow_pulses == overflow_before, $sformatf(
          "%0d overflow pulses from a core reset", overflow_pulses - overflow_before));
    expected_checks += 15;
  endtask

  // Stalls the core until the drop toggle is left set (the probe only steers the stimulus)
  task automatic leave_toggle_set();
    for (int attempt = 0; attempt < 20 && !dut.overflow_toggle; attempt++) begin
      core_stall = 1'b1;
      adc_cycles(30 + attempt);
      core_stall = 1'b0;
      adc_cycles(50);
    end
    check(dut.overflow_toggle, "drop toggle could not be left set");
  endtask

  // After a reset: the first new word carries the break mark, is newer than the
  // reset, and the words after it are consecutive
  task automatic check_run(int from, longint reset_seq, string what);
    int first;
    first = -1;
    for (int i = from; i < popped.size(); i++) begin
      if (popped[i].brk) begin
        first = i;
        break;
      end
    end
    check(first >= 0, $sformatf("no break mark after the %s", what));
    if (first < 0) return;
    check(word_seq(popped[first].iq, reset_seq) >= reset_seq - 1, $sformatf(
          "stale word after the %s", what));
    for (int i = from + 1; i < first; i++) begin
      check(word_seq(popped[i].iq, reset_seq) == word_seq(popped[i-1].iq, reset_seq) + 1, $sformatf(
            "gap before the %s", what));
    end
    for (int i = first + 1; i < popped.size(); i++) begin
      check(word_seq(popped[i].iq, reset_seq) == word_seq(popped[i-1].iq, reset_seq) + 1, $sformatf(
            "gap after the %s", what));
      check(!popped[i].brk, "break mark on a later word");
    end
    $display("%s: first word after it is sample %0d, reset released at sample %0d", what, word_seq(
             popped[first].iq, reset_seq), reset_seq);
  endtask

  // Block power of constant inputs with DC removal off, up to both rails at -2048, where the
  // block mean reaches 2^23 and the status word must saturate
  task automatic run_power();
    int     levels   [4][2] = '{'{100, -37}, '{-2048, 0}, '{2047, -2048}, '{-2048, -2048}};
    longint mean;
    longint expected;
    cfg            = cfg_default();
    cfg.dc_shift   = 4'd0;
    cfg.agc_enable = 1'b0;
    cfg.agc_init   = AGC_RESET_CODE;
    signal_kind    = SIG_NONE;
    foreach (levels[k]) begin
      dc_re = real'(levels[k][0]);
      dc_im = real'(levels[k][1]);
      wait_samples(4 * 256);
      mean     = longint'(levels[k][0]) ** 2 + longint'(levels[k][1]) ** 2;
      expected = (mean >> 7 > 65535) ? 65535 : mean >> 7;
      $display("constant (%0d, %0d): block power %0d, expected %0d", levels[k][0], levels[k][1],
               status.power, expected);
      check(longint'(status.power) == expected, $sformatf(
            "block power %0d for (%0d, %0d), expected %0d",
            status.power,
            levels[k][0],
            levels[k][1],
            expected
            ));
    end

    // The count trails the input by the status refresh, so it is read after the clipping ends
    dc_re = 0.0;
    dc_im = 0.0;
    wait_samples(64);
    check(longint'(status.sat_count) == (clipped_since_reset & 16'hFFFF), $sformatf(
          "saturation count %0d, model %0d", status.sat_count, clipped_since_reset));
    expected_checks += 5;
  endtask

  // All loops on, with configuration changes, for the reference model
  task automatic run_bittrue();
    cfg               = cfg_default();
    cfg.dc_shift      = 4'd6;
    cfg.agc_enable    = 1'b1;
    cfg.iq_enable     = 1'b1;
    cfg.iq_step_shift = 4'd3;
    signal_kind       = SIG_NOISE;
    level_db          = 6.0;
    dc_re             = 60.0;
    dc_im             = -25.0;
    iq_gain           = 1.05;
    iq_phase_deg      = -4.0;
    wait_samples(6000);
    iq_hold = 1'b1;
    wait_samples(1500);
    iq_hold = 1'b0;
    wait_samples(4500);
    cfg.agc_target = 16'd2500;
    cfg.dc_shift   = 4'd9;
    wait_samples(6000);

    // Short frames with their heads held, as the core's frame timing does it
    level_db          = 24.0;
    cfg.iq_step_shift = 4'd1;
    frame_samples     = 2000;
    head_samples      = 300;
    hold_margin       = 16;
    heads_on          = 1'b1;
    hold_heads        = 1'b1;
    wait_samples(6000);
    heads_on       = 1'b0;
    hold_heads     = 1'b0;
    iq_hold        = 1'b0;
    cfg.agc_enable = 1'b0;
    cfg.agc_init   = 12'd700;
    cfg.iq_enable  = 1'b0;
    wait_samples(2000);
    cfg.agc_enable = 1'b1;
    cfg.iq_enable  = 1'b1;
    wait_samples(6000);

    // Limits: gain clamped at both ends, DC loop output clipped after a DC jump
    level_db = 45.0;
    dc_re    = -600.0;
    wait_samples(8000);
    dc_re = 600.0;
    dc_im = 500.0;
    wait_samples(3000);
    level_db = -45.0;
    dc_re    = 0.0;
    dc_im    = 0.0;
    wait_samples(8000);
    check(agc_gain == 12'd4095, "gain word clamped at its top");

    // Past the loop's first 16,384 updates, with a step shift whose slower step clips at 15
    level_db          = 0.0;
    cfg.iq_step_shift = 4'd14;
    wait_samples(12000);
    check(n >= 60000, "bit-true run length");
    check(dut.u_iq.settled, "IQ loop past its pull-in");
    check(held_cycles >= 2000, $sformatf("%0d cycles with the IQ loop held", held_cycles));
    expected_checks += 4;
  endtask

  initial begin
    #(40ms);
    $display("RESULT: FAIL watchdog expired");
    $finish;
  end

  initial begin
    void'($urandom(31));
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "bittrue";
    dump    = $test$plusargs("dump");
    bittrue = $test$plusargs("bittrue");
    if (dump) begin
      vector_file = $fopen("fe_vectors.txt", "w");
      $fdisplay(vector_file, "# n adc_re adc_im dc_shift agc_enable agc_target agc_attack %s",
                "agc_settle agc_init iq_enable iq_step iq_hold gain out_re out_im written");
    end
    cfg = cfg_default();
    #200ns;
    core_rst_raw_n = 1'b1;
    #500ns;
    rst_raw_n = 1'b1;
    wait_samples(100);

    case (scenario)
      "dc": run_dc();
      "agc": begin
        run_agc(20.0, 1, 16);
        reset_adc(3);
        run_agc(-20.0, 1, 16);
        reset_adc(3);
        run_agc(20.0, 0, 8);
        reset_adc(3);
        run_agc(-20.0, 0, 8);
      end
      "iq": run_iq();
      "iq_hold": run_iq_hold();
      "power": run_power();
      "reset": run_reset();
      default: run_bittrue();
    endcase

    // Drain: only the words of the last two samples may still be in flight
    core_stall    = 1'b0;
    ready_percent = 100;
    adc_cycles(50);
    #1ps;
    check(written.size() <= 2, $sformatf("%0d written words never popped", written.size()));
    check(popped_count > 1000, "words reached the core");
    expected_checks += 2;
    if (bittrue) begin
      check(model_cycles > 0, "ADC cycles compared with the model");
      expected_checks += 1;
      $display("%0d ADC cycles equal to the model", model_cycles);
    end
    if (dump) $fclose(vector_file);
    $display("%0d words written, %0d popped, %0d flush pulses, %0d overflow pulses", written_count,
             popped_count, flush_pulses, overflow_pulses);
    if (failures != 0) begin
      $display("RESULT: FAIL %0d of %0d checks failed", failures, checks);
    end else if (checks < expected_checks) begin
      $display("RESULT: FAIL %0d checks ran, %0d expected", checks, expected_checks);
    end else begin
      $display("%0d checks passed", checks);
      $display("RESULT: PASS");
    end
    $finish;
  end

endmodule
