// Frame-rate alias reading of every locked head in hfs_acq.
//
// The two alias windows of a head give x = sum_a conj(first_a) second_a, whose phase is
// pi f T S for a carrier residual f and a window span S. A head reads an alias when that
// phase lies beyond the one of half a frame rate, pi S / (2 F), which we test as
// |Im x| 2 F > pi S Re x without an angle or a divide. A short repeat reads coarsely, so
// both the alias check and the run of alias heads that drives exit close only once their
// heads are sure, 3 F^2 A M^2 <= B^2 T^2 over the sums of 2L - S, S - L and S.
module hfs_acq_alias
  import hfs_pkg::*;
#(
    parameter hfs_cfg_t CFG = HFS_CFG_BUILD
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  logic     [             3:0] exit_heads,
    input  logic     [             2:0] check_heads,
    input  logic     [ FRAME_LEN_W-1:0] frame_len,
    input  logic     [      PN_LEN_W:0] seq_len,
    input  logic     [    HEAD_LEN_W:0] span,
    input  logic                        head_start,
    input  logic                        beat_valid,
    input  hfs_acc_t [CFG.antennas-1:0] beat_value,
    output logic                        reading,
    output logic                        reading_alias,
    output logic                        reading_first,
    output logic                        reading_last,
    output logic                        check_open,
    output logic                        exit
);

  localparam int unsigned ANT = CFG.antennas;
  localparam int unsigned PRODUCT_W = 2 * IQ_W;
  localparam int unsigned CROSS_W = PRODUCT_W + 2;
  localparam int unsigned NORM_W = 16;
  localparam int unsigned SHIFT_W = $clog2(CROSS_W);
  localparam int unsigned SIDE_W = NORM_W + FRAME_LEN_W + 9;
  localparam int unsigned SPAN_PRODUCT_W = NORM_W + HEAD_LEN_W + 1;
  localparam int unsigned DEPTH = 9;
  localparam int unsigned GEOMETRY_DEPTH = 6;
  localparam int unsigned SIGN_DEPTH = 5;
  localparam int unsigned SETS = 2;
  localparam int unsigned RUN = 0;
  localparam int unsigned CHECK = 1;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned MAX_HEADS = 15;
  localparam int unsigned REPEAT_SUM_W = HEAD_LEN_W + 4;
  localparam int unsigned SPAN_SUM_W = HEAD_LEN_W + 5;
  localparam int unsigned CROSS_SUM_W = REPEAT_SUM_W + SPAN_SUM_W;
  localparam int unsigned FRAME_COUNT_W = FRAME_LEN_W + COUNT_W;
  localparam int unsigned TRIPLE_W = REPEAT_SUM_W + 2;
  localparam int unsigned CHUNK_W = 10;
  localparam int unsigned CROSS_CHUNKS = (CROSS_SUM_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned FRAME_CHUNKS = (2 * FRAME_COUNT_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned RIGHT_W = 2 * CROSS_SUM_W;
  localparam int unsigned LEFT_W = 2 * FRAME_COUNT_W + TRIPLE_W;

  function automatic logic signed [IQ_W-1:0] short16(logic signed [CORR_ACC_W-1:0] value);
    return IQ_W'(value >>> (CORR_ACC_W - IQ_W));
  endfunction

  // The first beat of a head waits for the second
  logic               pair_valid;
  logic               first_held;
  hfs_acc_t [ANT-1:0] first_value;

  assign pair_valid = beat_valid && first_held && !clear && !head_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_held  <= 1'b0;
      first_value <= '0;
    end else if (clear || head_start) begin
      first_held <= 1'b0;
    end else if (beat_valid) begin
      first_held  <= !first_held;
      first_value <= beat_value;
    end
  end

  // Stage valid bits
  logic [DEPTH-1:0] valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else if (clear) begin
      valid <= '0;
    end else begin
      valid <= {valid[DEPTH-2:0], pair_valid};
    end
  end

  // Geometry of the head along the stages
  logic [   HEAD_LEN_W:0] span_stage [GEOMETRY_DEPTH];
  logic [FRAME_LEN_W-1:0] frame_stage[GEOMETRY_DEPTH];

  always_ff @(posedge clk) begin
    span_stage[0]  <= span;
    frame_stage[0] <= frame_len;
    for (int s = 1; s < GEOMETRY_DEPTH; s++) begin
      span_stage[s]  <= span_stage[s-1];
      frame_stage[s] <= frame_stage[s-1];
    end
  end

  // Stage 1: partial products
  logic signed [PRODUCT_W-1:0] product_rr[ANT];
  logic signed [PRODUCT_W-1:0] product_ii[ANT];
  logic signed [PRODUCT_W-1:0] product_ri[ANT];
  logic signed [PRODUCT_W-1:0] product_ir[ANT];

  always_ff @(posedge clk) begin
    for (int a = 0; a < ANT; a++) begin
      product_rr[a] <= short16(first_value[a].re) * short16(beat_value[a].re);
      product_ii[a] <= short16(first_value[a].im) * short16(beat_value[a].im);
      product_ri[a] <= short16(first_value[a].re) * short16(beat_value[a].im);
      product_ir[a] <= short16(first_value[a].im) * short16(beat_value[a].re);
    end
  end

  // Stage 2: cross product per antenna
  logic signed [PRODUCT_W:0] antenna_re[ANT];
  logic signed [PRODUCT_W:0] antenna_im[ANT];

  always_ff @(posedge clk) begin
    for (int a = 0; a < ANT; a++) begin
      antenna_re[a] <= (PRODUCT_W + 1)'(product_rr[a]) + (PRODUCT_W + 1)'(product_ii[a]);
      antenna_im[a] <= (PRODUCT_W + 1)'(product_ri[a]) - (PRODUCT_W + 1)'(product_ir[a]);
    end
  end

  // Stage 3: sum over the antennas
  logic signed [CROSS_W-1:0] cross_re;
  logic signed [CROSS_W-1:0] cross_im;

  always_ff @(posedge clk) begin
    cross_re <= antenna_sum(antenna_re);
    cross_im <= antenna_sum(antenna_im);
  end

  function automatic logic signed [CROSS_W-1:0] antenna_sum(logic signed [PRODUCT_W:0] part[ANT]);
    logic signed [CROSS_W-1:0] total = '0;
    for (int a = 0; a < ANT; a++) begin
      total += CROSS_W'(part[a]);
    end
    return total;
  endfunction

  // Stage 4: magnitudes. A real part at or below zero is at least a quarter turn off.
  logic [   CROSS_W-1:0] magnitude_im;
  logic [   CROSS_W-1:0] magnitude_re;
  logic                  positive;
  logic [SIGN_DEPTH-1:0] positive_stage;

  always_ff @(posedge clk) begin
    magnitude_im <= cross_im[CROSS_W-1] ? CROSS_W'(-cross_im) : CROSS_W'(cross_im);
    magnitude_re <= cross_re[CROSS_W-1] ? '0 : CROSS_W'(cross_re);
    positive     <= !cross_re[CROSS_W-1] && (cross_re != '0);
  end

  // Stage 5: normalizing shift, so both parts fit NORM_W bits
  logic [CROSS_W-1:0] held_im;
  logic [CROSS_W-1:0] held_re;
  logic [SHIFT_W-1:0] shift;

  always_ff @(posedge clk) begin
    shift   <= norm_shift(magnitude_im | magnitude_re);
    held_im <= magnitude_im;
    held_re <= magnitude_re;
  end

  function automatic logic [SHIFT_W-1:0] norm_shift(logic [CROSS_W-1:0] both);
    logic [SHIFT_W-1:0] amount = '0;
    for (int b = NORM_W; b < CROSS_W; b++) begin
      if (both[b]) begin
        amount = SHIFT_W'(b - NORM_W + 1);
      end
    end
    return amount;
  endfunction

  // Stage 6: normalized parts
  logic [NORM_W-1:0] norm_im;
  logic [NORM_W-1:0] norm_re;

  always_ff @(posedge clk) begin
    norm_im <= NORM_W'(held_im >> shift);
    norm_re <= NORM_W'(held_re >> shift);
  end

  // Stage 7: |Im| F and Re S
  logic [        SIDE_W-1:0] im_frame;
  logic [SPAN_PRODUCT_W-1:0] re_span;

  always_ff @(posedge clk) begin
    im_frame <= SIDE_W'(norm_im) * SIDE_W'(frame_stage[GEOMETRY_DEPTH-1]);
    re_span  <= SPAN_PRODUCT_W'(norm_re) * SPAN_PRODUCT_W'(span_stage[GEOMETRY_DEPTH-1]);
  end

  // Stages 8 and 9: 512 |Im| F against 804 Re S, in two adds. 804 / 256 stands for pi
  // within 0.03%, and the tangent for the angle puts the threshold 3% below half a frame
  // rate at the longest span.
  logic [SIDE_W-1:0] left_side;
  logic [SIDE_W-1:0] left_side9;
  logic [SIDE_W-1:0] right_high;
  logic [SIDE_W-1:0] right_low;
  logic [SIDE_W-1:0] right_side;

  always_ff @(posedge clk) begin
    left_side  <= im_frame << 9;
    right_high <= (SIDE_W'(re_span) << 9) + (SIDE_W'(re_span) << 8);
    right_low  <= (SIDE_W'(re_span) << 5) + (SIDE_W'(re_span) << 2);
    left_side9 <= left_side;
    right_side <= right_high + right_low;
  end

  always_ff @(posedge clk) begin
    positive_stage[0] <= positive;
    for (int s = 1; s < SIGN_DEPTH; s++) begin
      positive_stage[s] <= positive_stage[s-1];
    end
  end

  // Sums of the run and of the check with this head added. The sets change only at a
  // reading and the span is held from the pair on, so the free-running stages below settle
  // well before the reading takes their result.
  logic [    HEAD_LEN_W:0] head_span;
  logic [     COUNT_W-1:0] count      [SETS];
  logic [REPEAT_SUM_W-1:0] short_sum  [SETS];
  logic [REPEAT_SUM_W-1:0] repeat_sum [SETS];
  logic [  SPAN_SUM_W-1:0] span_sum   [SETS];
  logic [     COUNT_W-1:0] count_next [SETS];
  logic [REPEAT_SUM_W-1:0] short_next [SETS];
  logic [REPEAT_SUM_W-1:0] repeat_next[SETS];
  logic [  SPAN_SUM_W-1:0] span_next  [SETS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_span <= '0;
    end else if (pair_valid) begin
      head_span <= span;
    end
  end

  always_ff @(posedge clk) begin
    for (int set = 0; set < SETS; set++) begin
      count_next[set] <= count[set] + 1'b1;
      short_next[set] <= short_sum[set] + REPEAT_SUM_W'({seq_len, 1'b0}) - REPEAT_SUM_W'(head_span);
      repeat_next[set] <= repeat_sum[set] + REPEAT_SUM_W'(head_span) - REPEAT_SUM_W'(seq_len);
      span_next[set] <= span_sum[set] + SPAN_SUM_W'(head_span);
    end
  end

  // 3 F^2 A M^2 against B^2 T^2, with the wide squares taken in chunks of ten bits
  logic [      FRAME_COUNT_W-1:0] frame_count       [SETS];
  logic [           TRIPLE_W-1:0] short_triple      [SETS];
  logic [        CROSS_SUM_W-1:0] repeat_span       [SETS];
  logic [    2*FRAME_COUNT_W-1:0] frame_count_square[SETS];
  logic [CROSS_SUM_W+CHUNK_W-1:0] right_part        [SETS] [CROSS_CHUNKS];
  logic [           TRIPLE_W-1:0] short_held        [SETS];
  logic [            RIGHT_W-1:0] right_term        [SETS];
  logic [   TRIPLE_W+CHUNK_W-1:0] left_part         [SETS] [FRAME_CHUNKS];
  logic [            RIGHT_W-1:0] right_held        [SETS];
  logic [             LEFT_W-1:0] left_term         [SETS];
  logic [               SETS-1:0] sure;

  always_ff @(posedge clk) begin
    for (int set = 0; set < SETS; set++) begin
      frame_count[set] <= FRAME_COUNT_W'(frame_len) * FRAME_COUNT_W'(count_next[set]);
      short_triple[set] <= (TRIPLE_W'(short_next[set]) << 1) + TRIPLE_W'(short_next[set]);
      repeat_span[set] <= CROSS_SUM_W'(repeat_next[set]) * CROSS_SUM_W'(span_next[set]);

      frame_count_square[set] <= (2 * FRAME_COUNT_W)'(frame_count[set])
          * (2 * FRAME_COUNT_W)'(frame_count[set]);
      short_held[set] <= short_triple[set];
      for (int c = 0; c < CROSS_CHUNKS; c++) begin
        right_part[set][c] <= (CROSS_SUM_W + CHUNK_W)'(repeat_span[set])
            * (CROSS_SUM_W + CHUNK_W)'(CHUNK_W'(repeat_span[set] >> (c * CHUNK_W)));
      end

      right_term[set] <= chunk_sum_right(right_part[set]);
      for (int c = 0; c < FRAME_CHUNKS; c++) begin
        left_part[set][c] <= (TRIPLE_W + CHUNK_W)'(short_held[set])
            * (TRIPLE_W + CHUNK_W)'(CHUNK_W'(frame_count_square[set] >> (c * CHUNK_W)));
      end

      right_held[set] <= right_term[set];
      left_term[set]  <= chunk_sum_left(left_part[set]);

      sure[set]       <= RIGHT_W'(left_term[set]) <= right_held[set];
    end
  end

  function automatic logic [RIGHT_W-1:0] chunk_sum_right(
      logic [CROSS_SUM_W+CHUNK_W-1:0] part[CROSS_CHUNKS]);
    logic [RIGHT_W-1:0] total = '0;
    for (int c = 0; c < CROSS_CHUNKS; c++) begin
      total += RIGHT_W'(part[c]) << (c * CHUNK_W);
    end
    return total;
  endfunction

  function automatic logic [LEFT_W-1:0] chunk_sum_left(
      logic [TRIPLE_W+CHUNK_W-1:0] part[FRAME_CHUNKS]);
    logic [LEFT_W-1:0] total = '0;
    for (int c = 0; c < FRAME_CHUNKS; c++) begin
      total += LEFT_W'(part[c]) << (c * CHUNK_W);
    end
    return total;
  endfunction

  // Stage 10: the reading, the run of alias heads and the check
  logic is_alias;
  logic run_closes;
  logic check_closes;
  logic reading_valid;

  assign is_alias = !positive_stage[SIGN_DEPTH-1] || (left_side9 > right_side);
  assign run_closes = (exit_heads != '0) && (count_next[RUN] >= COUNT_W'(exit_heads))
      && (sure[RUN] || (count_next[RUN] >= COUNT_W'(MAX_HEADS)));
  assign check_closes = (count_next[CHECK] >= COUNT_W'(check_heads))
      && (sure[CHECK] || (count_next[CHECK] >= COUNT_W'(MAX_HEADS)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_valid <= 1'b0;
      reading_alias <= 1'b0;
      reading_first <= 1'b0;
      reading_last  <= 1'b0;
      check_open    <= 1'b0;
      exit          <= 1'b0;
      for (int set = 0; set < SETS; set++) begin
        count[set]      <= '0;
        short_sum[set]  <= '0;
        repeat_sum[set] <= '0;
        span_sum[set]   <= '0;
      end
    end else begin
      reading_valid <= valid[DEPTH-1] && !clear;
      reading_alias <= is_alias;
      reading_first <= check_open && (count[CHECK] == '0);
      reading_last  <= check_open && check_closes;
      exit          <= 1'b0;
      if (clear) begin
        check_open <= (check_heads != '0);
        for (int set = 0; set < SETS; set++) begin
          count[set]      <= '0;
          short_sum[set]  <= '0;
          repeat_sum[set] <= '0;
          span_sum[set]   <= '0;
        end
      end else if (valid[DEPTH-1]) begin
        // A run longer than the limit only occurs with the exit rule off, and then holds
        if (!is_alias) begin
          count[RUN]      <= '0;
          short_sum[RUN]  <= '0;
          repeat_sum[RUN] <= '0;
          span_sum[RUN]   <= '0;
        end else if (count[RUN] < COUNT_W'(MAX_HEADS)) begin
          count[RUN]      <= count_next[RUN];
          short_sum[RUN]  <= short_next[RUN];
          repeat_sum[RUN] <= repeat_next[RUN];
          span_sum[RUN]   <= span_next[RUN];
        end
        exit <= is_alias && run_closes;

        if (check_open) begin
          count[CHECK]      <= count_next[CHECK];
          short_sum[CHECK]  <= short_next[CHECK];
          repeat_sum[CHECK] <= repeat_next[CHECK];
          span_sum[CHECK]   <= span_next[CHECK];
          check_open        <= !check_closes;
        end
      end
    end
  end

  assign reading = reading_valid;

`ifndef SYNTHESIS
  a_exit_counted :
  assert property (@(posedge clk) disable iff (!rst_n) exit |-> reading_valid && reading_alias)
  else $error("hfs_acq_alias exit without an alias reading");

  // The pipeline holds one head at a time, since the next pair is a frame away
  a_one_head :
  assert property (@(posedge clk) disable iff (!rst_n) pair_valid |-> valid == '0)
  else $error("hfs_acq_alias pair while a reading is in flight");

  // The next head's report and request choice rely on the check state of this reading
  a_reading_before_head :
  assert property (@(posedge clk) disable iff (!rst_n) head_start |-> valid == '0)
  else $error("hfs_acq_alias reading still in flight at the next head");

  a_check_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count[CHECK] <= COUNT_W'(MAX_HEADS))
  else $error("hfs_acq_alias check past its head limit");
`endif

endmodule
