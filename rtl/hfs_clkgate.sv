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

endmodule
