// Step and slot counter of the passes over the lags
module hfs_chest_sweep #(
    parameter int unsigned STEP_W = 10
) (
    input logic clk,
    input logic rst_n,

    input logic       clear,
    input logic       advance,
    input logic [1:0] slot_last,

    output logic [STEP_W-1:0] step,
    output logic [       1:0] slot,
    output logic              wrap
);

  assign wrap = (slot == slot_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= '0;
      slot <= '0;
    end else if (clear) begin
      step <= '0;
      slot <= '0;
    end else if (advance) begin
      if (wrap) begin
        slot <= '0;
        step <= step + 1'b1;
      end else begin
        slot <= slot + 2'd1;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_slot_within_last :
  assert property (@(posedge clk) disable iff (!rst_n) slot <= slot_last);

  a_step_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) advance && wrap && !clear |-> step != '1);

  a_held_without_advance :
  assert property (@(posedge clk) disable iff (!rst_n) !clear && !advance |=> $stable(
      {step, slot}
  ));
`endif

endmodule
