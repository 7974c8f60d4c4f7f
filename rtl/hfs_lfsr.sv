// Programmable Fibonacci LFSR of degree 8 or 9
module hfs_lfsr
  import hfs_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [  PN_DEG_W-1:0] degree,
    input  logic [PN_MAX_DEG-1:0] taps,
    input  logic                  load,
    input  logic [PN_MAX_DEG-1:0] load_state,
    input  logic                  step,
    output logic                  chip,
    output logic [PN_MAX_DEG-1:0] state
);

  logic                  degree_8;
  logic [PN_MAX_DEG-1:0] mask;
  logic [PN_MAX_DEG-1:0] current;
  logic                  feedback;
  logic [PN_MAX_DEG-1:0] stepped;

  // Every degree other than 8 runs as 9
  assign degree_8 = (degree == PN_DEG_W'(8));
  assign mask     = degree_8 ? PN_MAX_DEG'(9'h0FF) : PN_MAX_DEG'(9'h1FF);

  // A degree change leaves bit 8 behind, so the state is masked on its way out
  assign state    = current & mask;
  assign feedback = ^(taps & state);

  always_comb begin
    stepped = state >> 1;
    if (degree_8) begin
      stepped[7] = feedback;
      stepped[8] = 1'b0;
    end else begin
      stepped[8] = feedback;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current <= '0;
    end else if (load) begin
      current <= load_state & mask;
    end else if (step) begin
      current <= stepped;
    end
  end

  assign chip = state[0];

`ifndef SYNTHESIS
  a_zero_state_stays :
  assert property (@(posedge clk) disable iff (!rst_n) (state == '0) && !load |=> (state == '0))
  else $error("hfs_lfsr left the all-zero state without a load");
`endif

endmodule
