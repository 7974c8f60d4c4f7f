// Keep and send decisions of the far slots for one head.
//
// The keep bits are decided on the first beat, from far_paths and the slots as they stand. The
// send decision adds up the used lags of the kept slots in slot order against n_max, and that
// chain is too long to follow the margin and far_paths inputs in one cycle. We therefore take
// copies on the first beat and decide the sent slots and the lanes' tap limit one cycle later.
module hfs_chest_send
  import hfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Head setup, on the first beat
    input logic                                            setup,
    input logic                                            align,
    input logic signed   [               3:0]              move,
    input hfs_echo_far_t                                   far_paths,
    input logic          [ECHO_FAR_SLOTS-1:0]              slot_valid,
    input logic          [ECHO_FAR_SLOTS-1:0]              slot_measured,
    input logic          [ECHO_FAR_SLOTS-1:0][  LAG_W-1:0] slot_delay,
    input logic          [ECHO_FAR_SLOTS-1:0][TAP_IDX_W:0] slot_taps,
    input logic          [       TAP_IDX_W:0]              tap_max,

    // On the first beat
    output logic [ECHO_FAR_SLOTS-1:0] keep,
    output logic                      send_any,

    // From the cycle after the first beat, and the limit load a cycle later
    output logic [ECHO_FAR_SLOTS-1:0] sent,
    output logic                      limit_load,
    output logic [       TAP_IDX_W:0] lane_limit
);

  localparam int unsigned COUNT_W = TAP_IDX_W + 1;

  // Keep decision
  always_comb begin
    for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
      keep[j] = align && (move == '0) && far_paths.valid[j] && slot_valid[j] && slot_measured[j]
          && (far_paths.delay[j] == slot_delay[j]);
      // Two published delays of one pulse: the lower slot's block already holds it
      for (int i = 0; i < j; i++) begin
        if (far_paths.valid[i] && (far_paths.delay[i] + LAG_W'(2 * FAR_HALF) >= far_paths.delay[j])
            && (far_paths.delay[j] + LAG_W'(2 * FAR_HALF) >= far_paths.delay[i])) begin
          keep[j] = 1'b0;
        end
      end
    end
  end

  // The first kept slot that fits alone is always sent, because nothing below it is, so the
  // lanes know on the first beat whether any slot will be sent
  always_comb begin
    send_any = 1'b0;
    for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
      if (keep[j] && (slot_taps[j] < tap_max)) begin
        send_any = 1'b1;
      end
    end
  end

  // Copies of the first beat
  logic                                   decide;
  logic [ECHO_FAR_SLOTS-1:0]              kept;
  logic [ECHO_FAR_SLOTS-1:0][COUNT_W-1:0] kept_taps;
  logic [       COUNT_W-1:0]              kept_max;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide    <= 1'b0;
      kept      <= '0;
      kept_taps <= '0;
      kept_max  <= '0;
    end else begin
      decide <= setup;
      if (setup) begin
        kept      <= keep;
        kept_taps <= slot_taps;
        kept_max  <= tap_max;
      end
    end
  end

  // Send decision: a kept slot is sent while its taps and those of the sent slots below it
  // leave room for one circular tap
  logic [ECHO_FAR_SLOTS-1:0] send_now;
  logic [       COUNT_W-1:0] far_count;

  always_comb begin
    logic [COUNT_W:0] below;
    below = '0;
    for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
      send_now[j] = kept[j] && (below + (COUNT_W + 1)'(kept_taps[j]) < (COUNT_W + 1)'(kept_max));
      if (send_now[j]) begin
        below = below + (COUNT_W + 1)'(kept_taps[j]);
      end
    end
    far_count = COUNT_W'(below);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent       <= '0;
      limit_load <= 1'b0;
      lane_limit <= '0;
    end else begin
      limit_load <= decide;
      if (decide) begin
        sent       <= send_now;
        lane_limit <= kept_max - far_count;
      end
    end
  end

`ifndef SYNTHESIS
  a_room_for_circular :
  assert property (@(posedge clk) disable iff (!rst_n) limit_load |-> lane_limit != '0);

  a_send_any :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> (send_now != '0) == $past(
      send_any
  ));
`endif

endmodule
