// Channel estimation from the circular CIR passes of the correlator.
//
// The frame events give the mode and the boundary moves, and the first CIR beat
// of a head fixes the head's configuration for every antenna lane. The lanes
// then run in lockstep on their own averages, and their taps leave antenna by
// antenna, each burst closed by its cir_done beat.
module hfs_chest
  import hfs_pkg::*;
#(
    parameter hfs_cfg_t CFG   = HFS_CFG_BUILD,
    parameter type      RSP_T = hfs_corr_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input hfs_chest_cfg_t                cfg,
    input logic           [MARGIN_W-1:0] margin,

    // Frame events
    input logic             frame_valid,
    input hfs_frame_event_t frame_event,
    input logic             long_echo,
    input logic             span_echo,

    // Correlator beats
    input logic                        corr_rsp_valid,
    input RSP_T                        corr_rsp,
    input hfs_acc_t [CFG.antennas-1:0] corr_value,

    // Taps
    output logic          tap_valid,
    output hfs_tap_beat_t tap,
    output logic          cir_done_valid,
    output hfs_cir_done_t cir_done,

    output logic busy,
    output logic overrun
);

  localparam int unsigned ANTENNAS = CFG.antennas;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_WRITE,
    ST_PROCESS,
    ST_START,
    ST_OUTPUT
  } state_e;

  // Control and lane handshakes
  state_e                           state;
  logic                             cir_beat;
  logic                             first_beat;
  logic                             setup;
  logic                             dropping;
  logic                             have_average;
  hfs_head_mode_t                   mode_used;
  logic           [   MARGIN_W-1:0] margin_used;
  hfs_head_mode_t                   mode_pass;
  logic           [   MARGIN_W-1:0] margin_pass;
  logic           [FRAME_IDX_W-1:0] frame_q;
  logic                             restart;
  logic           [   ANTENNAS-1:0] lane_ready;
  logic           [   ANTENNAS-1:0] lane_idle;
  logic           [   ANTENNAS-1:0] lane_done;
  logic           [   ANTENNAS-1:0] out_start;
  logic                             antenna;
  logic                             beat_valid;
  logic                             beat_last;

  // Mode, and the moves and discards since the last completed pass. A pass uses
  // them up only when it completes, so a pass cut short by a flush loses nothing.
  hfs_head_mode_t                   mode_latest;
  logic signed    [            3:0] move_sum;
  logic signed    [            3:0] move_used;
  logic signed    [            3:0] move_next;
  logic                             discard_seen;
  logic                             discard_late;
  logic                             complete;
  logic                             event_discard;

  assign complete      = (state == ST_WRITE) && beat_valid && beat_last && !setup;
  assign event_discard = frame_valid && frame_event.discard;

  always_comb begin
    logic signed [5:0] moved;
    moved = 6'(move_sum) - (complete ? 6'(move_used) : 6'sd0);
    if (frame_valid) begin
      unique case (frame_event.move)
        HFS_MOVE_EARLY: moved = moved - 6'sd1;
        HFS_MOVE_LATE:  moved = moved + 6'sd1;
        default:        ;
      endcase
    end
    move_next = (moved > 6'sd4) ? 4'sd4 : (moved < -6'sd4) ? -4'sd4 : 4'(moved);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_latest  <= '0;
      move_sum     <= '0;
      move_used    <= '0;
      discard_seen <= 1'b0;
      discard_late <= 1'b0;
    end else begin
      if (frame_valid) begin
        mode_latest <= frame_event.mode;
      end
      move_sum <= move_next;
      if (setup) begin
        move_used    <= move_sum;
        discard_late <= event_discard;
      end else if (event_discard) begin
        discard_late <= 1'b1;
      end
      if (complete) begin
        discard_seen <= discard_late || event_discard;
      end else if (event_discard) begin
        discard_seen <= 1'b1;
      end
    end
  end

  // Pass control

  assign cir_beat = corr_rsp_valid && (corr_rsp.pass == HFS_PASS_CIR);
  assign first_beat = cir_beat && !dropping
                    && ((state == ST_IDLE) || (state == ST_WRITE && corr_rsp.frame != frame_q));
  assign setup = first_beat;
  assign restart    = !have_average || discard_seen || (mode_latest != mode_used)
                   || (margin != margin_used);
  assign busy = (state != ST_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= ST_IDLE;
      dropping     <= 1'b0;
      overrun      <= 1'b0;
      have_average <= 1'b0;
      mode_used    <= '0;
      margin_used  <= '0;
      mode_pass    <= '0;
      margin_pass  <= '0;
      frame_q      <= '0;
      antenna      <= 1'b0;
    end else begin
      if (setup) begin
        state       <= ST_WRITE;
        mode_pass   <= mode_latest;
        margin_pass <= margin;
        frame_q     <= corr_rsp.frame;
      end else begin
        unique case (state)
          ST_IDLE:  ;
          ST_WRITE: begin
            if (complete) begin
              state       <= ST_PROCESS;
              mode_used   <= mode_pass;
              margin_used <= margin_pass;
            end
          end
          ST_PROCESS: begin
            if (&lane_ready) begin
              state   <= ST_START;
              antenna <= 1'b0;
            end
          end
          ST_START: state <= ST_OUTPUT;
          ST_OUTPUT: begin
            if (lane_done[antenna]) begin
              if (int'(antenna) == ANTENNAS - 1) begin
                state        <= ST_IDLE;
                have_average <= 1'b1;
              end else begin
                state   <= ST_START;
                antenna <= 1'b1;
              end
            end
          end
          default:  state <= ST_IDLE;
        endcase
      end

      // A CIR pass that starts while a head is being processed is dropped whole
      if (cir_beat && !setup && state != ST_WRITE) begin
        dropping <= !corr_rsp.last;
        if (!dropping) begin
          overrun <= 1'b1;
        end
      end
    end
  end

  for (genvar a = 0; a < ANTENNAS; a++) begin : g_start
    assign out_start[a] = (state == ST_START) && (int'(antenna) == a);
  end

  // Beats reach the lanes one cycle late, once the head setup is in place
  logic     [PN_LEN_W-1:0] beat_index;
  hfs_acc_t [ANTENNAS-1:0] beat_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= cir_beat && (setup || (state == ST_WRITE && !dropping));
    end
  end

  always_ff @(posedge clk) begin
    beat_last  <= corr_rsp.last;
    beat_index <= PN_LEN_W'(corr_rsp.lag + LAG_W'(margin));
    beat_value <= corr_value;
  end

  // Lanes
  hfs_tap_t [ANTENNAS-1:0]                lane_tap;
  logic     [ANTENNAS-1:0][TAP_IDX_W-1:0] lane_tap_index;
  logic     [ANTENNAS-1:0]                lane_tap_valid;
  logic     [ANTENNAS-1:0]                lane_tap_last;
  logic     [ANTENNAS-1:0][  NOISE_W-1:0] lane_noise;
  logic     [ANTENNAS-1:0][  TAP_IDX_W:0] lane_count;
  logic     [ANTENNAS-1:0]                lane_span;

  for (genvar a = 0; a < ANTENNAS; a++) begin : g_lane
    hfs_chest_lane #(
        .TAPS(CFG.cir_taps)
    ) u_lane (
        .clk        (clk),
        .rst_n      (rst_n),
        .setup      (setup),
        .degree_nine(mode_latest.degree != PN_DEG_W'(8)),
        .pre_len    (mode_latest.pre_len),
        .post_len   (mode_latest.post_len),
        .margin     (margin),
        .avg_shift  (cfg.avg_shift),
        .thr_factor (cfg.thr_factor),
        .tap_limit  (cfg.taps),
        .move       (move_sum),
        .restart    (restart),
        .beat_valid (beat_valid),
        .beat_index (beat_index),
        .beat_re    (beat_value[a].re),
        .beat_im    (beat_value[a].im),
        .beat_last  (beat_last),
        .ready      (lane_ready[a]),
        .out_start  (out_start[a]),
        .tap_valid  (lane_tap_valid[a]),
        .tap        (lane_tap[a]),
        .tap_index  (lane_tap_index[a]),
        .tap_last   (lane_tap_last[a]),
        .done_valid (lane_done[a]),
        .noise_var  (lane_noise[a]),
        .tap_count  (lane_count[a]),
        .span_warn  (lane_span[a]),
        .idle       (lane_idle[a])
    );
  end

  // Output of the lane that holds the output
  always_comb begin
    tap_valid      = 1'b0;
    tap            = '0;
    cir_done_valid = 1'b0;
    cir_done       = '0;
    for (int a = 0; a < ANTENNAS; a++) begin
      if (int'(antenna) == a) begin
        tap_valid          = lane_tap_valid[a];
        tap.frame          = frame_q;
        tap.antenna        = antenna;
        tap.index          = lane_tap_index[a];
        tap.tap            = lane_tap[a];
        tap.last           = lane_tap_last[a];
        cir_done_valid     = lane_done[a];
        cir_done.frame     = frame_q;
        cir_done.antenna   = antenna;
        cir_done.noise_var = lane_noise[a];
        cir_done.taps      = lane_count[a];
        cir_done.span_warn = lane_span[a] || span_echo;
        cir_done.long_echo = long_echo;
      end
    end
  end

`ifndef SYNTHESIS
  a_lanes_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_PROCESS |-> lane_idle == '0);

  a_taps_then_done :
  assert property (@(posedge clk) disable iff (!rst_n) tap_valid && tap.last |=> cir_done_valid);

  a_burst_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) tap_valid && !tap.last |=> tap_valid);

  a_tap_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cir_done_valid |-> int'(cir_done.taps) <= int'(CFG.cir_taps));
`endif

endmodule
