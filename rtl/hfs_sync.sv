// Multi-flop synchronizer for quasi-static or gray-coded inputs
module hfs_sync #(
    parameter int unsigned             WIDTH       = 1,
    parameter int unsigned             STAGES      = 2,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  logic [STAGES-1:0][WIDTH-1:0] chain;

`ifdef HFS_SYNC_JITTER
  // Simulation only: the bits of the latest change of d, if it came after the
  // previous edge, may each resolve to their old value, as a metastable first
  // flop can. A gray count changes one bit at a time, while an asynchronous
  // reset of a pointer changes many at once.
  logic        [WIDTH-1:0] d_before;
  logic        [WIDTH-1:0] d_older;
  logic        [WIDTH-1:0] late;
  int unsigned             changes = 0;
  int unsigned             changes_seen;

  always @(d) begin
    d_older  = d_before;
    d_before = d;
    changes++;
  end

  always_ff @(posedge clk) begin
    changes_seen <= changes;
  end

  always_comb begin
    for (int b = 0; b < WIDTH; b++) begin
      late[b] = (changes != changes_seen) && (d_older[b] != d[b]);
    end
  end
`endif

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain <= {STAGES{RESET_VALUE}};
    end else begin
      chain <= {chain[STAGES-2:0], d};
`ifdef HFS_SYNC_JITTER
      for (int b = 0; b < WIDTH; b++) begin
        if (late[b] && $urandom_range(0, 1) == 0) begin
          chain[0][b] <= d_older[b];
        end
      end
`endif
    end
  end

  assign q = chain[STAGES-1];

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "hfs_sync needs at least two stages");
  end
`endif

endmodule
