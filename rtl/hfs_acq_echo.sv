// Long-echo scan of the locked state.
//
// Per locked head we ask the correlator for linear correlations of the head's
// own PN section: one chunk of the circular lag range and the same chunk moved
// by L (and by 2L at L = 255). We test the power of two neighbouring lags, so a
// path between them counts in full, also where the two lags lie in different
// ranks or chunks. A path shows in full at its true lag and
// only in part L away, so of two partners the stronger one is the path. The
// circular range is covered in one or two heads, after which the paths found
// beyond the clean span or beyond G, and the true delays of the paths past
// L - m, are published until the next complete scan. Each
// scanned head also measures the lags around the published delays, and
// the scan counts as settled once FAR_SETTLE heads have measured what the
// first complete scan published.
module hfs_acq_echo
  import hfs_pkg::*;
#(
    parameter hfs_cfg_t CFG   = HFS_CFG_BUILD,
    parameter type      RSP_T = hfs_corr_rsp_t
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  hfs_acq_cfg_t                     cfg,
    input  logic                             clear,
    input  logic                             head_valid,
    input  logic          [    ENERGY_W-1:0] path_level,
    output logic                             scan_valid,
    input  logic                             scan_ready,
    output logic signed   [       LAG_W-1:0] scan_lag_first,
    output logic          [       LAG_W-1:0] scan_lags,
    input  logic                             rsp_valid,
    input  RSP_T                             rsp,
    input  hfs_acc_t      [CFG.antennas-1:0] rsp_value,
    output logic                             rsp_taken,
    output logic                             long_echo,
    output logic                             span_echo,
    output hfs_echo_far_t                    far_paths,
    output logic                             settled
);

  localparam int unsigned SLOTS = 8;
  localparam int unsigned CHUNK_LAGS = 11 * CORR_LANES;
  localparam int unsigned WIDE_W = LAG_W + 1;

  typedef enum logic [2:0] {
    SCAN_IDLE,
    SCAN_ASK_NEAR,
    SCAN_ASK_FAR,
    SCAN_ASK_THIRD,
    SCAN_ASK_TRUE,
    SCAN_WAIT
  } scan_state_e;

  // Geometry of the scan cycle
  logic           [  PN_LEN_W:0] seq_len;
  logic           [HEAD_LEN_W:0] head_len;
  logic                          geometry_same;
  hfs_head_mode_t                cycle_mode;
  logic           [MARGIN_W-1:0] cycle_margin;
  logic signed    [  WIDE_W-1:0] cycle_len;
  logic signed    [  WIDE_W-1:0] cycle_head;
  logic signed    [  WIDE_W-1:0] cycle_span_end;
  logic signed    [  WIDE_W-1:0] cycle_late_end;
  logic                          cycle_two_chunks;
  logic                          cycle_three_ranks;

  assign seq_len = (cfg.mode.degree == PN_DEG_W'(8)) ? 10'd255 : 10'd511;
  assign head_len = (HEAD_LEN_W + 1)'(cfg.mode.pre_len) + (HEAD_LEN_W + 1)'(seq_len)
      + (HEAD_LEN_W + 1)'(cfg.mode.post_len);
  assign geometry_same = (cfg.mode == cycle_mode) && (cfg.margin == cycle_margin);

  // Scan sequence
  scan_state_e                                 state;
  logic                                        chunk;
  logic                                        cir_seen;
  logic        [               2:0]            outstanding;
  logic        [               1:0]            ranks_left;
  logic                                        rank_beat;

  // Measurements around the published delays, for the channel estimate
  logic        [ECHO_FAR_SLOTS-1:0]            measure_left;
  logic        [ECHO_FAR_SLOTS-1:0]            measure_pick;
  logic        [ECHO_FAR_SLOTS-1:0][LAG_W-1:0] measure_delay;
  logic        [         LAG_W-1:0]            measure_lag;
  logic signed [        WIDE_W-1:0]            near_first;
  logic        [         LAG_W-1:0]            near_lags;
  logic                                        far_lead;
  logic                                        head_taken;
  logic                                        chunk_end;
  logic                                        chunk_done;
  logic                                        cycle_end;
  logic                                        restart;

  assign head_taken = head_valid && (state == SCAN_IDLE) && cfg.scan_enable;
  assign restart = head_taken && (!geometry_same || !chunk);
  assign scan_valid = (state == SCAN_ASK_NEAR) || (state == SCAN_ASK_FAR)
      || (state == SCAN_ASK_THIRD) || (state == SCAN_ASK_TRUE);
  assign scan_lags = (state == SCAN_ASK_TRUE) ? LAG_W'(FAR_LAGS)
      : (state == SCAN_ASK_FAR) ? near_lags + LAG_W'(far_lead) : near_lags;
  assign scan_lag_first = (state == SCAN_ASK_TRUE) ? measure_lag
      : (state == SCAN_ASK_THIRD) ? LAG_W'(near_first + cycle_len + cycle_len)
      : (state == SCAN_ASK_FAR) ? LAG_W'(near_first + cycle_len) - LAG_W'(far_lead)
      : LAG_W'(near_first);
  assign rsp_taken = rsp_valid && (rsp.pass == HFS_PASS_TRACK) && cir_seen && (outstanding != '0);
  assign rank_beat = rsp_taken && (ranks_left != '0);

  assign measure_pick = measure_left & (~measure_left + 1'b1);

  always_comb begin
    measure_lag = '0;
    for (int f = 0; f < ECHO_FAR_SLOTS; f++) begin
      if (measure_pick[f]) begin
        measure_lag = measure_delay[f] - LAG_W'(FAR_HALF);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state             <= SCAN_IDLE;
      chunk             <= 1'b0;
      cir_seen          <= 1'b0;
      outstanding       <= '0;
      ranks_left        <= '0;
      chunk_done        <= 1'b0;
      measure_left      <= '0;
      measure_delay     <= '0;
      cycle_mode        <= '0;
      cycle_margin      <= '0;
      cycle_len         <= '0;
      cycle_head        <= '0;
      cycle_span_end    <= '0;
      cycle_late_end    <= '0;
      cycle_two_chunks  <= 1'b0;
      cycle_three_ranks <= 1'b0;
      near_first        <= '0;
      near_lags         <= '0;
      far_lead          <= 1'b0;
    end else if (clear) begin
      state        <= SCAN_IDLE;
      chunk        <= 1'b0;
      cir_seen     <= 1'b0;
      outstanding  <= '0;
      ranks_left   <= '0;
      chunk_done   <= 1'b0;
      measure_left <= '0;
    end else begin
      if (restart) begin
        chunk <= 1'b0;
        cycle_mode <= cfg.mode;
        cycle_margin <= cfg.margin;
        cycle_len <= WIDE_W'(seq_len);
        cycle_head <= WIDE_W'(head_len);
        cycle_span_end <= WIDE_W'(head_len) - WIDE_W'(seq_len) - WIDE_W'(cfg.margin);
        cycle_late_end <= WIDE_W'(head_len) - WIDE_W'(cfg.margin);
        cycle_two_chunks <= (seq_len > (PN_LEN_W + 1)'(CHUNK_LAGS));
        cycle_three_ranks <= (seq_len <= (PN_LEN_W + 1)'(CHUNK_LAGS));
        near_first <= -WIDE_W'(cfg.margin);
        near_lags <= (seq_len > (PN_LEN_W + 1)'(CHUNK_LAGS)) ? LAG_W'(CHUNK_LAGS) : LAG_W'(seq_len);
        far_lead <= (seq_len > (PN_LEN_W + 1)'(CHUNK_LAGS));
      end else if (head_taken) begin
        near_first <= -WIDE_W'(cycle_margin) + WIDE_W'(CHUNK_LAGS) - 1'b1;
        near_lags  <= LAG_W'(cycle_len) - LAG_W'(CHUNK_LAGS) + 1'b1;
        far_lead   <= 1'b0;
      end

      case (state)
        SCAN_IDLE: begin
          if (head_valid && !cfg.scan_enable) begin
            chunk <= 1'b0;
          end
          if (head_taken) begin
            state         <= SCAN_ASK_NEAR;
            cir_seen      <= 1'b0;
            measure_left  <= far_paths.valid;
            measure_delay <= far_paths.delay;
          end
        end
        SCAN_ASK_NEAR: begin
          if (scan_ready) begin
            state <= SCAN_ASK_FAR;
          end
        end
        SCAN_ASK_FAR: begin
          if (scan_ready) begin
            state <= cycle_three_ranks ? SCAN_ASK_THIRD
                : (measure_left != '0) ? SCAN_ASK_TRUE : SCAN_WAIT;
          end
        end
        SCAN_ASK_THIRD: begin
          if (scan_ready) begin
            state <= (measure_left != '0) ? SCAN_ASK_TRUE : SCAN_WAIT;
          end
        end
        SCAN_ASK_TRUE: begin
          if (scan_ready) begin
            measure_left <= measure_left & ~measure_pick;
            if ((measure_left & (measure_left - 1'b1)) == '0) begin
              state <= SCAN_WAIT;
            end
          end
        end
        SCAN_WAIT: begin
          if (chunk_end || chunk_done) begin
            state <= SCAN_IDLE;
            chunk <= !cycle_end && cfg.scan_enable;
          end
        end
        default: begin
          state <= SCAN_IDLE;
        end
      endcase

      // The last rank can end while a measurement request still waits to be taken, so the
      // end of the chunk is held until SCAN_WAIT sees it
      if (head_taken) begin
        chunk_done <= 1'b0;
      end else if (chunk_end) begin
        chunk_done <= 1'b1;
      end

      // The scan's beats follow the head's CIR pass, which is issued first
      if (rsp_valid && (rsp.pass == HFS_PASS_CIR) && rsp.last && (state != SCAN_IDLE)) begin
        cir_seen <= 1'b1;
      end
      outstanding <= outstanding + 3'(scan_valid && scan_ready) - 3'(rsp_taken && rsp.last);
      if (head_taken) begin
        ranks_left <= (restart ? (seq_len <= (PN_LEN_W + 1)'(CHUNK_LAGS)) : cycle_three_ranks)
            ? 2'd3 : 2'd2;
      end else if (rank_beat && rsp.last) begin
        ranks_left <= ranks_left - 2'd1;
      end
    end
  end

  // Threshold level of the head, taken once the tracking window has closed
  logic [ENERGY_W-1:0] level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level <= '0;
    end else if (rsp_valid && (rsp.pass == HFS_PASS_CIR) && rsp.last && (state != SCAN_IDLE)) begin
      level <= path_level;
    end
  end

  // Beat power and the path test
  logic                        power_valid;
  RSP_T                        power_rsp;
  hfs_acc_t [CFG.antennas-1:0] power_value;
  logic     [PEAK_POWER_W-1:0] power;
  logic                        power_pass;
  logic                        power_eta;
  logic                        power_floor;
  logic                        power_adapt;

  // The beats are registered once ahead of the metric, because its squarer
  // started at the input port and left hfs_acq under the setup margin we keep
  logic                        beat_valid_q;
  RSP_T                        beat_rsp_q;
  hfs_acc_t [CFG.antennas-1:0] beat_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= rank_beat && !clear;
    end
  end

  always_ff @(posedge clk) begin
    beat_rsp_q   <= rsp;
    beat_value_q <= rsp_value;
  end

  hfs_acq_metric #(
      .CFG  (CFG),
      .RSP_T(RSP_T)
  ) u_metric (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (clear),
      .degree        (cycle_mode.degree),
      .eta           (8'd0),
      .floor_ratio   (8'd0),
      .path_ratio    (cfg.path_thr),
      .path_level    (level),
      .peak_level    ('0),
      .in_valid      (beat_valid_q),
      .in_rsp        (beat_rsp_q),
      .in_value      (beat_value_q),
      .out_valid     (power_valid),
      .out_rsp       (power_rsp),
      .out_value     (power_value),
      .out_power     (power),
      .out_pass_eta  (power_eta),
      .out_pass_floor(power_floor),
      .out_pass_path (power_pass),
      .out_pass_adapt(power_adapt)
  );

  // Lag pairs: every scan decision takes P(u - 1) + P(u) at the pair's upper lag u, so a path
  // between two lags counts with its whole power. Only lag -m pairs with nothing. At L = 255
  // a rank's first lag pairs with the last beat of the rank before. At L = 511 the lower lag
  // of a rank's first pair lies in the other chunk, so every rank request but the first near
  // rank starts one lag early, and that lead beat only supplies the lower power.
  localparam int unsigned PAIR_W = PEAK_POWER_W + 1;
  localparam int unsigned LIMIT_W = ENERGY_W + 8;

  logic [               1:0] rank;
  logic                      rank_open;
  logic                      rank_first;
  logic                      pair_first;
  logic                      lead_beat;
  logic                      rank_border;
  logic [  PEAK_POWER_W-1:0] power_before;
  logic [  PEAK_POWER_W-1:0] power_lower;
  logic [ECHO_FAR_SLOTS-1:0] held_upper;
  logic [ECHO_FAR_SLOTS-1:0] held_lower;

  assign power_lower = rank_open ? power_before : '0;
  assign lead_beat   = rank_first && cycle_two_chunks && (chunk || (rank != 2'd0));

  // A pair across a rank border always takes its upper lag, so a path between L - m - 1 and
  // L - m is published at L - m and no published delay lies below L - m
  assign rank_border = pair_first && !chunk && (rank != 2'd0);

  for (genvar f = 0; f < ECHO_FAR_SLOTS; f++) begin : g_held
    assign held_upper[f] = far_paths.valid[f] && (far_paths.delay[f] == LAG_W'(power_rsp.lag));
    assign held_lower[f] = far_paths.valid[f] && rank_open && !rank_border
        && (far_paths.delay[f] == LAG_W'(power_rsp.lag) - 1'b1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank       <= '0;
      rank_open  <= 1'b0;
      rank_first <= 1'b0;
      pair_first <= 1'b0;
    end else if (clear || head_taken) begin
      rank       <= '0;
      rank_open  <= 1'b0;
      rank_first <= 1'b1;
      pair_first <= 1'b1;
    end else if (power_valid) begin
      rank       <= rank + 2'(power_rsp.last);
      rank_open  <= !power_rsp.last || !cycle_two_chunks;
      rank_first <= power_rsp.last;
      pair_first <= power_rsp.last || (lead_beat && pair_first);
    end
  end

  always_ff @(posedge clk) begin
    if (power_valid) begin
      power_before <= power;
    end
  end

  logic                     pair_valid;
  logic        [       1:0] pair_rank;
  logic signed [ LAG_W-1:0] pair_lag;
  logic                     pair_last;
  logic        [PAIR_W-1:0] pair_power;
  logic                     pair_upper;
  logic                     pair_held_upper;
  logic                     pair_held_lower;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid <= 1'b0;
    end else begin
      pair_valid <= power_valid && !lead_beat && !clear;
    end
  end

  // Published delays are looked for in the far rank only
  always_ff @(posedge clk) begin
    pair_rank       <= rank;
    pair_lag        <= power_rsp.lag;
    pair_last       <= power_rsp.last;
    pair_power      <= PAIR_W'(power_lower) + PAIR_W'(power);
    pair_upper      <= rank_border || (power >= power_lower);
    pair_held_upper <= (rank == 2'd1) && (held_upper != '0);
    pair_held_lower <= (rank == 2'd1) && (held_lower != '0);
  end

  // Pair test against the head's level. A pair that holds a published delay passes at half
  // the level, so a marginal echo stays published instead of dropping out for one scan.
  logic [        7:0] path_thr_q;
  logic [LIMIT_W-1:0] path_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_thr_q <= '0;
      path_limit <= '0;
    end else begin
      path_thr_q <= cfg.path_thr;
      path_limit <= LIMIT_W'(path_thr_q) * LIMIT_W'(level);
    end
  end

  logic                     test_valid;
  logic        [       1:0] test_rank;
  logic signed [ LAG_W-1:0] test_lag;
  logic                     test_last;
  logic        [PAIR_W-1:0] test_power;
  logic signed [ LAG_W-1:0] test_delay;
  logic                     test_sticky;
  logic                     test_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_valid <= 1'b0;
    end else begin
      test_valid <= pair_valid && !clear;
    end
  end

  always_ff @(posedge clk) begin
    test_rank <= pair_rank;
    test_lag <= pair_lag;
    test_last <= pair_last;
    test_power <= pair_power;
    test_delay  <= (pair_held_upper || (!pair_held_lower && pair_upper)) ? pair_lag : pair_lag - 1'b1;
    test_sticky <= pair_held_upper || pair_held_lower;
    test_pass   <= ((LIMIT_W'(pair_power) << 8) >= path_limit)
        || ((pair_held_upper || pair_held_lower) && ((LIMIT_W'(pair_power) << 9) >= path_limit));
  end

  // Near rank, and at L = 255 the far rank for the third: the strongest passing pairs
  logic [LAG_W-1:0] partner;
  logic             offer;
  logic             far_offer;
  logic [SLOTS-1:0] near_holds;
  logic [SLOTS-1:0] far_holds;

  assign offer     = test_valid && (test_rank == 2'd0) && test_pass;
  assign far_offer = test_valid && (test_rank == 2'd1) && test_pass && cycle_three_ranks;
  assign partner   = LAG_W'(WIDE_W'(test_lag) + cycle_len);

  hfs_acq_echo_rank #(
      .SLOTS  (SLOTS),
      .POWER_W(PAIR_W)
  ) u_near_rank (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear || head_taken),
      .offer      (offer),
      .power      (test_power),
      .partner    (partner),
      .probe_lag  (LAG_W'(test_lag)),
      .probe_power(test_power),
      .holds      (near_holds)
  );

  hfs_acq_echo_rank #(
      .SLOTS  (SLOTS),
      .POWER_W(PAIR_W)
  ) u_far_rank (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear || head_taken),
      .offer      (far_offer),
      .power      (test_power),
      .partner    (partner),
      .probe_lag  (LAG_W'(test_lag)),
      .probe_power(test_power),
      .holds      (far_holds)
  );

  // Third rank: each pair against its far partner
  logic                     third_valid;
  logic                     third_last;
  logic signed [WIDE_W-1:0] third_delay;
  logic signed [WIDE_W-1:0] third_image_upper;
  logic                     third_pass;
  logic        [ SLOTS-1:0] third_far_holds;
  logic                     third_wins;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      third_valid <= 1'b0;
    end else begin
      third_valid <= test_valid && (test_rank == 2'd2) && !clear;
    end
  end

  always_ff @(posedge clk) begin
    third_last        <= test_last;
    third_delay       <= WIDE_W'(test_delay);
    third_image_upper <= WIDE_W'(test_lag) - cycle_len;
    third_pass        <= test_pass;
    third_far_holds   <= far_holds;
  end

  assign third_wins = third_valid && third_pass && (third_far_holds == '0);

  // Far rank: compare each pair with its near partner
  logic                     far_valid;
  logic                     far_last;
  logic signed [WIDE_W-1:0] far_delay;
  logic        [PAIR_W-1:0] far_power;
  logic                     far_sticky;
  logic                     far_pass;
  logic        [ SLOTS-1:0] far_near_wins;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_valid <= 1'b0;
    end else begin
      far_valid <= test_valid && (test_rank == 2'd1) && !clear;
    end
  end

  always_ff @(posedge clk) begin
    far_last      <= test_last;
    far_delay     <= WIDE_W'(test_delay);
    far_power     <= test_power;
    far_sticky    <= test_sticky;
    far_pass      <= test_pass;
    far_near_wins <= near_holds;
  end

  // Findings of the cycle
  logic                                        near_wins;
  logic                                        far_wins;
  logic                                        late_hit;
  logic                                        span_hit;
  logic signed [        WIDE_W-1:0]            path_delay;
  logic                                        publish;
  logic                                        found_any;
  logic signed [        WIDE_W-1:0]            found_first;
  logic signed [        WIDE_W-1:0]            found_last;
  logic                                        found_span;
  logic        [ECHO_FAR_SLOTS-1:0]            found_valid;
  logic        [ECHO_FAR_SLOTS-1:0][LAG_W-1:0] found_delay;
  logic        [ECHO_FAR_SLOTS-1:0]            found_span_late;

  assign near_wins = |far_near_wins;
  assign far_wins = far_pass && !near_wins;
  assign late_hit = far_wins && (far_delay <= cycle_head);
  assign span_hit = (late_hit && (far_delay > cycle_span_end))
      || (near_wins && (far_delay > cycle_late_end));
  assign path_delay = near_wins ? far_delay - cycle_len : far_delay;
  assign chunk_end = (far_valid && far_last && !cycle_three_ranks) || (third_valid && third_last);
  assign cycle_end = chunk || !cycle_two_chunks;

  // One pulse, one entry: late pairs in a row share the entry of the first, which takes the
  // delay of the strongest of them, or the published delay that one of them holds
  logic                      run_open;
  logic [ECHO_FAR_SLOTS-1:0] run_entry;
  logic [        PAIR_W-1:0] run_best;
  logic                      run_sticky;
  logic                      run_better;
  logic [ECHO_FAR_SLOTS-1:0] entry;

  assign run_better = !run_open
      || (far_sticky ? !run_sticky : (!run_sticky && (far_power > run_best)));
  assign entry = run_open ? run_entry : next_free();

  // A run goes on across the border of two chunks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_open <= 1'b0;
    end else if (clear || restart) begin
      run_open <= 1'b0;
    end else if (far_valid) begin
      run_open <= late_hit && (!far_last || !cycle_end);
    end
  end

  always_ff @(posedge clk) begin
    if (far_valid && late_hit && !run_open) begin
      run_entry <= next_free();
    end
    if (far_valid && late_hit && run_better) begin
      run_best   <= far_power;
      run_sticky <= far_sticky;
    end
  end

  // A third path's pre-amble shows L earlier in the far rank, where it may have passed as a
  // late path of its own, so that entry is dropped again
  logic [ECHO_FAR_SLOTS-1:0] third_image;

  for (genvar f = 0; f < ECHO_FAR_SLOTS; f++) begin : g_third_image
    assign third_image[f] = found_valid[f]
        && ((WIDE_W'(found_delay[f]) == third_image_upper)
        || (WIDE_W'(found_delay[f]) == third_image_upper - 1'b1));
  end

  // Results are published the cycle after the last pair, once it has been counted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      publish     <= 1'b0;
      found_any   <= 1'b0;
      found_span  <= 1'b0;
      found_valid <= '0;
      long_echo   <= 1'b0;
      span_echo   <= 1'b0;
      far_paths   <= '0;
    end else if (clear || (head_valid && !cfg.scan_enable)) begin
      publish     <= 1'b0;
      found_any   <= 1'b0;
      found_span  <= 1'b0;
      found_valid <= '0;
      long_echo   <= 1'b0;
      span_echo   <= 1'b0;
      far_paths   <= '0;
    end else begin
      publish <= chunk_end && cycle_end && cfg.scan_enable;
      if (publish) begin
        found_any       <= 1'b0;
        found_span      <= 1'b0;
        found_valid     <= '0;
        long_echo       <= found_any && (found_last - found_first > cycle_head);
        span_echo       <= found_span || ((found_valid & found_span_late) != '0);
        far_paths.valid <= found_valid;
        far_paths.delay <= found_delay;
      end else if (restart) begin
        found_any   <= 1'b0;
        found_span  <= 1'b0;
        found_valid <= '0;
      end else if (third_wins) begin
        found_any   <= 1'b1;
        found_valid <= found_valid & ~third_image;
      end else if (far_valid) begin
        if (near_wins || far_wins) begin
          found_any <= 1'b1;
        end
        // A late path keeps its own span bit, so it goes when the path leaves the list
        if (span_hit && !(late_hit && (entry != '0))) begin
          found_span <= 1'b1;
        end
        if (late_hit && !run_open) begin
          found_valid <= found_valid | next_free();
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (far_valid && (near_wins || far_wins)) begin
      if (!found_any || (path_delay < found_first)) begin
        found_first <= path_delay;
      end
      if (!found_any || (path_delay > found_last)) begin
        found_last <= path_delay;
      end
    end
    if (third_wins) begin
      if (!found_any || (third_delay < found_first)) begin
        found_first <= third_delay;
      end
      if (!found_any || (third_delay > found_last)) begin
        found_last <= third_delay;
      end
    end
    if (far_valid && late_hit && run_better) begin
      for (int f = 0; f < ECHO_FAR_SLOTS; f++) begin
        if (entry[f]) begin
          found_delay[f]     <= LAG_W'(far_delay);
          found_span_late[f] <= span_hit;
        end
      end
    end
  end

  // Settled: the first complete scan published no delay, or FAR_SETTLE later heads asked for
  // every delay published. One measurement of a far slot is only about 19 dB clean, and the
  // first delivered frames would carry that error in their estimate and PN removal.
  localparam int unsigned SETTLE_W = $clog2(FAR_SETTLE + 1);

  logic                settled_q;
  logic                settle_pending;
  logic [SETTLE_W-1:0] measure_heads;
  logic                measure_done;
  logic                head_counts;

  assign settled = !cfg.scan_enable || settled_q;
  assign measure_done = (state == SCAN_ASK_TRUE) && scan_ready
      && ((measure_left & (measure_left - 1'b1)) == '0);

  // A head counts once it has asked for its last published delay, at once when none is
  // published
  assign head_counts = (head_taken && (far_paths.valid == '0)) || measure_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q      <= 1'b0;
      settle_pending <= 1'b0;
      measure_heads  <= '0;
    end else if (clear || (head_valid && !cfg.scan_enable) || (head_taken && !geometry_same)) begin
      settled_q      <= 1'b0;
      settle_pending <= 1'b0;
      measure_heads  <= '0;
    end else begin
      if (publish && !settled_q && !settle_pending) begin
        settled_q      <= (found_valid == '0);
        settle_pending <= (found_valid != '0);
      end
      if (settle_pending && head_counts) begin
        measure_heads <= measure_heads + 1'b1;
        if (measure_heads == SETTLE_W'(FAR_SETTLE - 1)) begin
          settled_q      <= 1'b1;
          settle_pending <= 1'b0;
        end
      end
    end
  end

  function automatic logic [ECHO_FAR_SLOTS-1:0] next_free();
    logic [ECHO_FAR_SLOTS-1:0] pick = '0;
    for (int f = 0; f < ECHO_FAR_SLOTS; f++) begin
      if (!found_valid[f] && ((f == 0) || found_valid[f-1])) begin
        pick[f] = 1'b1;
      end
    end
    return pick;
  endfunction

`ifndef SYNTHESIS
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_valid && !scan_ready && !clear |=> scan_valid && $stable(
      scan_lag_first
  ) && $stable(
      scan_lags
  ))
  else $error("hfs_acq_echo request changed before it was taken");

  a_requests_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 3'(2 + ECHO_FAR_SLOTS))
  else $error("hfs_acq_echo more requests outstanding than one head asks");

  a_settled_after_scan :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      settled_q
  ) |-> $past(
      publish
  ) || $past(
      settle_pending
  ))
  else $error("hfs_acq_echo settled without a complete scan");

  // Runs of late pairs are at least one pair apart, so no two entries share a delay
  for (genvar f = 1; f < ECHO_FAR_SLOTS; f++) begin : g_distinct
    for (genvar g = 0; g < f; g++) begin : g_pair
      a_delays_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
          far_paths.valid[f] && far_paths.valid[g] |-> far_paths.delay[f] != far_paths.delay[g])
      else $error("hfs_acq_echo published one delay twice");
    end
  end

  a_lead_not_last :
  assert property (@(posedge clk) disable iff (!rst_n) power_valid && lead_beat |-> !power_rsp.last)
  else $error("hfs_acq_echo lead beat closed its rank");

  a_ready_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) scan_ready |-> scan_valid)
  else $error("hfs_acq_echo request taken while none was asked");
`endif

endmodule
