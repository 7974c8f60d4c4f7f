// Testbench of hfs_rsmp: FIFO timing model, NCO updates and invariants, outputs checked over DPI
module hfs_rsmp_tb
  import hfs_pkg::*;
#(
    parameter int unsigned ANTENNAS = 2
);

  localparam hfs_cfg_t CFG = '{antennas: ANTENNAS, cir_taps: 32};
  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned CORE_PERIOD = 2604;
  localparam real ADC_PER_CORE = 30.4 / 384.0;
  localparam real PI = 3.14159265358979323846;
  localparam longint unsigned NOMINAL = 64'd2158845995;
  localparam int unsigned UPDATE_LEAD = UPD_LEAD_SYMS;

  typedef enum int {
    SCENARIO_RANDOM,
    SCENARIO_TONE,
    SCENARIO_RESET
  } scenario_e;

  typedef struct {
    int kind;
    longint apply_at;
    longint value;
    longint step;
    int late;
  } update_t;

  // Bit-true resampler of the model, restarted at every core reset. Each call returns -1, after
  // the model has printed why, when it cannot follow.
  import "DPI-C" function int hfs_dpi_rsmp_start(
    input int antennas,
    input int nominal,
    input int fir_taps,
    input int coef    []
  );

  import "DPI-C" function int hfs_dpi_rsmp_pop(
    input int i,
    input int re0,
    input int im0,
    input int re1,
    input int im1,
    input int brk
  );

  import "DPI-C" function int hfs_dpi_rsmp_update(
    input int     kind,
    input int     apply_at,
    input longint value,
    input longint step
  );

  import "DPI-C" function int hfs_dpi_rsmp_half(
    input  int h,
    output int re0,
    output int im0,
    output int re1,
    output int im1,
    output int sym_brk
  );

  // Clock and reset
  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle = 0;

  always #(CORE_PERIOD / 2) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  hfs_rsmp_cfg_t                 cfg;
  logic           [ANTENNAS-1:0] fifo_rvalid;
  logic           [ANTENNAS-1:0] fifo_rready;
  hfs_fifo_word_t [ANTENNAS-1:0] fifo_rdata;
  logic                          tnco_upd_valid;
  hfs_tnco_upd_t                 tnco_upd;
  logic                          cnco_upd_valid;
  hfs_cnco_upd_t                 cnco_upd;
  logic                          half_valid;
  logic                          half_on_time;
  hfs_cplx_t      [ANTENNAS-1:0] half_iq;
  logic                          sym_valid;
  hfs_sym_meta_t                 sym_meta;
  hfs_cplx_t      [ANTENNAS-1:0] sym_iq;
  logic           [  TNCO_W-1:0] tnco_rate;
  logic           [  CNCO_W-1:0] cnco_freq;
  logic                          upd_late;
  logic                          upd_late_clear;

  hfs_rsmp #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .fifo_rvalid   (fifo_rvalid),
      .fifo_rready   (fifo_rready),
      .fifo_rdata    (fifo_rdata),
      .tnco_upd_valid(tnco_upd_valid),
      .tnco_upd      (tnco_upd),
      .cnco_upd_valid(cnco_upd_valid),
      .cnco_upd      (cnco_upd),
      .half_valid    (half_valid),
      .half_on_time  (half_on_time),
      .half_iq       (half_iq),
      .sym_valid     (sym_valid),
      .sym_meta      (sym_meta),
      .sym_iq        (sym_iq),
      .tnco_rate     (tnco_rate),
      .cnco_freq     (cnco_freq),
      .upd_late      (upd_late),
      .upd_late_clear(upd_late_clear)
  );

  // Run settings
  scenario_e scenario;
  int        symbols_wanted;
  longint    cycle_limit;
  int        bunch_permille;

  // Check bookkeeping
  int        checks = 0;
  int        failures = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= 20) $display("CHECK FAILED at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Printed fields pass through these, because Verilator 5.052 keeps the bits above
  // a field of a packed-array element when it prints one.
  function automatic int from_adc(logic [ADC_W-1:0] value);
    return int'($signed(value));
  endfunction

  function automatic int from_iq(logic [IQ_W-1:0] value);
    return int'($signed(value));
  endfunction

  function automatic real real_abs(real x);
    return x < 0.0 ? -x : x;
  endfunction

  // Deterministic random numbers
  int unsigned seed_state = 32'h1234_5678;

  function automatic int unsigned next_random();
    seed_state ^= seed_state << 13;
    seed_state ^= seed_state >> 17;
    seed_state ^= seed_state << 5;
    return seed_state;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(next_random() % (high - low + 1));
  endfunction

  // Roughly Gaussian sample clipped to 12 bits
  function automatic int random_sample(int rms);
    int sum = 0;
    for (int k = 0; k < 4; k++) sum += random_range(-2048, 2047);
    sum = sum * rms / 2048;
    if (sum > 2047) sum = 2047;
    if (sum < -2048) sum = -2048;
    return sum;
  endfunction

  // Matched filter coefficients: SRRC, roll-off 0.05, 2 samples per symbol
  function automatic int srrc_coef(int distance);
    real t;
    real beta;
    real h;
    real num;
    real den;
    beta = 0.05;
    t    = distance / 2.0;
    if (distance == 0) begin
      h = 1.0 - beta + 4.0 * beta / PI;
    end else if (real_abs(real_abs(4.0 * beta * t) - 1.0) < 1e-9) begin
      h = beta / $sqrt(2.0) *
          ((1.0 + 2.0 / PI) * $sin(PI / (4.0 * beta)) + (1.0 - 2.0 / PI) * $cos(PI / (4.0 * beta)));
    end else begin
      num = $sin(PI * t * (1.0 - beta)) + 4.0 * beta * t * $cos(PI * t * (1.0 + beta));
      den = PI * t * (1.0 - (4.0 * beta * t) * (4.0 * beta * t));
      h   = num / den;
    end
    return int'(h / (1.0 - beta + 4.0 * beta / PI) * 16384.0);
  endfunction

  // Model restart with the configuration in force
  task automatic start_model();
    int coef[FIR_HALF_TAPS];
    for (int d = 0; d < FIR_HALF_TAPS; d++) coef[d] = from_iq(cfg.fir_coef[d]);
    if (hfs_dpi_rsmp_start(ANTENNAS, int'(cfg.tnco_nominal), int'(cfg.fir_taps), coef) != 0) begin
      $fatal(1, "the model does not take this configuration");
    end
  endtask

  // ADC and FIFO model: samples become visible after a synchronizer delay, and
  // in bunched stretches several samples become visible in the same cycle.
  typedef struct {
    hfs_fifo_word_t word;
    longint visible;
  } fifo_entry_t;

  fifo_entry_t fifo_q                [ANTENNAS] [$];
  real         adc_phase = 0.0;
  longint      adc_index = 0;
  longint      produced = 0;
  longint      popped = 0;
  longint      hold_until = 0;
  longint      last_visible          [ANTENNAS];
  bit          next_brk = 1'b0;
  int          gap_left = 0;
  real         tone_step;
  int          tone_amplitude = 1500;

  function automatic hfs_adc_t make_sample(int antenna);
    hfs_adc_t s;
    if (scenario == SCENARIO_TONE) begin
      s.re = ADC_W'(int'($floor(tone_amplitude * $cos(tone_step * adc_index) + 0.5)));
      s.im = ADC_W'(int'($floor(tone_amplitude * $sin(tone_step * adc_index) + 0.5)));
    end else if (next_random() % 500 == 0) begin
      s.re = (next_random() % 2 == 0) ? 12'sh7ff : 12'sh800;
      s.im = (next_random() % 2 == 0) ? 12'sh7ff : 12'sh800;
    end else begin
      s.re = ADC_W'(random_sample(antenna == 0 ? 600 : 900));
      s.im = ADC_W'(random_sample(antenna == 0 ? 600 : 900));
    end
    return s;
  endfunction

  longint input_index = 0;
  bit     break_request = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      check(fifo_rready == '0, "FIFO popped while in reset");
      for (int a = 0; a < ANTENNAS; a++) fifo_q[a].delete();
      next_brk = 1'b1;
      fifo_rvalid <= '0;
      fifo_rdata  <= '0;
    end else begin
      // Pops go to the model as they are taken
      if (fifo_rready != '0) begin
        int re  [2];
        int im  [2];
        bit brk;
        check(fifo_rready == '1 && fifo_rvalid == '1, "pop not in lockstep or without data");
        re  = '{0, 0};
        im  = '{0, 0};
        brk = 1'b0;
        for (int a = 0; a < ANTENNAS; a++) begin
          hfs_fifo_word_t word;
          word  = fifo_rdata[a];
          re[a] = from_adc(word.iq.re);
          im[a] = from_adc(word.iq.im);
          brk   = brk | word.brk;
          void'(fifo_q[a].pop_front());
        end
        if (hfs_dpi_rsmp_pop(int'(input_index), re[0], im[0], re[1], im[1], int'(brk)) != 0) begin
          $fatal(1, "pop %0d out of sequence for the model", input_index);
        end
        input_index++;
        popped++;
      end

      // A stream break drops some samples and marks the next one
      if (break_request) begin
        break_request = 1'b0;
        gap_left      = 40;
        next_brk      = 1'b1;
      end

      // New ADC sample
      adc_phase = adc_phase + ADC_PER_CORE;
      if (adc_phase >= 1.0) begin
        adc_phase = adc_phase - 1.0;
        adc_index++;
        if (gap_left > 0) begin
          gap_left--;
        end else begin
          if (bunch_permille > 0 && int'(next_random() % 1000) < bunch_permille) begin
            hold_until = cycle + longint'(random_range(30, 110));
          end
          for (int a = 0; a < ANTENNAS; a++) begin
            fifo_entry_t e;
            longint      visible;
            e.word.iq  = make_sample(a);
            e.word.brk = next_brk;
            visible    = cycle + longint'(random_range(2, 4));
            if (visible < hold_until) visible = hold_until;
            if (visible < last_visible[a]) visible = last_visible[a];
            last_visible[a] = visible;
            e.visible       = visible;
            fifo_q[a].push_back(e);
            check(fifo_q[a].size() <= FIFO_DEPTH, "FIFO model overflow, a sample would be lost");
          end
          produced++;
          next_brk = 1'b0;
        end
      end

      // What the core side sees in the next cycle
      for (int a = 0; a < ANTENNAS; a++) begin
        fifo_rvalid[a] <= fifo_q[a].size() > 0 && fifo_q[a][0].visible <= cycle + 1;
        fifo_rdata[a]  <= fifo_q[a].size() > 0 ? fifo_q[a][0].word : '0;
      end
    end
  end

  // Update schedule, in output symbols
  update_t schedule        [$];
  update_t urgent          [$];
  update_t applied         [$];
  int      next_update = 0;

  function automatic longint ppm_rate(real ppm);
    return longint'($floor(real'(NOMINAL) * (1.0 + ppm * 1e-6) + 0.5));
  endfunction

  function automatic longint step_word(real half_samples);
    return longint'($floor(half_samples * 1073741824.0 + 0.5));
  endfunction

  task automatic add_update(int kind, longint apply_at, longint value, longint step, int late);
    update_t u;
    u.kind     = kind;
    u.apply_at = apply_at;
    u.value    = value;
    u.step     = step;
    u.late     = late;
    schedule.push_back(u);
  endtask

  // A late update must be dropped, so the model never sees it
  task automatic send_update(update_t u);
    if (u.late == 0 && hfs_dpi_rsmp_update(u.kind, int'(u.apply_at), u.value, u.step) != 0) begin
      $fatal(1, "update for symbol %0d refused by the model", u.apply_at);
    end
    if (u.kind == 0) begin
      tnco_upd.rate       <= TNCO_W'(u.value);
      tnco_upd.phase_step <= (TNCO_FRAC_W + 1)'(u.step);
      tnco_upd.apply_at   <= SYM_IDX_W'(u.apply_at);
      tnco_upd_valid      <= 1'b1;
    end else begin
      cnco_upd.freq     <= CNCO_W'(u.value);
      cnco_upd.apply_at <= SYM_IDX_W'(u.apply_at);
      cnco_upd_valid    <= 1'b1;
    end
    if (u.late == 0) applied.push_back(u);
  endtask

  // Output monitor
  longint half_count = 0;
  int     brk_symbols = 0;
  int     back_to_back = 0;
  int     ring_peak = 0;
  int     fifo_peak = 0;
  longint last_start = -100;
  longint sym_count = 0;
  longint last_half_cycle = -100;
  int     model_sym_brk;
  longint model_halves = 0;
  bit     expect_brk_symbol = 1'b0;
  real    sym_phase                [$];
  real    sym_re                   [$];
  real    sym_im                   [$];

  // Coverage of the bunched-input case: how far the FIFO and the ring back up,
  // and how often the filter runs folds back to back
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_mf.start) begin
        if (cycle - last_start == 25) back_to_back++;
        last_start = cycle;
      end
      if (int'(u_dut.fill) > ring_peak) ring_peak = int'(u_dut.fill);
      if (fifo_q[0].size() > fifo_peak) fifo_peak = fifo_q[0].size();
    end
  end

  always @(posedge clk) begin
    tnco_upd_valid <= 1'b0;
    cnco_upd_valid <= 1'b0;
    if (rst_n && urgent.size() > 0) begin
      send_update(urgent.pop_front());
    end
    if (rst_n && half_valid) begin
      check(cycle - last_half_cycle >= 25, "half beats closer than 25 cycles");
      last_half_cycle = cycle;
      check(half_on_time == (half_count % 2 == 0), "on-time phase does not alternate");
      check(sym_valid == half_on_time, "symbol beat without on-time half beat");
      begin
        int want_re[2];
        int want_im[2];
        if (hfs_dpi_rsmp_half(
                int'(half_count), want_re[0], want_im[0], want_re[1], want_im[1], model_sym_brk
            ) != 0) begin
          $fatal(1, "half sample %0d: no model value", half_count);
        end
        for (int a = 0; a < ANTENNAS; a++) begin
          hfs_cplx_t value;
          value = half_iq[a];
          if (from_iq(value.re) != want_re[a] || from_iq(value.im) != want_im[a]) begin
            $fatal(1, "half sample %0d antenna %0d: %0d %0d, the model gives %0d %0d", half_count,
                   a, from_iq(value.re), from_iq(value.im), want_re[a], want_im[a]);
          end
        end
      end
      half_count++;
      model_halves++;
    end else if (rst_n) begin
      check(!sym_valid, "symbol beat without half beat");
    end

    if (rst_n && sym_valid) begin
      check(sym_meta.idx == SYM_IDX_W'(sym_count), $sformatf(
            "symbol index %0d, expected %0d", sym_meta.idx, sym_count));
      check(sym_iq == half_iq, "symbol value differs from its half beat");
      // The NCO may run at most four half samples ahead of the symbol leaving
      check((u_dut.u_nco.next_half_q - {sym_meta.idx, 1'b0}) <= 33'd5, $sformatf(
            "NCO placed up to half %0d at symbol %0d", u_dut.u_nco.next_half_q - 1, sym_meta.idx));
      if (int'(sym_meta.brk) != model_sym_brk) begin
        $fatal(1, "symbol %0d: break mark %0d, the model gives %0d", sym_count, sym_meta.brk,
               model_sym_brk);
      end
      begin
        hfs_cplx_t first;
        first = sym_iq[0];
        sym_re.push_back(real'(from_iq(first.re)));
        sym_im.push_back(real'(from_iq(first.im)));
      end
      if (sym_count == 0) check(sym_meta.brk, "first symbol after reset has no break mark");
      if (sym_meta.brk) brk_symbols++;
      sym_count++;
      if (scenario == SCENARIO_RANDOM && sym_count >= 3500 && sym_count <= 4700 &&
          sym_count % 400 == 300) begin
        break_request = 1'b1;
      end
      if (sym_count == 5990) check(!upd_late, "upd_late set with no late update");

      // Send the next update right after symbol apply_at - lead has left. The tone
      // run uses a lead of 3, one less than the conventions ask, to show the
      // margin. A late update goes out 20 symbols after its apply_at.
      if (next_update < schedule.size()) begin
        longint send_after;
        if (schedule[next_update].late != 0) begin
          send_after = schedule[next_update].apply_at + 20;
        end else if (scenario == SCENARIO_TONE) begin
          send_after = schedule[next_update].apply_at - 3;
        end else begin
          send_after = schedule[next_update].apply_at - longint'(UPDATE_LEAD);
        end
        if (send_after <= sym_count - 1) begin
          $display("update %0d (kind %0d, apply_at %0d) sent after symbol %0d", next_update,
                   schedule[next_update].kind, schedule[next_update].apply_at, sym_count - 1);
          send_update(schedule[next_update]);
          next_update++;
        end
      end
    end
  end

  // Phase continuity on the tone. With a one-tap filter, symbol s carries half
  // sample 2s - 64, whose phase follows from the positions and carrier phases
  // that the update rules give.
  function automatic real rate_at(longint half, int kind);
    real value;
    value = (kind == 0) ? real'(NOMINAL) : 0.0;
    for (int k = 0; k < applied.size(); k++) begin
      if (applied[k].kind == kind && 2 * applied[k].apply_at <= half) begin
        value = real'(applied[k].value);
        if (kind == 0 && 2 * applied[k].apply_at == half) begin
          value = value + real'(applied[k].step) / 1073741824.0 * real'(applied[k].value);
        end
      end
    end

    // A timing step turns the carrier phase by the carrier advance over the step
    if (kind == 1) begin
      for (int k = 0; k < applied.size(); k++) begin
        if (applied[k].kind == 0 && 2 * applied[k].apply_at == half) begin
          value = value * (1.0 + real'(applied[k].step) / 1073741824.0);
        end
      end
    end
    return value;
  endfunction

  function automatic real wrap_phase(real x);
    while (x > PI) x = x - 2.0 * PI;
    while (x <= -PI) x = x + 2.0 * PI;
    return x;
  endfunction

  task automatic check_tone();
    real worst = 0.0;
    int  counted = 0;
    real err_power = 0.0;
    real sig_power = 0.0;
    real gain_re = 0.0;
    real gain_im = 0.0;
    real ref_phase = 0.0;
    real ref_re            [$];
    real ref_im            [$];
    int  first = 40;
    int  n = sym_re.size();

    for (int s = first; s < n; s++) begin
      real    measured;
      real    predicted;
      real    error;
      longint h;
      h = 2 * s - 64;
      measured = wrap_phase($atan2(sym_im[s], sym_re[s]) - $atan2(sym_im[s-1], sym_re[s-1]));
      predicted = tone_step * (rate_at(h - 1, 0) + rate_at(h, 0)) / 1073741824.0 -
          2.0 * PI * (rate_at(h - 1, 1) + rate_at(h, 1)) / 4294967296.0;
      predicted = wrap_phase(predicted);
      error = real_abs(wrap_phase(measured - predicted));
      if (error > worst) worst = error;
      if (error > 0.005) begin
        check(1'b0, $sformatf(
              "tone phase step at symbol %0d: %f rad, expected %f", s, measured, predicted));
      end
      counted++;
    end
    check(counted > 1000, "too few symbols for the tone check");
    $display("tone phase check: %0d symbols, worst error %f rad", counted, worst);

    // Chain SNR on the tone: fit one complex gain to the predicted phase track
    for (int s = first; s < n; s++) begin
      longint h;
      h = 2 * s - 64;
      if (s > first) begin
        ref_phase = ref_phase + tone_step * (rate_at(h - 1, 0) + rate_at(h, 0)) / 1073741824.0 -
            2.0 * PI * (rate_at(h - 1, 1) + rate_at(h, 1)) / 4294967296.0;
      end
      ref_re.push_back($cos(ref_phase));
      ref_im.push_back($sin(ref_phase));
      gain_re += sym_re[s] * $cos(ref_phase) + sym_im[s] * $sin(ref_phase);
      gain_im += sym_im[s] * $cos(ref_phase) - sym_re[s] * $sin(ref_phase);
    end
    gain_re = gain_re / (n - first);
    gain_im = gain_im / (n - first);
    for (int s = first; s < n; s++) begin
      real fit_re;
      real fit_im;
      fit_re = gain_re * ref_re[s-first] - gain_im * ref_im[s-first];
      fit_im = gain_re * ref_im[s-first] + gain_im * ref_re[s-first];
      err_power += (sym_re[s] - fit_re) ** 2 + (sym_im[s] - fit_im) ** 2;
      sig_power += fit_re ** 2 + fit_im ** 2;
    end
    $display("tone SNR through the chain: %0.1f dB (share 45 dB)", 10.0 * $log10
             (sig_power / err_power));
    check(10.0 * $log10(sig_power / err_power) >= 45.0, "tone SNR below the 45 dB share");
  endtask

  // Consumed inputs against the rate words: about 1 + sum of increments, plus the
  // taps ahead of the base and what the ring and pipeline hold
  task automatic check_rate();
    real position = 1.0;
    real consumed;
    for (longint h = 1; h < half_count; h++) begin
      position = position + rate_at(h, 0) / 1073741824.0;
    end
    consumed = real'(popped) - position;
    $display("inputs popped %0d, position of the last half sample %0.2f", popped, position);
    check(consumed >= 2.0 && consumed <= 2.0 + 16.0 + 12.0, $sformatf(
          "popped inputs do not match the rate words: %0.2f beyond the last position", consumed));
    check(produced - popped == longint'(fifo_q[0].size()), "samples lost between FIFO and pop");
  endtask

  // Late flag
  task automatic check_late(bit expected);
    check(upd_late == expected, $sformatf("upd_late is %0b, expected %0b", upd_late, expected));
  endtask

  // Main sequence
  initial begin
    string name;
    int    taps_override;
    rst_n          = 1'b0;
    tnco_upd_valid = 1'b0;
    cnco_upd_valid = 1'b0;
    tnco_upd       = '0;
    cnco_upd       = '0;
    upd_late_clear = 1'b0;
    bunch_permille = 0;

    if (!$value$plusargs("scenario=%s", name)) name = "random";
    scenario = name == "tone" ? SCENARIO_TONE : name == "reset" ? SCENARIO_RESET : SCENARIO_RANDOM;
    tone_step = 2.0 * PI * 0.03;

    cfg = '0;
    cfg.tnco_nominal = TNCO_W'(NOMINAL);
    if (scenario == SCENARIO_TONE) begin
      cfg.fir_taps    = 8'd1;
      cfg.fir_coef[0] = 16'sd32767;
      // Outside the one-tap filter, so it must have no effect
      cfg.fir_coef[1] = 16'sd12345;
    end else begin
      // The reset run takes an even count, which acts as 99 taps
      cfg.fir_taps = scenario == SCENARIO_RESET ? 8'd100 : 8'd129;
      for (int d = 0; d < FIR_HALF_TAPS; d++) cfg.fir_coef[d] = FIR_COEF_W'(srrc_coef(d));
    end
    if ($value$plusargs("fir_taps=%d", taps_override)) cfg.fir_taps = 8'(taps_override);

    case (scenario)
      SCENARIO_TONE: begin
        symbols_wanted = 2600;
        add_update(0, 600, ppm_rate(100.0), step_word(0.5), 0);
        add_update(1, 900, 42949673, 0, 0);
        add_update(0, 1300, ppm_rate(-100.0), 0, 0);
        add_update(1, 1700, -55834575, 0, 0);
        add_update(0, 2100, ppm_rate(-100.0), -step_word(1.0), 0);
      end
      SCENARIO_RESET: begin
        symbols_wanted = 2500;
        bunch_permille = 20;
        add_update(0, 300, ppm_rate(100.0), step_word(-0.3), 0);
        add_update(1, 500, 56811737, 0, 0);
      end
      default: begin
        symbols_wanted = 7000;
        bunch_permille = 25;
        add_update(1, 800, 56811737, 0, 0);
        add_update(0, 1000, ppm_rate(100.0), 0, 0);
        add_update(1, 2000, -20000000, 0, 0);
        add_update(0, 2500, ppm_rate(100.0), -step_word(1.0), 0);
        add_update(0, 3000, ppm_rate(-100.0), step_word(0.3), 0);
        add_update(1, 4500, 1234567, 0, 0);
        add_update(0, 5000, NOMINAL, -step_word(0.25), 0);
        add_update(0, 5500, NOMINAL, step_word(0.99), 0);
        add_update(1, 6000, 7777777, 0, 1);
      end
    endcase
    cycle_limit = longint'(symbols_wanted + (scenario == SCENARIO_RESET ? 1200 : 0)) * 60 + 20000;

    start_model();
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    if (scenario == SCENARIO_RESET) begin
      // Core reset in mid-stream, then a second segment from a fresh state
      wait (sym_count == 1200);
      repeat (random_range(1, 20)) @(posedge clk);
      #1 rst_n = 1'b0;
      repeat (12) @(posedge clk);
      check(sym_count == 1200 || sym_count == 1201, "symbols lost before the reset");
      sym_count       = 0;
      half_count      = 0;
      input_index     = 0;
      popped          = 0;
      produced        = 0;
      last_half_cycle = -100;
      applied.delete();
      schedule.delete();
      next_update = 0;
      for (int a = 0; a < ANTENNAS; a++) last_visible[a] = 0;
      sym_re.delete();
      sym_im.delete();
      start_model();
      // An update in the first cycle after reset, well ahead of its symbol
      urgent.push_back('{kind: 0, apply_at: 200, value: ppm_rate(-100.0), step: 0, late: 0});
      add_update(1, 700, -30000000, 0, 0);
      #1 rst_n = 1'b1;
    end

    wait (sym_count == symbols_wanted);
    repeat (10) @(posedge clk);

    if (scenario == SCENARIO_RANDOM) begin
      check_late(1'b1);
      @(posedge clk) upd_late_clear <= 1'b1;
      @(posedge clk) upd_late_clear <= 1'b0;
      @(posedge clk);
      check_late(1'b0);
    end else begin
      check_late(1'b0);
    end

    // Words in force at the end
    begin
      automatic longint last_rate = NOMINAL;
      automatic longint last_freq = 0;
      foreach (applied[k]) begin
        if (applied[k].kind == 0) last_rate = applied[k].value;
        else last_freq = applied[k].value;
      end
      check(tnco_rate == TNCO_W'(last_rate), "tnco_rate is not the last applied rate");
      check(cnco_freq == CNCO_W'(last_freq), "cnco_freq is not the last applied frequency");
    end

    check(next_update == schedule.size(), "not every update was sent");
    check(brk_symbols == (scenario == SCENARIO_TONE ? 1 : scenario == SCENARIO_RESET ? 2 : 5),
          $sformatf("%0d symbols carry a break mark", brk_symbols));
    $display("back-to-back folds %0d, ring peak %0d, FIFO peak %0d of %0d", back_to_back,
             ring_peak, fifo_peak, FIFO_DEPTH);
    if (bunch_permille > 0) begin
      check(fifo_peak >= 6 && ring_peak >= 8, "bunched input never built a backlog");
    end
    check(sym_count * 2 == half_count || sym_count * 2 == half_count + 1,
          "not one symbol per two half samples");
    check_rate();
    if (scenario == SCENARIO_TONE) check_tone();

    $display("checks %0d, failures %0d, symbols %0d, inputs %0d", checks, failures, sym_count,
             popped);
    $display("half samples equal to the model %0d, the last segment's %0d", model_halves,
             half_count);
    if (failures == 0 && checks > symbols_wanted * 4) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL (%0d of %0d checks failed)", failures, checks);
    end
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > cycle_limit && cycle_limit > 0) begin
      $display("RESULT: FAIL watchdog at cycle %0d, %0d symbols", cycle, sym_count);
      $finish;
    end
  end

endmodule
