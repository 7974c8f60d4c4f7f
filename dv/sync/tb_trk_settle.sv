// Testbench of hfs_trk alone: the timing loop pulled in from code search on a drifting head
`include "hfs_tb_pkg.svh"

module tb_trk_settle;
  import hfs_pkg::*;
  import hfs_tb_pkg::*;
  import hfs_trk_model_pkg::*;

  localparam string ROLES = "sSCLLLLLLLL";
  localparam int unsigned COARSE_LEAD = 300;
  localparam int unsigned SEQ_LEN = 255;
  localparam int unsigned PRE_LEN = 82;
  localparam int unsigned LOCKED_END = 400;
  localparam int unsigned EARLY_OFFER = 200;
  localparam int unsigned LOCKED_OFFER = 150;
  localparam real ROLL_OFF = 0.05;
  localparam real PI = 3.14159265358979;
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

  // Raised-cosine pulse of the transmitter, roll-off 0.05
  function automatic real pulse(real x);
    real d;
    if (x == 0.0) return 1.0;
    d = 1.0 - (2.0 * ROLL_OFF * x) ** 2;
    return $sin(PI * x) / (PI * x) * $cos(PI * ROLL_OFF * x) / d;
  endfunction

  // Early and late values of a path whose peak lies tau symbols after the lag, taken half a
  // symbol either side of it on the pulse, so the detector reads its S-curve at tau
  function automatic hfs_peak_t report(logic pair, logic [SYM_IDX_W-1:0] pos,
                                       logic [SYM_IDX_W-1:0] last_idx, int distance, real tau);
    hfs_peak_t p;
    p                = '0;
    p.pair           = pair;
    p.distance       = (FRAME_LEN_W + 1)'(distance);
    p.pos            = pos;
    p.pos_next       = pos;
    p.last_idx       = last_idx;
    p.value[0]       = phasor(AMPLITUDE, 0.0);
    p.value_next[0]  = p.value[0];
    p.value_early[0] = phasor(AMPLITUDE * pulse(-0.5 - tau) / pulse(-tau), 0.0);
    p.value_late[0]  = phasor(AMPLITUDE * pulse(0.5 - tau) / pulse(-tau), 0.0);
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

  // A coarse measurement of no offset, answered before code search starts
  task automatic offer_coarse_start();
    hfs_coarse_meas_t c;
    c          = '0;
    c.delay    = DELAY_W'(50);
    c.re       = COARSE_SUM_W'($rtoi(AMPLITUDE));
    c.last_idx = SYM_IDX_W'(FIRST_POS - COARSE_LEAD);
    wait_symbol(c.last_idx);
    @(posedge clk);
    coarse_valid <= 1'b1;
    coarse       <= c;
    offer(coarse_record(seq, c));
    @(posedge clk);
    coarse_valid <= 1'b0;
    repeat (3) @(posedge clk);
    wait_idle();
  endtask

  // One acquisition, one head per frame as the roles give it: s and S an unpaired and a paired
  // code-search peak, C the confirmation, L and l a paired and an unpaired locked head, and - a
  // head without a report. A
  // search window opens window_lead symbols before its peak and reports when it closes a frame
  // later.
  task automatic acquire(string name, int frame_len, real ppm, real first_offset, int window_lead,
                         string roles, bit coarse_first = 1'b0);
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
    if (coarse_first) offer_coarse_start();

    for (int head = 0; head < roles.len(); head++) begin
      logic [SYM_IDX_W-1:0] nominal_pos;
      logic [SYM_IDX_W-1:0] last_idx;
      int                   lag;
      real                  tau;
      bit                   search;
      bit                   confirm;

      nominal_pos = SYM_IDX_W'(FIRST_POS + head * frame_len);
      search      = (roles[head] == "s") || (roles[head] == "S");
      confirm     = (roles[head] == "C");
      wait_symbol(nominal_pos + 1'b1);
      if (roles[head] == "-") continue;

      // Code search takes the strongest lag, and lock keeps the lag of the confirmation
      if (search || confirm) begin
        lag = $rtoi($floor(head_offset[head] + 0.5));
      end else begin
        lag = lock_lag;
      end
      if (confirm) lock_lag = lag;
      tau = head_offset[head] - real'(lag);
      if ((roles[head] == "L" || roles[head] == "l") && (tau > worst_locked || -tau > worst_locked)) begin
        worst_locked = (tau < 0.0) ? -tau : tau;
      end

      last_idx = search ?
          nominal_pos - SYM_IDX_W'(window_lead) + SYM_IDX_W'(frame_len + SEQ_LEN - 2) :
          nominal_pos + SYM_IDX_W'(LOCKED_END);
      wait_symbol(last_idx - SYM_IDX_W'(search ? EARLY_OFFER : LOCKED_END - LOCKED_OFFER));
      @(posedge clk);

      // Code search reports the head start, and the confirmation and the locked heads the
      // start of the sequence
      offer_peak(report(
                 (roles[head] != "s") && (roles[head] != "l"),
                 nominal_pos + SYM_IDX_W'(lag) + SYM_IDX_W'(search ? 0 : PRE_LEN),
                 last_idx,
                 frame_len + (confirm ? PRE_LEN : 0),
                 tau
                 ));
      @(posedge clk);
      peak_valid <= 1'b0;
      repeat (3) @(posedge clk);
      wait_idle();
      if (confirm) lock_integral = longint'($signed(trk_status.sco));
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
    acquire("fh420_66ppm", 4200, 66.0, 0.47, 100, ROLES);
    acquire("fh420_m66ppm", 4200, -66.0, -0.47, 100, ROLES);
    acquire("fh595_95ppm", 4375, 95.0, 0.3, 60, ROLES);
    acquire("fh945_m100ppm", 4725, -100.0, -0.2, 120, ROLES);
    acquire("fh945_14ppm", 4725, 14.0, 0.35, 100, ROLES);

    // Search peaks late in their windows, so every head is fresh
    acquire("fh420_100ppm_late", 4200, 100.0, 0.1, 3000, ROLES);
    acquire("fh945_m100ppm_late", 4725, -100.0, 0.45, 3500, ROLES);

    // After a coarse measurement, and a confirmation that is missed, so code search starts again
    acquire("fh420_m95ppm_retry", 4200, -95.0, 0.4, 100, "sS-sSCLLLLLLLL", 1'b1);

    // A locked head that follows a missed one aligns again
    acquire("fh945_100ppm_miss", 4725, 100.0, -0.3, 100, "sSCLL-lLLLLLL");

    tally.expected = 9;
    tally.report();
    $finish;
  end

endmodule
