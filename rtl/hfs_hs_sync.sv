// Four-phase handshake synchronizer for a multi-bit word between two clocks.
//
// The source captures a word into a holding register and raises req; the
// destination copies the word once req arrives through its synchronizer, pulses
// dst_valid and answers with ack. Each side may be reset alone. A word that the
// destination has begun to fetch survives a source reset intact, and a word in
// flight during a destination reset is delivered once or twice, never torn.
module hfs_hs_sync #(
    parameter type         data_t = logic [31:0],
    parameter int unsigned STAGES = 2
) (
    input  logic  src_clk,
    input  logic  src_rst_n,
    input  logic  src_valid,
    output logic  src_ready,
    input  data_t src_data,

    input  logic  dst_clk,
    input  logic  dst_rst_n,
    output logic  dst_valid,
    output data_t dst_data
);

  logic             req;
  logic             req_synced;
  logic             ack;
  logic             dst_up;

  // Source side
  logic             ack_synced;
  logic             dst_up_synced;
  logic  [STAGES:0] src_settle;
  data_t            hold;

  hfs_sync #(
      .WIDTH (2),
      .STAGES(STAGES)
  ) u_to_src (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d    ({dst_up, ack}),
      .q    ({dst_up_synced, ack_synced})
  );

  // Accepting waits until the synchronized ack reflects the destination again
  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_settle <= '0;
    end else begin
      src_settle <= {src_settle[STAGES-1:0], 1'b1};
    end
  end

  assign src_ready = src_settle[STAGES] && dst_up_synced && !req && !ack_synced;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      req <= 1'b0;
    end else if (src_valid && src_ready) begin
      req <= 1'b1;
    end else if (req && ack_synced) begin
      req <= 1'b0;
    end
  end

  // The holding register keeps its word through a source reset, so a request
  // already seen by the destination still reads the word that was accepted.
  always_ff @(posedge src_clk) begin
    if (src_valid && src_ready) begin
      hold <= src_data;
    end
  end

  // Destination side
  hfs_sync #(
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_to_dst (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (req),
      .q    (req_synced)
  );

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_up    <= 1'b0;
      ack       <= 1'b0;
      dst_valid <= 1'b0;
      dst_data  <= '0;
    end else begin
      dst_up    <= 1'b1;
      dst_valid <= 1'b0;
      if (req_synced && !ack) begin
        ack       <= 1'b1;
        dst_valid <= 1'b1;
        dst_data  <= hold;
      end else if (!req_synced && ack) begin
        ack <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  a_src_hold_request :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) req && !ack_synced |=> req)
  else $error("hfs_hs_sync request dropped before acknowledge");

  a_src_no_accept_busy :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_ready |-> !req)
  else $error("hfs_hs_sync accepted while busy");

  a_dst_single_pulse :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_valid |=> !dst_valid)
  else $error("hfs_hs_sync delivered twice in a row");
`endif

endmodule
