// Testbench of hfs_trk alone: measurements back to back, behind a coarse one, and one too many
`include "hfs_tb_pkg.svh"

module tb_trk;
  import hfs_pkg::*;
  import hfs_tb_pkg::*;
  import hfs_trk_model_pkg::*;

  localparam hfs_cfg_t CFG = HFS_CFG_SMALL;
  localparam logic [TNCO_W-1:0] TNCO_NOMINAL = 32'd2158843244;
  localparam int unsigned FRAME_SYMS = 4200;
  localparam int unsigned FIRST_POS = 1000;
  localparam int unsigned REPORT_DELAY = 300;
  localparam int unsigned WINDOW_END = 600;
  localparam int unsigned APPLY_OFFSET = 32;
  localparam int unsigned SYMBOL_CYCLES = 4;
  localparam int unsigned FRAMES = 10;
  localparam int unsigned ALIAS_RUN_SLACK = 2000;
  localparam int unsigned LATE_ALIAS_END = 200;
  localparam real AMPLITUDE = 1048576.0;
  localparam int FIRST_SYMBOL = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Unit under test
  hfs_trk_cfg_t trk_cfg;
  hfs_tb_tally  tally = new();

  `include "hfs_tb_trk.svh"

  // Symbol stream
  logic [SYM_IDX_W-1:0] latest;
  int                   sym_phase;

  always @(posedge clk) begin
    if (!rst_n) begin
      sym_valid <= 1'b0;
      sym_meta  <= '0;
      latest    <= '0;
      sym_phase <= 0;
    end else begin
      sym_valid <= 1'b0;
      sym_phase <= (sym_phase + 1) % SYMBOL_CYCLES;
      if (sym_phase == 0) begin
        sym_valid    <= 1'b1;
        sym_meta     <= '0;
        sym_meta.idx <= latest + 1'b1;
        latest       <= latest + 1'b1;
      end
    end
  end

  // Counts, and every update against the model as it leaves the unit
  int                   seq;
  int                   lost_seen;
  int                   lost_expected;
  int                   coarse_answers;
  logic [SYM_IDX_W-1:0] carrier_at;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cnco_valid) begin
        check_update(0, cnco_upd.apply_at, long_value(cnco_upd.freq), 0, int'(latest));
        carrier_at <= cnco_upd.apply_at;
      end
      if (tnco_valid) begin
        check_update(1, tnco_upd.apply_at, longint'(tnco_upd.rate), long_value(
                     TNCO_W'(tnco_upd.phase_step)), int'(latest));
      end
      if (deadline_miss) $fatal(1, "deadline miss at symbol %0d, every update is in time", latest);
      if (coarse_done) coarse_answers++;
      if (report_lost) begin
        lost_seen++;
        check_lost(int'(latest));
      end
    end
  end

  // Stimulus values
  function automatic hfs_acc_t phasor(real magnitude, real angle);
    hfs_acc_t value;
    value.re = CORR_ACC_W'($rtoi(magnitude * $cos(angle)));
    value.im = CORR_ACC_W'($rtoi(magnitude * $sin(angle)));
    return value;
  endfunction

  function automatic logic [PEAK_POWER_W-1:0] power(hfs_acc_t value);
    longint re = longint'(value.re) >>> 8;
    longint im = longint'(value.im) >>> 8;
    return PEAK_POWER_W'(re * re + im * im);
  endfunction

  // A head measured tau symbols early, its carrier at angle
  function automatic hfs_peak_t head_report(int frame, logic pair, real tau, real angle);
    hfs_peak_t p;
    p                = '0;
    p.pair           = pair;
    p.pos            = SYM_IDX_W'(FIRST_POS + frame * FRAME_SYMS);
    p.pos_next       = p.pos;
    p.last_idx       = p.pos + SYM_IDX_W'(WINDOW_END);
    p.value[0]       = phasor(AMPLITUDE, angle);
    p.value_next[0]  = p.value[0];
    p.value_early[0] = phasor(AMPLITUDE * (0.5 - tau), angle);
    p.value_late[0]  = phasor(AMPLITUDE * (0.5 + tau), angle);
    p.on_time        = power(p.value[0]);
    p.early          = power(p.value_early[0]);
    p.late           = power(p.value_late[0]);
    return p;
  endfunction

  // The repeated part of a head against its first part, turned by angle over span symbols
  function automatic hfs_peak_t alias_report(int frame, logic first, logic last, int span,
                                             real angle);
    hfs_peak_t p;
    p               = '0;
    p.alias_pair    = 1'b1;
    p.pair          = first;
    p.alias_last    = last;
    p.frame_len     = FRAME_LEN_W'(FRAME_SYMS);
    p.head_len      = (HEAD_LEN_W + 1)'(span);
    p.pos           = SYM_IDX_W'(FIRST_POS + frame * FRAME_SYMS);
    p.pos_next      = p.pos;
    p.last_idx      = p.pos + SYM_IDX_W'(WINDOW_END);
    p.value_next[0] = phasor(AMPLITUDE / 2.0, 0.3);
    p.value[0]      = phasor(AMPLITUDE / 2.0, 0.3 + angle);
    return p;
  endfunction

  function automatic hfs_coarse_meas_t coarse_meas(int frame, logic wrap, real angle);
    hfs_coarse_meas_t c;
    c          = '0;
    c.wrap     = wrap;
    c.down     = 1'b0;
    c.delay    = DELAY_W'(50);
    c.re       = COARSE_SUM_W'($rtoi(AMPLITUDE * $cos(angle)));
    c.im       = COARSE_SUM_W'($rtoi(AMPLITUDE * $sin(angle)));
    c.last_idx = SYM_IDX_W'(FIRST_POS + frame * FRAME_SYMS + WINDOW_END);
    return c;
  endfunction

  task automatic offer(string record);
    check_offer(record);
    seq++;
  endtask

  task automatic offer_peak(hfs_peak_t p);
    peak_valid <= 1'b1;
    peak       <= p;
    offer(peak_record(seq, p));
  endtask

  task automatic offer_coarse(hfs_coarse_meas_t c);
    coarse_valid <= 1'b1;
    coarse       <= c;
    offer(coarse_record(seq, c));
  endtask

  // The frame-to-frame phase of a locked head, offered until the unit takes it
  task automatic offer_drift(int frame, real angle);
    longint re;
    longint im;
    drift          <= '0;
    drift.locked   <= 1'b1;
    drift.pos      <= SYM_IDX_W'(FIRST_POS + frame * FRAME_SYMS + 150);
    drift.last_idx <= SYM_IDX_W'(FIRST_POS + frame * FRAME_SYMS + WINDOW_END);
    re = longint'(1.5e9 * $cos(angle));
    im = longint'(1.5e9 * $sin(angle));
    drift.re    <= DRIFT_SUM_W'(re);
    drift.im    <= DRIFT_SUM_W'(im);
    drift_valid <= 1'b1;
    @(posedge clk);
    while (!drift_ready) @(posedge clk);
    drift_valid <= 1'b0;
    offer($sformatf(
          "%0d 4 %0d 1 %0d 0 0 0 0 0 0 %0d %0d 0 0 0 0 0 0 0 0 0 0 0 0 0 0",
          seq,
          FIRST_POS + frame * FRAME_SYMS + WINDOW_END,
          FIRST_POS + frame * FRAME_SYMS + 150,
          re,
          im
          ));
  endtask

  task automatic settle_offers();
    @(posedge clk);
    peak_valid   <= 1'b0;
    coarse_valid <= 1'b0;
    repeat (3) @(posedge clk);
  endtask

  task automatic wait_symbol(int index);
    while (int'(latest) < index) @(posedge clk);
  endtask

  task automatic wait_idle();
    while (trk_busy) @(posedge clk);
  endtask

  real carrier;

  initial begin
    trk_cfg               = '0;
    trk_cfg.fine_enable   = 1'b1;
    trk_cfg.timing_enable = 1'b1;
    trk_cfg.dpll_shift    = 1;
    trk_cfg.kp_shift      = 1;
    trk_cfg.ki_shift      = 12;
    trk_cfg.apply_offset  = 10'(APPLY_OFFSET);
    trk_cfg.narrow_shift  = 3;
    trk_cfg.narrow_after  = 2;
    trk_cfg.drift_enable  = 1'b1;
    peak_valid            = 1'b0;
    coarse_valid          = 1'b0;
    drift_valid           = 1'b0;
    drift                 = '0;
    peak                  = '0;
    coarse                = '0;
    seq                   = 0;
    lost_seen             = 0;
    lost_expected         = 0;
    coarse_answers        = 0;
    carrier               = 0.0;

    if (hfs_dpi_trk_start(
            trk_cfg.fine_enable,
            trk_cfg.timing_enable,
            trk_cfg.dpll_shift,
            trk_cfg.kp_shift,
            trk_cfg.ki_shift,
            trk_cfg.nco_hold,
            longint'(trk_cfg.nco_hold_freq),
            trk_cfg.apply_offset,
            int'(TNCO_NOMINAL),
            trk_cfg.narrow_shift,
            trk_cfg.narrow_after,
            trk_cfg.drift_enable,
            FIRST_SYMBOL
        ) != 0) begin
      $fatal(1, "the model does not take this configuration");
    end

    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    for (int frame = 0; frame < FRAMES; frame++) begin
      real tau;
      wait_symbol(FIRST_POS + frame * FRAME_SYMS + REPORT_DELAY);
      @(posedge clk);
      carrier += 0.25;
      tau = (frame == 0) ? 0.45 : 0.02 * frame - 0.05;
      case (frame)
        // A coarse measurement in flight when the peak arrives
        1: begin
          offer_coarse(coarse_meas(frame, 1'b0, 0.2));
          @(posedge clk);
          coarse_valid <= 1'b0;
          repeat (4) @(posedge clk);
          tally.check(trk_busy, "engine busy with the coarse measurement when the peak arrives");
          offer_peak(head_report(frame, 1'b1, tau, carrier));
        end

        // A tracking report and an alias report in consecutive cycles
        2, 3: begin
          offer_peak(head_report(frame, 1'b1, tau, carrier));
          @(posedge clk);
          offer_peak(alias_report(frame, frame == 2, frame == 3, (frame == 2) ? 300 : 340, 0.24));
        end

        // A peak report and a wrap step in the same cycle, the peak first
        4: begin
          offer_peak(head_report(frame, 1'b1, tau, carrier));
          offer_coarse(coarse_meas(frame, 1'b1, 0.0));
        end

        // Three reports back to back: the first is taken, the second held, the third lost
        5: begin
          offer_peak(head_report(frame, 1'b1, tau, carrier));
          @(posedge clk);
          offer_peak(alias_report(frame, 1'b1, 1'b0, 320, 0.1));
          @(posedge clk);
          offer_peak(alias_report(frame, 1'b0, 1'b1, 320, 0.1));
          lost_expected = 1;
        end

        // A run of nine alias reports one frame rate off without a pair, on top of the check
        // that frame 5 left open, so the report count passes 8
        7: begin
          offer_peak(head_report(frame, 1'b1, tau, carrier));
          for (int k = 0; k < 9; k++) begin
            hfs_peak_t report;
            report          = alias_report(frame, 1'b0, k == 8, 420, 0.3142);
            report.last_idx = report.last_idx + SYM_IDX_W'(ALIAS_RUN_SLACK);
            settle_offers();
            wait_idle();
            offer_peak(report);
          end
        end

        // A closing alias report whose place has already passed: its move must still be made,
        // later than its own apply index
        8: begin
          hfs_peak_t report;
          offer_peak(head_report(frame, 1'b1, tau, carrier));
          report          = alias_report(frame, 1'b1, 1'b1, 420, -0.3142);
          report.last_idx = report.pos + SYM_IDX_W'(LATE_ALIAS_END);
          settle_offers();
          wait_idle();
          offer_peak(report);
          settle_offers();
          wait_idle();
          repeat (3) @(posedge clk);
          tally.check($signed(carrier_at - report.last_idx - SYM_IDX_W'(APPLY_OFFSET)) > 0,
                      $sformatf(
                      "late alias move applied at %0d, after %0d",
                      carrier_at,
                      report.last_idx + SYM_IDX_W'(APPLY_OFFSET)
                      ));
        end

        // Locked heads with their frame-to-frame phase, which takes over the carrier loop. The
        // last one reads no on-time power, so its timing error is forced to 0.
        default: begin
          hfs_peak_t report;
          report = head_report(frame, 1'b1, tau, carrier);
          if (frame == FRAMES - 1) report.on_time = '0;
          offer_peak(report);
        end
      endcase
      settle_offers();
      if (frame >= 6) offer_drift(frame, 0.02 * frame);
      wait_idle();
    end

    repeat (100) @(posedge clk);

    $display("tb_trk: %0d measurements, %0d lost, %0d updates equal to the model", seq, lost_seen,
             updates_checked);
    begin
      int missing;
      missing = hfs_dpi_trk_finish();
      tally.check(missing == 0, $sformatf(
                  "every update of the model came out (%0d missing)", missing));
    end
    tally.check(lost_seen == lost_expected, $sformatf(
                "%0d measurements lost, %0d expected", lost_seen, lost_expected));
    tally.check(coarse_answers == 2, $sformatf("%0d coarse answers, 2 expected", coarse_answers));
    tally.expected = 5;
    tally.report();
    $finish;
  end

endmodule
