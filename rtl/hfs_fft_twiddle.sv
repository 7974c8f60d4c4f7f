// Twiddle factor exp(-2 pi j e / 3780) from the quarter-wave table
module hfs_fft_twiddle
  import hfs_pkg::*;
  import hfs_fft_pkg::*;
(
    input  logic                           clk,
    input  logic       [FFT_EXP_IDX_W-1:0] exponent,
    output hfs_fft_w_t                     twiddle
);

  localparam logic [FFT_EXP_IDX_W-1:0] Q1 = FFT_EXP_IDX_W'(FFT_QUARTER);
  localparam logic [FFT_EXP_IDX_W-1:0] Q2 = FFT_EXP_IDX_W'(2 * FFT_QUARTER);
  localparam logic [FFT_EXP_IDX_W-1:0] Q3 = FFT_EXP_IDX_W'(3 * FFT_QUARTER);

  logic        [              1:0] quadrant_d1;
  logic        [              1:0] quadrant_d2;
  logic        [              1:0] quadrant_d3;
  logic        [FFT_ROM_IDX_W-1:0] residue;
  logic        [FFT_ROM_IDX_W-1:0] rom_index_d1;
  logic        [FFT_ROM_IDX_W-1:0] rom_index_d2;
  logic signed [    TWIDDLE_W-1:0] rom_cos;
  logic signed [    TWIDDLE_W-1:0] rom_sin;
  logic signed [    TWIDDLE_W-1:0] cos_d3;
  logic signed [    TWIDDLE_W-1:0] sin_d3;

  // Quadrant and residue
  always_comb begin
    if (exponent >= Q3) begin
      residue = FFT_ROM_IDX_W'(exponent - Q3);
    end else if (exponent >= Q2) begin
      residue = FFT_ROM_IDX_W'(exponent - Q2);
    end else if (exponent >= Q1) begin
      residue = FFT_ROM_IDX_W'(exponent - Q1);
    end else begin
      residue = FFT_ROM_IDX_W'(exponent);
    end
  end

  always_ff @(posedge clk) begin
    quadrant_d1  <= {exponent >= Q2, (exponent >= Q1 && exponent < Q2) || exponent >= Q3};
    rom_index_d1 <= residue;
  end

  // Synthesis folds one register next to the table into its read port, so the table sits
  // between two register stages to keep a full cycle for its decode.
  always_ff @(posedge clk) begin
    quadrant_d2  <= quadrant_d1;
    rom_index_d2 <= rom_index_d1;
  end

  hfs_fft_twiddle_rom u_rom (
      .index    (rom_index_d2),
      .cos_value(rom_cos),
      .sin_value(rom_sin)
  );

  always_ff @(posedge clk) begin
    quadrant_d3 <= quadrant_d2;
    cos_d3      <= rom_cos;
    sin_d3      <= rom_sin;
  end

  // Quadrant rotation
  always_ff @(posedge clk) begin
    case (quadrant_d3)
      2'd0: begin
        twiddle.re <= cos_d3;
        twiddle.im <= -sin_d3;
      end
      2'd1: begin
        twiddle.re <= -sin_d3;
        twiddle.im <= -cos_d3;
      end
      2'd2: begin
        twiddle.re <= -cos_d3;
        twiddle.im <= sin_d3;
      end
      default: begin
        twiddle.re <= sin_d3;
        twiddle.im <= cos_d3;
      end
    endcase
  end

`ifndef SYNTHESIS
  a_exponent_range :
  assert property (@(posedge clk) !$isunknown(exponent) |-> exponent < FFT_EXP_IDX_W'(FFT_POINTS));
`endif

endmodule
