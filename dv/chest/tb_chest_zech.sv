// Zech tables of the far-tap correction against partial correlations summed chip by chip
`timescale 1ns / 1ps
`include "hfs_tb_check_pkg.svh"
module tb_chest_zech;
  import hfs_pkg::*;
  import hfs_tb_check_pkg::*;

  localparam int LOOKUPS = 3000;

  typedef struct {
    bit nine;
    int taps;
    int state;
    bit reset_before;
    int cut_after;
  } head_t;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic                         setup = 1'b0;
  logic                         degree_nine = 1'b0;
  logic        [PN_MAX_DEG-1:0] chip_taps = '0;
  logic        [PN_MAX_DEG-1:0] chip_state = '0;
  logic                         ready;
  logic                         maximal;
  logic                         lookup_valid = 1'b0;
  logic        [  PN_LEN_W-1:0] lookup_shift = '0;
  logic signed [    PN_LEN_W:0] lookup_count = '0;
  logic                         sum_valid;
  logic signed [    PN_LEN_W:0] lookup_sum;

  always #1.3ns clk = ~clk;

  hfs_chest_zech dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .setup       (setup),
      .degree_nine (degree_nine),
      .chip_taps   (chip_taps),
      .chip_state  (chip_state),
      .ready       (ready),
      .maximal     (maximal),
      .lookup_valid(lookup_valid),
      .lookup_shift(lookup_shift),
      .lookup_count(lookup_count),
      .sum_valid   (sum_valid),
      .lookup_sum  (lookup_sum)
  );

  // LFSR as the reference model steps it: the output is bit 0, feedback enters bit d - 1
  function automatic int lfsr_step(input int degree, input int taps, input int state,
                                   output int chip_bit);
    int mask;
    int feedback;
    mask     = (1 << degree) - 1;
    feedback = $countones(state & taps & mask) & 1;
    chip_bit = state & 1;
    return ((state >> 1) | (feedback << (degree - 1))) & mask;
  endfunction

  function automatic bit gives_m_sequence(input int degree, input int taps);
    int state;
    int chip_bit;
    state = 1;
    for (int n = 1; n < (1 << degree) - 1; n++) begin
      state = lfsr_step(degree, taps, state, chip_bit);
      if (state == 1 || state == 0) return 1'b0;
    end
    return lfsr_step(degree, taps, state, chip_bit) == 1;
  endfunction

  // Chips of the head as +1 and -1, one period
  int chip   [1024];
  int length;

  function automatic void make_chips(input int degree, input int taps, input int state);
    int chip_bit;
    length = (1 << degree) - 1;
    for (int t = 0; t < length; t++) begin
      state   = lfsr_step(degree, taps, state, chip_bit);
      chip[t] = 1 - 2 * chip_bit;
    end
  endfunction

  function automatic int partial_correlation(input int shift, input int count);
    int sum;
    sum = 0;
    for (int t = 0; t < count; t++) sum += chip[t] * chip[(t+shift)%length];
    return sum;
  endfunction

  // Expected sums in lookup order
  int expected  [$];
  int sums_seen;

  always @(posedge clk) begin
    if (rst_n && sum_valid) begin
      sums_seen++;
      if (expected.size() == 0) begin
        check(1'b0, "a sum without a lookup");
      end else begin
        int want;
        want = expected.pop_front();
        check(lookup_sum == want, $sformatf("sum %0d, expected %0d", lookup_sum, want));
      end
    end
  end

  function automatic int draw_shift();
    case ($urandom_range(
        0, 9
    ))
      0: return 0;
      1: return 1;
      2: return length - 1;
      default: return $urandom_range(0, length - 1);
    endcase
  endfunction

  function automatic int draw_count();
    case ($urandom_range(
        0, 9
    ))
      0: return 0;
      1: return -$urandom_range(1, 20);
      2: return 1;
      3: return length - 1;
      default: return $urandom_range(1, length - 1);
    endcase
  endfunction

  task automatic start_head(input head_t head);
    @(negedge clk);
    setup       = 1'b1;
    degree_nine = head.nine;
    chip_taps   = PN_MAX_DEG'(head.taps);
    chip_state  = PN_MAX_DEG'(head.state);
    @(negedge clk);
    setup       = 1'b0;
    degree_nine = 1'bx;
    chip_taps   = 'x;
    chip_state  = 'x;
  endtask

  // One head: tables within 3 L + 4 cycles after a generator change and L + 4 otherwise
  task automatic run_head(input head_t head, input bit same_generator);
    int degree;
    int cycles;
    int limit;
    bit want_maximal;
    degree       = head.nine ? 9 : 8;
    want_maximal = gives_m_sequence(degree, head.taps);
    if (head.cut_after > 0) begin
      start_head(head);
      repeat (head.cut_after) @(negedge clk);
      same_generator = 1'b0;
    end
    start_head(head);
    make_chips(degree, head.taps, head.state);
    limit  = same_generator ? length + 4 : 3 * length + 4;
    cycles = 1;
    while (!ready && cycles <= limit) begin
      @(negedge clk);
      cycles++;
    end
    check(ready, $sformatf(
          "degree %0d taps 0x%0h: tables ready within %0d cycles", degree, head.taps, limit));
    check(
        maximal == want_maximal, $sformatf(
        "degree %0d taps 0x%0h: maximal %0d, expected %0d", degree, head.taps, maximal, want_maximal
        ));
    if (!want_maximal) return;

    sums_seen = 0;
    for (int n = 0; n < LOOKUPS; n++) begin
      int shift;
      int count;
      while ($urandom_range(
          0, 9
      ) < 3) begin
        lookup_valid = 1'b0;
        @(negedge clk);
      end
      shift = draw_shift();
      count = draw_count();
      expected.push_back((count <= 0) ? 0 : partial_correlation(shift, count));
      lookup_valid = 1'b1;
      lookup_shift = PN_LEN_W'(shift);
      lookup_count = (PN_LEN_W + 1)'(count);
      @(negedge clk);
    end
    lookup_valid = 1'b0;
    repeat (10) @(negedge clk);
    check(sums_seen == LOOKUPS && expected.size() == 0, $sformatf(
          "degree %0d taps 0x%0h: %0d sums for %0d lookups", degree, head.taps, sums_seen, LOOKUPS
          ));
  endtask

  // First candidate that gives an m-sequence
  function automatic int pick_taps(input int degree, input int candidates[4]);
    foreach (candidates[n]) if (gives_m_sequence(degree, candidates[n])) return candidates[n];
    return -1;
  endfunction

  initial begin
    head_t heads       [$];
    int    other_eight;
    int    other_nine;
    int    last_taps;
    bit    last_nine;
    bit    have_last;
    void'($urandom(29));
    other_eight = pick_taps(8, '{'h2B, 'h5F, 'h63, 'h71});
    other_nine  = pick_taps(9, '{'h21, 'h09, 'h41, 'h03});
    check(other_eight > 0 && other_nine > 0, "second generators of degree 8 and 9 found");
    check(gives_m_sequence(8, 'h1D) && gives_m_sequence(9, 'h11),
          "the DTMB generators give m-sequences");
    check(!gives_m_sequence(8, 'h01), "taps 0x01 give no m-sequence");

    heads.push_back('{1'b0, 'h1D, 141, 1'b0, 0});
    heads.push_back('{1'b0, 'h1D, 7, 1'b0, 0});
    heads.push_back('{1'b1, 'h11, 300, 1'b0, 0});
    heads.push_back('{1'b1, 'h11, 1, 1'b0, 0});
    heads.push_back('{1'b0, 'h01, 77, 1'b0, 0});
    heads.push_back('{1'b0, 'h1D, 200, 1'b0, 0});
    heads.push_back('{1'b1, other_nine, 45, 1'b0, 0});
    heads.push_back('{1'b0, other_eight, 3, 1'b0, 0});
    heads.push_back('{1'b0, other_eight, 255, 1'b0, 0});
    heads.push_back('{1'b1, 'h11, 0, 1'b0, 0});
    heads.push_back('{1'b1, 'h11, 402, 1'b0, 300});
    heads.push_back('{1'b0, 'h1D, 141, 1'b0, 400});
    heads.push_back('{1'b0, 'h1D, 99, 1'b1, 0});
    heads.push_back('{1'b1, 'h11, 511, 1'b0, 0});

    repeat (4) @(negedge clk);
    rst_n     = 1'b1;
    have_last = 1'b0;
    foreach (heads[h]) begin
      if (heads[h].reset_before) begin
        @(negedge clk);
        rst_n = 1'b0;
        repeat (2) @(negedge clk);
        rst_n     = 1'b1;
        have_last = 1'b0;
      end
      run_head(heads[h], have_last && last_nine == heads[h].nine && last_taps == heads[h].taps);
      last_nine = heads[h].nine;
      last_taps = heads[h].taps;
      have_last = 1'b1;
    end

    $display("%0d heads, %0d checks", heads.size(), checks);
    if (failures != 0) $display("RESULT: FAIL %0d of %0d checks failed", failures, checks);
    else $display("RESULT: PASS %0d checks", checks);
    $finish;
  end

endmodule
