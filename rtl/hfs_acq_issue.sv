// Correlator request issue of hfs_acq.
//
// Before lock we offer frame-length runs of 24-lag windows from the first symbol of
// the state. Once a head is confirmed we offer its tracking request, two single-lag
// alias windows, its CIR request and the long-echo scan in that order, and the head
// whose confirmation completes the lock gets its alias windows right after the lock.
// An offered request is held until the correlator takes it or the state changes.
module hfs_acq_issue
  import hfs_pkg::*;
#(
    parameter  type         REQ_T        = hfs_corr_req_t,
    parameter  int unsigned READ_LATENCY = TBL_RD_LAT,
    localparam int unsigned FRAME_W      = 13
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  hfs_acq_cfg_t                     cfg,
    input  hfs_acq_state_e                   state,
    input  hfs_acq_state_e                   state_next,
    input  logic                             state_change,
    input  logic                             searching,
    input  logic                             trk_done,
    input  logic                             wrap_step,
    input  logic                             wrap_restart,
    input  logic                             window_close,
    input  logic                             confirm_hit,
    input  logic                             frame_due,
    input  logic           [  SYM_IDX_W-1:0] start_idx,
    input  logic           [    FRAME_W-1:0] frame_len,
    input  logic           [     PN_LEN_W:0] seq_len,
    input  logic           [   HEAD_LEN_W:0] head_len,
    input  logic           [     PN_LEN_W:0] base_offset,
    input  logic           [            3:0] avg_windows,
    input  logic           [PHASE_IDX_W-1:0] phase,
    input  logic           [  SYM_IDX_W-1:0] head_t0,
    input  logic           [  SYM_IDX_W-1:0] alias_origin,
    input  logic                             alias_check_open,
    input  logic           [FRAME_IDX_W-1:0] frame,
    input  logic                             ident_tbl_active,
    input  logic           [PHASE_IDX_W-1:0] ident_tbl_index,
    output hfs_tbl_rd_t                      tbl_rd,
    input  logic           [ PN_MAX_DEG-1:0] tbl_state,
    output logic                             tbl_valid,
    input  logic                             echo_scan_valid,
    output logic                             echo_scan_ready,
    input  logic signed    [      LAG_W-1:0] echo_lag_first,
    input  logic           [      LAG_W-1:0] echo_lags,
    output logic                             corr_req_valid,
    input  logic                             corr_req_ready,
    output REQ_T                             corr_req,
    output logic                             alias_report,
    output logic           [  SYM_IDX_W-1:0] alias_t0,
    output logic           [     PN_LEN_W:0] alias_offset,
    output logic                             alias_early,
    output logic           [   HEAD_LEN_W:0] alias_early_span,
    output logic           [   HEAD_LEN_W:0] alias_late_span
);

  localparam int unsigned SEARCH_LAGS = CORR_LANES;

  typedef enum logic [1:0] {
    ISSUE_NONE,
    ISSUE_WINDOWS,
    ISSUE_TRACK,
    ISSUE_HEAD
  } issue_e;

  // The request fields taken from the configuration are registered, so no path runs
  // from the configuration inputs to the request port in one cycle. They follow a
  // commit one cycle late, long before the next head or window needs them.
  logic [  AMBLE_W:0] cir_offset;
  logic [AMBLE_W-1:0] track_offset;
  logic [  LAG_W-1:0] track_lags;
  logic [  LAG_W-1:0] track_early;
  logic [  LAG_W-1:0] cir_early;
  logic [DELAY_W-1:0] first_delay;
  logic [DELAY_W-1:0] second_delay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cir_offset   <= '0;
      track_offset <= '0;
      track_lags   <= '0;
      track_early  <= '0;
      cir_early    <= '0;
      first_delay  <= '0;
      second_delay <= '0;
    end else begin
      cir_offset <= (AMBLE_W + 1)'(cfg.mode.pre_len) + (AMBLE_W + 1)'(cfg.mode.post_len)
          - (AMBLE_W + 1)'(cfg.margin);
      track_offset <= cfg.mode.pre_len;
      track_lags <= LAG_W'(cfg.bsw) + LAG_W'(cfg.fsw) + 1'b1;
      track_early <= -LAG_W'(cfg.bsw);
      cir_early <= -LAG_W'(cfg.margin);
      first_delay <= cfg.coarse_d1;
      second_delay <= cfg.coarse_d2;
    end
  end

  // Table reads
  logic [PHASE_IDX_W-1:0] tbl_history[READ_LATENCY+1];

  assign tbl_rd.index = ident_tbl_active ? ident_tbl_index : searching ? '0 : phase;

  // The table answers READ_LATENCY cycles after its address, so an answer counts
  // only once the address has been held that long.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_history <= '{default: '0};
    end else begin
      tbl_history[0] <= tbl_rd.index;
      for (int j = 1; j <= READ_LATENCY; j++) begin
        tbl_history[j] <= tbl_history[j-1];
      end
    end
  end

  always_comb begin
    tbl_valid = 1'b1;
    for (int j = 0; j < READ_LATENCY; j++) begin
      if (tbl_history[j] != tbl_rd.index) begin
        tbl_valid = 1'b0;
      end
    end
  end

  // Frame-rate alias windows of the present head, registered once the table answer is
  // in. The base-sequence window at t0 + b lies wholly in the head. The window L
  // earlier repeats its first b chips, and the one L later its last G - L - b chips (at
  // most L). We use the side with the longer repeat, when it has at least 32 chips. Its
  // span is L plus the repeat, twice the distance between the centres of the repeated
  // parts. Both sides would give reports of unequal spans, and hfs_trk scales the summed
  // phase by the span of the last report only.
  localparam int unsigned ALIAS_MIN_REPEAT = 32;

  logic [   PN_LEN_W:0] base_q;
  logic [ HEAD_LEN_W:0] late_room;
  logic [ HEAD_LEN_W:0] late_repeat;
  logic [ HEAD_LEN_W:0] late_used;
  logic                 early_longer;
  logic                 alias_late;
  logic                 tbl_settled;
  logic                 alias_settled;
  logic                 alias_settled_base;
  logic                 alias_settled_side;
  logic                 alias_ready;

  // From the lock until the first frame event the windows belong to the confirmed head.
  // Its table answer was read during confirmation, and the registers keep it while the
  // table address already moves on to the next head.
  logic                 confirm_head;

  // With the alias exit rule on, every locked head is measured, and only the heads of the
  // alias check report to hfs_trk.
  logic                 alias_watch;

  // The base window start is registered once more, so the request address takes one add
  logic [SYM_IDX_W-1:0] alias_base;

  // No late repeat at all when the base window starts beyond G - L. The table answer is
  // registered first, because its port leaves too little of the cycle for the side choice.
  assign late_room = head_len - (HEAD_LEN_W + 1)'(seq_len);
  assign late_repeat = ((HEAD_LEN_W + 1)'(base_q) >= late_room) ? '0
      : late_room - (HEAD_LEN_W + 1)'(base_q);
  assign late_used = (late_repeat > (HEAD_LEN_W + 1)'(seq_len)) ? (HEAD_LEN_W + 1)'(seq_len)
      : late_repeat;
  assign early_longer = (HEAD_LEN_W + 1)'(base_q) > late_used;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_settled        <= 1'b0;
      alias_settled      <= 1'b0;
      alias_watch        <= 1'b0;
      alias_settled_base <= 1'b0;
      alias_settled_side <= 1'b0;
      base_q             <= '0;
      confirm_head       <= 1'b0;
      alias_t0           <= '0;
      alias_base         <= '0;
      alias_offset       <= '0;
      alias_early        <= 1'b0;
      alias_late         <= 1'b0;
      alias_early_span   <= '0;
      alias_late_span    <= '0;
    end else begin
      tbl_settled <= tbl_valid;
      if (state_change) begin
        confirm_head <= (state_next == HFS_ACQ_LOCKED);
      end else if (frame_due) begin
        confirm_head <= 1'b0;
      end
      alias_settled <= (confirm_head || (tbl_valid && tbl_settled)) && !frame_due && !state_change;
      alias_settled_base <= alias_settled && !frame_due && !state_change;
      alias_settled_side <= alias_settled_base && !frame_due && !state_change;
      base_q <= base_offset;
      alias_watch <= (cfg.alias_exit != '0);
      alias_t0 <= alias_origin;
      alias_base <= alias_t0 + SYM_IDX_W'(alias_offset);
      if (!confirm_head) begin
        alias_offset     <= base_q;
        alias_early      <= early_longer && (base_q >= (PN_LEN_W + 1)'(ALIAS_MIN_REPEAT));
        alias_late       <= !early_longer && (late_used >= (HEAD_LEN_W + 1)'(ALIAS_MIN_REPEAT));
        alias_early_span <= (HEAD_LEN_W + 1)'(seq_len) + (HEAD_LEN_W + 1)'(base_q);
        alias_late_span  <= (HEAD_LEN_W + 1)'(seq_len) + late_used;
      end
    end
  end

  assign alias_ready = alias_settled_side && (confirm_head || (tbl_valid && tbl_settled));

  // Request issue
  issue_e                 issue_mode;
  logic   [SYM_IDX_W-1:0] issue_first;
  logic   [  FRAME_W-1:0] issue_left;
  logic   [          3:0] issue_windows;
  logic                   issue_track;
  logic                   issue_cir;
  logic                   issue_alias_early;
  logic                   issue_alias_head;
  logic                   issue_alias_late;
  logic                   alias_pending;
  logic                   pick_early;
  logic                   pick_head;
  logic                   pick_late;
  logic                   req_fire;

  // Alias windows go out in symbol order, and a head with neither side usable skips all
  assign alias_pending = issue_alias_early || issue_alias_head || issue_alias_late;
  assign pick_early = issue_alias_early && alias_early;
  assign pick_head = !pick_early && issue_alias_head && (alias_early || alias_late);
  assign pick_late = !issue_alias_early && !issue_alias_head && issue_alias_late && alias_late;

  assign req_fire = corr_req_valid && corr_req_ready;
  assign echo_scan_ready = req_fire && (issue_mode == ISSUE_HEAD) && !issue_track && !issue_cir
      && !alias_pending;

  // A request that waits for the correlator is held as it was offered, because a
  // commit or the next head may change its fields or its table answer underneath.
  REQ_T req_next;
  REQ_T req_hold;
  logic req_next_valid;
  logic req_held;

  always_comb begin
    req_next       = '0;
    req_next.first = issue_first;
    req_next.phase = phase;
    req_next.state = tbl_state;
    req_next.frame = frame;
    req_next.delay = (state == HFS_ACQ_COARSE2) ? second_delay : first_delay;
    req_next_valid = 1'b0;

    case (issue_mode)
      ISSUE_WINDOWS: begin
        req_next.pass = searching ? HFS_PASS_SEARCH : HFS_PASS_COARSE;
        req_next.lag_first = '0;
        req_next.lags = (issue_left > FRAME_W'(SEARCH_LAGS)) ? LAG_W'(SEARCH_LAGS)
            : LAG_W'(issue_left);
        // Windows correlate against the base sequence and never read the table, so
        // the lookups of the identification may move the table address under them.
        req_next.state = '0;
        req_next_valid = !state_change;
      end
      ISSUE_TRACK, ISSUE_HEAD: begin
        if (issue_track) begin
          req_next.pass      = HFS_PASS_TRACK;
          req_next.first     = head_t0 + SYM_IDX_W'(track_offset);
          req_next.lag_first = track_early;
          req_next.lags      = track_lags;
        end else if (alias_pending) begin
          // The alias windows go ahead of the CIR request, whose last block waits for
          // samples past an early-side pair. Behind it the alias report would miss its
          // update deadline in hfs_trk.
          req_next.pass      = HFS_PASS_SEARCH;
          req_next.first     = alias_base;
          req_next.lag_first = '0;
          req_next.lags      = LAG_W'(1);
          if (pick_early) begin
            req_next.first = alias_base - SYM_IDX_W'(seq_len);
          end else if (pick_late) begin
            req_next.first = alias_base + SYM_IDX_W'(seq_len);
          end
        end else if (issue_cir) begin
          req_next.pass      = HFS_PASS_CIR;
          req_next.first     = head_t0 + SYM_IDX_W'(cir_offset);
          req_next.lag_first = cir_early;
          req_next.lags      = LAG_W'(seq_len);
        end else begin
          req_next.pass      = HFS_PASS_TRACK;
          req_next.first     = head_t0 + SYM_IDX_W'(track_offset);
          req_next.lag_first = echo_lag_first;
          req_next.lags      = echo_lags;
        end
        // A scan request waits behind every alias window, even one whose place is still
        // settling, because the mux above would offer that window at a stale place.
        req_next_valid = (issue_track || (!alias_pending && issue_cir)
            || (alias_pending && alias_ready && (pick_early || pick_head || pick_late))
            || (!alias_pending && echo_scan_valid && (issue_mode == ISSUE_HEAD))) && !state_change
            && tbl_valid;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_held <= 1'b0;
      req_hold <= '0;
    end else if (state_change || req_fire) begin
      req_held <= 1'b0;
    end else if (corr_req_valid && !req_held) begin
      req_held <= 1'b1;
      req_hold <= req_next;
    end
  end

  assign corr_req       = req_held ? req_hold : req_next;
  assign corr_req_valid = (req_held || req_next_valid) && !state_change;

  // Issue state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_mode        <= ISSUE_NONE;
      issue_first       <= '0;
      issue_track       <= 1'b0;
      issue_cir         <= 1'b0;
      issue_alias_early <= 1'b0;
      issue_alias_head  <= 1'b0;
      issue_alias_late  <= 1'b0;
      alias_report      <= 1'b0;
      issue_left        <= '0;
      issue_windows     <= '0;
    end else begin
      // Request handshakes
      if (req_fire) begin
        if (issue_mode == ISSUE_WINDOWS) begin
          if (issue_left <= FRAME_W'(SEARCH_LAGS)) begin
            issue_left    <= frame_len;
            issue_windows <= issue_windows + 1'b1;
            if (!searching && (issue_windows + 1'b1 >= avg_windows)) begin
              issue_mode <= ISSUE_NONE;
            end
          end else begin
            issue_left <= issue_left - FRAME_W'(SEARCH_LAGS);
          end
          issue_first <= issue_first + SYM_IDX_W'(corr_req.lags);
        end else if (issue_track) begin
          issue_track <= 1'b0;
        end else if (pick_early) begin
          issue_alias_early <= 1'b0;
        end else if (pick_head) begin
          issue_alias_head <= 1'b0;
        end else if (pick_late) begin
          issue_alias_late <= 1'b0;
        end else if (issue_cir) begin
          issue_cir <= 1'b0;
        end
      end

      // Work of the present state
      case (state)
        HFS_ACQ_SEARCH, HFS_ACQ_IDENT: begin
          if (trk_done && wrap_step) begin
            issue_mode  <= ISSUE_WINDOWS;
            issue_first <= start_idx;
            issue_left  <= frame_len;
          end
        end

        HFS_ACQ_CONFIRM: begin
          if (window_close && confirm_hit) begin
            issue_track <= 1'b1;
          end
        end

        HFS_ACQ_LOCKED: begin
          if (frame_due) begin
            issue_track  <= 1'b1;
            issue_cir    <= 1'b1;
            alias_report <= alias_check_open;
            if (alias_check_open || alias_watch) begin
              issue_alias_early <= 1'b1;
              issue_alias_head  <= 1'b1;
              issue_alias_late  <= 1'b1;
            end
          end

          // Sides that repeat too few chips are dropped once the table answer is in
          if (alias_ready && !frame_due) begin
            if (!alias_early) begin
              issue_alias_early <= 1'b0;
            end
            if (!alias_late) begin
              issue_alias_late <= 1'b0;
            end
            if (!alias_early && !alias_late) begin
              issue_alias_head <= 1'b0;
            end
          end
        end

        default: begin
        end
      endcase

      // Entry into the next state, or a restart of the present one
      if (state_change) begin
        issue_track       <= 1'b0;
        issue_cir         <= 1'b0;
        issue_alias_early <= 1'b0;
        issue_alias_head  <= 1'b0;
        issue_alias_late  <= 1'b0;
        issue_left        <= frame_len;
        issue_windows     <= '0;
        issue_first       <= start_idx;
        issue_mode        <= ISSUE_NONE;
        case (state_next)
          HFS_ACQ_COARSE1, HFS_ACQ_COARSE2: begin
            issue_mode <= ISSUE_WINDOWS;
          end
          HFS_ACQ_SEARCH: begin
            if (!wrap_restart) begin
              issue_mode <= ISSUE_WINDOWS;
            end
          end
          HFS_ACQ_CONFIRM: begin
            issue_mode  <= ISSUE_TRACK;
            issue_track <= 1'b1;
          end
          HFS_ACQ_LOCKED: begin
            issue_mode   <= ISSUE_HEAD;
            alias_report <= (cfg.alias_heads != '0);
            if ((cfg.alias_heads != '0) || alias_watch) begin
              issue_alias_early <= 1'b1;
              issue_alias_head  <= 1'b1;
              issue_alias_late  <= 1'b1;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || state_change)
      corr_req_valid && !corr_req_ready |=> corr_req_valid && $stable(
      corr_req
  ))
  else $error("hfs_acq request changed while waiting");

  a_alias_place_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_next_valid && (issue_mode == ISSUE_HEAD) && !issue_track && alias_pending |-> alias_ready)
  else $error("hfs_acq alias window offered before its place was settled");
`endif

endmodule
