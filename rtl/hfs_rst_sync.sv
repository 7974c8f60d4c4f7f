// Reset synchronizer: asynchronous assertion, release on the clock
module hfs_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n
);

  logic [STAGES-1:0] chain;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      chain <= '0;
    end else begin
      chain <= {chain[STAGES-2:0], 1'b1};
    end
  end

  // The input gates the output as well, so that the output is low whenever the
  // input is, even before the first flop has seen a falling edge (a reset held
  // from time 0 in simulation). Release still waits for the flops.
  assign rst_n = chain[STAGES-1] && rst_n_in;

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "hfs_rst_sync needs at least two stages");
  end
`endif

endmodule
