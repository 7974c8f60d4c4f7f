// Behavioural buffer with the job port's two-cycle read latency
module tb_fft_ram
  import hfs_pkg::*;
#(
    parameter int unsigned DEPTH = BODY_LEN,
    parameter int          SEED  = 1
) (
    input  logic                      clk,
    input  hfs_mem_req_t              req,
    output logic         [MEM_DW-1:0] rdata
);

  logic   [MEM_DW-1:0] mem        [DEPTH];
  logic   [MEM_DW-1:0] stage;
  logic                read_1;

  // Read data is random whenever no read was issued, so stale data cannot pass unnoticed.
  // The noise has its own seed, so the stimulus does not depend on the design's timing.
  integer              noise_seed;

  initial noise_seed = SEED;

  always @(posedge clk) begin
    if (req.en && req.we) mem[req.addr] <= req.wdata;
    read_1 <= req.en && !req.we;
    stage  <= req.en && !req.we ? mem[req.addr] : $random(noise_seed);
    rdata  <= read_1 ? stage : $random(noise_seed);
  end

  a_address_range :
  assert property (@(posedge clk) req.en |-> req.addr < MEM_AW'(DEPTH));

endmodule
