// Reciprocal accuracy over every input against real arithmetic
module tb_eq_recip;

  localparam int LATENCY = 7;
  localparam int FIRST = 32768;
  localparam int COUNT = 32768;
  localparam real BOUND = 2.0;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic [15:0] q;
  logic [15:0] r;

  hfs_eq_recip dut (
      .clk(clk),
      .q  (q),
      .r  (r)
  );

  function automatic real fabs(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  int  checks;
  int  failures;
  real worst;

  initial begin
    checks   = 0;
    failures = 0;
    worst    = 0.0;
    for (int n = 0; n < COUNT + LATENCY; n++) begin
      @(negedge clk);
      if (n >= LATENCY) begin
        real expected;
        real error;
        expected = 2147483648.0 / real'(FIRST + n - LATENCY);
        error    = fabs(real'(r) - expected);
        if (error > worst) worst = error;
        checks++;
        if (error > BOUND) begin
          failures++;
          if (failures < 5)
            $display("q %0d: r %0d, expected %.3f", FIRST + n - LATENCY, r, expected);
        end
      end
      q = 16'(FIRST + n);
    end
    $display("largest reciprocal error %.3f LSB over %0d inputs (bound %.1f)", worst, checks,
             BOUND);
    if (failures == 0 && checks == COUNT) $display("RESULT: PASS");
    else $display("RESULT: FAIL %0d inputs beyond the bound", failures);
    $finish;
  end

endmodule
