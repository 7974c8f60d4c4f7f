// Shared state of the top-level testbench
package top_tb_pkg;

  // Frame events seen by the acquisition probe
  int unsigned events_seen = 0;
  int unsigned locked_events = 0;
  int unsigned moves_seen = 0;
  int unsigned spacing_errors = 0;
  int unsigned spacing_pairs = 0;
  int unsigned spacing_largest = 0;

  // Acquisition state of the present cycle, from the coverage probe
  int acq_state_now = 0;

  // Equalizer jobs seen by the equalizer probe
  int unsigned eq_jobs = 0;

  // Commits and boundaries seen by the register-block probe
  int unsigned commits = 0;
  longint unsigned commit_cycle = 0;
  bit commit_at_boundary = 0;
  bit commit_locked = 0;
  bit commit_mode = 0;
  int commit_frame = 0;
  int unsigned boundaries = 0;
  int boundary_frame = 0;
  longint unsigned boundary_cycle = 0;

  // Tap beats by frame * 2 + antenna, tap index
  int tap_count[int];
  int tap_pos[int][int];
  int tap_re[int][int];
  int tap_im[int][int];

  // Drift reports that gave way to a newer one while waiting, and the unit's count of them
  int unsigned drift_replaced = 0;
  int unsigned drift_lost_pulses = 0;

  // Locked frames whose timing error was held against the bound
  int unsigned timing_checks = 0;

  // Mode commits as the acquisition takes them: its state in the cycle of the pulse and
  // eight cycles later
  int unsigned mode_commits = 0;
  int mode_commit_before = -1;
  int mode_commit_after = -1;

  // Exits from lock and the states passed through until the next lock
  int unsigned lock_lost_pulses = 0;
  int unsigned lock_exit_count = 0;
  int lock_exit_state = -1;
  bit coarse_since_exit = 0;
  bit settle_since_exit = 0;

  // Entries into SETTLE from another state, and the state left by the latest
  int unsigned settle_entries = 0;
  int settle_from = -1;

  // Peak reports dropped by the tracking unit, and their count at the last clear of the flag
  int unsigned report_lost_pulses = 0;
  int unsigned report_lost_at_clear = 0;

  // Tracking updates owed by the measurements taken and those issued
  int unsigned updates_owed = 0;
  int unsigned updates_issued = 0;
  int unsigned coarse_results = 0;
  int unsigned coarse_skips = 0;

  // Carrier updates by kind, reports that met an update of the other kind waiting in the NCO,
  // updates that reached the NCO while another one waited there, and the closest pair of an
  // alias move and a drift update
  typedef enum int {
    CNCO_OTHER = 0,
    CNCO_DRIFT = 1,
    CNCO_MOVE  = 2
  } cnco_kind_e;
  int unsigned cnco_drifts = 0;
  int unsigned cnco_moves = 0;
  int unsigned cnco_collisions = 0;
  int unsigned cnco_overwrites = 0;
  longint cnco_gap_cycles = -1;
  int cnco_gap_symbols = 0;

  // Most far paths published at once by the long-echo scan, and their delays
  int far_most = 0;
  int far_delay[4] = '{-1, -1, -1, -1};

  // Check tally. Its method is compiled once, where a module task would be copied into every
  // caller of the testbench's main thread.
  class score;
    static int checks = 0;
    static int failures = 0;
    static longint unsigned cycle = 0;

    static function void check(input bit ok, input string what);
      checks++;
      if (!ok) begin
        failures++;
        if (failures <= 20) $display("TOP-CHECK FAIL at cycle %0d: %s", cycle, what);
      end
    endfunction
  endclass

  // Register offsets, named as in the register header
  localparam logic [15:0] HFS_ID_OFFSET = 16'h0000;
  localparam logic [15:0] HFS_COMMIT_OFFSET = 16'h0008;
  localparam logic [15:0] HFS_COMMIT_STATUS_OFFSET = 16'h000C;
  localparam logic [15:0] HFS_IRQ_ENABLE_OFFSET = 16'h0014;
  localparam logic [15:0] HFS_IRQ_STATUS_OFFSET = 16'h0018;
  localparam logic [15:0] HFS_MOVE_LOG_OFFSET = 16'h0028;
  localparam logic [15:0] HFS_MOVE_LEVEL_OFFSET = 16'h002C;
  localparam logic [15:0] HFS_FE_CTRL_OFFSET = 16'h0100;
  localparam logic [15:0] HFS_FE_AGC_OFFSET = 16'h0104;
  localparam logic [15:0] HFS_RSMP_TNCO_OFFSET = 16'h0140;
  localparam logic [15:0] HFS_RSMP_FIR_OFFSET = 16'h0144;
  localparam logic [15:0] HFS_RSMP_FIR_COEF_OFFSET = 16'h0180;
  localparam logic [15:0] HFS_ACQ_MODE_OFFSET = 16'h0240;
  localparam logic [15:0] HFS_ACQ_PN_OFFSET = 16'h0244;
  localparam logic [15:0] HFS_ACQ_PHASE_OFFSET = 16'h0248;
  localparam logic [15:0] HFS_ACQ_SETTLE_OFFSET = 16'h024C;
  localparam logic [15:0] HFS_ACQ_COARSE_OFFSET = 16'h0250;
  localparam logic [15:0] HFS_ACQ_WRAP_DIST_OFFSET = 16'h0254;
  localparam logic [15:0] HFS_ACQ_SEARCH_OFFSET = 16'h0258;
  localparam logic [15:0] HFS_ACQ_WINDOW_OFFSET = 16'h025C;
  localparam logic [15:0] HFS_ACQ_SWITCH_OFFSET = 16'h0260;
  localparam logic [15:0] HFS_ACQ_THRESHOLD_OFFSET = 16'h0264;
  localparam logic [15:0] HFS_ACQ_LOSS_OFFSET = 16'h0268;
  localparam logic [15:0] HFS_TRK_CTRL_OFFSET = 16'h02C0;
  localparam logic [15:0] HFS_TRK_APPLY_OFFSET = 16'h02C8;
  localparam logic [15:0] HFS_CHEST_CTRL_OFFSET = 16'h0300;
  localparam logic [15:0] HFS_EQ_CTRL_OFFSET = 16'h0340;
  localparam logic [15:0] HFS_EQ_POWER_OFFSET = 16'h0344;
  localparam logic [15:0] HFS_EQ_GRID_OFFSET = 16'h0348;
  localparam logic [15:0] HFS_OUT_CTRL_OFFSET = 16'h0380;
  localparam logic [15:0] HFS_ACQ_STATE_OFFSET = 16'h0840;
  localparam logic [15:0] HFS_TRK_CFO_OFFSET = 16'h0860;
  localparam logic [15:0] HFS_TRK_SCO_OFFSET = 16'h0864;
  localparam logic [15:0] HFS_FRAME_COUNT_OFFSET = 16'h0880;
  localparam logic [15:0] HFS_DROP_COUNT_OFFSET = 16'h0884;
  localparam logic [15:0] HFS_FLUSH_COUNT_OFFSET = 16'h0888;
  localparam logic [15:0] HFS_PHASE_STAGE_OFFSET = 16'h1000;
  localparam logic [15:0] HFS_COUNTER_CLEAR_OFFSET = 16'h001C;
  localparam logic [15:0] HFS_SNAP_CTRL_OFFSET = 16'h0020;
  localparam logic [15:0] HFS_SNAP_STATUS_OFFSET = 16'h0024;
  localparam logic [15:0] HFS_FE_GAIN_OFFSET = 16'h0800;
  localparam logic [15:0] HFS_FE_LEVEL_OFFSET = 16'h0804;
  localparam logic [15:0] HFS_MER_OFFSET = 16'h0868;
  localparam logic [15:0] HFS_LOSS_COUNT_OFFSET = 16'h088C;
  localparam logic [15:0] HFS_DEADLINE_COUNT_OFFSET = 16'h0890;
  localparam logic [15:0] HFS_OVERFLOW_COUNT_OFFSET = 16'h0894;
  localparam logic [15:0] HFS_SNAP_POS_OFFSET = 16'h1800;
  localparam logic [15:0] HFS_SNAP_RE_OFFSET = 16'h1900;
  localparam logic [15:0] HFS_SNAP_IM_OFFSET = 16'h1A00;
  localparam logic [15:0] HFS_REPORT_LOST_COUNT_OFFSET = 16'h08A8;

  localparam int unsigned ID_VALUE = 32'h4846_5344;
  localparam int unsigned ACQ_LOCKED = 6;

endpackage
