// Testbench of hfs_trk alone: alias moves and drift reports that meet a waiting carrier update
`include "hfs_tb_pkg.svh"

module tb_trk_wait;
  import hfs_pkg::*;
  import hfs_tb_pkg::*;
  import hfs_trk_model_pkg::*;

  localparam hfs_cfg_t CFG = HFS_CFG_SMALL;
  localparam logic [TNCO_W-1:0] TNCO_NOMINAL = 32'd2158843244;
  localparam int unsigned FRAME_SYMS = 4200;
  localparam int unsigned FIRST_POS = 1000;
  localparam int unsigned REPORT_DELAY = 300;
  localparam int unsigned WINDOW_END = 600;
  localparam int unsigned DRIFT_START = 150;
  localparam int unsigned APPLY_OFFSET = 32;
  localparam int unsigned SYMBOL_CYCLES = 4;
  localparam int unsigned FRAMES = 8;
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

  // Every update against the model as it leaves the unit, and the one-pending rule of the
  // carrier NCO checked here on its own
  int                   carrier_updates;
  int                   overtakes;
  logic                 have_carrier;
  logic [SYM_IDX_W-1:0] carrier_at;
  logic [SYM_IDX_W-1:0] carrier_issued;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cnco_valid) begin
        check_update(0, cnco_upd.apply_at, long_value(cnco_upd.freq), 0, int'(latest));
        if (have_carrier && $signed(carrier_at - latest) > 0) begin
          overtakes++;
          $display("tb_trk_wait: carrier update for %0d at symbol %0d while the one for %0d waits",
                   cnco_upd.apply_at, latest, carrier_at);
        end
        have_carrier   <= 1'b1;
        carrier_at     <= cnco_upd.apply_at;
        carrier_issued <= latest;
        carrier_updates++;
      end
      if (tnco_valid) begin
        check_update(1, tnco_upd.apply_at, longint'(tnco_upd.rate), long_value(
                     TNCO_W'(tnco_upd.phase_step)), int'(latest));
      end
      if (deadline_miss) $fatal(1, "deadline miss at symbol %0d, every update is in time", latest);
      if (report_lost) $fatal(1, "report lost at symbol %0d, every report is spaced", latest);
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

  function automatic logic [SYM_IDX_W-1:0] head_pos(int frame);
    return SYM_IDX_W'(FIRST_POS + frame * FRAME_SYMS);
  endfunction

  function automatic hfs_peak_t head_report(int frame, logic pair, real tau, real angle);
    hfs_peak_t p;
    p                = '0;
    p.pair           = pair;
    p.pos            = head_pos(frame);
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

  // A check of one head that reads one frame rate, closed at once, for last_idx at head + end
  function automatic hfs_peak_t alias_close(int frame, int end_offset);
    hfs_peak_t p;
    p               = '0;
    p.alias_pair    = 1'b1;
    p.pair          = 1'b1;
    p.alias_last    = 1'b1;
    p.frame_len     = FRAME_LEN_W'(FRAME_SYMS);
    p.head_len      = (HEAD_LEN_W + 1)'(420);
    p.pos           = head_pos(frame);
    p.pos_next      = p.pos;
    p.last_idx      = p.pos + SYM_IDX_W'(end_offset);
    p.value_next[0] = phasor(AMPLITUDE / 2.0, 0.3);
    p.value[0]      = phasor(AMPLITUDE / 2.0, 0.3 + 0.3142);
    return p;
  endfunction

  int seq;

  task automatic offer_peak(hfs_peak_t p);
    peak_valid <= 1'b1;
    peak       <= p;
    check_offer(peak_record(seq, p));
    seq++;
    @(posedge clk);
    peak_valid <= 1'b0;
  endtask

  // A locked drift report of the head starting start symbols into the frame, offered until the
  // unit takes it
  task automatic offer_drift(int frame, int start, int end_offset, real angle);
    longint                 re;
    longint                 im;
    logic   [SYM_IDX_W-1:0] first_idx;
    logic   [SYM_IDX_W-1:0] last_idx;
    re        = longint'(1.5e9 * $cos(angle));
    im        = longint'(1.5e9 * $sin(angle));
    first_idx = head_pos(frame) + SYM_IDX_W'(start);
    last_idx  = head_pos(frame) + SYM_IDX_W'(end_offset);
    drift          <= '0;
    drift.locked   <= 1'b1;
    drift.pos      <= first_idx;
    drift.last_idx <= last_idx;
    drift.re       <= DRIFT_SUM_W'(re);
    drift.im       <= DRIFT_SUM_W'(im);
    drift_valid    <= 1'b1;
    @(posedge clk);
    while (!drift_ready) @(posedge clk);
    drift_valid <= 1'b0;
    check_offer($sformatf(
                "%0d 4 %0d 1 %0d 0 0 0 0 0 0 %0d %0d 0 0 0 0 0 0 0 0 0 0 0 0 0 0",
                seq,
                last_idx,
                first_idx,
                re,
                im
                ));
    seq++;
  endtask

  task automatic wait_symbol(logic [SYM_IDX_W-1:0] index);
    while ($signed(latest - index) < 0) @(posedge clk);
  endtask

  task automatic wait_idle();
    repeat (3) @(posedge clk);
    while (trk_busy) @(posedge clk);
    repeat (3) @(posedge clk);
  endtask

  function automatic logic waiting();
    return have_carrier && $signed(carrier_at - latest) > 0;
  endfunction

  // Carrier updates that come out until symbol index has passed
  task automatic count_until(logic [SYM_IDX_W-1:0] index, output int count);
    int first = carrier_updates;
    wait_symbol(index + 1'b1);
    repeat (3) @(posedge clk);
    count = carrier_updates - first;
  endtask

  real carrier;

  initial begin
    int                   count;
    logic [SYM_IDX_W-1:0] pos;
    logic [SYM_IDX_W-1:0] drift_at;
    logic [SYM_IDX_W-1:0] asked;

    trk_cfg               = '0;
    trk_cfg.fine_enable   = 1'b1;
    trk_cfg.timing_enable = 1'b1;
    trk_cfg.dpll_shift    = 1;
    trk_cfg.kp_shift      = 1;
    trk_cfg.ki_shift      = 12;
    trk_cfg.apply_offset  = 10'(APPLY_OFFSET);
    trk_cfg.drift_enable  = 1'b1;
    peak_valid            = 1'b0;
    coarse_valid          = 1'b0;
    drift_valid           = 1'b0;
    drift                 = '0;
    peak                  = '0;
    coarse                = '0;
    seq                   = 0;
    carrier_updates       = 0;
    overtakes             = 0;
    have_carrier          = 1'b0;
    carrier_at            = '0;
    carrier_issued        = '0;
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
      pos = head_pos(frame);
      wait_symbol(pos + SYM_IDX_W'(REPORT_DELAY));
      carrier += 0.25;
      offer_peak(head_report(frame, frame > 0, 0.01 * frame, carrier));
      wait_idle();

      case (frame)
        // The head's drift update waits for its index when the closing alias report comes, with
        // an apply index that has passed: the move goes out once the drift update has applied
        3: begin
          drift_at = pos + SYM_IDX_W'(WINDOW_END + APPLY_OFFSET);
          offer_drift(frame, DRIFT_START, WINDOW_END, 0.06);
          wait_idle();
          tally.check(waiting() && carrier_at == drift_at, $sformatf(
                      "drift update waits for %0d (latest %0d, update for %0d)",
                      drift_at,
                      latest,
                      carrier_at
                      ));
          offer_peak(alias_close(frame, 350));
          count_until(drift_at + SYM_IDX_W'(1 + UPD_LEAD_SYMS), count);
          tally.check(
              count == 1 && carrier_at == drift_at + SYM_IDX_W'(1 + UPD_LEAD_SYMS) && $signed(
              carrier_issued - drift_at) >= 0, $sformatf(
              "move behind the drift update: %0d updates, for %0d at symbol %0d",
              count,
              carrier_at,
              carrier_issued
              ));
        end

        // The move waits in the NCO for a far index when the head's drift report comes, which
        // must yield no carrier update
        4: begin
          asked = pos + SYM_IDX_W'(800 + APPLY_OFFSET);
          offer_peak(alias_close(frame, 800));
          wait_idle();
          tally.check(waiting() && carrier_at == asked, $sformatf(
                      "move waits for %0d (latest %0d, update for %0d)", asked, latest, carrier_at
                      ));
          offer_drift(frame, DRIFT_START, WINDOW_END, 0.08);
          count_until(asked, count);
          tally.check(count == 0, $sformatf(
                      "%0d carrier updates from a drift report behind a waiting move", count));
        end

        // The move asks for an index after the waiting drift update, and a second drift report
        // comes while the move is kept back
        5: begin
          drift_at = pos + SYM_IDX_W'(WINDOW_END + APPLY_OFFSET);
          asked    = pos + SYM_IDX_W'(700 + APPLY_OFFSET);
          offer_drift(frame, DRIFT_START, WINDOW_END, 0.10);
          wait_idle();
          offer_peak(alias_close(frame, 700));
          wait_idle();
          tally.check(waiting() && carrier_at == drift_at, $sformatf(
                      "move kept back behind the drift update for %0d (update for %0d)",
                      drift_at,
                      carrier_at
                      ));
          offer_drift(frame, DRIFT_START + 10, WINDOW_END + 10, 0.10);
          count_until(asked, count);
          tally.check(count == 1 && carrier_at == asked && $signed(carrier_issued - drift_at) >= 0,
                      $sformatf(
                      "kept-back move: %0d updates, for %0d at symbol %0d, %0d wanted",
                      count,
                      carrier_at,
                      carrier_issued,
                      asked
                      ));
        end

        default: begin
          if (frame >= 1) offer_drift(frame, DRIFT_START, WINDOW_END, 0.02 * frame);
        end
      endcase
      wait_idle();
    end

    wait_symbol(head_pos(FRAMES) + SYM_IDX_W'(REPORT_DELAY));

    $display("tb_trk_wait: %0d measurements, %0d carrier updates, %0d updates equal to the model",
             seq, carrier_updates, updates_checked);
    begin
      int missing;
      missing = hfs_dpi_trk_finish();
      tally.check(missing == 0, $sformatf(
                  "every update of the model came out (%0d missing)", missing));
    end
    tally.check(overtakes == 0, $sformatf(
                "%0d carrier updates left while the one ahead of them waited", overtakes));
    tally.expected = 8;
    tally.report();
    $finish;
  end

endmodule
