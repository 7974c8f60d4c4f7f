// Window and tracking-window peaks of hfs_acq.
//
// Sliding windows (coarse and search beats) keep their strongest candidate
// with its neighbours' powers. Tracking windows keep the strongest lag with
// its neighbours, the earliest path and the values around the reference lag,
// which read 0 where they fall outside the window.
// The early and late values are the half-symbol correlations either side of
// the lag, the early one from the lag's own beat and the late one from the
// next. The close pulse comes two cycles after the last beat, so that the
// decisions in hfs_acq find their operands registered.
module hfs_acq_peak
  import hfs_pkg::*;
#(
    parameter  hfs_cfg_t    CFG     = HFS_CFG_BUILD,
    parameter  type         RSP_T   = hfs_corr_rsp_t,
    localparam int unsigned FRAME_W = 13
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  logic        [     FRAME_W-1:0] frame_len,
    input  logic        [   SYM_IDX_W-1:0] window_start,
    input  logic signed [       LAG_W-1:0] ref_lag,
    input  logic                           beat_valid,
    input  RSP_T                           beat,
    input  hfs_acc_t    [CFG.antennas-1:0] beat_value,
    input  logic        [PEAK_POWER_W-1:0] beat_power,
    input  logic                           beat_eta,
    input  logic                           beat_floor,
    input  logic                           beat_path,
    input  logic                           beat_adapt,
    output logic                           window_close,
    output logic                           best_found,
    output logic        [PEAK_POWER_W-1:0] best_power,
    output logic        [   SYM_IDX_W-1:0] best_pos,
    output logic signed [       LAG_W-1:0] best_lag,
    output hfs_acc_t    [CFG.antennas-1:0] best_value,
    output logic        [PEAK_POWER_W-1:0] best_early,
    output hfs_acc_t    [CFG.antennas-1:0] best_early_value,
    output hfs_acc_t    [CFG.antennas-1:0] best_late_value,
    output logic        [PEAK_POWER_W-1:0] best_late,
    output logic                           best_late_found,
    output logic        [    ENERGY_W-1:0] best_energy,
    output logic                           best_eta,
    output logic                           best_significant,
    output logic                           earliest_found,
    output logic signed [       LAG_W-1:0] earliest_lag,
    output hfs_acc_t    [CFG.antennas-1:0] ref_value,
    output logic        [PEAK_POWER_W-1:0] ref_early,
    output hfs_acc_t    [CFG.antennas-1:0] ref_early_value,
    output hfs_acc_t    [CFG.antennas-1:0] ref_late_value,
    output logic        [PEAK_POWER_W-1:0] ref_power,
    output logic        [PEAK_POWER_W-1:0] ref_late,
    output logic                           ref_significant,
    output logic                           ref_late_found
);

  logic [  FRAME_W-1:0] window_beats;
  logic                 close_pending;
  logic                 window_beat;
  logic                 track_beat;
  logic [SYM_IDX_W-1:0] beat_pos;

  assign window_beat = beat_valid && ((beat.pass == HFS_PASS_SEARCH)
      || (beat.pass == HFS_PASS_COARSE));
  assign track_beat = beat_valid && (beat.pass == HFS_PASS_TRACK);
  assign beat_pos = window_start + SYM_IDX_W'(window_beats);

  // Candidates and paths
  logic                           late_wanted;
  logic        [PEAK_POWER_W-1:0] last_power;
  hfs_acc_t    [CFG.antennas-1:0] beat_half;
  logic                           candidate;
  logic                           stronger;
  logic                           significant;
  logic                           previous_valid;
  logic signed [       LAG_W-1:0] previous_lag;
  logic        [PEAK_POWER_W-1:0] previous_power;
  logic        [PEAK_POWER_W-1:0] previous_before;
  logic                           previous_significant;
  logic                           previous_peak;

  assign candidate = (beat.pass == HFS_PASS_COARSE) || (beat_eta && beat_adapt);

  always_comb begin
    for (int a = 0; a < CFG.antennas; a++) begin
      beat_half[a] = beat.half[a];
    end
  end
  assign stronger = !best_found || (beat_power > best_power);
  assign significant = beat_path && beat_floor;

  // A path is a significant local maximum, so the pulse skirt of a path never counts as one
  assign previous_peak = previous_valid && previous_significant
      && (previous_power >= previous_before) && (previous_power >= beat_power);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_early           <= '0;
      best_early_value     <= '0;
      best_energy          <= '0;
      best_eta             <= '0;
      best_lag             <= '0;
      best_late            <= '0;
      best_late_value      <= '0;
      best_pos             <= '0;
      best_power           <= '0;
      best_significant     <= '0;
      best_value           <= '0;
      earliest_lag         <= '0;
      last_power           <= '0;
      previous_lag         <= '0;
      previous_significant <= '0;
      ref_early            <= '0;
      ref_early_value      <= '0;
      ref_late             <= '0;
      ref_late_value       <= '0;
      ref_power            <= '0;
      ref_value            <= '0;
      ref_significant      <= 1'b0;
      ref_late_found       <= 1'b0;
      best_late_found      <= 1'b0;
      best_found           <= 1'b0;
      late_wanted          <= 1'b0;
      earliest_found       <= 1'b0;
      window_beats         <= '0;
      close_pending        <= 1'b0;
      window_close         <= 1'b0;
      previous_valid       <= 1'b0;
      previous_power       <= '0;
      previous_before      <= '0;
    end else begin
      window_close <= close_pending && !clear;

      if (clear || window_close) begin
        previous_valid  <= 1'b0;
        previous_power  <= '0;
        previous_before <= '0;
        best_found      <= 1'b0;
        late_wanted     <= 1'b0;
        earliest_found  <= 1'b0;
        close_pending   <= 1'b0;
        ref_early       <= '0;
        ref_early_value <= '0;
        ref_late        <= '0;
        ref_late_value  <= '0;
        ref_power       <= '0;
        ref_value       <= '0;
        ref_significant <= 1'b0;
        ref_late_found  <= 1'b0;
        best_late_found <= 1'b0;
        if (clear) begin
          window_beats <= '0;
        end
      end else if (close_pending) begin
        close_pending <= 1'b0;
      end else if (window_beat) begin
        if (late_wanted) begin
          best_late       <= beat_power;
          best_late_value <= beat_half;
          best_late_found <= 1'b1;
          late_wanted     <= 1'b0;
        end
        if (candidate && stronger) begin
          best_found       <= 1'b1;
          best_power       <= beat_power;
          best_pos         <= beat_pos;
          best_value       <= beat_value;
          best_energy      <= beat.energy;
          best_early       <= (window_beats == '0) ? '0 : last_power;
          best_early_value <= beat_half;
          best_late        <= '0;
          best_late_value  <= '0;
          best_late_found  <= 1'b0;
          late_wanted      <= 1'b1;
        end
        last_power <= beat_power;
        if (window_beats == frame_len - 1'b1) begin
          window_beats  <= '0;
          close_pending <= 1'b1;
        end else begin
          window_beats <= window_beats + 1'b1;
        end
      end else if (track_beat) begin
        if (late_wanted) begin
          best_late       <= beat_power;
          best_late_value <= beat_half;
          best_late_found <= 1'b1;
          late_wanted     <= 1'b0;
        end
        if (stronger) begin
          best_found       <= 1'b1;
          best_power       <= beat_power;
          best_lag         <= beat.lag;
          best_value       <= beat_value;
          best_energy      <= beat.energy;
          best_eta         <= beat_eta;
          best_significant <= significant;
          best_early       <= previous_valid ? last_power : '0;
          best_early_value <= beat_half;
          best_late        <= '0;
          best_late_value  <= '0;
          best_late_found  <= 1'b0;
          late_wanted      <= !beat.last;
        end
        last_power <= beat_power;

        if (!earliest_found && previous_peak) begin
          earliest_found <= 1'b1;
          earliest_lag   <= previous_lag;
        end else if (!earliest_found && beat.last && significant
            && (beat_power >= previous_power)) begin
          earliest_found <= 1'b1;
          earliest_lag   <= beat.lag;
        end
        previous_valid       <= !beat.last;
        previous_lag         <= beat.lag;
        previous_power       <= beat.last ? '0 : beat_power;
        previous_before      <= beat.last ? '0 : previous_power;
        previous_significant <= significant;

        if (beat.lag == ref_lag - 1'b1) begin
          ref_early <= beat_power;
        end
        if (beat.lag == ref_lag) begin
          ref_power       <= beat_power;
          ref_value       <= beat_value;
          ref_early_value <= beat_half;
          ref_significant <= significant;
        end
        if (beat.lag == ref_lag + 1'b1) begin
          ref_late       <= beat_power;
          ref_late_value <= beat_half;
          ref_late_found <= 1'b1;
        end
        close_pending <= beat.last;
      end
    end
  end

`ifndef SYNTHESIS
  a_close_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      (close_pending || window_close) |-> !beat_valid)
  else $error("hfs_acq_peak beat arrived while a window was closing");

  a_close_once :
  assert property (@(posedge clk) disable iff (!rst_n) window_close |=> !window_close)
  else $error("hfs_acq_peak window close longer than one cycle");
`endif

endmodule
