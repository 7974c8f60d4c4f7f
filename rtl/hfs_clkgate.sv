// Latch-based clock gate
module hfs_clkgate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic clk_gated
);

  logic enable_latched;

  // This is the one intended latch of the design, and elaboration accepts a
  // latch here and nowhere else. It is transparent while clk is low, so the
  // enable cannot glitch the gated clock during the high phase.
  always_latch begin
    if (!clk) begin
      enable_latched = enable || test_enable;
    end
  end

  assign clk_gated = clk && enable_latched;

`ifndef SYNTHESIS
  // Assertions
  logic enable_at_rise;

  always_ff @(posedge clk) begin
    enable_at_rise <= enable_latched;
  end

  // A latch value that moves in the high phase would cut or stretch the gated pulse
  a_latch_holds_high :
  assert property (@(negedge clk) enable_latched == enable_at_rise);

  a_test_enable_passes :
  assert property (@(posedge clk) test_enable |-> enable_latched);
`endif

endmodule
