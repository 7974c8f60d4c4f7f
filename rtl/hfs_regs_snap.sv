// CIR snapshot of hfs_regs: the taps of one head and antenna, taken on request
module hfs_regs_snap
  import hfs_pkg::*;
#(
    parameter hfs_cfg_t CFG = HFS_CFG_BUILD
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            request,
    input  logic                            antenna,
    input  logic                            frame_valid,
    input  logic          [FRAME_IDX_W-1:0] frame_index,
    input  logic                            tap_valid,
    input  hfs_tap_beat_t                   tap,
    output logic                            armed,
    output logic                            capturing,
    output logic                            done,
    output logic                            done_pulse,
    output logic          [    TAP_IDX_W:0] count,
    output logic          [FRAME_IDX_W-1:0] target,
    input  logic          [  TAP_IDX_W-1:0] rd_index,
    output hfs_tap_t                        rd_tap
);

  localparam int unsigned TAPS = CFG.cir_taps;
  localparam int unsigned TAP_PTR_W = $clog2(TAPS);

  logic                       armed_q;
  logic                       capturing_q;
  logic                       done_q;
  logic                       antenna_q;
  logic     [    TAP_IDX_W:0] count_q;
  logic     [FRAME_IDX_W-1:0] target_q;
  hfs_tap_t                   taps_q      [TAPS];
  logic                       take;
  logic                       room;

  assign room = (count_q < (TAP_IDX_W + 1)'(TAPS));
  assign take = capturing_q && tap_valid && (tap.frame == target_q) && (tap.antenna == antenna_q);

  // A new request abandons any capture in progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q     <= 1'b0;
      capturing_q <= 1'b0;
      done_q      <= 1'b0;
      antenna_q   <= 1'b0;
      count_q     <= '0;
      target_q    <= '0;
    end else if (request) begin
      armed_q     <= 1'b1;
      capturing_q <= 1'b0;
      done_q      <= 1'b0;
      antenna_q   <= antenna;
      count_q     <= '0;
    end else begin
      if (armed_q && frame_valid) begin
        armed_q     <= 1'b0;
        capturing_q <= 1'b1;
        target_q    <= frame_index;
      end

      if (take) begin
        if (room) begin
          count_q <= count_q + 1'b1;
        end
        if (tap.last) begin
          capturing_q <= 1'b0;
          done_q      <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take && room) begin
      taps_q[count_q[TAP_PTR_W-1:0]] <= tap.tap;
    end
  end

  assign armed      = armed_q;
  assign capturing  = capturing_q;
  assign done       = done_q;
  assign done_pulse = take && tap.last && !request;
  assign count      = count_q;
  assign target     = target_q;

  // Entries at or above the count read as zero
  always_comb begin
    rd_tap = '0;
    if ((TAP_IDX_W + 1)'(rd_index) < count_q) begin
      rd_tap = taps_q[rd_index[TAP_PTR_W-1:0]];
    end
  end

`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= (TAP_IDX_W + 1)'(TAPS))
  else $error("snapshot count beyond the tap capacity");

  a_one_state :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({armed_q, capturing_q, done_q}))
  else $error("snapshot in more than one state");
`endif

endmodule
