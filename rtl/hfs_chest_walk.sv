// Far taps of one antenna, lowest slot and lag first, after its circular taps. The walk is
// loaded when the antenna's output starts and steps once for every far tap that leaves. The tap
// at the port and the one after it are picked a cycle ahead, so that the choice over the far lags
// ends in a register and the port sees the same depth whatever the number of lags.
module hfs_chest_walk
  import hfs_pkg::*;
  import hfs_chest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                         start,
    input logic                                         ready,
    input logic      [ECHO_FAR_SLOTS-1:0]               sent,
    input logic      [ECHO_FAR_SLOTS-1:0][FAR_SENT-1:0] used,
    input logic      [ECHO_FAR_SLOTS-1:0][FAR_SENT-1:0] lost,
    input far_sent_t [ECHO_FAR_SLOTS-1:0]               value,
    input logic      [ECHO_FAR_SLOTS-1:0][   LAG_W-1:0] delay,
    input logic      [     TAP_IDX_W-1:0]               first_index,

    output logic                     emit,
    output logic                     pending,
    output logic                     final_tap,
    output logic     [TAP_IDX_W-1:0] index,
    output logic     [  TAP_IDX_W:0] count,
    output hfs_cir_t                 tap_value,
    output logic     [    LAG_W-1:0] tap_pos
);

  localparam int unsigned COUNT_W = TAP_IDX_W + 1;
  localparam int unsigned FAR_TAPS = ECHO_FAR_SLOTS * FAR_SENT;

  logic     [FAR_TAPS-1:0] far_mask;
  logic     [FAR_TAPS-1:0] far_left;
  logic     [FAR_TAPS-1:0] far_pick;
  logic     [FAR_TAPS-1:0] far_after;
  logic     [FAR_TAPS-1:0] far_start;
  logic     [FAR_TAPS-1:0] far_rest;
  hfs_cir_t                pick_value;
  logic     [   LAG_W-1:0] pick_pos;
  hfs_cir_t                after_value;
  logic     [   LAG_W-1:0] after_pos;

  function automatic logic [FAR_TAPS-1:0] lowest_of(input logic [FAR_TAPS-1:0] bits);
    return bits & (~bits + 1'b1);
  endfunction

  function automatic logic single_of(input logic [FAR_TAPS-1:0] bits);
    return ((bits & (bits - 1'b1)) == '0) && (bits != '0);
  endfunction

  function automatic logic [COUNT_W-1:0] far_taps_of(input logic [FAR_TAPS-1:0] mask);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int t = 0; t < FAR_TAPS; t++) begin
      total = total + COUNT_W'(mask[t]);
    end
    return total;
  endfunction

  // Owned lags of the sent slots
  for (genvar j = 0; j < ECHO_FAR_SLOTS; j++) begin : g_mask
    assign far_mask[j*FAR_SENT+:FAR_SENT] = sent[j] ? used[j] : '0;
  end

  assign far_start = far_mask & ~lost;
  assign far_rest  = far_left & ~far_pick;
  assign emit      = pending && ready;

  // Values and positions of the picked tap and the one after it
  always_comb begin
    pick_value  = '0;
    pick_pos    = '0;
    after_value = '0;
    after_pos   = '0;
    for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
      for (int k = 0; k < FAR_SENT; k++) begin
        if (far_pick[j*FAR_SENT+k]) begin
          pick_value = value[j][k];
          pick_pos   = delay[j] - LAG_W'(FAR_SENT_HALF) + LAG_W'(k);
        end
        if (far_after[j*FAR_SENT+k]) begin
          after_value = value[j][k];
          after_pos   = delay[j] - LAG_W'(FAR_SENT_HALF) + LAG_W'(k);
        end
      end
    end
  end

  // Walk state. The last tap and the pending flag are registered beside far_left, which keeps
  // the priority carry and the wide OR off the path to the tap port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_left  <= '0;
      far_pick  <= '0;
      pending   <= 1'b0;
      final_tap <= 1'b0;
      index     <= '0;
      count     <= '0;
    end else if (start) begin
      far_left  <= far_start;
      far_pick  <= lowest_of(far_start);
      pending   <= (far_start != '0);
      final_tap <= single_of(far_start);
      index     <= first_index;
      count     <= far_taps_of(far_start);
    end else if (emit) begin
      far_left  <= far_rest;
      far_pick  <= far_after;
      pending   <= (far_rest != '0);
      final_tap <= single_of(far_rest);
      index     <= index + 1'b1;
    end
  end

  // Tap at the port and the one after it. They are loaded on every cycle that sends no far tap,
  // and the lanes take at least two cycles from the output start to their done beat, so both
  // hold the picks of a new walk before its first far tap leaves.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_after <= '0;
      tap_value <= '0;
      tap_pos   <= '0;
    end else if (emit) begin
      far_after <= lowest_of(far_rest & ~far_after);
      tap_value <= after_value;
      tap_pos   <= after_pos;
    end else begin
      far_after <= lowest_of(far_rest);
      tap_value <= pick_value;
      tap_pos   <= pick_pos;
    end
  end

`ifndef SYNTHESIS
  a_far_pick_lowest :
  assert property (@(posedge clk) disable iff (!rst_n) far_pick == lowest_of(
      far_left
  ) && final_tap == single_of(
      far_left
  ) && pending == (far_left != '0));

  a_far_after_next :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> far_after == lowest_of(far_rest));

  a_far_tap_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
                   emit |-> tap_value == pick_value && tap_pos == pick_pos);

  a_start_then_wait :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !emit);
`endif

endmodule
