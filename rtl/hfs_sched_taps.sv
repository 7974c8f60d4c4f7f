// Tap store: the sparse CIRs of the last four heads and their read port.
//
// Tap beats are written at slot frame mod 4, and each cir_done beat records the
// head's frame index, tap count and noise variance for its antenna. Reads name
// head k or k+1 of the frame in processing and are answered two cycles later,
// with head k+1's position moved to head k's boundary and unused rows as zero.
module hfs_sched_taps
  import hfs_pkg::*;
#(
    parameter  hfs_cfg_t    CFG      = HFS_CFG_BUILD,
    localparam int unsigned ANTENNAS = CFG.antennas,
    localparam int unsigned TAPS     = CFG.cir_taps,
    localparam int unsigned SLOTS    = 4
) (
    input logic clk,
    input logic rst_n,

    // Capture
    input logic          tap_valid,
    input hfs_tap_beat_t tap,
    input logic          cir_done_valid,
    input hfs_cir_done_t cir_done,

    // Head bookkeeping
    output logic [SLOTS-1:0][FRAME_IDX_W-1:0]              head_frame,
    output logic [SLOTS-1:0]                               head_done,
    output logic [SLOTS-1:0][   ANTENNAS-1:0][NOISE_W-1:0] head_noise,
    output logic [SLOTS-1:0][   ANTENNAS-1:0][TAP_IDX_W:0] head_taps,

    // Reads for the frame in processing
    input  logic                    rd_valid,
    input  hfs_tap_rd_t             rd,
    input  logic        [      1:0] slot,
    input  logic signed [LAG_W-1:0] shift,
    output hfs_tap_t                rd_data
);

  localparam int unsigned ROWS = SLOTS * ANTENNAS * TAPS;
  localparam int unsigned ROW_AW = $clog2(ROWS);
  localparam int unsigned ANT_BITS = (ANTENNAS > 1) ? $clog2(ANTENNAS) : 1;

  function automatic logic [ROW_AW-1:0] row_of(input logic [1:0] slot_index, input logic antenna,
                                               input logic [TAP_IDX_W-1:0] index);
    return ROW_AW'((int'(slot_index) * ANTENNAS + ((ANTENNAS > 1) ? int'(antenna) : 0)) * TAPS
                   + (int'(index) % TAPS));
  endfunction

  // Head bookkeeping
  logic [ANTENNAS-1:0] done_mask[SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_frame <= '0;
      head_noise <= '0;
      head_taps  <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        done_mask[s] <= '0;
      end
    end else if (cir_done_valid) begin
      head_frame[cir_done.frame[1:0]]                              <= cir_done.frame;
      head_noise[cir_done.frame[1:0]][ANT_BITS'(cir_done.antenna)] <= cir_done.noise_var;
      head_taps[cir_done.frame[1:0]][ANT_BITS'(cir_done.antenna)]  <= cir_done.taps;
      if (head_frame[cir_done.frame[1:0]] == cir_done.frame) begin
        done_mask[cir_done.frame[1:0]][ANT_BITS'(cir_done.antenna)] <= 1'b1;
      end else begin
        done_mask[cir_done.frame[1:0]] <= ANTENNAS'(1) << ANT_BITS'(cir_done.antenna);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      head_done[s] = &done_mask[s];
    end
  end

  // Read request stage
  logic               read_en;
  logic [ ROW_AW-1:0] read_row;
  logic               read_next_q;
  logic               read_unused_q;
  logic [        1:0] read_slot;
  logic [TAP_IDX_W:0] read_count;

  always_comb begin
    read_slot  = slot + 2'(rd.next);
    read_count = head_taps[read_slot][ANT_BITS'(rd.antenna)];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_en       <= 1'b0;
      read_row      <= '0;
      read_next_q   <= 1'b0;
      read_unused_q <= 1'b1;
    end else begin
      read_en <= rd_valid;
      if (rd_valid) begin
        read_row      <= row_of(read_slot, rd.antenna, rd.index);
        read_next_q   <= rd.next;
        read_unused_q <= {1'b0, rd.index} >= read_count;
      end
    end
  end

  // Storage
  hfs_tap_t stored;
  logic     next_qq;
  logic     unused_qq;

  hfs_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH($bits(hfs_tap_t))
  ) u_taps (
      .clk  (clk),
      .wen  (tap_valid),
      .waddr(row_of(tap.frame[1:0], tap.antenna, tap.index)),
      .wdata(tap.tap),
      .ren  (read_en),
      .raddr(read_row),
      .rdata(stored)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_qq   <= 1'b0;
      unused_qq <= 1'b1;
    end else begin
      if (read_en) begin
        next_qq   <= read_next_q;
        unused_qq <= read_unused_q;
      end
    end
  end

  // Answer, head k+1 moved to head k's boundary
  always_comb begin
    rd_data = '0;
    if (!unused_qq) begin
      rd_data.value = stored.value;
      rd_data.pos   = next_qq ? stored.pos + shift : stored.pos;
    end
  end

`ifndef SYNTHESIS
  a_tap_index :
  assert property (@(posedge clk) disable iff (!rst_n) tap_valid |-> int'(tap.index) < TAPS);
  a_tap_antenna :
  assert property (@(posedge clk) disable iff (!rst_n) tap_valid |-> int'(tap.antenna) < ANTENNAS);
  a_cir_taps :
  assert property (@(posedge clk) disable iff (!rst_n) cir_done_valid |-> int'(cir_done.taps) <= TAPS);
  a_read_index :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> int'(rd.index) < TAPS);
  a_read_antenna :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> int'(rd.antenna) < ANTENNAS);
`endif

endmodule
