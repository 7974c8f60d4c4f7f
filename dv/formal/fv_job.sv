// Job unit model for the scheduler proofs: one job at a time, free timing
module fv_job #(
    // Longest time ready may stay low while idle with a request waiting, 0 for no bound
    parameter int unsigned READY_MAX = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic req_valid,
    input  logic ready_choice,
    input  logic done_choice,
    output logic req_ready,
    output logic accept,
    output logic busy,
    output logic rsp_valid,
    output logic window
);

  localparam int unsigned COUNT_W = 16;

  logic [COUNT_W-1:0] held;

  assign req_ready = !busy && ready_choice;
  assign accept    = req_valid && req_ready;
  assign rsp_valid = busy && done_choice;
  assign window    = accept || busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      held <= '0;
    end else begin
      if (accept) busy <= 1'b1;
      else if (rsp_valid) busy <= 1'b0;

      held <= (req_valid && !req_ready && !busy) ? held + 1'b1 : '0;
    end
  end

  // Ready bound of the unit
  always_comb begin
    if (rst_n && READY_MAX != 0 && held >= COUNT_W'(READY_MAX - 1) && req_valid && !busy)
      assume (ready_choice);
  end

`ifndef FV_PROPERTIES_ONLY
  always_comb begin
    if (rst_n && READY_MAX != 0) assert (held < COUNT_W'(READY_MAX));
  end
`endif

endmodule
