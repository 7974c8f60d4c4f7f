// Frame-rate alias reading of every locked head in hfs_acq.
//
// The two alias windows of a head give x = sum_a conj(first_a) second_a, whose phase is
// pi f T S for a carrier residual f and a window span S. A head reads an alias when that
// phase lies beyond the one of half a frame rate, pi S / (2 F), which we test as
// |Im x| 2 F > pi S Re x without an angle or a divide. Heads that read an alias in a row
// are counted, and exit pulses at exit_heads of them.
module hfs_acq_alias
  import hfs_pkg::*;
#(
    parameter hfs_cfg_t CFG = HFS_CFG_BUILD
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  logic     [             3:0] exit_heads,
    input  logic     [ FRAME_LEN_W-1:0] frame_len,
    input  logic     [    HEAD_LEN_W:0] span,
    input  logic                        head_start,
    input  logic                        beat_valid,
    input  hfs_acc_t [CFG.antennas-1:0] beat_value,
    output logic                        reading,
    output logic                        reading_alias,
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

  // Stage 10: the reading and the run of alias heads
  logic [3:0] run;
  logic       reading_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_valid <= 1'b0;
      reading_alias <= 1'b0;
      exit          <= 1'b0;
      run           <= '0;
    end else begin
      reading_valid <= valid[DEPTH-1] && !clear;
      reading_alias <= !positive_stage[SIGN_DEPTH-1] || (left_side9 > right_side);
      exit          <= 1'b0;
      if (clear) begin
        run <= '0;
      end else if (valid[DEPTH-1]) begin
        if (!positive_stage[SIGN_DEPTH-1] || (left_side9 > right_side)) begin
          run  <= (run == 4'hF) ? run : run + 1'b1;
          exit <= (exit_heads != '0) && (run + 1'b1 >= exit_heads);
        end else begin
          run <= '0;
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
`endif

endmodule
