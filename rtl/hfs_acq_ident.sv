// Head-phase identification of hfs_acq for rotating heads.
//
// Every search window with a peak gets a fractional position in quarter
// symbols from the powers around the peak. When the previous window also had
// a peak, the slip between the two, with the drift seen so far removed, is
// rounded to whole symbols and looked up in the slip map. A reading that lies
// exactly halfway between two slips is refused. A unique entry gives the index
// of the later head, and the shift table then gives its start. A hit also gives
// the slip, which is the nominal distance of the two peaks less the frame.
module hfs_acq_ident
  import hfs_pkg::*;
#(
    parameter  int unsigned READ_LATENCY = TBL_RD_LAT,
    parameter  type         SLIP_RD_T    = hfs_slip_rd_t,
    parameter  type         SLIP_RSP_T   = hfs_slip_rsp_t,
    localparam int unsigned FRAME_W      = 13
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  logic        [      PN_LEN_W:0] seq_len,
    input  logic        [    HEAD_LEN_W:0] head_len,
    input  logic        [     FRAME_W-1:0] frame_len,
    input  logic                           window_close,
    input  logic                           window_found,
    input  logic        [   SYM_IDX_W-1:0] window_pos,
    input  logic        [PEAK_POWER_W-1:0] window_early,
    input  logic        [PEAK_POWER_W-1:0] window_power,
    input  logic        [PEAK_POWER_W-1:0] window_late,
    output logic                           lookup_start,
    output SLIP_RD_T                       slip_rd,
    input  SLIP_RSP_T                      slip_rsp,
    output logic                           tbl_active,
    output logic        [ PHASE_IDX_W-1:0] tbl_index,
    input  logic                           tbl_valid,
    input  logic        [    PN_LEN_W-1:0] tbl_shift,
    output logic                           done,
    output logic                           hit,
    output logic                           unique_hit,
    output logic        [ PHASE_IDX_W-1:0] index,
    output logic        [   SYM_IDX_W-1:0] head_t0,
    output logic        [PEAK_POWER_W-1:0] power,
    output logic signed [      PN_LEN_W:0] hit_slip
);

  localparam int unsigned WIDE_W = PEAK_POWER_W + 6;
  localparam int unsigned QUARTER_W = 14;
  localparam int unsigned DRIFT_W = 5;
  localparam int unsigned WAIT_W = $clog2(READ_LATENCY + 2);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SPLIT,
    ST_CURVE,
    ST_TRIPLE,
    ST_QUARTER,
    ST_MEASURE,
    ST_ROUND,
    ST_DIFF,
    ST_SLIP,
    ST_SHIFT,
    ST_START
  } ident_state_e;

  ident_state_e                    state;
  logic                            have_prev;
  logic                            paired;
  logic         [   SYM_IDX_W-1:0] pos;
  logic         [   SYM_IDX_W-1:0] prev_pos;
  logic         [PEAK_POWER_W-1:0] early;
  logic         [PEAK_POWER_W-1:0] late;
  logic signed  [      WIDE_W-1:0] slope;
  logic signed  [      WIDE_W-1:0] curve;
  logic signed  [      WIDE_W-1:0] curve3;
  logic         [      WIDE_W-1:0] slope4;
  logic                            slope_negative;
  logic signed  [             2:0] quarter;
  logic signed  [             2:0] prev_quarter;
  logic signed  [   SYM_IDX_W-1:0] raw;
  logic                            raw_near;
  logic signed  [   QUARTER_W-1:0] measured;
  logic signed  [   QUARTER_W-1:0] slip;
  logic signed  [     DRIFT_W-1:0] drift;
  logic                            slip_near;
  logic                            on_edge;
  logic                            slip_found;
  logic         [      WAIT_W-1:0] wait_count;
  logic         [      PN_LEN_W:0] base_offset;
  logic signed  [    PN_LEN_W+1:0] peak_offset;
  logic signed  [    PN_LEN_W+1:0] early_offset;

  assign lookup_start = window_close && window_found && have_prev;
  assign tbl_active   = (state == ST_SHIFT) || (state == ST_START);
  assign base_offset  = (tbl_shift == '0) ? '0 : seq_len - (PN_LEN_W + 1)'(tbl_shift);
  assign early_offset = $signed({1'b0, base_offset}) - $signed({1'b0, seq_len});

  // Drift-removed reading plus one half, and its residual after rounding, clamped to
  // the drift range
  logic signed [QUARTER_W-1:0] rounding;
  logic signed [QUARTER_W-1:0] residual;
  logic signed [  DRIFT_W-1:0] residual_clamped;

  assign rounding = measured - QUARTER_W'(drift) + QUARTER_W'(2);
  assign residual = measured - (slip <<< 2);
  assign residual_clamped = (residual > QUARTER_W'(7)) ? DRIFT_W'(7)
      : (residual < -QUARTER_W'(8)) ? -DRIFT_W'(8) : DRIFT_W'(residual);
  assign slip_found = slip_near && slip_rsp.hit && !on_edge;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= ST_IDLE;
      have_prev      <= 1'b0;
      paired         <= 1'b0;
      pos            <= '0;
      prev_pos       <= '0;
      early          <= '0;
      late           <= '0;
      power          <= '0;
      slope          <= '0;
      curve          <= '0;
      curve3         <= '0;
      slope4         <= '0;
      slope_negative <= 1'b0;
      quarter        <= '0;
      prev_quarter   <= '0;
      raw            <= '0;
      raw_near       <= 1'b0;
      measured       <= '0;
      slip           <= '0;
      drift          <= '0;
      slip_near      <= 1'b0;
      on_edge        <= 1'b0;
      wait_count     <= '0;
      slip_rd        <= '0;
      tbl_index      <= '0;
      done           <= 1'b0;
      hit            <= 1'b0;
      unique_hit     <= 1'b0;
      index          <= '0;
      head_t0        <= '0;
      peak_offset    <= '0;
      hit_slip       <= '0;
    end else if (clear) begin
      state     <= ST_IDLE;
      have_prev <= 1'b0;
      drift     <= '0;
      done      <= 1'b0;
    end else begin
      done <= 1'b0;

      case (state)
        // Capture at the window close
        ST_IDLE: begin
          if (window_close && window_found) begin
            state  <= ST_SPLIT;
            paired <= have_prev;
            pos    <= window_pos;
            early  <= window_early;
            power  <= window_power;
            late   <= window_late;
            raw    <= $signed(window_pos - prev_pos);
          end else if (window_close) begin
            have_prev <= 1'b0;
          end
        end

        // Fractional position, quarter symbols
        ST_SPLIT: begin
          slope <= $signed({6'b0, late}) - $signed({6'b0, early});
          curve <= $signed({5'b0, power, 1'b0}) - $signed({6'b0, early});
          raw   <= raw - SYM_IDX_W'(frame_len);
          state <= ST_CURVE;
        end
        ST_CURVE: begin
          curve <= curve - $signed({6'b0, late});
          slope4 <= WIDE_W'((slope < 0) ? -slope : slope) << 2;
          slope_negative <= (slope < 0);
          raw_near <= (raw <= $signed(
              SYM_IDX_W'(seq_len)
          )) && (raw >= -$signed(
              SYM_IDX_W'(seq_len)
          ));
          state <= ST_TRIPLE;
        end
        ST_TRIPLE: begin
          curve3  <= curve + (curve <<< 1);
          quarter <= ($signed(slope4) >= curve) ? 3'sd1 : 3'sd0;
          state   <= ST_QUARTER;
        end
        ST_QUARTER: begin
          if (slope4 == '0) begin
            quarter <= '0;
          end else if (slope_negative) begin
            quarter <= -(quarter + (($signed(slope4) >= curve3) ? 3'sd1 : 3'sd0));
          end else begin
            quarter <= quarter + (($signed(slope4) >= curve3) ? 3'sd1 : 3'sd0);
          end
          state <= ST_MEASURE;
        end

        // Slip in quarters, drift removed, rounded to symbols
        ST_MEASURE: begin
          have_prev    <= 1'b1;
          prev_pos     <= pos;
          prev_quarter <= quarter;
          measured     <= (QUARTER_W'(raw) <<< 2) + QUARTER_W'(quarter) - QUARTER_W'(prev_quarter);
          state        <= (paired && raw_near) ? ST_ROUND : ST_IDLE;
          if (paired && !raw_near) begin
            done       <= 1'b1;
            hit        <= 1'b0;
            unique_hit <= 1'b0;
          end
        end
        ST_ROUND: begin
          slip    <= rounding >>> 2;
          on_edge <= (rounding[1:0] == 2'b00);
          state   <= ST_DIFF;
        end
        ST_DIFF: begin
          slip_near <= (slip < $signed(
              QUARTER_W'(seq_len)
          )) && (slip > -$signed(
              QUARTER_W'(seq_len)
          ));
          slip_rd.diff <= (slip <= 0) ? PN_LEN_W'(-slip) : PN_LEN_W'(QUARTER_W'(seq_len) - slip);
          wait_count <= '0;
          state <= ST_SLIP;
        end

        // Slip-map answer after its read latency. A reading on the rounding edge fits
        // the slips either side equally well, and with a table whose neighbouring
        // differences are one apart both can be valid entries, so it fails at once and
        // keeps its drift. A miss with a drift is looked up once more without it,
        // because a timing step before lock can leave a drift that would spoil every
        // later pair.
        ST_SLIP: begin
          if (wait_count >= WAIT_W'(READ_LATENCY)) begin
            hit        <= slip_found;
            unique_hit <= slip_found && !slip_rsp.ambiguous;
            index      <= slip_rsp.index;
            tbl_index  <= slip_rsp.index;
            if (slip_found) begin
              drift    <= residual_clamped;
              hit_slip <= (PN_LEN_W + 1)'(slip);
            end
            if (slip_found && !slip_rsp.ambiguous) begin
              state <= ST_SHIFT;
            end else if (!slip_found && !on_edge && (drift != '0)) begin
              drift <= '0;
              state <= ST_ROUND;
            end else begin
              done  <= 1'b1;
              state <= ST_IDLE;
            end
          end else begin
            wait_count <= wait_count + 1'b1;
          end
        end

        // Start of the identified head from its shift. The base-sequence peak lies
        // (L - s) mod L after the head start, or L earlier when that window overlaps
        // more of the head.
        ST_SHIFT: begin
          if (tbl_valid) begin
            peak_offset <= ((HEAD_LEN_W + 1)'(base_offset) << 1 > head_len) ? early_offset
                : $signed(
                {1'b0, base_offset}
            );
            state <= ST_START;
          end
        end
        ST_START: begin
          head_t0 <= pos - SYM_IDX_W'(peak_offset);
          done    <= 1'b1;
          state   <= ST_IDLE;
        end

        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  a_one_lookup :
  assert property (@(posedge clk) disable iff (!rst_n || clear) window_close |-> (state == ST_IDLE))
  else $error("hfs_acq_ident window closed during a lookup");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done)
  else $error("hfs_acq_ident result longer than one cycle");
`endif

endmodule
