// Far slots of the channel estimate: the published delays, their measurement blocks between
// heads, and the keep and send decisions of each head. A slot holds the lags that it last
// measured or fitted, and the lanes take a sent slot's owned lags in place of their aliased
// images.
module hfs_chest_slots
  import hfs_pkg::*;
  import hfs_chest_pkg::*;
#(
    parameter hfs_cfg_t CFG = HFS_CFG_BUILD
) (
    input logic clk,
    input logic rst_n,

    input logic [MARGIN_W-1:0] margin,
    input logic [         3:0] avg_shift,
    input logic [ TAP_IDX_W:0] taps,

    // Head control
    input logic                          setup,
    input logic                          align,
    input logic                          complete,
    input logic                          idle,
    input logic signed    [         3:0] move,
    input hfs_head_mode_t                mode_latest,
    input hfs_head_mode_t                mode_used,
    input logic           [MARGIN_W-1:0] margin_used,
    input hfs_echo_far_t                 far_paths,
    input logic                          rsp_valid,
    input logic                          rsp_track,
    input logic                          rsp_last,
    input logic           [   LAG_W-1:0] rsp_lag,

    // Committed blocks and fitted pulses
    input logic                                            commit_valid,
    input logic [$clog2(ECHO_FAR_SLOTS)-1:0]               commit_slot,
    input logic [          CFG.antennas-1:0][FAR_LAGS-1:0] commit_pass,
    input logic                                            fit_done_valid,
    input logic [$clog2(ECHO_FAR_SLOTS)-1:0]               fit_done_slot,
    input logic [              FAR_SENT-1:0]               fit_done_used,

    // Head decisions
    output logic                                    late,
    output logic                                    send_any,
    output logic [ECHO_FAR_SLOTS-1:0]               sent,
    output logic [ECHO_FAR_SLOTS-1:0]               kept,
    output logic                                    limit_load,
    output logic [       TAP_IDX_W:0]               lane_limit,
    output logic [ECHO_FAR_SLOTS-1:0][   LAG_W-1:0] slot_delay,
    output logic [ECHO_FAR_SLOTS-1:0][PN_LEN_W-1:0] image_first,
    output logic [ECHO_FAR_SLOTS-1:0][FAR_SENT-1:0] image_used,

    // Block beats towards the far units
    output logic                              beat_valid,
    output logic [$clog2(ECHO_FAR_SLOTS)-1:0] beat_slot,
    output logic [             FAR_LAG_W-1:0] beat_lag,
    output logic                              beat_average,
    output logic                              beat_commit,
    output logic [                       3:0] far_shift,
    output logic [              FAR_SENT-1:0] commit_inside
);

  localparam int unsigned ANTENNAS = CFG.antennas;
  localparam int unsigned COUNT_W = TAP_IDX_W + 1;
  localparam int unsigned SLOT_W = $clog2(ECHO_FAR_SLOTS);

  logic [ECHO_FAR_SLOTS-1:0]               slot_valid;
  logic [ECHO_FAR_SLOTS-1:0]               slot_measured;
  logic [ECHO_FAR_SLOTS-1:0][FAR_SENT-1:0] slot_used;
  logic [ECHO_FAR_SLOTS-1:0][FAR_SENT-1:0] head_used;
  logic [ECHO_FAR_SLOTS-1:0][ COUNT_W-1:0] slot_taps;
  logic [ECHO_FAR_SLOTS-1:0][         3:0] slot_depth;
  logic [ECHO_FAR_SLOTS-1:0]               keep_now;
  logic [       COUNT_W-1:0]               tap_max;
  logic                                    previous_last;
  logic [               3:0]               shift_pass;
  logic [               3:0]               shift_used;

  // A published path past G - m - 16 leaves no clean sample at the end of the window
  always_comb begin
    logic [LAG_W:0] head_len;
    head_len = (LAG_W + 1)'(mode_latest.pre_len) + (LAG_W + 1)'(mode_latest.post_len)
        + ((mode_latest.degree == PN_DEG_W'(8)) ? (LAG_W + 1)'(255) : (LAG_W + 1)'(511));
    late = 1'b0;
    for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
      if (far_paths.valid[j] && ((LAG_W + 1)'(far_paths.delay[j]) + (LAG_W + 1)'(margin)
                                 + (LAG_W + 1)'(16) > head_len)) begin
        late = 1'b1;
      end
    end
  end

  assign tap_max = (taps == '0 || int'(taps) > CFG.cir_taps) ? COUNT_W'(CFG.cir_taps)
      : COUNT_W'(taps);

  // Keep and send decisions, the send decision a cycle after setup
  hfs_chest_send u_send (
      .clk          (clk),
      .rst_n        (rst_n),
      .setup        (setup),
      .align        (align),
      .move         (move),
      .far_paths    (far_paths),
      .slot_valid   (slot_valid),
      .slot_measured(slot_measured),
      .slot_delay   (slot_delay),
      .slot_taps    (slot_taps),
      .tap_max      (tap_max),
      .keep         (keep_now),
      .send_any     (send_any),
      .sent         (sent),
      .limit_load   (limit_load),
      .lane_limit   (lane_limit)
  );

  // Lags owned by the sent slots: a lag within FAR_SENT_HALF of a lower sent slot's delay is
  // left to that slot. The distances are taken a cycle after setup, beside the send decision.
  logic [ECHO_FAR_SLOTS-1:0][ECHO_FAR_SLOTS-1:0][LAG_W:0] slot_apart;

  always_ff @(posedge clk) begin
    for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
      for (int i = 0; i < ECHO_FAR_SLOTS; i++) begin
        slot_apart[j][i] <= (LAG_W + 1)'(slot_delay[j]) - (LAG_W + 1)'(slot_delay[i]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_used <= '0;
    end else if (limit_load) begin
      for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
        for (int k = 0; k < FAR_SENT; k++) begin
          logic covered;
          covered = 1'b0;
          for (int i = 0; i < j; i++) begin
            int apart;
            apart = int'($signed(slot_apart[j][i]));
            if (sent[i] && (apart >= -k) && (apart <= 2 * int'(FAR_SENT_HALF) - k)) begin
              covered = 1'b1;
            end
          end
          image_used[j][k] <= sent[j] && head_used[j][k] && !covered;
        end
      end
    end
  end

  // Measurement blocks: FAR_LAGS beats of one TRACK request, the first one at the slot's
  // delay less FAR_HALF and only the last one marked last
  logic                      track_beat;
  logic [ECHO_FAR_SLOTS-1:0] block_hit;
  logic [ECHO_FAR_SLOTS-1:0] block_pick;
  logic [        SLOT_W-1:0] block_start_slot;
  logic                      block_start;
  logic                      block_next;
  logic                      block_open;
  logic [        SLOT_W-1:0] block_slot;
  logic [     FAR_LAG_W-1:0] block_count;
  logic [         LAG_W-1:0] block_first;
  logic [               3:0] beat_depth;

  assign track_beat = rsp_valid && rsp_track && idle;

  always_comb begin
    block_hit = '0;
    for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
      block_hit[j] = track_beat && previous_last && !rsp_last && slot_valid[j]
          && (rsp_lag == LAG_W'(slot_delay[j] - LAG_W'(FAR_HALF)));
    end
    block_pick       = block_hit & (~block_hit + 1'b1);
    block_start_slot = '0;
    for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
      if (block_pick[j]) begin
        block_start_slot = SLOT_W'(j);
      end
    end
  end

  assign block_start = (block_hit != '0);
  assign block_next = block_open && track_beat && !previous_last
      && (rsp_lag == block_first + LAG_W'(block_count));
  assign beat_valid = block_start || block_next;
  assign beat_commit = block_next && (block_count == FAR_LAG_W'(FAR_LAGS - 1)) && rsp_last;
  assign beat_slot = block_start ? block_start_slot : block_slot;
  assign beat_lag = block_start ? '0 : block_count;
  assign beat_average = slot_measured[beat_slot];

  // A running mean over the first measurements of a slot, then at least a 16-head average,
  // because one measurement carries the main path's body data about 19 dB below the echo
  always_comb begin
    beat_depth = !slot_measured[beat_slot] ? 4'd1 : (slot_depth[beat_slot] >= 4'd8) ? 4'd4
        : (slot_depth[beat_slot] >= 4'd4) ? 4'd3 : (slot_depth[beat_slot] >= 4'd2) ? 4'd2 : 4'd1;
    far_shift = (shift_used > beat_depth) ? shift_used : beat_depth;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_open  <= 1'b0;
      block_slot  <= '0;
      block_count <= '0;
      block_first <= '0;
    end else if (rsp_valid) begin
      if (block_start) begin
        block_open  <= 1'b1;
        block_slot  <= block_start_slot;
        block_count <= FAR_LAG_W'(1);
        block_first <= rsp_lag;
      end else if (block_next && !rsp_last && (block_count != FAR_LAG_W'(FAR_LAGS - 1))) begin
        block_count <= block_count + 1'b1;
      end else begin
        block_open <= 1'b0;
      end
    end
  end

  // Sent lags of a slot past the clean span and up to G, of the last completed pass: the centre
  // lag, which the scan has tested already, and its two neighbours where they stand out of the
  // block in some antenna. The outer lags only tell how far the average still lies off.
  localparam logic [FAR_SENT-1:0] NEIGHBOURS = (FAR_SENT'(1) << (FAR_SENT_HALF - 1))
      | (FAR_SENT'(1) << (FAR_SENT_HALF + 1));

  logic [FAR_SENT-1:0] commit_any;
  logic [FAR_SENT-1:0] commit_used;
  logic [ COUNT_W-1:0] commit_taps;
  logic [ COUNT_W-1:0] fit_done_taps;

  always_comb begin
    fit_done_taps = '0;
    for (int k = 0; k < FAR_SENT; k++) begin
      fit_done_taps = fit_done_taps + COUNT_W'(fit_done_used[k]);
    end
  end

  always_comb begin
    logic signed [LAG_W+1:0] lag;
    logic signed [LAG_W+1:0] lowest;
    logic signed [LAG_W+1:0] highest;
    lowest = (LAG_W + 2)'(mode_used.pre_len) + (LAG_W + 2)'(mode_used.post_len)
        - (LAG_W + 2)'(margin_used);
    highest = ((mode_used.degree == PN_DEG_W'(8)) ? (LAG_W + 2)'(255) : (LAG_W + 2)'(511))
        + (LAG_W + 2)'(mode_used.pre_len) + (LAG_W + 2)'(mode_used.post_len);
    commit_any = '0;
    for (int a = 0; a < ANTENNAS; a++) begin
      commit_any = commit_any | (FAR_SENT'(commit_pass[a]) << FAR_OFFSET);
    end
    commit_any  = (commit_any & NEIGHBOURS) | (FAR_SENT'(1) << FAR_SENT_HALF);
    commit_taps = '0;
    for (int k = 0; k < FAR_SENT; k++) begin
      lag = (LAG_W + 2)'(slot_delay[commit_slot]) - (LAG_W + 2)'(FAR_SENT_HALF) + (LAG_W + 2)'(k);
      commit_inside[k] = (lag > lowest) && (lag <= highest);
      commit_used[k] = commit_inside[k] && commit_any[k];
      commit_taps = commit_taps + COUNT_W'(commit_used[k]);
    end
  end

  // Slot registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_last <= 1'b1;
      slot_valid    <= '0;
      slot_delay    <= '0;
      slot_measured <= '0;
      slot_used     <= '0;
      slot_taps     <= '0;
      slot_depth    <= '0;
      kept          <= '0;
      image_first   <= '0;
      head_used     <= '0;
      shift_pass    <= '0;
      shift_used    <= '0;
    end else begin
      if (rsp_valid) begin
        previous_last <= rsp_last;
      end
      if (setup) begin
        slot_valid    <= far_paths.valid;
        slot_delay    <= far_paths.delay;
        slot_measured <= keep_now;
        kept          <= keep_now;
        head_used     <= slot_used;
        // Image of the first sent lag, (delay - FAR_SENT_HALF + m) mod L
        for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
          logic signed [LAG_W+1:0] first;
          logic signed [LAG_W+1:0] length;
          length = (mode_latest.degree == PN_DEG_W'(8)) ? (LAG_W + 2)'(255) : (LAG_W + 2)'(511);
          first  = (LAG_W + 2)'(far_paths.delay[j]) + (LAG_W + 2)'(margin)
              - (LAG_W + 2)'(FAR_SENT_HALF);
          if (first < 0) begin
            image_first[j] <= PN_LEN_W'(first + length);
          end else if (first >= 2 * length) begin
            image_first[j] <= PN_LEN_W'(first - 2 * length);
          end else if (first >= length) begin
            image_first[j] <= PN_LEN_W'(first - length);
          end else begin
            image_first[j] <= PN_LEN_W'(first);
          end
        end
        shift_pass <= avg_shift;
      end else if (commit_valid) begin
        slot_measured[commit_slot] <= 1'b1;
        slot_depth[commit_slot]    <= !slot_measured[commit_slot] ? 4'd1
            : (slot_depth[commit_slot] == 4'd15) ? 4'd15 : slot_depth[commit_slot] + 4'd1;
        slot_used[commit_slot] <= commit_used;
        slot_taps[commit_slot] <= commit_taps;
      end
      // A fitted slot sends the lags of its pulse until its next block is committed
      if (fit_done_valid) begin
        slot_used[fit_done_slot] <= fit_done_used;
        slot_taps[fit_done_slot] <= fit_done_taps;
      end
      if (complete) begin
        shift_used <= shift_pass;
      end
    end
  end

`ifndef SYNTHESIS
  a_block_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   block_open |-> block_count < FAR_LAG_W'(FAR_LAGS));

  a_kept_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (kept & ~slot_valid) == '0);
`endif

endmodule
