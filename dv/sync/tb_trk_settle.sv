// Testbench of hfs_trk alone: the timing loop pulled in from code search on a drifting head
`include "hfs_tb_pkg.svh"

module tb_trk_settle;
  import hfs_pkg::*;
  import hfs_tb_pkg::*;
  import hfs_trk_model_pkg::*;

  localparam int unsigned LOCKED_HEADS = 8;
  localparam int unsigned SEARCH_HEADS = 2;
  localparam int unsigned SEQ_LEN = 255;
  localparam int unsigned LOCKED_END = 400;
  localparam int unsigned EARLY_OFFER = 200;
  localparam int unsigned LOCKED_OFFER = 150;
  localparam real PULSE_SLOPE = 1.27398;
  localparam real LOCK_SHARE = 0.5;
  localparam real LOCKED_OFFSET = 0.25;
  localparam real SETTLED_SHARE = 0.1;

  `include "hfs_tb_trk_bench.svh"

  // Head timing against the sampling grid, in symbols, under the updates the unit issues
  real                    epsilon;
  real                    offset;
  longint                 integral;
  logic   [SYM_IDX_W-1:0] pending_at  [$];
  longint                 pending_rate[$];
  longint                 pending_step[$];
  int                     frame_syms;
  real                    head_offset [int];

  always @(posedge clk) begin
    if (rst_n) check_outputs();
    if (rst_n && tnco_valid) begin
      pending_at.push_back(tnco_upd.apply_at);
      pending_rate.push_back(longint'(tnco_upd.rate));
      pending_step.push_back(longint'(tnco_upd.phase_step));
    end
    if (rst_n && sym_valid) begin
      offset += epsilon - real'(integral) / real'(TNCO_NOMINAL);
      while (pending_at.size() != 0 && pending_at[0] == sym_meta.idx) begin
        integral = pending_rate[0] - longint'(TNCO_NOMINAL);
        offset -= real'(pending_step[0]) / 2.0 ** 31;
        void'(pending_at.pop_front());
        void'(pending_rate.pop_front());
        void'(pending_step.pop_front());
      end
      if (sym_meta.idx >= FIRST_POS && (sym_meta.idx - FIRST_POS) % frame_syms == 0) begin
        head_offset[int'((sym_meta.idx-FIRST_POS)/frame_syms)] = offset;
      end
    end
  end

  // Early and late values of a path whose peak lies tau symbols after the lag, on the slope of
  // the pulse at half a symbol, so the detector reads tau
  function automatic hfs_peak_t report(logic pair, logic [SYM_IDX_W-1:0] pos,
                                       logic [SYM_IDX_W-1:0] last_idx, real tau);
    hfs_peak_t p;
    p                = '0;
    p.pair           = pair;
    p.pos            = pos;
    p.pos_next       = pos;
    p.last_idx       = last_idx;
    p.value[0]       = phasor(AMPLITUDE, 0.0);
    p.value_next[0]  = p.value[0];
    p.value_early[0] = phasor(AMPLITUDE * (0.5 - PULSE_SLOPE * tau), 0.0);
    p.value_late[0]  = phasor(AMPLITUDE * (0.5 + PULSE_SLOPE * tau), 0.0);
    p.on_time        = power(p.value[0]);
    p.early          = power(p.value_early[0]);
    p.late           = power(p.value_late[0]);
    return p;
  endfunction

  task automatic restart(int frame_len, real ppm, real first_offset);
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    frame_syms = frame_len;
    head_offset.delete();
    pending_at.delete();
    pending_rate.delete();
    pending_step.delete();
    epsilon  = ppm * 1.0e-6;
    offset   = first_offset;
    integral = 0;
    seq      = 0;
    start_model(trk_cfg, TNCO_NOMINAL, FIRST_SYMBOL);
    rst_n = 1'b1;
  endtask

  // One acquisition: two search heads, a confirmation head and the locked heads. A search window
  // opens window_lead symbols before its peak and reports when it closes a frame later.
  task automatic acquire(string name, int frame_len, real ppm, real first_offset, int window_lead);
    real    lock_share;
    real    worst_locked;
    bit     at_lock;
    bit     settled;
    longint want;
    longint lock_integral;
    int     lock_lag;
    restart(frame_len, ppm, first_offset);
    want          = longint'(epsilon * real'(TNCO_NOMINAL));
    worst_locked  = 0.0;
    lock_integral = 0;
    lock_lag      = 0;

    for (int head = 0; head < SEARCH_HEADS + 1 + LOCKED_HEADS; head++) begin
      logic [SYM_IDX_W-1:0] nominal_pos;
      logic [SYM_IDX_W-1:0] last_idx;
      int                   lag;
      real                  tau;
      logic                 locked;

      nominal_pos = SYM_IDX_W'(FIRST_POS + head * frame_len);
      locked      = (head >= SEARCH_HEADS);
      wait_symbol(nominal_pos + 1'b1);

      // Code search takes the strongest lag, and lock keeps the lag of the confirmation
      if (locked && head > SEARCH_HEADS) begin
        lag = lock_lag;
      end else begin
        lag = $rtoi($floor(head_offset[head] + 0.5));
      end
      if (head == SEARCH_HEADS) lock_lag = lag;
      tau = head_offset[head] - real'(lag);
      if (head > SEARCH_HEADS && (tau > worst_locked || -tau > worst_locked)) begin
        worst_locked = (tau < 0.0) ? -tau : tau;
      end

      last_idx = locked ? nominal_pos + SYM_IDX_W'(LOCKED_END) :
          nominal_pos - SYM_IDX_W'(window_lead) + SYM_IDX_W'(frame_len + SEQ_LEN - 2);
      wait_symbol(last_idx - SYM_IDX_W'(locked ? LOCKED_END - LOCKED_OFFER : EARLY_OFFER));
      @(posedge clk);
      offer_peak(report(head != 0, nominal_pos + SYM_IDX_W'(lag), last_idx, tau));
      @(posedge clk);
      peak_valid <= 1'b0;
      repeat (3) @(posedge clk);
      wait_idle();
      if (head == SEARCH_HEADS) lock_integral = longint'($signed(trk_status.sco));
    end
    repeat (100) @(posedge clk);
    check_model_drained();

    // The integral at lock has the sign of the drift and at least half its size, the locked
    // heads stay near their lag, and the loop ends close to the drift
    lock_share = real'(lock_integral) / real'(want);
    $display(
        "tb_trk_settle %s: %.0f ppm, I %0d at lock and %0d at the end against %0d, %s %.3f symbol",
        name, ppm, lock_integral, longint'($signed(trk_status.sco)), want, "locked heads within",
        worst_locked);
    // Each case is a verdict of its own, so a listed case fails apart from the model checks
    at_lock = lock_share > 1.0 - LOCK_SHARE && lock_share < 1.0 + LOCK_SHARE;
    settled = real'(longint'($signed(trk_status.sco)) - want) / real'(want) < SETTLED_SHARE &&
        real'(want - longint'($signed(trk_status.sco))) / real'(want) < SETTLED_SHARE;
    if (!at_lock)
      $display("CHECK FAILED: %s: I %0d at lock, %0d needed", name, lock_integral, want);
    if (worst_locked >= LOCKED_OFFSET)
      $display("CHECK FAILED: %s: a locked head read %.3f symbol off its lag", name, worst_locked);
    if (!settled)
      $display(
          "CHECK FAILED: %s: I %0d at the end, %0d needed",
          name,
          longint'($signed(
              trk_status.sco
          )),
          want
      );
    $display("RESULT: %s settle/%s",
             at_lock && worst_locked < LOCKED_OFFSET && settled ? "PASS" : "FAIL", name);
  endtask

  initial begin
    default_config();
    trk_cfg.fine_enable  = 1'b0;
    trk_cfg.drift_enable = 1'b0;
    trk_cfg.kp_shift     = 1;
    trk_cfg.ki_shift     = 13;
    trk_cfg.apply_offset = 10'(48);
    peak_valid           = 1'b0;
    coarse_valid         = 1'b0;
    drift_valid          = 1'b0;
    frame_syms           = 4200;
    drift                = '0;
    peak                 = '0;
    coarse               = '0;

    // Search peaks early in their windows, so each search update lands after the next head
    acquire("fh420_66ppm", 4200, 66.0, 0.47, 100);
    acquire("fh420_m66ppm", 4200, -66.0, -0.47, 100);
    acquire("fh595_95ppm", 4375, 95.0, 0.3, 60);
    acquire("fh945_m100ppm", 4725, -100.0, -0.2, 120);
    acquire("fh945_14ppm", 4725, 14.0, 0.35, 100);

    // Search peaks late in their windows, so every head is fresh
    acquire("fh420_100ppm_late", 4200, 100.0, 0.1, 3000);
    acquire("fh945_m100ppm_late", 4725, -100.0, 0.45, 3500);

    tally.expected = 7;
    tally.report();
    $finish;
  end

endmodule
