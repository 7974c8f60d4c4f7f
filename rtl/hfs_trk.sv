// Carrier and timing loops, sole owner of the NCO control words.
//
// The engine takes a coarse measurement, a peak report or a drift report from the measurement
// slots and issues the NCO update for the symbol index at which it applies. The carrier and timing
// loops sit in modules of their own and follow the engine state. An update that would reach the
// NCO too late is dropped with the sticky deadline error.
module hfs_trk
  import hfs_pkg::*;
  import hfs_trk_pkg::*;
#(
    parameter hfs_cfg_t CFG = HFS_CFG_BUILD
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  hfs_trk_cfg_t                    cfg,
    input  logic               [TNCO_W-1:0] tnco_nominal,
    input  logic                            sym_valid,
    input  hfs_sym_meta_t                   sym_meta,
    input  logic                            coarse_valid,
    input  hfs_coarse_meas_t                coarse,
    output logic                            coarse_done,
    output hfs_coarse_result_t              coarse_result,
    input  logic                            peak_valid,
    input  hfs_peak_t                       peak,
    input  logic                            drift_valid,
    output logic                            drift_ready,
    input  hfs_drift_t                      drift,
    output logic                            busy,
    output logic                            cnco_valid,
    output hfs_cnco_upd_t                   cnco_upd,
    output logic                            tnco_valid,
    output hfs_tnco_upd_t                   tnco_upd,
    output hfs_trk_status_t                 status,
    output logic                            deadline_miss,
    output logic                            deadline_error,
    output logic                            report_lost
);

  // Measurement slots
  hfs_trk_engine_e  engine;
  logic             held_coarse_valid;
  hfs_coarse_meas_t held_coarse;
  logic             held_peak_valid;
  hfs_peak_t        held_peak;
  logic             take_coarse;
  logic             take_peak;

  hfs_trk_intake u_intake (
      .clk              (clk),
      .rst_n            (rst_n),
      .engine_idle      (engine == ENG_IDLE),
      .coarse_valid     (coarse_valid),
      .coarse           (coarse),
      .peak_valid       (peak_valid),
      .peak             (peak),
      .held_coarse_valid(held_coarse_valid),
      .held_coarse      (held_coarse),
      .held_peak_valid  (held_peak_valid),
      .held_peak        (held_peak),
      .take_coarse      (take_coarse),
      .take_peak        (take_peak),
      .drift_ready      (drift_ready),
      .report_lost      (report_lost)
  );

  // Engine outputs
  hfs_trk_work_e                      work;
  hfs_peak_t                          peak_q;
  logic                               cordic_out_valid;
  logic signed   [       ANGLE_W-1:0] cordic_angle;
  logic signed   [       ANGLE_W-1:0] angle;
  logic          [TRK_DIVIDEND_W-1:0] quotient;
  logic signed   [  TRK_DIVIDEND_W:0] signed_quotient;
  logic          [     SYM_IDX_W-1:0] apply_at;
  logic          [     SYM_IDX_W-1:0] latest;
  logic          [     SYM_IDX_W-1:0] soonest;
  logic                               in_time;

  // Carrier loop outputs
  logic                               fine_ok;
  logic          [ TRK_DIVISOR_W-1:0] pair_distance;
  logic          [ TRK_ALIAS_K_W-1:0] alias_multiple;
  logic signed   [TRK_FINE_NUM_W-1:0] fine_num;
  logic signed   [        CNCO_W-1:0] carrier_word;
  logic                               move_held;

  // Timing loop outputs
  logic                               timing_run;
  logic                               ted_zero;
  logic                               ted_negative;
  logic          [TRK_DIVIDEND_W-1:0] ted_dividend;
  logic          [ TRK_DIVISOR_W-1:0] ted_divisor;
  logic signed   [        TNCO_W-1:0] timing_integral;
  logic                               drift_pair;
  logic                               rate_negative;
  logic          [TRK_DIVIDEND_W-1:0] rate_dividend;
  logic          [ TRK_DIVISOR_W-1:0] rate_divisor;

  hfs_trk_engine #(
      .CFG(CFG)
  ) u_engine (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .sym_meta        (sym_meta),
      .sym_valid       (sym_valid),
      .held_coarse     (held_coarse),
      .held_peak       (held_peak),
      .take_coarse     (take_coarse),
      .take_peak       (take_peak),
      .drift_valid     (drift_valid),
      .drift           (drift),
      .fine_ok         (fine_ok),
      .pair_distance   (pair_distance),
      .fine_num        (fine_num),
      .timing_run      (timing_run),
      .ted_zero        (ted_zero),
      .ted_negative    (ted_negative),
      .ted_dividend    (ted_dividend),
      .ted_divisor     (ted_divisor),
      .drift_pair      (drift_pair),
      .rate_negative   (rate_negative),
      .rate_dividend   (rate_dividend),
      .rate_divisor    (rate_divisor),
      .engine          (engine),
      .work            (work),
      .peak_q          (peak_q),
      .cordic_out_valid(cordic_out_valid),
      .cordic_angle    (cordic_angle),
      .angle           (angle),
      .quotient        (quotient),
      .signed_quotient (signed_quotient),
      .apply_at        (apply_at),
      .latest          (latest),
      .soonest         (soonest),
      .in_time         (in_time),
      .coarse_done     (coarse_done),
      .coarse_result   (coarse_result),
      .deadline_miss   (deadline_miss),
      .deadline_error  (deadline_error)
  );

  // Loops
  hfs_trk_carrier u_carrier (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .sym_meta        (sym_meta),
      .peak_q          (peak_q),
      .quotient        (quotient),
      .sym_valid       (sym_valid),
      .engine          (engine),
      .work            (work),
      .take_coarse     (take_coarse),
      .cordic_out_valid(cordic_out_valid),
      .cordic_angle    (cordic_angle),
      .angle           (angle),
      .signed_quotient (signed_quotient),
      .apply_at        (apply_at),
      .latest          (latest),
      .soonest         (soonest),
      .in_time         (in_time),
      .fine_ok         (fine_ok),
      .pair_distance   (pair_distance),
      .alias_multiple  (alias_multiple),
      .fine_num        (fine_num),
      .cnco_valid      (cnco_valid),
      .cnco_upd        (cnco_upd),
      .move_held       (move_held),
      .carrier_word    (carrier_word)
  );

  hfs_trk_timing u_timing (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .peak_q         (peak_q),
      .tnco_nominal   (tnco_nominal),
      .engine         (engine),
      .take_coarse    (take_coarse),
      .signed_quotient(signed_quotient),
      .apply_at       (apply_at),
      .in_time        (in_time),
      .timing_run     (timing_run),
      .ted_zero       (ted_zero),
      .ted_negative   (ted_negative),
      .ted_dividend   (ted_dividend),
      .ted_divisor    (ted_divisor),
      .drift_pair     (drift_pair),
      .rate_negative  (rate_negative),
      .rate_dividend  (rate_dividend),
      .rate_divisor   (rate_divisor),
      .tnco_valid     (tnco_valid),
      .tnco_upd       (tnco_upd),
      .timing_integral(timing_integral)
  );

  assign busy       = (engine != ENG_IDLE) || held_coarse_valid || held_peak_valid;
  assign status.cfo = carrier_word;
  assign status.sco = timing_integral;

`ifndef SYNTHESIS
  a_taken_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (engine == ENG_IDLE) && (held_coarse_valid || held_peak_valid) |=> engine != ENG_IDLE
      || (!held_coarse_valid && !held_peak_valid) || cfg.nco_hold)
  else $error("hfs_trk left a held measurement waiting while idle");

  // Lead of a carrier update over the symbol index its deadline test saw
  logic        [SYM_IDX_W-1:0] latest_tested;
  logic signed [SYM_IDX_W-1:0] update_lead;

  always_ff @(posedge clk) begin
    latest_tested <= latest;
  end
  assign update_lead = cnco_upd.apply_at - latest_tested - 1'b1;

  a_update_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) cnco_valid |-> update_lead >= $signed(
      SYM_IDX_W'(UPD_LEAD_SYMS)
  ))
  else $error("hfs_trk issued a carrier update past its deadline");

  a_alias_move_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      (engine == ENG_ALIAS_APPLY) && (alias_multiple != '0) |=>
      (cnco_valid || move_held) && !deadline_miss)
  else $error("hfs_trk dropped an alias move");
`endif

endmodule
