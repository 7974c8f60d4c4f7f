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
  import hfs_chest_pkg::*;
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
  localparam int unsigned SLOT_W = $clog2(ECHO_FAR_SLOTS);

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
  logic           [        SLOT_W-1:0] rotate_slot;
  logic           [    FAR_SENT_W-1:0] rotate_lag;
  logic                                rotate_end;
  logic           [               1:0] rotate_drain;
  logic           [ECHO_FAR_SLOTS-1:0] far_kept;
  logic           [ECHO_FAR_SLOTS-1:0] far_sent;
  logic                                far_pending;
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
      rotate_slot  <= '0;
      rotate_lag   <= '0;
      rotate_end   <= 1'b0;
      rotate_drain <= '0;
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
              state        <= (far_kept != '0) ? ST_PHASE : ST_PROCESS;
              mode_used    <= mode_pass;
              margin_used  <= margin_pass;
              rotate_slot  <= '0;
              rotate_lag   <= '0;
              rotate_end   <= 1'b0;
              rotate_drain <= '0;
            end
          end
          ST_PHASE: begin
            if (&lane_phase_valid) begin
              state <= ST_ROTATE;
            end
          end
          // Every sent lag of every slot, then two cycles for the last product to land
          ST_ROTATE: begin
            if (rotate_end) begin
              rotate_drain <= rotate_drain + 2'd1;
              if (rotate_drain == 2'd1) begin
                state <= ST_PROCESS;
              end
            end else if (rotate_lag == FAR_SENT_W'(FAR_SENT - 1)) begin
              rotate_lag  <= '0;
              rotate_slot <= rotate_slot + 1'b1;
              rotate_end  <= (rotate_slot == SLOT_W'(ECHO_FAR_SLOTS - 1));
            end else begin
              rotate_lag <= rotate_lag + 1'b1;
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
              if (far_pending) begin
                state <= far_final ? ST_DONE : ST_FAR;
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

  // Far slots
  logic        [ECHO_FAR_SLOTS-1:0][   LAG_W-1:0] slot_delay;
  logic        [ECHO_FAR_SLOTS-1:0][PN_LEN_W-1:0] image_first;
  logic        [ECHO_FAR_SLOTS-1:0][FAR_SENT-1:0] image_used;
  logic                                           late_now;
  logic                                           send_any;
  logic                                           limit_load;
  logic        [       COUNT_W-1:0]               lane_limit;
  logic                                           block_valid;
  logic        [        SLOT_W-1:0]               beat_slot;
  logic        [     FAR_LAG_W-1:0]               beat_lag;
  logic                                           beat_average;
  logic                                           block_commit;
  logic        [               3:0]               far_shift;
  logic        [      FAR_SENT-1:0]               commit_inside;

  logic        [      ANTENNAS-1:0]               commit_valid;
  logic        [      ANTENNAS-1:0][  SLOT_W-1:0] commit_slot;
  logic        [      ANTENNAS-1:0][FAR_LAGS-1:0] commit_pass;
  logic        [      ANTENNAS-1:0][        36:0] commit_energy;
  logic        [      ANTENNAS-1:0][        34:0] commit_reference;

  // Pulse fit towards the far units
  logic                                           fit_step_valid;
  logic                                           fit_step_write;
  logic        [        SLOT_W-1:0]               fit_step_slot;
  logic        [    FAR_SENT_W-1:0]               fit_step_lag;
  logic signed [              15:0]               fit_step_pulse;
  logic                                           fit_step_first;
  logic                                           fit_step_last;
  logic                                           fit_step_centre;
  logic        [      ANTENNAS-1:0]               fit_score_valid;
  logic        [      ANTENNAS-1:0][        35:0] fit_score;
  logic                                           fit_take_best;
  logic                                           fit_take_centre;
  logic                                           fit_done_valid;
  logic        [        SLOT_W-1:0]               fit_done_slot;
  logic        [      FAR_SENT-1:0]               fit_done_used;

  hfs_chest_slots #(
      .CFG(CFG)
  ) u_slots (
      .clk           (clk),
      .rst_n         (rst_n),
      .margin        (margin),
      .avg_shift     (cfg.avg_shift),
      .taps          (cfg.taps),
      .setup         (setup),
      .align         (align),
      .complete      (complete),
      .idle          (state == ST_IDLE),
      .move          (move_sum),
      .mode_latest   (mode_latest),
      .mode_used     (mode_used),
      .margin_used   (margin_used),
      .far_paths     (far_paths),
      .rsp_valid     (corr_rsp_valid),
      .rsp_track     (corr_rsp.pass == HFS_PASS_TRACK),
      .rsp_last      (corr_rsp.last),
      .rsp_lag       (corr_rsp.lag),
      .commit_valid  (commit_valid[0]),
      .commit_slot   (commit_slot[0]),
      .commit_pass   (commit_pass),
      .fit_done_valid(fit_done_valid),
      .fit_done_slot (fit_done_slot),
      .fit_done_used (fit_done_used),
      .late          (late_now),
      .send_any      (send_any),
      .sent          (far_sent),
      .kept          (far_kept),
      .limit_load    (limit_load),
      .lane_limit    (lane_limit),
      .slot_delay    (slot_delay),
      .image_first   (image_first),
      .image_used    (image_used),
      .beat_valid    (block_valid),
      .beat_slot     (beat_slot),
      .beat_lag      (beat_lag),
      .beat_average  (beat_average),
      .beat_commit   (block_commit),
      .far_shift     (far_shift),
      .commit_inside (commit_inside)
  );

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
  hfs_tap_t  [ANTENNAS-1:0]                                   lane_tap;
  logic      [ANTENNAS-1:0][     TAP_IDX_W-1:0]               lane_tap_index;
  logic      [ANTENNAS-1:0]                                   lane_tap_valid;
  logic      [ANTENNAS-1:0]                                   lane_tap_last;
  logic      [ANTENNAS-1:0][       NOISE_W-1:0]               lane_noise;
  logic      [ANTENNAS-1:0][       TAP_IDX_W:0]               lane_count;
  logic      [ANTENNAS-1:0]                                   lane_span;
  logic      [ANTENNAS-1:0][              15:0]               lane_phase_re;
  logic      [ANTENNAS-1:0][              15:0]               lane_phase_im;
  far_sent_t [ANTENNAS-1:0][ECHO_FAR_SLOTS-1:0]               far_value;
  logic                                                       rotate_now;
  logic      [ANTENNAS-1:0][ECHO_FAR_SLOTS-1:0][FAR_SENT-1:0] lane_far_lost;
  logic      [ANTENNAS-1:0]                                   lane_z_valid;
  logic      [ANTENNAS-1:0][           Z_W-1:0]               lane_z_re;
  logic      [ANTENNAS-1:0][           Z_W-1:0]               lane_z_im;

  assign rotate_now = (state == ST_ROTATE) && !rotate_end && far_kept[rotate_slot];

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
        .limit_load (limit_load),
        .tap_limit  (lane_limit),
        .move       (move_sum),
        .restart    (restart),
        .align      (align),
        .residual   (send_any || span_echo),
        .late       (late_now),
        .chip_taps  (pn_taps),
        .chip_state (cir_state),
        .image_valid(far_sent),
        .image_first(image_first),
        .image_used (image_used),
        .far_ready  (state == ST_PROCESS),
        .far_delay  (slot_delay),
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
        .far_lost   (lane_far_lost[a]),
        .idle       (lane_idle[a]),
        .phase_valid(lane_phase_valid[a]),
        .phase_re   (lane_phase_re[a]),
        .phase_im   (lane_phase_im[a]),
        .z_valid    (lane_z_valid[a]),
        .z_re       (lane_z_re[a]),
        .z_im       (lane_z_im[a])
    );

    hfs_chest_far u_far (
        .clk             (clk),
        .rst_n           (rst_n),
        .beat_valid      (block_valid),
        .beat_slot       (beat_slot),
        .beat_lag        (beat_lag),
        .beat_average    (beat_average),
        .beat_commit     (block_commit),
        .degree_nine     (mode_used.degree != PN_DEG_W'(8)),
        .avg_shift       (far_shift),
        .beat_re         (corr_value[a].re),
        .beat_im         (corr_value[a].im),
        .rotate_valid    (rotate_now),
        .rotate_slot     (rotate_slot),
        .rotate_lag      (rotate_lag),
        .phase_re        (lane_phase_re[a]),
        .phase_im        (lane_phase_im[a]),
        .fit_valid       (fit_step_valid),
        .fit_write       (fit_step_write),
        .fit_slot        (fit_step_slot),
        .fit_lag         (fit_step_lag),
        .fit_pulse       (fit_step_pulse),
        .fit_first       (fit_step_first),
        .fit_last        (fit_step_last),
        .fit_centre      (fit_step_centre),
        .take_best       (fit_take_best),
        .take_centre     (fit_take_centre),
        .score_valid     (fit_score_valid[a]),
        .score           (fit_score[a]),
        .value           (far_value[a]),
        .commit_valid    (commit_valid[a]),
        .commit_slot     (commit_slot[a]),
        .commit_pass     (commit_pass[a]),
        .commit_energy   (commit_energy[a]),
        .commit_reference(commit_reference[a])
    );
  end

  // Pulse fit of every committed block
  hfs_chest_fit #(
      .ANTENNAS(ANTENNAS)
  ) u_fit (
      .clk             (clk),
      .rst_n           (rst_n),
      .cancel          (setup),
      .commit_valid    (commit_valid[0]),
      .commit_slot     (commit_slot[0]),
      .commit_inside   (commit_inside),
      .commit_energy   (commit_energy),
      .commit_reference(commit_reference),
      .step_valid      (fit_step_valid),
      .step_write      (fit_step_write),
      .step_slot       (fit_step_slot),
      .step_lag        (fit_step_lag),
      .step_pulse      (fit_step_pulse),
      .step_first      (fit_step_first),
      .step_last       (fit_step_last),
      .step_centre     (fit_step_centre),
      .score_valid     (fit_score_valid),
      .score           (fit_score),
      .take_best       (fit_take_best),
      .take_centre     (fit_take_centre),
      .done_valid      (fit_done_valid),
      .done_slot       (fit_done_slot),
      .done_used       (fit_done_used)
  );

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

  // The port selects its lane by a copy of the antenna taken at the output start. The antenna
  // register also picks the far values of every lag, and its buffer tree would otherwise lie on
  // the path to the port.
  logic port_antenna;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_antenna <= 1'b0;
    end else if (state == ST_START) begin
      port_antenna <= antenna;
    end
  end

  // Far taps follow the circular taps of the antenna
  logic                     far_emit;
  logic     [TAP_IDX_W-1:0] far_index;
  logic     [  COUNT_W-1:0] far_antenna;
  hfs_cir_t                 far_tap_value;
  logic     [    LAG_W-1:0] far_tap_pos;

  hfs_chest_walk u_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (state == ST_START),
      .ready      (((state == ST_OUTPUT) && lane_done[port_antenna]) || (state == ST_FAR)),
      .sent       (far_sent),
      .used       (image_used),
      .lost       (lane_far_lost[antenna]),
      .value      (far_value[antenna]),
      .delay      (slot_delay),
      .first_index(lane_count[antenna][TAP_IDX_W-1:0]),
      .emit       (far_emit),
      .pending    (far_pending),
      .final_tap  (far_final),
      .index      (far_index),
      .count      (far_antenna),
      .tap_value  (far_tap_value),
      .tap_pos    (far_tap_pos)
  );

  // Output of the lane that holds the output. The fields read 0 while their valid is low,
  // because the lane registers behind them are not reset.
  always_comb begin
    tap_valid      = 1'b0;
    tap            = '0;
    cir_done_valid = 1'b0;
    cir_done       = '0;
    for (int a = 0; a < ANTENNAS; a++) begin
      if (int'(port_antenna) == a) begin
        tap_valid = lane_tap_valid[a] || far_emit;
        if (tap_valid) begin
          tap.frame   = frame_q;
          tap.antenna = port_antenna;
          tap.index   = far_emit ? far_index : lane_tap_index[a];
          tap.tap     = lane_tap[a];
          tap.last    = lane_tap_last[a] && !far_pending;
          if (far_emit) begin
            tap.tap.pos   = far_tap_pos;
            tap.tap.value = far_tap_value;
            tap.last      = far_final;
          end
        end

        cir_done_valid = (lane_done[a] && (state == ST_OUTPUT) && !far_pending)
            || (state == ST_DONE);
        if (cir_done_valid) begin
          cir_done.frame     = frame_q;
          cir_done.antenna   = port_antenna;
          cir_done.noise_var = lane_noise[a];
          cir_done.taps      = lane_count[a] + far_antenna;
          cir_done.span_warn = lane_span[a] || span_echo || (far_sent != '0);
          cir_done.long_echo = long_echo;
        end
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

  // The far units of every antenna take the same blocks
  for (genvar a = 1; a < ANTENNAS; a++) begin : g_far_in_step
    a_far_in_step :
    assert property (@(posedge clk) disable iff (!rst_n)
                     commit_valid[a] == commit_valid[0]
                     && (!commit_valid[0] || commit_slot[a] == commit_slot[0]));
  end

  a_block_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid[0] |-> state == ST_IDLE);

  a_port_antenna :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state == ST_OUTPUT || state == ST_FAR || state == ST_DONE)
                   |-> port_antenna == antenna);

  a_far_taps_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
                   far_emit |-> int'(far_tap_pos) > int'(mode_used.pre_len) + int'(mode_used.post_len)
                   - int'(margin_used));
`endif

endmodule
