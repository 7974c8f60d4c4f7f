// Long-echo scan of the locked state.
//
// Per locked head we ask the correlator for two linear correlations of the
// head's own PN section: one chunk of the circular lag range and the same chunk
// moved by L. A path shows in full at its true lag and only in part at the lag
// L away, so of every pair above the path threshold the stronger one is the
// path. The circular range is covered in one or two heads, after which the
// paths found beyond the clean span or beyond G, and the true delays of the
// paths past L - m, are published until the next complete scan.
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
    output hfs_echo_far_t                    far_paths
);

  localparam int unsigned SLOTS = 8;
  localparam int unsigned CHUNK_LAGS = 11 * CORR_LANES;
  localparam int unsigned WIDE_W = LAG_W + 1;

  typedef enum logic [1:0] {
    SCAN_IDLE,
    SCAN_ASK_NEAR,
    SCAN_ASK_FAR,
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

  assign seq_len = (cfg.mode.degree == PN_DEG_W'(8)) ? 10'd255 : 10'd511;
  assign head_len = (HEAD_LEN_W + 1)'(cfg.mode.pre_len) + (HEAD_LEN_W + 1)'(seq_len)
      + (HEAD_LEN_W + 1)'(cfg.mode.post_len);
  assign geometry_same = (cfg.mode == cycle_mode) && (cfg.margin == cycle_margin);

  // Scan sequence
  scan_state_e              state;
  logic                     chunk;
  logic                     cir_seen;
  logic        [       1:0] outstanding;
  logic signed [WIDE_W-1:0] near_first;
  logic        [ LAG_W-1:0] near_lags;
  logic                     head_taken;
  logic                     chunk_end;
  logic                     cycle_end;
  logic                     restart;

  assign head_taken = head_valid && (state == SCAN_IDLE) && cfg.scan_enable;
  assign restart = head_taken && (!geometry_same || !chunk);
  assign scan_valid = (state == SCAN_ASK_NEAR) || (state == SCAN_ASK_FAR);
  assign scan_lags = near_lags;
  assign scan_lag_first = (state == SCAN_ASK_FAR) ? LAG_W'(near_first + cycle_len)
      : LAG_W'(near_first);
  assign rsp_taken = rsp_valid && (rsp.pass == HFS_PASS_TRACK) && cir_seen && (outstanding != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state            <= SCAN_IDLE;
      chunk            <= 1'b0;
      cir_seen         <= 1'b0;
      outstanding      <= '0;
      cycle_mode       <= '0;
      cycle_margin     <= '0;
      cycle_len        <= '0;
      cycle_head       <= '0;
      cycle_span_end   <= '0;
      cycle_late_end   <= '0;
      cycle_two_chunks <= 1'b0;
      near_first       <= '0;
      near_lags        <= '0;
    end else if (clear) begin
      state       <= SCAN_IDLE;
      chunk       <= 1'b0;
      cir_seen    <= 1'b0;
      outstanding <= '0;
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
        near_first <= -WIDE_W'(cfg.margin);
        near_lags <= (seq_len > (PN_LEN_W + 1)'(CHUNK_LAGS)) ? LAG_W'(CHUNK_LAGS) : LAG_W'(seq_len);
      end else if (head_taken) begin
        near_first <= -WIDE_W'(cycle_margin) + WIDE_W'(CHUNK_LAGS);
        near_lags  <= LAG_W'(cycle_len) - LAG_W'(CHUNK_LAGS);
      end

      case (state)
        SCAN_IDLE: begin
          if (head_valid && !cfg.scan_enable) begin
            chunk <= 1'b0;
          end
          if (head_taken) begin
            state    <= SCAN_ASK_NEAR;
            cir_seen <= 1'b0;
          end
        end
        SCAN_ASK_NEAR: begin
          if (scan_ready) begin
            state <= SCAN_ASK_FAR;
          end
        end
        SCAN_ASK_FAR: begin
          if (scan_ready) begin
            state <= SCAN_WAIT;
          end
        end
        SCAN_WAIT: begin
          if (chunk_end) begin
            state <= SCAN_IDLE;
            chunk <= !cycle_end && cfg.scan_enable;
          end
        end
        default: begin
          state <= SCAN_IDLE;
        end
      endcase

      // The scan's beats follow the head's CIR pass, which is issued first
      if (rsp_valid && (rsp.pass == HFS_PASS_CIR) && rsp.last && (state != SCAN_IDLE)) begin
        cir_seen <= 1'b1;
      end
      outstanding <= outstanding + 2'(scan_valid && scan_ready) - 2'(rsp_taken && rsp.last);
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
      .in_valid      (rsp_taken),
      .in_rsp        (rsp),
      .in_value      (rsp_value),
      .out_valid     (power_valid),
      .out_rsp       (power_rsp),
      .out_value     (power_value),
      .out_power     (power),
      .out_pass_eta  (power_eta),
      .out_pass_floor(power_floor),
      .out_pass_path (power_pass),
      .out_pass_adapt(power_adapt)
  );

  // Near rank: the strongest passing lags, each kept with its partner lag
  logic                               far_rank;
  logic [SLOTS-1:0]                   slot_valid;
  logic [SLOTS-1:0][       LAG_W-1:0] slot_partner;
  logic [SLOTS-1:0][PEAK_POWER_W-1:0] slot_power;
  logic [SLOTS-1:0]                   slot_stays;
  logic [LAG_W-1:0]                   partner;
  logic                               offer;

  assign offer   = power_valid && !far_rank && power_pass;
  assign partner = LAG_W'(WIDE_W'(power_rsp.lag) + cycle_len);

  for (genvar s = 0; s < SLOTS; s++) begin : g_stays
    assign slot_stays[s] = slot_valid[s] && (slot_power[s] >= power);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_rank   <= 1'b0;
      slot_valid <= '0;
    end else if (clear || head_taken) begin
      far_rank   <= 1'b0;
      slot_valid <= '0;
    end else begin
      if (power_valid && power_rsp.last) begin
        far_rank <= !far_rank;
      end
      if (offer) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (!slot_stays[s]) begin
            slot_valid[s] <= (s == 0) ? 1'b1 : (slot_stays[s-1] || slot_valid[s-1]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (offer) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (!slot_stays[s]) begin
          if ((s == 0) || slot_stays[s-1]) begin
            slot_power[s]   <= power;
            slot_partner[s] <= partner;
          end else begin
            slot_power[s]   <= slot_power[s-1];
            slot_partner[s] <= slot_partner[s-1];
          end
        end
      end
    end
  end

  // Far rank: compare each beat with its near partner
  logic                    pair_valid;
  logic                    pair_last;
  logic signed [LAG_W-1:0] pair_lag;
  logic                    pair_pass;
  logic        [SLOTS-1:0] pair_near_wins;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid <= 1'b0;
    end else begin
      pair_valid <= power_valid && far_rank && !clear;
    end
  end

  always_ff @(posedge clk) begin
    pair_last <= power_rsp.last;
    pair_lag  <= power_rsp.lag;
    pair_pass <= power_pass;
    for (int s = 0; s < SLOTS; s++) begin
      pair_near_wins[s] <= slot_valid[s] && (slot_partner[s] == LAG_W'(power_rsp.lag))
          && (slot_power[s] >= power);
    end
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

  assign near_wins = |pair_near_wins;
  assign far_wins = pair_pass && !near_wins;
  assign late_hit = far_wins && (WIDE_W'(pair_lag) <= cycle_head);
  assign span_hit = (late_hit && (WIDE_W'(pair_lag) > cycle_span_end))
      || (near_wins && (WIDE_W'(pair_lag) > cycle_late_end));
  assign path_delay = near_wins ? WIDE_W'(pair_lag) - cycle_len : WIDE_W'(pair_lag);
  assign chunk_end = pair_valid && pair_last;
  assign cycle_end = chunk || !cycle_two_chunks;

  // Results are published the cycle after the last beat, once it has been counted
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
        span_echo       <= found_span;
        far_paths.valid <= found_valid;
        far_paths.delay <= found_delay;
      end else if (restart) begin
        found_any   <= 1'b0;
        found_span  <= 1'b0;
        found_valid <= '0;
      end else if (pair_valid) begin
        if (near_wins || far_wins) begin
          found_any <= 1'b1;
        end
        if (span_hit) begin
          found_span <= 1'b1;
        end
        if (late_hit) begin
          found_valid <= found_valid | next_free();
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pair_valid && (near_wins || far_wins)) begin
      if (!found_any || (path_delay < found_first)) begin
        found_first <= path_delay;
      end
      if (!found_any || (path_delay > found_last)) begin
        found_last <= path_delay;
      end
    end
    if (pair_valid && late_hit) begin
      for (int f = 0; f < ECHO_FAR_SLOTS; f++) begin
        if (next_free() [f]) begin
          found_delay[f] <= pair_lag;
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

  a_two_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 2'd2)
  else $error("hfs_acq_echo more than two scan requests outstanding");

  a_ready_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) scan_ready |-> scan_valid)
  else $error("hfs_acq_echo request taken while none was asked");
`endif

endmodule
