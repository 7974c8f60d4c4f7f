// Channel estimation from the circular CIR passes of the correlator.
//
// The frame events give the mode and the boundary moves, and the first CIR beat
// of a head fixes the head's configuration for every antenna lane. The lanes
// then run in lockstep on their own averages, and their taps leave antenna by
// antenna, each burst closed by its cir_done beat. Echoes that the long-echo
// scan places past L - m are measured between heads into far slots, and their
// taps follow the circular ones in place of the aliased images.
module hfs_chest
  import hfs_pkg::*;
#(
    parameter hfs_cfg_t CFG   = HFS_CFG_BUILD,
    parameter type      RSP_T = hfs_corr_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input hfs_chest_cfg_t                  cfg,
    input logic           [  MARGIN_W-1:0] margin,
    input logic           [PN_MAX_DEG-1:0] pn_taps,

    // Frame events
    input logic             frame_valid,
    input hfs_frame_event_t frame_event,
    input logic             lock_gained,
    input logic             long_echo,
    input logic             span_echo,
    input hfs_echo_far_t    far_paths,

    // Chip state of every CIR request taken by the correlator
    input logic                  cir_req_valid,
    input logic [PN_MAX_DEG-1:0] cir_req_state,

    // Correlator beats
    input logic                        corr_rsp_valid,
    input RSP_T                        corr_rsp,
    input hfs_acc_t [CFG.antennas-1:0] corr_value,

    // Taps
    output logic          tap_valid,
    output hfs_tap_beat_t tap,
    output logic          cir_done_valid,
    output hfs_cir_done_t cir_done,

    // Frame-to-frame phase for the carrier loop
    output logic       drift_valid,
    input  logic       drift_ready,
    output hfs_drift_t drift,
    output logic       drift_lost,

    output logic busy,
    output logic overrun
);

  localparam int unsigned ANTENNAS = CFG.antennas;
  localparam int unsigned Z_W = 33;

  localparam int unsigned COUNT_W = TAP_IDX_W + 1;
  localparam int unsigned ROTATE_CYCLES = ECHO_FAR_SLOTS + 2;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_WRITE,
    ST_PHASE,
    ST_ROTATE,
    ST_PROCESS,
    ST_START,
    ST_OUTPUT,
    ST_FAR,
    ST_DONE
  } state_e;

  // Control and lane handshakes
  state_e                              state;
  logic                                cir_beat;
  logic                                first_beat;
  logic                                setup;
  logic                                dropping;
  logic                                have_average;
  hfs_head_mode_t                      mode_used;
  logic           [      MARGIN_W-1:0] margin_used;
  hfs_head_mode_t                      mode_pass;
  logic           [      MARGIN_W-1:0] margin_pass;
  logic           [   FRAME_IDX_W-1:0] frame_q;
  logic                                restart;
  logic                                align;
  logic           [      ANTENNAS-1:0] lane_ready;
  logic           [      ANTENNAS-1:0] lane_idle;
  logic           [      ANTENNAS-1:0] lane_done;
  logic           [      ANTENNAS-1:0] lane_phase_valid;
  logic           [      ANTENNAS-1:0] out_start;
  logic                                antenna;
  logic                                beat_valid;
  logic                                beat_last;
  logic           [               2:0] rotate_step;
  logic           [ECHO_FAR_SLOTS-1:0] far_kept;
  logic           [ECHO_FAR_SLOTS-1:0] far_sent;
  logic           [ECHO_FAR_SLOTS-1:0] far_left;
  logic                                far_single;
  logic                                far_final;

  // Mode, and the moves and discards since the last completed pass. A pass uses
  // them up only when it completes, so a pass cut short by a flush loses nothing.
  hfs_head_mode_t                      mode_latest;
  logic signed    [               3:0] move_sum;
  logic signed    [               3:0] move_used;
  logic signed    [               3:0] move_next;
  logic                                discard_seen;
  logic                                discard_late;
  logic                                lock_seen;
  logic                                lock_late;
  logic                                complete;
  logic                                event_discard;

  // One far tap to send, and the last one left
  assign far_single    = ((far_sent & (far_sent - 1'b1)) == '0) && (far_sent != '0);
  assign far_final     = ((far_left & (far_left - 1'b1)) == '0) && (far_left != '0);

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
      lock_seen    <= 1'b0;
      lock_late    <= 1'b0;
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

      // Lock starts, kept like the discards
      if (setup) begin
        lock_late <= lock_gained;
      end else if (lock_gained) begin
        lock_late <= 1'b1;
      end
      if (complete) begin
        lock_seen <= lock_late || lock_gained;
      end else if (lock_gained) begin
        lock_seen <= 1'b1;
      end
    end
  end

  // Chip state of the latest CIR request; the next one comes a frame later
  logic [PN_MAX_DEG-1:0] cir_state;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cir_state <= '0;
    end else if (cir_req_valid) begin
      cir_state <= cir_req_state;
    end
  end

  // Pass control

  assign cir_beat = corr_rsp_valid && (corr_rsp.pass == HFS_PASS_CIR);
  assign first_beat = cir_beat && !dropping
                    && ((state == ST_IDLE) || (state == ST_WRITE && corr_rsp.frame != frame_q));
  assign setup = first_beat;
  // A discard restarts the average, but the old one still gives the phase for the far slots.
  // A new lock may sit on another path, so nothing of the old one is aligned to it.
  assign align = have_average && (mode_latest == mode_used) && (margin == margin_used)
      && !lock_seen;
  assign restart = !align || discard_seen;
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
      rotate_step  <= '0;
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
              state       <= (far_kept != '0) ? ST_PHASE : ST_PROCESS;
              mode_used   <= mode_pass;
              margin_used <= margin_pass;
              rotate_step <= '0;
            end
          end
          ST_PHASE: begin
            if (&lane_phase_valid) begin
              state <= ST_ROTATE;
            end
          end
          ST_ROTATE: begin
            rotate_step <= rotate_step + 3'd1;
            if (rotate_step == 3'(ROTATE_CYCLES - 1)) begin
              state <= ST_PROCESS;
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
              if (far_sent != '0) begin
                state <= far_single ? ST_DONE : ST_FAR;
              end else if (int'(antenna) == ANTENNAS - 1) begin
                state        <= ST_IDLE;
                have_average <= 1'b1;
              end else begin
                state   <= ST_START;
                antenna <= 1'b1;
              end
            end
          end
          ST_FAR: begin
            if (far_final) begin
              state <= ST_DONE;
            end
          end
          ST_DONE: begin
            if (int'(antenna) == ANTENNAS - 1) begin
              state        <= ST_IDLE;
              have_average <= 1'b1;
            end else begin
              state   <= ST_START;
              antenna <= 1'b1;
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

  // Far slots: the published delays, measured between heads
  logic [ECHO_FAR_SLOTS-1:0]               slot_valid;
  logic [ECHO_FAR_SLOTS-1:0][   LAG_W-1:0] slot_delay;
  logic [ECHO_FAR_SLOTS-1:0]               slot_measured;
  logic [ECHO_FAR_SLOTS-1:0]               keep_now;
  logic [ECHO_FAR_SLOTS-1:0]               send_now;
  logic [ECHO_FAR_SLOTS-1:0]               image_valid;
  logic [ECHO_FAR_SLOTS-1:0][PN_LEN_W-1:0] image_index;
  logic [       COUNT_W-1:0]               tap_max;
  logic [       COUNT_W-1:0]               far_count_now;
  logic [       COUNT_W-1:0]               far_count;
  logic [       COUNT_W-1:0]               lane_limit;
  logic                                    previous_last;
  logic [ECHO_FAR_SLOTS-1:0]               measure_hit;
  logic [ECHO_FAR_SLOTS-1:0]               measure_slot;
  logic [               3:0]               shift_pass;
  logic [               3:0]               shift_used;
  logic [ECHO_FAR_SLOTS-1:0][         3:0] slot_depth;
  logic [               3:0]               far_shift;

  // A published path past G - m - 16 leaves no clean sample at the end of the window
  logic                                    late_now;

  always_comb begin
    logic [LAG_W:0] head_len;
    head_len = (LAG_W + 1)'(mode_latest.pre_len) + (LAG_W + 1)'(mode_latest.post_len)
        + ((mode_latest.degree == PN_DEG_W'(8)) ? (LAG_W + 1)'(255) : (LAG_W + 1)'(511));
    late_now = 1'b0;
    for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
      if (far_paths.valid[j] && ((LAG_W + 1)'(far_paths.delay[j]) + (LAG_W + 1)'(margin)
                                 + (LAG_W + 1)'(16) > head_len)) begin
        late_now = 1'b1;
      end
    end
  end

  assign tap_max = (cfg.taps == '0 || int'(cfg.taps) > CFG.cir_taps) ? COUNT_W'(CFG.cir_taps)
      : COUNT_W'(cfg.taps);
  assign lane_limit = tap_max - far_count_now;

  always_comb begin
    logic [COUNT_W-1:0] below;
    below         = '0;
    far_count_now = '0;
    for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
      keep_now[j] = align && (move_sum == '0) && far_paths.valid[j] && slot_valid[j]
          && slot_measured[j] && (far_paths.delay[j] == slot_delay[j]);
      send_now[j] = keep_now[j] && (below + COUNT_W'(1) < tap_max);
      below = below + COUNT_W'(keep_now[j]);
      far_count_now = far_count_now + COUNT_W'(send_now[j]);
    end
  end

  // A single-lag request answers with one beat that is both first and last
  always_comb begin
    measure_hit = '0;
    for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
      measure_hit[j] = corr_rsp_valid && (corr_rsp.pass == HFS_PASS_TRACK) && corr_rsp.last
          && previous_last && (state == ST_IDLE) && slot_valid[j]
          && (corr_rsp.lag == slot_delay[j]);
    end
    measure_slot = measure_hit & (~measure_hit + 1'b1);
  end

  // A running mean over the first measurements of a slot, then at least a 16-head average,
  // because one measurement carries the main path's body data about 19 dB below the echo
  always_comb begin
    logic [3:0] depth;
    depth = 4'd1;
    for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
      if (measure_slot[j]) begin
        depth = (slot_depth[j] >= 4'd8) ? 4'd4 : (slot_depth[j] >= 4'd4) ? 4'd3
            : (slot_depth[j] >= 4'd2) ? 4'd2 : 4'd1;
      end
    end
    far_shift = (shift_used > depth) ? shift_used : depth;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_last <= 1'b1;
      slot_valid    <= '0;
      slot_delay    <= '0;
      slot_measured <= '0;
      far_kept      <= '0;
      far_sent      <= '0;
      far_count     <= '0;
      image_valid   <= '0;
      image_index   <= '0;
      shift_pass    <= '0;
      shift_used    <= '0;
      slot_depth    <= '0;
    end else begin
      if (corr_rsp_valid) begin
        previous_last <= corr_rsp.last;
      end
      if (setup) begin
        slot_valid    <= far_paths.valid;
        slot_delay    <= far_paths.delay;
        slot_measured <= keep_now;
        far_kept      <= keep_now;
        far_sent      <= send_now;
        far_count     <= far_count_now;
        image_valid   <= send_now;
        // The image lies inside the lag range, so the sum may wrap at PN_LEN_W bits
        for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
          image_index[j] <= PN_LEN_W'(far_paths.delay[j]) + PN_LEN_W'(margin)
              - ((mode_latest.degree == PN_DEG_W'(8)) ? PN_LEN_W'(255) : PN_LEN_W'(511));
        end
        shift_pass <= cfg.avg_shift;
      end else begin
        slot_measured <= slot_measured | measure_hit;
        for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
          if (measure_hit[j]) begin
            slot_depth[j] <= !slot_measured[j] ? 4'd1 : (slot_depth[j] == 4'd15) ? 4'd15
                : slot_depth[j] + 4'd1;
          end
        end
      end
      if (complete) begin
        shift_used <= shift_pass;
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
  hfs_tap_t [ANTENNAS-1:0]                     lane_tap;
  logic     [ANTENNAS-1:0][     TAP_IDX_W-1:0] lane_tap_index;
  logic     [ANTENNAS-1:0]                     lane_tap_valid;
  logic     [ANTENNAS-1:0]                     lane_tap_last;
  logic     [ANTENNAS-1:0][       NOISE_W-1:0] lane_noise;
  logic     [ANTENNAS-1:0][       TAP_IDX_W:0] lane_count;
  logic     [ANTENNAS-1:0]                     lane_span;
  logic     [ANTENNAS-1:0][              15:0] lane_phase_re;
  logic     [ANTENNAS-1:0][              15:0] lane_phase_im;
  hfs_cir_t [ANTENNAS-1:0][ECHO_FAR_SLOTS-1:0] far_value;
  logic                                        rotate_now;
  logic     [ANTENNAS-1:0]                     lane_z_valid;
  logic     [ANTENNAS-1:0][           Z_W-1:0] lane_z_re;
  logic     [ANTENNAS-1:0][           Z_W-1:0] lane_z_im;

  assign rotate_now = (state == ST_ROTATE) && (rotate_step < 3'(ECHO_FAR_SLOTS))
      && far_kept[rotate_step[1:0]];

  for (genvar a = 0; a < ANTENNAS; a++) begin : g_lane
    hfs_chest_lane #(
        .TAPS(CFG.cir_taps),
        .Z_W (Z_W)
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
        .tap_limit  (lane_limit),
        .move       (move_sum),
        .restart    (restart),
        .align      (align),
        .residual   ((send_now != '0) || span_echo),
        .late       (late_now),
        .chip_taps  (pn_taps),
        .chip_state (cir_state),
        .image_valid(image_valid),
        .image_index(image_index),
        .far_ready  (state == ST_PROCESS),
        .far_value  (far_value[a]),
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
        .idle       (lane_idle[a]),
        .phase_valid(lane_phase_valid[a]),
        .phase_re   (lane_phase_re[a]),
        .phase_im   (lane_phase_im[a]),
        .z_valid    (lane_z_valid[a]),
        .z_re       (lane_z_re[a]),
        .z_im       (lane_z_im[a])
    );

    hfs_chest_far u_far (
        .clk         (clk),
        .rst_n       (rst_n),
        .beat_valid  (measure_hit != '0),
        .beat_slot   (measure_slot),
        .beat_average((measure_slot & slot_measured) != '0),
        .degree_nine (mode_used.degree != PN_DEG_W'(8)),
        .avg_shift   (far_shift),
        .beat_re     (corr_value[a].re),
        .beat_im     (corr_value[a].im),
        .rotate_valid(rotate_now),
        .rotate_slot (rotate_step[1:0]),
        .phase_re    (lane_phase_re[a]),
        .phase_im    (lane_phase_im[a]),
        .value       (far_value[a])
    );
  end

  // Carrier drift over every path and antenna
  hfs_chest_drift #(
      .ANTENNAS(ANTENNAS),
      .Z_W     (Z_W)
  ) u_drift (
      .clk           (clk),
      .rst_n         (rst_n),
      .margin        (margin),
      .frame_valid   (frame_valid),
      .frame_t0      (frame_event.t0),
      .frame_locked  (frame_event.locked),
      .frame_mode    (frame_event.mode),
      .z_valid       (lane_z_valid),
      .z_re          (lane_z_re),
      .z_im          (lane_z_im),
      .drift_valid   (drift_valid),
      .drift_ready   (drift_ready),
      .drift         (drift),
      .drift_replaced(drift_lost)
  );

  // Far taps follow the circular taps of the antenna, lowest slot first
  logic     [ECHO_FAR_SLOTS-1:0] far_pick;
  logic     [     TAP_IDX_W-1:0] far_index;
  logic                          far_emit;
  hfs_cir_t                      far_tap_value;
  logic     [         LAG_W-1:0] far_tap_pos;

  assign far_pick = far_left & (~far_left + 1'b1);
  assign far_emit = (far_left != '0)
      && (((state == ST_OUTPUT) && lane_done[antenna]) || (state == ST_FAR));

  always_comb begin
    far_tap_value = '0;
    far_tap_pos   = '0;
    for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
      if (far_pick[j]) begin
        far_tap_value = far_value[antenna][j];
        far_tap_pos   = slot_delay[j];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_left  <= '0;
      far_index <= '0;
    end else if (state == ST_START) begin
      far_left  <= far_sent;
      far_index <= lane_count[antenna][TAP_IDX_W-1:0];
    end else if (far_emit) begin
      far_left  <= far_left & ~far_pick;
      far_index <= far_index + 1'b1;
    end
  end

  // Output of the lane that holds the output
  always_comb begin
    tap_valid      = 1'b0;
    tap            = '0;
    cir_done_valid = 1'b0;
    cir_done       = '0;
    for (int a = 0; a < ANTENNAS; a++) begin
      if (int'(antenna) == a) begin
        tap_valid   = lane_tap_valid[a] || far_emit;
        tap.frame   = frame_q;
        tap.antenna = antenna;
        tap.index   = far_emit ? far_index : lane_tap_index[a];
        tap.tap     = lane_tap[a];
        tap.last    = lane_tap_last[a] && (far_sent == '0);
        if (far_emit) begin
          tap.tap.pos   = far_tap_pos;
          tap.tap.value = far_tap_value;
          tap.last      = far_final;
        end
        cir_done_valid = (lane_done[a] && (state == ST_OUTPUT) && (far_sent == '0))
            || (state == ST_DONE);
        cir_done.frame = frame_q;
        cir_done.antenna = antenna;
        cir_done.noise_var = lane_noise[a];
        cir_done.taps = lane_count[a] + far_count;
        cir_done.span_warn = lane_span[a] || span_echo || (far_sent != '0);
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
