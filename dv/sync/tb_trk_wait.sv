// Testbench of hfs_trk alone: alias moves and drift reports that meet a waiting carrier update
`include "hfs_tb_pkg.svh"

module tb_trk_wait;
  import hfs_pkg::*;
  import hfs_tb_pkg::*;
  import hfs_trk_model_pkg::*;

  localparam int unsigned FRAMES = 8;

  `include "hfs_tb_trk_bench.svh"

  // The one-pending rule of the carrier NCO, checked here on its own
  int                   carrier_updates;
  int                   overtakes;
  logic                 have_carrier;
  logic [SYM_IDX_W-1:0] carrier_at;
  logic [SYM_IDX_W-1:0] carrier_issued;

  always @(posedge clk) begin
    if (rst_n) begin
      check_outputs();
      if (cnco_valid) begin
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
      if (report_lost) $fatal(1, "report lost at symbol %0d, every report is spaced", latest);
    end
  end

  // A check of one head that reads one frame rate, closed at once, for last_idx at head + end
  function automatic hfs_peak_t alias_close(int frame, int end_offset);
    hfs_peak_t p;
    p          = alias_report(frame, 1'b1, 1'b1, 420, 0.3142);
    p.last_idx = p.pos + SYM_IDX_W'(end_offset);
    return p;
  endfunction

  // Every report here is held for one cycle only
  task automatic send_peak(hfs_peak_t p);
    offer_peak(p);
    @(posedge clk);
    peak_valid <= 1'b0;
  endtask

  task automatic wait_settled();
    repeat (3) @(posedge clk);
    wait_idle();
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

    default_config();
    carrier_updates = 0;
    overtakes       = 0;
    have_carrier    = 1'b0;
    carrier_at      = '0;
    carrier_issued  = '0;
    carrier         = 0.0;
    start_bench();

    for (int frame = 0; frame < FRAMES; frame++) begin
      pos = head_pos(frame);
      wait_symbol(pos + SYM_IDX_W'(REPORT_DELAY));
      carrier += 0.25;
      send_peak(head_report(frame, frame > 0, 0.01 * frame, carrier));
      wait_settled();

      case (frame)
        // The head's drift update waits for its index when the closing alias report comes, with
        // an apply index that has passed: the move goes out once the drift update has applied
        3: begin
          drift_at = pos + SYM_IDX_W'(WINDOW_END + APPLY_OFFSET);
          offer_drift(frame, DRIFT_START, WINDOW_END, 0.06);
          wait_settled();
          tally.check(waiting() && carrier_at == drift_at, $sformatf(
                      "drift update waits for %0d (latest %0d, update for %0d)",
                      drift_at,
                      latest,
                      carrier_at
                      ));
          send_peak(alias_close(frame, 350));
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
          send_peak(alias_close(frame, 800));
          wait_settled();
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
          wait_settled();
          send_peak(alias_close(frame, 700));
          wait_settled();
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
      wait_settled();
    end

    wait_symbol(head_pos(FRAMES) + SYM_IDX_W'(REPORT_DELAY));

    $display("tb_trk_wait: %0d measurements, %0d carrier updates, %0d updates equal to the model",
             seq, carrier_updates, updates_checked);
    check_model_drained();
    tally.check(overtakes == 0, $sformatf(
                "%0d carrier updates left while the one ahead of them waited", overtakes));
    tally.expected = 8;
    tally.report();
    $finish;
  end

endmodule
