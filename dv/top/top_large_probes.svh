// Register-block and tracking probes of the large-build and register tests

module top_commit_probe
  import hfs_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             cfg_commit,
    input logic             mode_commit,
    input logic             frame_valid,
    input hfs_frame_event_t frame,
    input hfs_acq_status_t  acq_status,
    input logic             tap_valid,
    input hfs_tap_beat_t    tap
);

  longint unsigned cycle;
  logic            boundary_before;
  logic            locked_before;
  int              key;

  initial cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Each commit, with the boundary and lock state of the cycle before it
  always @(posedge clk) begin
    if (rst_n && cfg_commit) begin
      top_tb_pkg::commits++;
      top_tb_pkg::commit_cycle       = cycle;
      top_tb_pkg::commit_at_boundary = boundary_before;
      top_tb_pkg::commit_locked      = locked_before;
      top_tb_pkg::commit_frame       = int'(top_tb_pkg::boundary_frame);
      top_tb_pkg::commit_mode        = mode_commit;
    end
    if (rst_n && frame_valid) begin
      top_tb_pkg::boundaries++;
      top_tb_pkg::boundary_frame = frame.frame;
      top_tb_pkg::boundary_cycle = cycle;
    end
    boundary_before = rst_n && frame_valid;
    locked_before   = rst_n && acq_status.state == HFS_ACQ_LOCKED;
  end

  // Tap beats of every head, kept by frame and antenna for the snapshot check
  always @(posedge clk) begin
    if (rst_n && tap_valid) begin
      key = int'(tap.frame) * 2 + int'(tap.antenna);
      if (tap.index == 0) top_tb_pkg::tap_count[key] = 0;
      top_tb_pkg::tap_pos[key][int'(tap.index)] = int'(tap.tap.pos);
      top_tb_pkg::tap_re[key][int'(tap.index)]  = int'(tap.tap.value.re);
      top_tb_pkg::tap_im[key][int'(tap.index)]  = int'(tap.tap.value.im);
      top_tb_pkg::tap_count[key]                = int'(tap.index) + 1;
    end
  end

endmodule

module top_update_probe
  import hfs_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input hfs_trk_cfg_t       cfg,
    input logic               peak_valid,
    input logic               busy,
    input logic               coarse_valid,
    input logic               coarse_done,
    input hfs_coarse_result_t coarse_result,
    input logic               cnco_valid,
    input logic               tnco_valid
);

  // Updates owed by the measurements taken, against those issued
  always @(posedge clk) begin
    if (rst_n) begin
      if (peak_valid && !busy)
        top_tb_pkg::updates_owed += int'(cfg.fine_enable) + int'(cfg.timing_enable);
      if (coarse_done) begin
        top_tb_pkg::coarse_results++;
        if (coarse_result.skipped) top_tb_pkg::coarse_skips++;
      end
      if (cnco_valid) top_tb_pkg::updates_issued++;
      if (tnco_valid) top_tb_pkg::updates_issued++;
    end
  end

endmodule

bind hfs_regs top_commit_probe commit_probe (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg_commit (cfg_commit),
    .mode_commit(mode_commit),
    .frame_valid(frame_valid),
    .frame      (frame),
    .acq_status (acq_status),
    .tap_valid  (tap_valid),
    .tap        (tap)
);

bind hfs_trk top_update_probe update_probe (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg          (cfg),
    .peak_valid   (peak_valid),
    .busy         (busy),
    .coarse_valid (coarse_valid),
    .coarse_done  (coarse_done),
    .coarse_result(coarse_result),
    .cnco_valid   (cnco_valid),
    .tnco_valid   (tnco_valid)
);
