// Asynchronous FIFO: scoreboard under random traffic and clock ratios, with resets of each side
`timescale 1ns / 1ps
`include "hfs_tb_check_pkg.svh"
module tb_hfs_async_fifo;
  import hfs_tb_check_pkg::*;

  parameter int DEPTH = 16;
  localparam int PHASES = 24;
  localparam int RESETS_PER_SIDE = 3;
  localparam realtime PHASE_TIME = 150us;
  localparam realtime DRAIN_TIME = 20us;
  localparam int MIN_POPS = 40000;

  typedef logic [31:0] data_t;

  // Clocks with periods that change per phase
  realtime whalf = 16.447ns;
  realtime rhalf = 1.302ns;
  logic    wclk = 1'b0;
  logic    rclk = 1'b0;
  always #(whalf) wclk = ~wclk;
  always #(rhalf) rclk = ~rclk;

  logic wrst_raw_n = 1'b0;
  logic rrst_raw_n = 1'b0;
  logic wrst_n;
  logic rrst_n;

  hfs_rst_sync u_wrst (
      .clk     (wclk),
      .rst_n_in(wrst_raw_n),
      .rst_n   (wrst_n)
  );

  hfs_rst_sync u_rrst (
      .clk     (rclk),
      .rst_n_in(rrst_raw_n),
      .rst_n   (rrst_n)
  );

  logic  wvalid = 1'b0;
  data_t wdata = '0;
  logic  wfull;
  logic  wflush;
  logic  overflow;
  logic  rvalid;
  logic  rready = 1'b0;
  data_t rdata;
  logic  rbrk;
  logic  rflush;

  hfs_async_fifo #(
      .data_t(data_t),
      .DEPTH (DEPTH)
  ) dut (
      .wclk    (wclk),
      .wrst_n  (wrst_n),
      .wvalid  (wvalid),
      .wdata   (wdata),
      .wfull   (wfull),
      .wflush  (wflush),
      .overflow(overflow),
      .rclk    (rclk),
      .rrst_n  (rrst_n),
      .rvalid  (rvalid),
      .rready  (rready),
      .rdata   (rdata),
      .rbrk    (rbrk),
      .rflush  (rflush)
  );

  typedef struct {
    int unsigned seq;
    int epoch;
    bit first;
  } entry_t;

  entry_t      expected                [$];
  int          pops = 0;
  int          accepted = 0;
  int          dropped = 0;
  int          overflow_pulses = 0;
  int          flush_pulses = 0;
  int          skipped = 0;
  int          first_cycle_checks = 0;
  int          resets_done = 0;

  // Traffic controls set by the phase controller
  int          write_percent = 100;
  int          read_percent = 20;
  int          stall_percent = 0;
  int          write_reset_request = 0;
  int          read_reset_request = 0;
  bit          traffic = 1'b1;

  // Write side: samples, reset, then the next offer, all from one process
  int unsigned next_seq = 0;
  int          epoch = 0;
  bit          flush_seen = 1'b1;
  bit          stalled = 1'b0;

  initial begin
    int hold;
    bit wrst_seen;
    bit first_write_cycle;
    hold              = 0;
    wrst_seen         = 1'b0;
    first_write_cycle = 1'b0;
    forever begin
      @(negedge wclk);
      #1ps;
      if (overflow) overflow_pulses++;
      if (!wrst_n) check(wflush, "write side accepts in reset");
      first_write_cycle = reset_ended(wrst_seen, wrst_n);
      if (first_write_cycle) begin
        check(wflush, "write side accepts in the first cycle after reset");
        first_cycle_checks++;
      end

      // Reset requests take effect at this edge
      if (step_reset(hold, write_reset_request, wrst_raw_n)) resets_done++;
      #1ps;

      // First cycle after a reset always offers a word
      wvalid = traffic && (first_write_cycle || ($urandom_range(1, 100) <= write_percent));
      wdata  = next_seq;
      if (wflush) flush_seen = 1'b1;
      if (wvalid && !wflush && !wfull) begin
        expected.push_back('{next_seq, flush_seen ? epoch + 1 : epoch, flush_seen});
        if (flush_seen) epoch++;
        flush_seen = 1'b0;
        accepted++;
      end else if (wvalid && !wflush) begin
        dropped++;
      end
      next_seq++;
    end
  end

  // Read side
  bit flushed_since_pop = 1'b0;

  initial begin
    int hold;
    bit rrst_seen;
    bit first_read_cycle;
    hold             = 0;
    rrst_seen        = 1'b0;
    first_read_cycle = 1'b0;
    forever begin
      @(negedge rclk);
      #1ps;
      if (rflush) begin
        flush_pulses++;
        flushed_since_pop = 1'b1;
      end
      if (!rrst_n) check(!rvalid, "read side offers a word in reset");
      first_read_cycle = reset_ended(rrst_seen, rrst_n);

      if (step_reset(hold, read_reset_request, rrst_raw_n)) resets_done++;
      #1ps;

      if (stall_percent > 0 && $urandom_range(1, 1000) <= 2) stalled = !stalled;
      if (stall_percent == 0) stalled = 1'b0;
      rready = first_read_cycle || (!stalled && ($urandom_range(1, 100) <= read_percent));
      if (first_read_cycle) begin
        check(!rvalid, "read side offers a word in the first cycle after reset");
        first_cycle_checks++;
      end
      if (rvalid && rready) begin
        pop_word(rdata, rbrk);
      end
    end
  end

  // Scoreboard: in order below full; after a flush only the first word of a newer epoch
  task automatic pop_word(data_t data, logic brk);
    entry_t head;
    pops++;
    if (expected.size() == 0) begin
      check(1'b0, $sformatf("word %0d popped with nothing expected", data));
      return;
    end
    if (flushed_since_pop) begin
      int found;
      found = -1;
      foreach (expected[i]) begin
        if (found < 0 && expected[i].seq == data) found = i;
      end
      if (found < 0) begin
        check(1'b0, $sformatf("word %0d after a flush was never written", data));
        return;
      end
      for (int i = 0; i < found; i++) begin
        check(expected[i].epoch < expected[found].epoch, $sformatf(
              "word %0d of epoch %0d lost without a flush", expected[i].seq, expected[i].epoch));
      end
      check(expected[found].first, $sformatf(
            "word %0d after a flush is not the first of its epoch", data));
      repeat (found) begin
        void'(expected.pop_front());
        skipped++;
      end
    end else begin
      check(expected[0].seq == data, $sformatf(
            "word %0d popped, %0d expected", data, expected[0].seq));
    end
    head = expected.pop_front();
    check(brk == head.first, $sformatf(
          "word %0d break mark %0d, expected %0d", data, brk, head.first));
    flushed_since_pop = 1'b0;
  endtask

  initial begin
    #(PHASE_TIME * (PHASES + 2) + DRAIN_TIME * 4);
    $display("RESULT: FAIL watchdog expired");
    $finish;
  end

  // Phases: the real clock ratio first, then random ratios, each with resets of both sides
  initial begin
    void'($urandom(23));
    #100ns;
    wrst_raw_n = 1'b1;
    rrst_raw_n = 1'b1;
    for (int phase = 0; phase < PHASES; phase++) begin
      realtime reset_at[2*RESETS_PER_SIDE];
      if (phase < 2) begin
        whalf         = 16.447ns;
        rhalf         = 1.302ns;
        write_percent = 100;
        read_percent  = (phase == 0) ? 15 : 40;
        stall_percent = (phase == 1) ? 1 : 0;
      end else begin
        whalf         = 1ns * $urandom_range(1000, 20000) / 1000.0;
        rhalf         = 1ns * $urandom_range(1000, 20000) / 1000.0;
        write_percent = $urandom_range(20, 100);
        read_percent  = $urandom_range(10, 100);
        stall_percent = $urandom_range(0, 1);
      end
      $display("phase %0d: write half period %.3f ns, read %.3f ns, write %0d%%, read %0d%%",
               phase, whalf, rhalf, write_percent, read_percent);
      for (int r = 0; r < 2 * RESETS_PER_SIDE; r++) begin
        #(PHASE_TIME / (2 * RESETS_PER_SIDE) * ($urandom_range(300, 700) / 1000.0));
        if (r % 2 == 0) write_reset_request = $urandom_range(1, 30);
        else read_reset_request = $urandom_range(1, 30);
        #(PHASE_TIME / (2 * RESETS_PER_SIDE) * 0.5);
      end
    end

    // Drain
    traffic       = 1'b0;
    stall_percent = 0;
    read_percent  = 100;
    #(DRAIN_TIME);

    $display("%0d accepted, %0d popped, %0d dropped at full, %0d overflow pulses", accepted, pops,
             dropped, overflow_pulses);
    $display("%0d resets, %0d flush pulses, %0d words lost to flushes, %0d first-cycle checks",
             resets_done, flush_pulses, skipped, first_cycle_checks);
    check(expected.size() == 0, $sformatf("%0d words never read", expected.size()));
    check(overflow_pulses == dropped, "overflow pulses differ from dropped words");
    check(flush_pulses > 0 && flush_pulses <= resets_done + 1, "flush pulses without a reset");
    if (failures != 0) begin
      $display("RESULT: FAIL %0d of %0d checks failed", failures, checks);
    end else if (pops < MIN_POPS || resets_done != 2 * RESETS_PER_SIDE * PHASES ||
                 first_cycle_checks != resets_done + 2 || dropped == 0) begin
      $display("RESULT: FAIL coverage short: %0d pops, %0d resets, %0d first-cycle checks", pops,
               resets_done, first_cycle_checks);
    end else begin
      $display("%0d checks passed", checks);
      $display("RESULT: PASS");
    end
    $finish;
  end

endmodule
