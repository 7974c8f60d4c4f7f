// Sorted list of the passing lag pairs of one scan rank, each kept with its partner lag
module hfs_acq_echo_rank
  import hfs_pkg::*;
#(
    parameter int unsigned SLOTS   = 8,
    parameter int unsigned POWER_W = PEAK_POWER_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Insertion behind every entry of equal or greater power
    input logic               offer,
    input logic [POWER_W-1:0] power,
    input logic [  LAG_W-1:0] partner,

    // Entries whose partner is the probe lag and whose power is at least the probe power
    input  logic [  LAG_W-1:0] probe_lag,
    input  logic [POWER_W-1:0] probe_power,
    output logic [  SLOTS-1:0] holds
);

  logic [SLOTS-1:0]              slot_valid;
  logic [SLOTS-1:0][  LAG_W-1:0] slot_partner;
  logic [SLOTS-1:0][POWER_W-1:0] slot_power;
  logic [SLOTS-1:0]              slot_stays;

  for (genvar s = 0; s < SLOTS; s++) begin : g_stays
    assign slot_stays[s] = slot_valid[s] && (slot_power[s] >= power);
    assign holds[s] = slot_valid[s] && (slot_partner[s] == probe_lag)
        && (slot_power[s] >= probe_power);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= '0;
    end else if (clear) begin
      slot_valid <= '0;
    end else if (offer) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (!slot_stays[s]) begin
          slot_valid[s] <= (s == 0) ? 1'b1 : (slot_stays[s-1] || slot_valid[s-1]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (offer) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (!slot_stays[s]) begin
          if ((s == 0) || slot_stays[s-1]) begin
            slot_power[s]   <= power;
            slot_partner[s] <= partner;
          end else begin
            slot_power[s]   <= slot_power[s-1];
            slot_partner[s] <= slot_partner[s-1];
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_filled_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) ((slot_valid + 1'b1) & slot_valid) == '0)
  else $error("hfs_acq_echo_rank entry valid behind an empty one");

  for (genvar s = 1; s < SLOTS; s++) begin : g_sorted
    a_sorted :
    assert property (@(posedge clk) disable iff (!rst_n)
                     slot_valid[s] |-> slot_power[s-1] >= slot_power[s])
    else $error("hfs_acq_echo_rank entries out of order");
  end
`endif

endmodule
