// Measurement slots of hfs_trk, one per kind, served in arrival order
module hfs_trk_intake
  import hfs_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             engine_idle,
    input  logic             coarse_valid,
    input  hfs_coarse_meas_t coarse,
    input  logic             peak_valid,
    input  hfs_peak_t        peak,
    output logic             held_coarse_valid,
    output hfs_coarse_meas_t held_coarse,
    output logic             held_peak_valid,
    output hfs_peak_t        held_peak,
    output logic             take_coarse,
    output logic             take_peak,
    output logic             drift_ready,
    output logic             report_lost
);

  logic peak_first;
  logic coarse_room;
  logic peak_room;

  // A peak and a coarse measurement of the same cycle are served peak first
  assign take_coarse = engine_idle && held_coarse_valid && !(held_peak_valid && peak_first);
  assign take_peak   = engine_idle && held_peak_valid && !take_coarse;
  assign drift_ready = engine_idle && !held_coarse_valid && !held_peak_valid;
  assign coarse_room = !held_coarse_valid || take_coarse;
  assign peak_room   = !held_peak_valid || take_peak;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_coarse_valid <= 1'b0;
      held_coarse       <= '0;
      held_peak_valid   <= 1'b0;
      held_peak         <= '0;
      peak_first        <= 1'b0;
      report_lost       <= 1'b0;
    end else begin
      report_lost <= (coarse_valid && !coarse_room) || (peak_valid && !peak_room);

      if (take_coarse) begin
        held_coarse_valid <= 1'b0;
      end
      if (coarse_valid && coarse_room) begin
        held_coarse_valid <= 1'b1;
        held_coarse       <= coarse;
      end

      if (take_peak) begin
        held_peak_valid <= 1'b0;
      end
      if (peak_valid && peak_room) begin
        held_peak_valid <= 1'b1;
        held_peak       <= peak;
      end

      if (peak_valid && peak_room) begin
        peak_first <= coarse_valid && coarse_room;
      end else if (coarse_valid && coarse_room) begin
        peak_first <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_one_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_coarse && take_peak))
  else $error("hfs_trk took two measurements at once");

  a_coarse_answered :
  assert property (@(posedge clk) disable iff (!rst_n) coarse_valid |-> coarse_room)
  else $error("hfs_trk coarse measurement arrived with one still unanswered");

  a_lost_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) report_lost |-> $past(
      held_coarse_valid || held_peak_valid
  ))
  else $error("hfs_trk dropped a measurement with a free slot");
`endif

endmodule
