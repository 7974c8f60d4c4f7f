// Correlator, acquisition and tracking under test, their stimulus, request log and watchdog in
// the loop testbenches; the module declares CFG, ANT, MAX_SAMPLES and TNCO_NOMINAL before it
// includes this file

// Clock and reset
logic clk = 1'b0;
logic rst_n = 1'b0;

always #1 clk = ~clk;

// Test mode and generated stimulus
string           mode;
string           gen_dir;
int              max_cycles;
int              max_frames;
hfs_gen_stimulus stimulus = new(ANT, MAX_SAMPLES);
hfs_tb_ncos      ncos = new(TNCO_NOMINAL);
hfs_tb_tally     tally = new();

// Configuration
hfs_acq_cfg_t    acq_cfg;
hfs_trk_cfg_t    trk_cfg;

`include "hfs_tb_trk.svh"

// No drift reports without the channel estimate
assign drift_valid = 1'b0;
assign drift       = '0;

hfs_cplx_t        [ANT-1:0] sym;
logic                       off_valid;
hfs_cplx_t        [ANT-1:0] off;
logic                       corr_req_valid;
logic                       corr_req_ready;
hfs_corr_req_t              corr_req;
logic                       corr_flush;
logic                       corr_rsp_valid;
hfs_corr_rsp_t              corr_rsp;
hfs_acc_t         [ANT-1:0] corr_value;
logic                       corr_busy;
logic                       corr_overrun;
hfs_tbl_rd_t                tbl_rd;
hfs_tbl_rsp_t               tbl_rsp;
hfs_slip_rd_t               slip_rd;
hfs_slip_rsp_t              slip_rsp;
logic                       mode_commit;
logic                       mer_valid;
logic             [   15:0] mer_frame;
logic             [   15:0] mer;
logic                       frame_valid;
hfs_frame_event_t           frame_event;
hfs_acq_status_t            acq_status;
logic                       lock_gained;
logic                       lock_lost;
logic                       boundary_move;
logic                       false_lock;
logic                       ident_retry;
logic                       ident_fail;

hfs_corr #(
    .CFG(CFG)
) u_corr (
    .clk      (clk),
    .rst_n    (rst_n),
    .cfg      (acq_cfg),
    .sym_valid(sym_valid),
    .sym_meta (sym_meta),
    .sym      (sym),
    .off_valid(off_valid),
    .off      (off),
    .flush    (corr_flush),
    .req_valid(corr_req_valid),
    .req_ready(corr_req_ready),
    .req      (corr_req),
    .rsp_valid(corr_rsp_valid),
    .rsp      (corr_rsp),
    .rsp_value(corr_value),
    .busy     (corr_busy),
    .overrun  (corr_overrun)
);

hfs_acq #(
    .CFG(CFG)
) u_acq (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg           (acq_cfg),
    .sym_valid     (sym_valid),
    .sym_meta      (sym_meta),
    .corr_req_valid(corr_req_valid),
    .corr_req_ready(corr_req_ready),
    .corr_req      (corr_req),
    .corr_flush    (corr_flush),
    .corr_rsp_valid(corr_rsp_valid),
    .corr_rsp      (corr_rsp),
    .corr_value    (corr_value),
    .tbl_rd        (tbl_rd),
    .tbl_rsp       (tbl_rsp),
    .slip_rd       (slip_rd),
    .slip_rsp      (slip_rsp),
    .mode_commit   (mode_commit),
    .mer_valid     (mer_valid),
    .mer_frame     (mer_frame),
    .mer           (mer),
    .coarse_valid  (coarse_valid),
    .coarse        (coarse),
    .coarse_done   (coarse_done),
    .coarse_result (coarse_result),
    .peak_valid    (peak_valid),
    .peak          (peak),
    .frame_valid   (frame_valid),
    .frame_event   (frame_event),
    .status        (acq_status),
    .lock_gained   (lock_gained),
    .lock_lost     (lock_lost),
    .boundary_move (boundary_move),
    .false_lock    (false_lock),
    .ident_retry   (ident_retry),
    .ident_fail    (ident_fail),
    .long_echo     (),
    .span_echo     (),
    .echo_far      ()
);

// Behavioural NCOs, stepped at every symbol sent
int accumulate;
int sym_index;

always @(posedge clk) begin
  if (cnco_valid) ncos.carrier_update(cnco_upd, sym_index);
  if (tnco_valid) ncos.timing_update(tnco_upd, sym_index);
end

task automatic wait_symbol();
  repeat (symbol_gap(accumulate)) @(posedge clk);
endtask

// Symbols, frame events, correlator requests and beats
hfs_corr_log requests = new();
int          fd_sym;
int          fd_frame;
int          fd_rsp;

task automatic open_loop_files();
  fd_sym = $fopen("sym.txt", "w");
  $fwrite(fd_sym, "# idx brk");
  for (int a = 0; a < ANT; a++) $fwrite(fd_sym, " re%0d im%0d", a, a);
  for (int a = 0; a < ANT; a++) $fwrite(fd_sym, " hre%0d him%0d", a, a);
  $fdisplay(fd_sym, "");
  fd_frame = $fopen("frame.txt", "w");
  $fdisplay(fd_frame, "# t0 frame phase locked move discard");
  fd_rsp = $fopen("corr_rsp.txt", "w");
  $fwrite(fd_rsp, "# seq pass lag frame last energy");
  for (int a = 0; a < ANT; a++) $fwrite(fd_rsp, " re%0d im%0d", a, a);
  for (int a = 0; a < ANT; a++) $fwrite(fd_rsp, " hre%0d him%0d", a, a);
  $fdisplay(fd_rsp, "");
endtask

task automatic close_loop_files();
  requests.write("corr_req.txt");
  $fclose(fd_sym);
  $fclose(fd_frame);
  $fclose(fd_rsp);
endtask

always @(posedge clk) begin
  if (rst_n && corr_rsp_valid) begin
    if (requests.open.size() == 0) begin
      tally.fail("correlator beat without an open request");
    end else begin
      $fwrite(fd_rsp, "%s", beat_prefix(requests.open[0], corr_rsp));
      for (int a = 0; a < ANT; a++) begin
        $fwrite(fd_rsp, " %0d %0d", int'(corr_value[a].re), int'(corr_value[a].im));
      end
      for (int a = 0; a < ANT; a++) begin
        $fwrite(fd_rsp, " %0d %0d", int'(corr_rsp.half[a].re), int'(corr_rsp.half[a].im));
      end
      $fdisplay(fd_rsp, "");
      if (corr_rsp.last) void'(requests.open.pop_front());
    end
  end
  if (rst_n && corr_flush) requests.flush();
  if (rst_n && corr_req_valid && corr_req_ready && !corr_flush) requests.request(corr_req);
end

// Cycle watchdog
initial begin
  static int cycles = 0;
  wait (max_cycles > 0);
  while (cycles < max_cycles + 20000) begin
    @(posedge clk);
    cycles++;
  end
  $display("RESULT: FAIL watchdog after %0d cycles", cycles);
  close_vectors();
  $finish;
end

