// CORDIC: random rotations and vectorings against real arithmetic, with a vector dump
`timescale 1ns / 1ps
`include "hfs_tb_check_pkg.svh"
module tb_hfs_cordic;
  import hfs_tb_check_pkg::*;

  localparam int WIDTH = 16;
  localparam int ANGLE_W = 16;
  localparam int LATENCY = WIDTH + 3;
  localparam int RANDOM_INPUTS = 40000;
  localparam int WATCHDOG = 200000;
  localparam real PI = 3.14159265358979323846;
  localparam real FULL = 32767.0;
  localparam real COMPONENT_BOUND = 3.0;
  localparam real ANGLE_BOUND = 1.5;
  localparam real ANGLE_SMALL = 6400.0;

  typedef struct packed {
    logic [31:0] index;
    logic        vector;
  } tag_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                      in_valid;
  logic                      in_vector;
  logic signed [  WIDTH-1:0] in_x;
  logic signed [  WIDTH-1:0] in_y;
  logic signed [ANGLE_W-1:0] in_angle;
  tag_t                      in_tag;
  logic                      out_valid;
  logic signed [  WIDTH-1:0] out_x;
  logic signed [  WIDTH-1:0] out_y;
  logic signed [ANGLE_W-1:0] out_angle;
  tag_t                      out_tag;

  hfs_cordic #(
      .WIDTH  (WIDTH),
      .ANGLE_W(ANGLE_W),
      .tag_t  (tag_t)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_vector(in_vector),
      .in_x     (in_x),
      .in_y     (in_y),
      .in_angle (in_angle),
      .in_tag   (in_tag),
      .out_valid(out_valid),
      .out_x    (out_x),
      .out_y    (out_y),
      .out_angle(out_angle),
      .out_tag  (out_tag)
  );

  typedef struct {
    bit vector;
    int x;
    int y;
    int angle;
    longint cycle;
  } input_t;

  input_t sent                    [$];
  longint cycle = 0;
  int     results = 0;
  int     vector_file;
  real    worst_rotate = 0.0;
  real    worst_magnitude = 0.0;
  real    worst_angle_full = 0.0;
  real    worst_angle_ratio = 0.0;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("RESULT: FAIL watchdog expired after %0d cycles", WATCHDOG);
    $finish;
  end

  // Results against real arithmetic
  always @(negedge clk) begin
    if (rst_n && out_valid) begin
      input_t in;
      if (sent.size() == 0) begin
        check(1'b0, "result without an input");
      end else begin
        in = sent.pop_front();
        results++;
        $fdisplay(vector_file, "%0d %0d %0d %0d %0d %0d %0d", in.vector, in.x, in.y, in.angle,
                  out_x, out_y, out_angle);
        check(cycle - in.cycle == LATENCY, $sformatf("latency %0d", cycle - in.cycle));
        check(out_tag.vector == in.vector, "tag order");
        if (!in.vector) begin
          real theta;
          real rx;
          real ry;
          theta = real'(in.angle) * 2.0 * PI / 65536.0;
          rx    = real'(in.x) * $cos(theta) - real'(in.y) * $sin(theta);
          ry    = real'(in.x) * $sin(theta) + real'(in.y) * $cos(theta);
          if (fabs(rx) <= FULL && fabs(ry) <= FULL) begin
            real error;
            error = fabs(real'(out_x) - rx);
            if (fabs(real'(out_y) - ry) > error) error = fabs(real'(out_y) - ry);
            if (error > worst_rotate) worst_rotate = error;
            check(error <= COMPONENT_BOUND, $sformatf(
                  "rotate (%0d, %0d) by %0d: (%0d, %0d), exact (%.2f, %.2f)",
                  in.x,
                  in.y,
                  in.angle,
                  out_x,
                  out_y,
                  rx,
                  ry
                  ));
          end
        end else begin
          real magnitude;
          magnitude = $sqrt(real'(in.x) * real'(in.x) + real'(in.y) * real'(in.y));
          if (magnitude <= FULL) begin
            real error;
            error = fabs(real'(out_x) - magnitude);
            if (error > worst_magnitude) worst_magnitude = error;
            check(error <= COMPONENT_BOUND && fabs(real'(out_y)) <= COMPONENT_BOUND, $sformatf(
                  "vector (%0d, %0d): magnitude %0d residual %0d, exact %.2f",
                  in.x,
                  in.y,
                  out_x,
                  out_y,
                  magnitude
                  ));
          end
          if (magnitude > 0.0) begin
            real exact;
            real diff;
            real bound;
            exact = $atan2(real'(in.y), real'(in.x)) * 65536.0 / (2.0 * PI);
            diff  = real'(out_angle) - exact;
            while (diff > 32768.0) diff -= 65536.0;
            while (diff < -32768.0) diff += 65536.0;
            bound = ANGLE_BOUND + ANGLE_SMALL / magnitude;
            if (magnitude > 16384.0 && fabs(diff) > worst_angle_full) worst_angle_full = fabs(diff);
            if (fabs(diff) / bound > worst_angle_ratio) worst_angle_ratio = fabs(diff) / bound;
            check(fabs(diff) <= bound, $sformatf(
                  "vector (%0d, %0d): angle %0d, exact %.2f", in.x, in.y, out_angle, exact));
          end
        end
      end
    end
  end

  task automatic apply(bit vector, int x, int y, int angle);
    @(negedge clk);
    while ($urandom_range(
        0, 4
    ) == 0) begin
      in_valid = 1'b0;
      @(negedge clk);
    end
    in_valid  = 1'b1;
    in_vector = vector;
    in_x      = WIDTH'(x);
    in_y      = WIDTH'(y);
    in_angle  = ANGLE_W'(angle);
    in_tag    = '{index: 32'(sent.size()), vector: vector};
    sent.push_back('{vector, x, y, angle, cycle});
  endtask

  int corner_values[ 9] = '{0, 1, -1, 32767, -32768, 16384, -16384, 23170, -23170};
  int corner_angles[10] = '{0, 16384, -16384, -32768, 8192, -8192, 16383, 16385, -16385, 32767};
  int inputs = 0;

  initial begin
    void'($urandom(11));
    in_valid    = 1'b0;
    in_vector   = 1'b0;
    in_x        = '0;
    in_y        = '0;
    in_angle    = '0;
    in_tag      = '0;
    vector_file = $fopen("cordic_vectors.txt", "w");
    $fdisplay(vector_file, "# vector x y angle out_x out_y out_angle");
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Corners: axes, full scale and quadrant boundaries
    foreach (corner_values[i]) begin
      foreach (corner_values[j]) begin
        apply(1'b1, corner_values[i], corner_values[j], 0);
        inputs++;
        foreach (corner_angles[k]) begin
          apply(1'b0, corner_values[i], corner_values[j], corner_angles[k]);
          inputs++;
        end
      end
    end

    // Random inputs, full scale and small magnitudes
    for (int n = 0; n < RANDOM_INPUTS; n++) begin
      int range;
      range = (n % 4 == 0) ? 255 : ((n % 4 == 1) ? 4095 : 32767);
      apply(n % 2 == 1, $urandom_range(0, 2 * range) - range, $urandom_range(0, 2 * range) - range,
            $urandom_range(0, 65535) - 32768);
      inputs++;
    end

    @(negedge clk);
    in_valid = 1'b0;
    repeat (LATENCY + 4) @(negedge clk);
    $fclose(vector_file);

    $display("worst rotation error %.3f LSB, magnitude %.3f LSB", worst_rotate, worst_magnitude);
    $display("worst angle error at full scale %.3f LSB, worst ratio to the bound %.3f",
             worst_angle_full, worst_angle_ratio);
    if (results != inputs) begin
      $display("RESULT: FAIL %0d results for %0d inputs", results, inputs);
    end else if (failures != 0) begin
      $display("RESULT: FAIL %0d of %0d checks failed", failures, checks);
    end else if (checks < 3 * inputs) begin
      $display("RESULT: FAIL only %0d checks ran", checks);
    end else begin
      $display("%0d checks passed over %0d results", checks, results);
      $display("RESULT: PASS");
    end
    $finish;
  end

endmodule
