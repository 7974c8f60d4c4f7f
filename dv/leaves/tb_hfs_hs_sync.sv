// Handshake synchronizer: order, whole words and resets of either side at random clock ratios
`timescale 1ns / 1ps
`include "hfs_tb_check_pkg.svh"
module tb_hfs_hs_sync;
  import hfs_tb_check_pkg::*;

  localparam int PHASES = 12;
  localparam realtime PHASE_TIME = 40us;

  typedef logic [31:0] data_t;

  realtime src_half = 16.447ns;
  realtime dst_half = 1.302ns;
  logic    src_clk = 1'b0;
  logic    dst_clk = 1'b0;
  always #(src_half) src_clk = ~src_clk;
  always #(dst_half) dst_clk = ~dst_clk;

  logic src_rst_raw_n = 1'b0;
  logic dst_rst_raw_n = 1'b0;
  logic src_rst_n;
  logic dst_rst_n;

  hfs_rst_sync u_src_rst (
      .clk     (src_clk),
      .rst_n_in(src_rst_raw_n),
      .rst_n   (src_rst_n)
  );

  hfs_rst_sync u_dst_rst (
      .clk     (dst_clk),
      .rst_n_in(dst_rst_raw_n),
      .rst_n   (dst_rst_n)
  );

  logic  src_valid = 1'b0;
  logic  src_ready;
  data_t src_data = '0;
  logic  dst_valid;
  data_t dst_data;

  hfs_hs_sync #(
      .data_t(data_t)
  ) dut (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_valid(src_valid),
      .src_ready(src_ready),
      .src_data (src_data),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_valid(dst_valid),
      .dst_data (dst_data)
  );

  int          accepted = 0;
  int          delivered = 0;
  int          repeats = 0;
  int          lost = 0;
  int          resets = 0;
  int          first_cycle_checks = 0;
  int          src_reset_request = 0;
  int          dst_reset_request = 0;
  int          valid_percent = 50;
  int          last_seq = -1;
  bit          src_reset_since = 1'b0;
  bit          dst_reset_since = 1'b0;
  int unsigned accepted_seq           [$];

  // Source: offers words {seq, ~seq}
  initial begin
    int          hold;
    int unsigned seq;
    bit          seen;
    bit          first;
    hold = 0;
    seq  = 0;
    seen = 1'b0;
    forever begin
      @(negedge src_clk);
      #1ps;
      if (!src_rst_n) check(!src_ready, "source ready in reset");
      first = reset_ended(seen, src_rst_n);
      if (first) begin
        check(!src_ready, "source ready in the first cycle after reset");
        first_cycle_checks++;
      end
      if (step_reset(hold, src_reset_request, src_rst_raw_n)) begin
        src_reset_since = 1'b1;
        resets++;
      end
      #1ps;
      src_valid = first || ($urandom_range(1, 100) <= valid_percent);
      src_data  = {seq[15:0], ~seq[15:0]};
      if (src_valid && src_ready) begin
        accepted_seq.push_back(seq);
        accepted++;
        seq++;
      end
    end
  end

  // Destination: whole words, in order; a repeat only after its own reset,
  // a loss only after a source reset
  initial begin
    int hold;
    bit seen;
    bit first;
    hold = 0;
    seen = 1'b0;
    forever begin
      @(negedge dst_clk);
      #1ps;
      if (!dst_rst_n) check(!dst_valid, "destination valid in reset");
      first = reset_ended(seen, dst_rst_n);
      if (first) begin
        check(!dst_valid, "destination valid in the first cycle after reset");
        first_cycle_checks++;
      end
      if (dst_valid) begin
        int unsigned seq;
        seq = {16'd0, dst_data[31:16]};
        delivered++;
        check(dst_data[15:0] == ~dst_data[31:16], $sformatf("torn word %h", dst_data));
        if (int'(seq) == last_seq) begin
          repeats++;
          check(dst_reset_since, $sformatf("word %0d repeated without a destination reset", seq));
        end else begin
          while (accepted_seq.size() > 0 && accepted_seq[0][15:0] != seq[15:0]) begin
            void'(accepted_seq.pop_front());
            lost++;
            check(src_reset_since, "word lost without a source reset");
          end
          check(accepted_seq.size() > 0, $sformatf("word %0d was never accepted", seq));
          if (accepted_seq.size() > 0) void'(accepted_seq.pop_front());
          src_reset_since = 1'b0;
        end
        dst_reset_since = 1'b0;
        last_seq        = int'(seq);
      end
      if (step_reset(hold, dst_reset_request, dst_rst_raw_n)) begin
        dst_reset_since = 1'b1;
        resets++;
      end
    end
  end

  initial begin
    #(PHASE_TIME * (PHASES + 2));
    $display("RESULT: FAIL watchdog expired");
    $finish;
  end

  initial begin
    void'($urandom(41));
    #100ns;
    src_rst_raw_n = 1'b1;
    dst_rst_raw_n = 1'b1;
    for (int phase = 0; phase < PHASES; phase++) begin
      int delivered_before;
      if (phase == 0) begin
        src_half = 1.302ns;
        dst_half = 16.447ns;
      end else if (phase > 1) begin
        src_half = 1ns * $urandom_range(1000, 20000) / 1000.0;
        dst_half = 1ns * $urandom_range(1000, 20000) / 1000.0;
      end
      valid_percent    = $urandom_range(20, 100);
      delivered_before = delivered;
      #(PHASE_TIME / 3);
      src_reset_request = $urandom_range(1, 8);
      #(PHASE_TIME / 3);
      dst_reset_request = $urandom_range(1, 8);
      #(PHASE_TIME / 3);
      check(delivered > delivered_before + 10, $sformatf(
            "phase %0d delivered only %0d words", phase, delivered - delivered_before));
    end
    #2us;
    check(accepted_seq.size() <= 1, $sformatf(
          "%0d accepted words never delivered", accepted_seq.size()));
    $display("%0d accepted, %0d delivered, %0d repeats, %0d lost, %0d resets", accepted, delivered,
             repeats, lost, resets);
    if (failures != 0) begin
      $display("RESULT: FAIL %0d of %0d checks failed", failures, checks);
    end else if (resets != 2 * PHASES || first_cycle_checks != resets + 2 || delivered < 1000) begin
      $display("RESULT: FAIL coverage short: %0d resets, %0d first-cycle checks", resets,
               first_cycle_checks);
    end else begin
      $display("%0d checks passed", checks);
      $display("RESULT: PASS");
    end
    $finish;
  end

endmodule
