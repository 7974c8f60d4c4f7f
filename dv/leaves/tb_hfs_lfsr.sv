// LFSR and head-chip generator: vector dump, period and balance of primitive polynomials
`timescale 1ns / 1ps
`include "hfs_tb_check_pkg.svh"
module tb_hfs_lfsr;
  import hfs_pkg::*;
  import hfs_tb_check_pkg::*;

  localparam int LFSR_CASES = 24;
  localparam int CHIP_CASES = 12;
  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [  PN_DEG_W-1:0] degree;
  logic [PN_MAX_DEG-1:0] taps;
  logic                  load;
  logic [PN_MAX_DEG-1:0] load_state;
  logic                  step;
  logic                  chip;
  logic [PN_MAX_DEG-1:0] state;

  hfs_lfsr u_lfsr (
      .clk       (clk),
      .rst_n     (rst_n),
      .degree    (degree),
      .taps      (taps),
      .load      (load),
      .load_state(load_state),
      .step      (step),
      .chip      (chip),
      .state     (state)
  );

  logic [PN_MAX_DEG-1:0] init_state;
  logic [HEAD_LEN_W-1:0] head_len;
  logic                  start;
  logic                  chip_valid;
  logic                  chip_ready;
  logic                  head_chip;
  logic [HEAD_LEN_W-1:0] chip_index;
  logic                  chip_last;

  hfs_chipgen u_chipgen (
      .clk       (clk),
      .rst_n     (rst_n),
      .degree    (degree),
      .taps      (taps),
      .init_state(init_state),
      .head_len  (head_len),
      .start     (start),
      .valid     (chip_valid),
      .ready     (chip_ready),
      .chip      (head_chip),
      .index     (chip_index),
      .last      (chip_last)
  );

  // Polynomial arithmetic over GF(2), independent of the design
  function automatic int poly_mulmod(int a, int b, int p, int n);
    int r = 0;
    for (int i = n - 1; i >= 0; i--) begin
      r = r << 1;
      if (r[n]) r = r ^ p;
      if (b[i]) r = r ^ a;
    end
    return r;
  endfunction

  function automatic int poly_powmod(int e, int p, int n);
    int r = 1;
    int x = 2;
    while (e > 0) begin
      if (e[0]) r = poly_mulmod(r, x, p, n);
      x = poly_mulmod(x, x, p, n);
      e = e >> 1;
    end
    return r;
  endfunction

  // x^L = 1 and x^(L/q) != 1 for every prime factor q of L
  function automatic bit is_primitive(int n, int tap_bits);
    int p = (1 << n) | (tap_bits & ((1 << n) - 1));
    int len = (1 << n) - 1;
    int factors                                    [2];
    if (!tap_bits[0]) return 1'b0;
    if (poly_powmod(len, p, n) != 1) return 1'b0;
    if (n == 8) begin
      if (poly_powmod(len / 3, p, n) == 1) return 1'b0;
      if (poly_powmod(len / 5, p, n) == 1) return 1'b0;
      if (poly_powmod(len / 17, p, n) == 1) return 1'b0;
    end else begin
      factors = '{7, 73};
      foreach (factors[f]) if (poly_powmod(len / factors[f], p, n) == 1) return 1'b0;
    end
    return 1'b1;
  endfunction

  int expected_checks = 0;
  int primitive_cases = 0;
  int lfsr_file;
  int chip_file;

  // Case list: degree, taps, initial state
  int case_degree         [LFSR_CASES];
  int case_taps           [LFSR_CASES];
  int case_init           [LFSR_CASES];

  initial begin
    static int fixed_degree[14] = '{8, 8, 8, 8, 9, 9, 9, 8, 8, 9, 9, 15, 8, 9};
    static
    int
    fixed_taps[14] = '{
        'h1D,
        'h2B,
        'h63,
        'h1D,
        'h011,
        'h021,
        'h011,
        'h01,
        'h1C,
        'h000,
        'h1FF,
        'h011,
        'h04D,
        'h059
    };
    static
    int
    fixed_init[14] = '{
        'h01,
        'hA5,
        'hFF,
        'h00,
        'h001,
        'h1FF,
        'h0AA,
        'h3C,
        'h81,
        'h155,
        'h100,
        'h0F0,
        'h033,
        'h1C7
    };
    for (int c = 0; c < 14; c++) begin
      case_degree[c] = fixed_degree[c];
      case_taps[c]   = fixed_taps[c];
      case_init[c]   = fixed_init[c];
    end
    for (int c = 14; c < LFSR_CASES; c++) begin
      case_degree[c] = ($urandom_range(0, 1) == 0) ? 8 : 9;
      case_taps[c]   = $urandom_range(0, 511);
      case_init[c]   = $urandom_range(0, 511);
    end
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("RESULT: FAIL watchdog expired after %0d cycles", WATCHDOG);
    $finish;
  end

  initial begin
    void'($urandom(7));
    degree     = '0;
    taps       = '0;
    load       = 1'b0;
    load_state = '0;
    step       = 1'b0;
    init_state = '0;
    head_len   = '0;
    start      = 1'b0;
    chip_ready = 1'b0;
    repeat (3) @(posedge clk);
    rst_n     = 1'b1;

    lfsr_file = $fopen("lfsr_vectors.txt", "w");
    $fdisplay(lfsr_file, "# case degree taps init t chip state");

    // LFSR cases: load, then 2L + 3 steps
    for (int c = 0; c < LFSR_CASES; c++) begin
      int                    n;
      int                    len;
      int                    steps;
      int                    period;
      int                    ones;
      bit                    is_prim;
      logic [PN_MAX_DEG-1:0] first;
      n       = (case_degree[c] == 8) ? 8 : 9;
      len     = (1 << n) - 1;
      steps   = 2 * len + 3;
      is_prim = is_primitive(n, case_taps[c]);
      @(negedge clk);
      degree     = PN_DEG_W'(case_degree[c]);
      taps       = PN_MAX_DEG'(case_taps[c]);
      load_state = PN_MAX_DEG'(case_init[c]);
      load       = 1'b1;
      step       = 1'b1;
      @(negedge clk);
      load   = 1'b0;
      first  = state;
      period = 0;
      ones   = 0;
      check(first == PN_MAX_DEG'(case_init[c] & len), $sformatf("case %0d load", c));
      for (int t = 0; t < steps; t++) begin
        $fdisplay(lfsr_file, "%0d %0d %0d %0d %0d %0d %0d", c, degree, taps, load_state, t, chip,
                  state);
        check(chip == state[0], $sformatf("case %0d chip is state bit 0", c));
        check(!(n == 8 && state[8]), $sformatf("case %0d state above degree", c));
        if (t < len && chip) ones++;
        if (t > 0 && period == 0 && state == first) period = t;
        if (t == steps - 1) step = 1'b0;
        @(negedge clk);
      end

      // Period and balance hold for primitive polynomials and a nonzero state
      if (is_prim && first != '0) begin
        primitive_cases++;
        check(period == len, $sformatf("case %0d period %0d, expected %0d", c, period, len));
        check(ones == (len + 1) / 2, $sformatf("case %0d has %0d ones in a period", c, ones));
      end
    end
    $fclose(lfsr_file);

    // Head-chip cases with a random ready
    chip_file = $fopen("chipgen_vectors.txt", "w");
    $fdisplay(chip_file, "# case degree taps init head_len i chip last");
    for (int c = 0; c < CHIP_CASES; c++) begin
      int n;
      int len;
      int length;
      int taken;
      bit is_prim;
      bit chips   [$];
      chips.delete();
      n    = (c % 2 == 0) ? 8 : 9;
      len  = (1 << n) - 1;
      taps = (n == 8) ? PN_MAX_DEG'('h1D) : PN_MAX_DEG'('h011);
      if (c >= 8) taps = PN_MAX_DEG'($urandom_range(0, 511));
      is_prim    = is_primitive(n, int'(taps));
      degree     = PN_DEG_W'(n);
      length     = (c < 4) ? ((n == 8) ? 420 : 945) : $urandom_range(1, 945);
      init_state = PN_MAX_DEG'($urandom_range(1, len));
      head_len   = HEAD_LEN_W'(length);
      @(negedge clk);
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
      taken = 0;
      while (taken < length) begin
        chip_ready = ($urandom_range(0, 3) != 0);
        #1;
        if (chip_valid && chip_ready) begin
          $fdisplay(chip_file, "%0d %0d %0d %0d %0d %0d %0d %0d", c, degree, taps, init_state,
                    head_len, chip_index, head_chip, chip_last);
          check(int'(chip_index) == taken, $sformatf("chip case %0d index", c));
          chips.push_back(head_chip);
          taken++;
        end
        check(chip_valid, $sformatf("chip case %0d valid before the last chip", c));
        @(negedge clk);
      end
      chip_ready = 1'b1;
      #1;
      check(!chip_valid, $sformatf("chip case %0d valid after the last chip", c));
      if (is_prim) begin
        for (int i = len; i < length; i++) begin
          check(chips[i] == chips[i-len], $sformatf("chip case %0d period at chip %0d", c, i));
        end
      end
      @(negedge clk);
      chip_ready = 1'b0;
    end
    $fclose(chip_file);

    // A start in mid-head restarts at chip 0 with the same chips
    begin
      bit reference[$];
      degree     = PN_DEG_W'(8);
      taps       = PN_MAX_DEG'('h1D);
      init_state = PN_MAX_DEG'('h5A);
      head_len   = HEAD_LEN_W'(420);
      chip_ready = 1'b1;
      @(negedge clk);
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
      repeat (40) begin
        reference.push_back(head_chip);
        @(negedge clk);
      end
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
      for (int i = 0; i < 40; i++) begin
        check(chip_valid && int'(chip_index) == i && head_chip == reference[i], $sformatf(
              "restart chip %0d", i));
        @(negedge clk);
      end
    end

    expected_checks = 0;
    for (int c = 0; c < LFSR_CASES; c++) begin
      int n;
      n = (case_degree[c] == 8) ? 8 : 9;
      expected_checks += 1 + 2 * (2 * ((1 << n) - 1) + 3);
    end
    expected_checks += 2 * primitive_cases + 40;
    $display("LFSR: %0d cases, %0d primitive with a nonzero state", LFSR_CASES, primitive_cases);
    if (primitive_cases < 8) begin
      $display("RESULT: FAIL only %0d primitive cases ran", primitive_cases);
    end else if (failures != 0) begin
      $display("RESULT: FAIL %0d of %0d checks failed", failures, checks);
    end else if (checks < expected_checks) begin
      $display("RESULT: FAIL %0d checks ran, at least %0d expected", checks, expected_checks);
    end else begin
      $display("%0d checks passed", checks);
      $display("RESULT: PASS");
    end
    $finish;
  end

endmodule
