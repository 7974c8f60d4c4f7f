// Clock gate: whole pulses only, enable taken while the clock is low
`timescale 1ns / 1ps
`include "hfs_tb_check_pkg.svh"
module tb_hfs_clkgate;
  import hfs_tb_check_pkg::*;

  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic enable = 1'b0;
  logic test_enable = 1'b0;
  logic clk_gated;

  hfs_clkgate dut (
      .clk        (clk),
      .enable     (enable),
      .test_enable(test_enable),
      .clk_gated  (clk_gated)
  );

  int      pulses = 0;
  int      gated_pulses = 0;
  realtime rise_time;

  // Every gated pulse starts and ends with a clock pulse
  always @(posedge clk_gated) begin
    if ($realtime >= 20ns) begin
      check(clk, "gated clock rose while the clock was low");
      rise_time = $realtime;
    end
  end

  always @(negedge clk_gated) begin
    if ($realtime >= 20ns) begin
      check(!clk && ($realtime - rise_time) >= 4.99ns, $sformatf(
            "gated pulse cut short: clk %0b, rose at %.3f", clk, rise_time));
      gated_pulses++;
    end
  end

  initial begin
    bit expect_pulse;
    int wait_ps;
    void'($urandom(3));
    #20ns;
    for (int n = 0; n < CYCLES; n++) begin
      // Low phase: the enable seen at the rising edge decides the pulse
      wait_ps = $urandom_range(100, 4900);
      #(real'(wait_ps) / 1000.0);
      enable       = $urandom_range(0, 1);
      test_enable  = ($urandom_range(0, 9) == 0);
      expect_pulse = enable || test_enable;
      #(real'(5000 - wait_ps) / 1000.0);
      clk = 1'b1;
      #0.001;
      check(clk_gated == expect_pulse, $sformatf(
            "cycle %0d pulse %0d, expected %0d", n, clk_gated, expect_pulse));
      if (expect_pulse) pulses++;

      // High phase: enable changes must not reach the gated clock
      wait_ps = $urandom_range(100, 4800);
      #(real'(wait_ps) / 1000.0);
      enable      = $urandom_range(0, 1);
      test_enable = ($urandom_range(0, 9) == 0);
      #0.001;
      check(clk_gated == expect_pulse, "enable change in the high phase reached the gated clock");
      #(real'(4998 - wait_ps) / 1000.0);
      clk = 1'b0;
    end
    #10ns;
    $display("%0d cycles, %0d enabled, %0d gated pulses", CYCLES, pulses, gated_pulses);
    if (failures != 0) $display("RESULT: FAIL %0d of %0d checks failed", failures, checks);
    else if (gated_pulses != pulses || checks < 2 * CYCLES)
      $display("RESULT: FAIL %0d gated pulses for %0d enabled cycles", gated_pulses, pulses);
    else $display("RESULT: PASS");
    $finish;
  end

endmodule
