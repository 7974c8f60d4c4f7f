// Frame-to-frame carrier phase over every path and antenna, for the carrier loop.
//
// Each lane correlates the new head's taps with the average of the previous heads, and that
// sum z weighs every path by its power. We add z over the antennas and hand it to hfs_trk with
// the place of the head's CIR window, taken from the latest frame event. One report waits for
// the tracking unit, and a report that finds the previous one still waiting replaces it.
module hfs_chest_drift
  import hfs_pkg::*;
#(
    parameter int unsigned ANTENNAS = 1,
    parameter int unsigned Z_W      = 33
) (
    input logic clk,
    input logic rst_n,

    input logic           [ MARGIN_W-1:0] margin,
    input logic                           frame_valid,
    input logic           [SYM_IDX_W-1:0] frame_t0,
    input logic                           frame_locked,
    input hfs_head_mode_t                 frame_mode,

    input logic        [ANTENNAS-1:0]          z_valid,
    input logic signed [ANTENNAS-1:0][Z_W-1:0] z_re,
    input logic signed [ANTENNAS-1:0][Z_W-1:0] z_im,

    output logic       drift_valid,
    input  logic       drift_ready,
    output hfs_drift_t drift,
    output logic       drift_replaced
);

  localparam int unsigned OFFSET_W = AMBLE_W + 2;

  // The estimate of a head is ready long after its window, behind the tracking pass, the CIR
  // passes and a long-echo scan chunk (about 700 symbols at FH945), so its update is placed
  // this far past the window to meet the deadline of hfs_trk
  localparam int unsigned READY_LEAD = 1024;

  // Window of the latest head
  logic                        event_seen;
  logic                        event_locked;
  logic        [SYM_IDX_W-1:0] event_t0;
  logic signed [ OFFSET_W-1:0] event_offset;
  logic        [ PN_LEN_W+1:0] event_reach;
  logic        [SYM_IDX_W-1:0] window_pos;
  logic        [SYM_IDX_W-1:0] window_ready;
  logic                        window_locked;
  logic        [          1:0] window_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_seen    <= 1'b0;
      event_locked  <= 1'b0;
      event_t0      <= '0;
      event_offset  <= '0;
      event_reach   <= '0;
      window_pos    <= '0;
      window_ready  <= '0;
      window_locked <= 1'b0;
      window_wait   <= '0;
    end else begin
      window_wait <= {window_wait[0], frame_valid};

      if (frame_valid) begin
        event_seen <= 1'b1;
        event_locked <= frame_locked;
        event_t0 <= frame_t0;
        event_offset <= OFFSET_W'(frame_mode.pre_len) + OFFSET_W'(frame_mode.post_len)
            - OFFSET_W'(margin);
        event_reach   <= (frame_mode.degree == PN_DEG_W'(8)) ? (PN_LEN_W + 2)'(254 + READY_LEAD)
            : (PN_LEN_W + 2)'(510 + READY_LEAD);
      end

      // Window start and ready index, two cycles after the event
      if (window_wait[0]) begin
        window_pos    <= event_t0 + SYM_IDX_W'(event_offset);
        window_locked <= event_locked;
      end
      if (window_wait[1]) begin
        window_ready <= window_pos + SYM_IDX_W'(event_reach);
      end
    end
  end

  // Sum over the antennas
  localparam int unsigned SUM_W = $bits(drift.re);

  logic        [ANTENNAS-1:0] seen;
  logic signed [   SUM_W-1:0] sum_re;
  logic signed [   SUM_W-1:0] sum_im;
  logic        [ANTENNAS-1:0] seen_next;
  logic signed [   SUM_W-1:0] add_re;
  logic signed [   SUM_W-1:0] add_im;

  always_comb begin
    seen_next = seen | z_valid;
    add_re    = '0;
    add_im    = '0;
    for (int a = 0; a < ANTENNAS; a++) begin
      if (z_valid[a]) begin
        add_re = add_re + SUM_W'($signed(z_re[a]));
        add_im = add_im + SUM_W'($signed(z_im[a]));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen           <= '0;
      sum_re         <= '0;
      sum_im         <= '0;
      drift_valid    <= 1'b0;
      drift          <= '0;
      drift_replaced <= 1'b0;
    end else begin
      drift_replaced <= 1'b0;
      if (drift_valid && drift_ready) begin
        drift_valid <= 1'b0;
      end

      if (z_valid != '0) begin
        if (seen_next == '1) begin
          seen           <= '0;
          sum_re         <= '0;
          sum_im         <= '0;
          drift_valid    <= event_seen;
          drift_replaced <= drift_valid && !drift_ready;
          drift.locked   <= window_locked;
          drift.pos      <= window_pos;
          drift.last_idx <= window_ready;
          drift.re       <= sum_re + add_re;
          drift.im       <= sum_im + add_im;
        end else begin
          seen   <= seen_next;
          sum_re <= sum_re + add_re;
          sum_im <= sum_im + add_im;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_report_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      drift_valid && !drift_ready && !(z_valid != '0) |=> drift_valid && $stable(
      drift
  ))
  else $error("hfs_chest_drift dropped a report before it was taken");

  a_lane_once :
  assert property (@(posedge clk) disable iff (!rst_n) (seen & z_valid) == '0)
  else $error("hfs_chest_drift saw a lane twice for one head");
`endif

endmodule
