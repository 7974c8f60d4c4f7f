// Streaming top-N insertion register of the channel estimate.
//
// Entries are kept in descending power. A candidate goes in behind every entry
// whose power is at least its own, so on equal power the earlier candidate
// ranks first, and the entries behind it move down by one. Entries at or past
// the programmed limit never fill, so no sort or search runs at the end.
module hfs_chest_topn #(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned POWER_W = 32,
    parameter int unsigned INDEX_W = 9,
    parameter int unsigned COUNT_W = 7
) (
    input logic clk,
    input logic rst_n,

    input logic               clear,
    input logic [COUNT_W-1:0] limit,

    input logic               offer,
    input logic [POWER_W-1:0] power,
    input logic [INDEX_W-1:0] index,

    output logic [COUNT_W-1:0]              count,
    output logic [ENTRIES-1:0][INDEX_W-1:0] entry_index
);

  logic [ENTRIES-1:0]              entry_valid;
  logic [ENTRIES-1:0][POWER_W-1:0] entry_power;
  logic [ENTRIES-1:0]              stays;
  logic [ENTRIES-1:0]              above_stays;
  logic [ENTRIES-1:0]              above_valid;
  logic [ENTRIES-1:0][POWER_W-1:0] above_power;
  logic [ENTRIES-1:0][INDEX_W-1:0] above_index;

  // An entry stays where it is when it ranks at or above the candidate
  for (genvar e = 0; e < ENTRIES; e++) begin : g_compare
    assign stays[e] = entry_valid[e] && entry_power[e] >= power;
    if (e == 0) begin : g_head
      assign above_stays[e] = 1'b1;
      assign above_valid[e] = 1'b1;
      assign above_power[e] = '0;
      assign above_index[e] = '0;
    end else begin : g_body
      assign above_stays[e] = stays[e-1];
      assign above_valid[e] = entry_valid[e-1];
      assign above_power[e] = entry_power[e-1];
      assign above_index[e] = entry_index[e-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else if (clear) begin
      entry_valid <= '0;
    end else if (offer) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (COUNT_W'(e) < limit && !stays[e]) begin
          entry_valid[e] <= above_stays[e] || above_valid[e];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (offer) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (COUNT_W'(e) < limit && !stays[e]) begin
          if (above_stays[e]) begin
            entry_power[e] <= power;
            entry_index[e] <= index;
          end else begin
            entry_power[e] <= above_power[e];
            entry_index[e] <= above_index[e];
          end
        end
      end
    end
  end

  always_comb begin
    count = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_valid[e]) begin
        count = COUNT_W'(e + 1);
      end
    end
  end

`ifndef SYNTHESIS
  // Valid entries form a prefix in descending power
  for (genvar e = 1; e < ENTRIES; e++) begin : g_order
    a_prefix :
    assert property (@(posedge clk) disable iff (!rst_n) entry_valid[e] |-> entry_valid[e-1]);
    a_descending :
    assert property (@(posedge clk) disable iff (!rst_n)
                     entry_valid[e] |-> entry_power[e-1] >= entry_power[e]);
  end

  a_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) count <= limit);
`endif

endmodule
