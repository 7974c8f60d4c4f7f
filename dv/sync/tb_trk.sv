// Testbench of hfs_trk alone: measurements back to back, behind a coarse one, and one too many
`include "hfs_tb_pkg.svh"

module tb_trk;
  import hfs_pkg::*;
  import hfs_tb_pkg::*;
  import hfs_trk_model_pkg::*;

  localparam int unsigned FRAMES = 10;
  localparam int unsigned ALIAS_RUN_SLACK = 2000;
  localparam int unsigned LATE_ALIAS_END = 200;

  `include "hfs_tb_trk_bench.svh"

  // Counts and lost reports
  int                   lost_seen;
  int                   lost_expected;
  int                   coarse_answers;
  logic [SYM_IDX_W-1:0] carrier_at;

  always @(posedge clk) begin
    if (rst_n) begin
      check_outputs();
      if (cnco_valid) carrier_at <= cnco_upd.apply_at;
      if (coarse_done) coarse_answers++;
      if (report_lost) begin
        lost_seen++;
        check_lost(int'(latest));
      end
    end
  end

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

  task automatic offer_coarse(hfs_coarse_meas_t c);
    coarse_valid <= 1'b1;
    coarse       <= c;
    offer(coarse_record(seq, c));
  endtask

  task automatic settle_offers();
    @(posedge clk);
    peak_valid   <= 1'b0;
    coarse_valid <= 1'b0;
    repeat (3) @(posedge clk);
  endtask

  real carrier;

  initial begin
    default_config();
    trk_cfg.narrow_shift = 3;
    trk_cfg.narrow_after = 2;
    lost_seen            = 0;
    lost_expected        = 0;
    coarse_answers       = 0;
    carrier              = 0.0;
    start_bench();

    for (int frame = 0; frame < FRAMES; frame++) begin
      real tau;
      wait_symbol(head_pos(frame) + SYM_IDX_W'(REPORT_DELAY));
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
      if (frame >= 6) offer_drift(frame, DRIFT_START, WINDOW_END, 0.02 * frame);
      wait_idle();
    end

    repeat (100) @(posedge clk);

    $display("tb_trk: %0d measurements, %0d lost, %0d updates equal to the model", seq, lost_seen,
             updates_checked);
    check_model_drained();
    tally.check(lost_seen == lost_expected, $sformatf(
                "%0d measurements lost, %0d expected", lost_seen, lost_expected));
    tally.check(coarse_answers == 2, $sformatf("%0d coarse answers, 2 expected", coarse_answers));
    tally.expected = 5;
    tally.report();
    $finish;
  end

endmodule
