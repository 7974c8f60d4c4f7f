// hornfels-demod top level
module hfs_top
  import hfs_pkg::*;
#(
    parameter hfs_cfg_t CFG = HFS_CFG_BUILD
) (
    input  logic                               clk_core,
    input  logic                               rst_core_n,
    input  logic                               clk_adc,
    input  logic                               rst_adc_n,
    input  logic [CFG.antennas-1:0][ADC_W-1:0] adc_i,
    input  logic [CFG.antennas-1:0][ADC_W-1:0] adc_q,
    output logic [CFG.antennas-1:0][AGC_W-1:0] agc_gain,
    input  logic [      APB_AW-1:0]            paddr,
    input  logic                               psel,
    input  logic                               penable,
    input  logic                               pwrite,
    input  logic [            31:0]            pwdata,
    input  logic [             3:0]            pstrb,
    input  logic [             2:0]            pprot,
    output logic [            31:0]            prdata,
    output logic                               pready,
    output logic                               pslverr,
    output logic                               irq,
    output logic                               m_axis_tvalid,
    input  logic                               m_axis_tready,
    output logic [     AXIS_DW-1:0]            m_axis_tdata,
    output logic [     AXIS_UW-1:0]            m_axis_tuser,
    output logic                               m_axis_tlast
);

  localparam int unsigned ANTENNAS = CFG.antennas;

  // Resets
  logic core_rst_n;
  logic adc_rst_n;

  hfs_rst_sync u_rst_core (
      .clk     (clk_core),
      .rst_n_in(rst_core_n),
      .rst_n   (core_rst_n)
  );

  hfs_rst_sync u_rst_adc (
      .clk     (clk_adc),
      .rst_n_in(rst_adc_n),
      .rst_n   (adc_rst_n)
  );

  // Configuration and status
  hfs_regset_t                    cfg;
  hfs_frame_cfg_t                 frame_cfg;
  logic                           cfg_commit;
  logic                           mode_commit;
  hfs_fe_status_t  [ANTENNAS-1:0] fe_status;
  hfs_acq_status_t                acq_status;
  hfs_trk_status_t                trk_status;
  hfs_event_t                     events;
  hfs_event_t                     sched_events;

  // Front ends and their FIFOs
  logic            [ANTENNAS-1:0] fifo_rvalid;
  logic            [ANTENNAS-1:0] fifo_rready;
  hfs_fifo_word_t  [ANTENNAS-1:0] fifo_rdata;
  logic            [ANTENNAS-1:0] fifo_overflow;
  logic            [ANTENNAS-1:0] fifo_flush;
  logic                           iq_hold;

  for (genvar a = 0; a < ANTENNAS; a++) begin : g_fe
    hfs_fe u_fe (
        .clk          (clk_adc),
        .rst_n        (adc_rst_n),
        .adc          ('{im: adc_q[a], re: adc_i[a]}),
        .agc_gain     (agc_gain[a]),
        .core_clk     (clk_core),
        .core_rst_n   (core_rst_n),
        .cfg          (cfg.fe),
        .iq_hold      (iq_hold),
        .status       (fe_status[a]),
        .fifo_rvalid  (fifo_rvalid[a]),
        .fifo_rready  (fifo_rready[a]),
        .fifo_rdata   (fifo_rdata[a]),
        .fifo_overflow(fifo_overflow[a]),
        .fifo_flush   (fifo_flush[a])
    );
  end

  // Resampler
  logic                         tnco_valid;
  hfs_tnco_upd_t                tnco_upd;
  logic                         cnco_valid;
  hfs_cnco_upd_t                cnco_upd;
  logic                         half_valid;
  logic                         half_on_time;
  hfs_cplx_t     [ANTENNAS-1:0] half_iq;
  logic                         sym_valid;
  hfs_sym_meta_t                sym_meta;
  hfs_cplx_t     [ANTENNAS-1:0] sym_iq;
  logic          [  TNCO_W-1:0] tnco_rate;
  logic          [  CNCO_W-1:0] cnco_freq;
  logic                         upd_late;

  // The late flag is counted as a deadline miss and cleared at once, so every
  // late update gives one event.
  hfs_rsmp #(
      .CFG(CFG)
  ) u_rsmp (
      .clk           (clk_core),
      .rst_n         (core_rst_n),
      .cfg           (cfg.rsmp),
      .fifo_rvalid   (fifo_rvalid),
      .fifo_rready   (fifo_rready),
      .fifo_rdata    (fifo_rdata),
      .tnco_upd_valid(tnco_valid),
      .tnco_upd      (tnco_upd),
      .cnco_upd_valid(cnco_valid),
      .cnco_upd      (cnco_upd),
      .half_valid    (half_valid),
      .half_on_time  (half_on_time),
      .half_iq       (half_iq),
      .sym_valid     (sym_valid),
      .sym_meta      (sym_meta),
      .sym_iq        (sym_iq),
      .tnco_rate     (tnco_rate),
      .cnco_freq     (cnco_freq),
      .upd_late      (upd_late),
      .upd_late_clear(upd_late)
  );

  // Correlator, acquisition and tracking
  logic                                 corr_req_valid;
  logic                                 corr_req_ready;
  hfs_corr_req_t                        corr_req;
  logic                                 corr_flush;
  logic                                 corr_rsp_valid;
  hfs_corr_rsp_t                        corr_rsp;
  hfs_acc_t           [   ANTENNAS-1:0] corr_value;
  logic                                 corr_busy;
  logic                                 corr_overrun;
  hfs_tbl_rd_t                          tbl_acq_rd;
  hfs_tbl_rsp_t                         tbl_acq_rsp;
  hfs_slip_rd_t                         slip_rd;
  hfs_slip_rsp_t                        slip_rsp;
  logic                                 acq_mer_valid;
  logic               [FRAME_IDX_W-1:0] acq_mer_frame;
  logic               [      MER_W-1:0] acq_mer;
  logic                                 false_lock;
  logic                                 ident_retry;
  logic                                 ident_fail;
  logic                                 acq_long_echo;
  logic                                 acq_span_echo;
  hfs_echo_far_t                        acq_echo_far;
  logic                                 coarse_valid;
  hfs_coarse_meas_t                     coarse;
  logic                                 coarse_done;
  hfs_coarse_result_t                   coarse_result;
  logic                                 peak_valid;
  hfs_peak_t                            peak;
  logic                                 frame_valid;
  hfs_frame_event_t                     frame_event;
  logic                                 lock_gained;
  logic                                 lock_lost;
  logic                                 boundary_move;
  logic                                 trk_busy;
  logic                                 trk_deadline_miss;
  logic                                 trk_deadline_error;
  logic                                 trk_report_lost;
  logic                                 drift_valid;
  logic                                 drift_ready;
  hfs_drift_t                           drift;
  logic                                 drift_lost;

  logic                                 off_valid;

  assign off_valid = half_valid && !half_on_time;

  hfs_corr #(
      .CFG(CFG)
  ) u_corr (
      .clk      (clk_core),
      .rst_n    (core_rst_n),
      .cfg      (cfg.acq),
      .sym_valid(sym_valid),
      .sym_meta (sym_meta),
      .sym      (sym_iq),
      .off_valid(off_valid),
      .off      (half_iq),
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
      .clk           (clk_core),
      .rst_n         (core_rst_n),
      .cfg           (cfg.acq),
      .sym_valid     (sym_valid),
      .sym_meta      (sym_meta),
      .corr_req_valid(corr_req_valid),
      .corr_req_ready(corr_req_ready),
      .corr_req      (corr_req),
      .corr_flush    (corr_flush),
      .corr_rsp_valid(corr_rsp_valid),
      .corr_rsp      (corr_rsp),
      .corr_value    (corr_value),
      .tbl_rd        (tbl_acq_rd),
      .tbl_rsp       (tbl_acq_rsp),
      .slip_rd       (slip_rd),
      .slip_rsp      (slip_rsp),
      .mode_commit   (mode_commit),
      .mer_valid     (acq_mer_valid),
      .mer_frame     (acq_mer_frame),
      .mer           (acq_mer),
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
      .long_echo     (acq_long_echo),
      .span_echo     (acq_span_echo),
      .echo_far      (acq_echo_far)
  );

  hfs_trk #(
      .CFG(CFG)
  ) u_trk (
      .clk           (clk_core),
      .rst_n         (core_rst_n),
      .cfg           (cfg.trk),
      .tnco_nominal  (cfg.rsmp.tnco_nominal),
      .sym_valid     (sym_valid),
      .sym_meta      (sym_meta),
      .coarse_valid  (coarse_valid),
      .coarse        (coarse),
      .coarse_done   (coarse_done),
      .coarse_result (coarse_result),
      .peak_valid    (peak_valid),
      .peak          (peak),
      .drift_valid   (drift_valid),
      .drift_ready   (drift_ready),
      .drift         (drift),
      .busy          (trk_busy),
      .cnco_valid    (cnco_valid),
      .cnco_upd      (cnco_upd),
      .tnco_valid    (tnco_valid),
      .tnco_upd      (tnco_upd),
      .status        (trk_status),
      .deadline_miss (trk_deadline_miss),
      .deadline_error(trk_deadline_error),
      .report_lost   (trk_report_lost)
  );

  // IQ loop hold over the frame heads
  hfs_fe_hold u_fe_hold (
      .clk        (clk_core),
      .rst_n      (core_rst_n),
      .sym_valid  (sym_valid),
      .sym_meta   (sym_meta),
      .frame_valid(frame_valid),
      .frame_event(frame_event),
      .lock_gained(lock_gained),
      .lock_lost  (lock_lost),
      .iq_hold    (iq_hold)
  );

  // Channel estimation
  logic          tap_valid;
  hfs_tap_beat_t tap;
  logic          cir_done_valid;
  hfs_cir_done_t cir_done;
  logic          chest_busy;
  logic          chest_overrun;

  hfs_chest #(
      .CFG(CFG)
  ) u_chest (
      .clk           (clk_core),
      .rst_n         (core_rst_n),
      .cfg           (cfg.chest),
      .margin        (cfg.acq.margin),
      .pn_taps       (cfg.acq.pn_taps),
      .frame_valid   (frame_valid),
      .frame_event   (frame_event),
      .lock_gained   (lock_gained),
      .long_echo     (acq_long_echo),
      .span_echo     (acq_span_echo),
      .far_paths     (acq_echo_far),
      .cir_req_valid (corr_req_valid && corr_req_ready && (corr_req.pass == HFS_PASS_CIR)),
      .cir_req_state (corr_req.state),
      .corr_rsp_valid(corr_rsp_valid),
      .corr_rsp      (corr_rsp),
      .corr_value    (corr_value),
      .tap_valid     (tap_valid),
      .tap           (tap),
      .cir_done_valid(cir_done_valid),
      .cir_done      (cir_done),
      .drift_valid   (drift_valid),
      .drift_ready   (drift_ready),
      .drift         (drift),
      .drift_lost    (drift_lost),
      .busy          (chest_busy),
      .overrun       (chest_overrun)
  );

  // Frame jobs
  logic                                      pnr_req_valid;
  logic                                      pnr_req_ready;
  hfs_pnr_req_t                              pnr_req;
  logic                                      pnr_rsp_valid;
  hfs_pnr_rsp_t                              pnr_rsp;
  hfs_mem_req_t                              pnr_mem;
  logic          [   MEM_DW-1:0]             pnr_rdata;
  logic                                      tap_rd_valid;
  hfs_tap_rd_t                               tap_rd;
  hfs_tap_t                                  tap_rd_data;
  hfs_tbl_rd_t                               tbl_pnr_rd;
  hfs_tbl_rsp_t                              tbl_pnr_rsp;
  logic                                      pnr_busy;

  logic                                      fft_req_valid;
  logic                                      fft_req_ready;
  hfs_fft_req_t                              fft_req;
  logic                                      fft_rsp_valid;
  hfs_fft_rsp_t                              fft_rsp;
  hfs_mem_req_t                              fft_op_mem;
  logic          [   MEM_DW-1:0]             fft_op_rdata;
  hfs_mem_req_t                              fft_scr_mem;
  logic          [   MEM_DW-1:0]             fft_scr_rdata;

  logic                                      eq_req_valid;
  logic                                      eq_req_ready;
  hfs_eq_req_t                               eq_req;
  hfs_eq_ant_t   [ ANTENNAS-1:0]             eq_ant;
  logic                                      eq_rsp_valid;
  hfs_eq_rsp_t                               eq_rsp;
  hfs_mem_req_t  [ ANTENNAS-1:0]             eq_y_mem;
  logic          [ ANTENNAS-1:0][MEM_DW-1:0] eq_y_rdata;
  hfs_mem_req_t  [ ANTENNAS-1:0]             eq_h_mem;
  logic          [ ANTENNAS-1:0][MEM_DW-1:0] eq_h_rdata;
  logic                                      eq_out_valid;
  logic          [CARRIER_W-1:0]             eq_out_addr;
  hfs_out_word_t                             eq_out_word;
  logic                                      eq_busy;

  hfs_pnr #(
      .CFG(CFG)
  ) u_pnr (
      .clk         (clk_core),
      .rst_n       (core_rst_n),
      .cfg         (frame_cfg.acq),
      .req_valid   (pnr_req_valid),
      .req_ready   (pnr_req_ready),
      .req         (pnr_req),
      .rsp_valid   (pnr_rsp_valid),
      .rsp         (pnr_rsp),
      .mem         (pnr_mem),
      .mem_rdata   (pnr_rdata),
      .tap_rd_valid(tap_rd_valid),
      .tap_rd      (tap_rd),
      .tap_rd_data (tap_rd_data),
      .tbl_rd      (tbl_pnr_rd),
      .tbl_rsp     (tbl_pnr_rsp),
      .busy        (pnr_busy)
  );

  hfs_fft u_fft (
      .clk          (clk_core),
      .rst_n        (core_rst_n),
      .req_valid    (fft_req_valid),
      .req_ready    (fft_req_ready),
      .req          (fft_req),
      .rsp_valid    (fft_rsp_valid),
      .rsp          (fft_rsp),
      .operand_req  (fft_op_mem),
      .operand_rdata(fft_op_rdata),
      .scratch_req  (fft_scr_mem),
      .scratch_rdata(fft_scr_rdata)
  );

  hfs_eq #(
      .CFG(CFG)
  ) u_eq (
      .clk      (clk_core),
      .rst_n    (core_rst_n),
      .cfg      (frame_cfg.eq),
      .req_valid(eq_req_valid),
      .req_ready(eq_req_ready),
      .req      (eq_req),
      .ant      (eq_ant),
      .rsp_valid(eq_rsp_valid),
      .rsp      (eq_rsp),
      .y_mem    (eq_y_mem),
      .y_rdata  (eq_y_rdata),
      .h_mem    (eq_h_mem),
      .h_rdata  (eq_h_rdata),
      .out_valid(eq_out_valid),
      .out_addr (eq_out_addr),
      .out_word (eq_out_word),
      .busy     (eq_busy)
  );

  // MER of each equalized frame, for the false-lock rule
  assign acq_mer_valid = eq_rsp_valid;
  assign acq_mer_frame = eq_rsp.frame;
  assign acq_mer       = eq_rsp.mer;

  // Scheduler and output stream
  hfs_axis_data_t axis_data;
  hfs_axis_user_t axis_user;

  hfs_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk           (clk_core),
      .rst_n         (core_rst_n),
      .cfg           (cfg),
      .frame_cfg     (frame_cfg),
      .sym_valid     (sym_valid),
      .sym_meta      (sym_meta),
      .sym_iq        (sym_iq),
      .frame_valid   (frame_valid),
      .frame         (frame_event),
      .tap_valid     (tap_valid),
      .tap           (tap),
      .cir_done_valid(cir_done_valid),
      .cir_done      (cir_done),
      .pnr_req_valid (pnr_req_valid),
      .pnr_req_ready (pnr_req_ready),
      .pnr_req       (pnr_req),
      .pnr_rsp_valid (pnr_rsp_valid),
      .pnr_rsp       (pnr_rsp),
      .pnr_mem       (pnr_mem),
      .pnr_rdata     (pnr_rdata),
      .tap_rd_valid  (tap_rd_valid),
      .tap_rd        (tap_rd),
      .tap_rd_data   (tap_rd_data),
      .fft_req_valid (fft_req_valid),
      .fft_req_ready (fft_req_ready),
      .fft_req       (fft_req),
      .fft_rsp_valid (fft_rsp_valid),
      .fft_rsp       (fft_rsp),
      .fft_op_mem    (fft_op_mem),
      .fft_op_rdata  (fft_op_rdata),
      .fft_scr_mem   (fft_scr_mem),
      .fft_scr_rdata (fft_scr_rdata),
      .eq_req_valid  (eq_req_valid),
      .eq_req_ready  (eq_req_ready),
      .eq_req        (eq_req),
      .eq_ant        (eq_ant),
      .eq_rsp_valid  (eq_rsp_valid),
      .eq_rsp        (eq_rsp),
      .eq_y_mem      (eq_y_mem),
      .eq_y_rdata    (eq_y_rdata),
      .eq_h_mem      (eq_h_mem),
      .eq_h_rdata    (eq_h_rdata),
      .eq_out_valid  (eq_out_valid),
      .eq_out_addr   (eq_out_addr),
      .eq_out_word   (eq_out_word),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (axis_data),
      .m_axis_tuser  (axis_user),
      .m_axis_tlast  (m_axis_tlast),
      .evt           (sched_events)
  );

  assign m_axis_tdata = axis_data;
  assign m_axis_tuser = axis_user;

  // Every FIFO is flushed by the same two resets but finishes its handshake in its
  // own cycle, so one flush is reported when the last antenna is through.
  logic [ANTENNAS-1:0] flush_seen_q;
  logic [ANTENNAS-1:0] flush_seen;
  logic                flush_all;

  assign flush_seen = flush_seen_q | fifo_flush;
  assign flush_all  = &flush_seen;

  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      flush_seen_q <= '0;
    end else begin
      flush_seen_q <= flush_all ? '0 : flush_seen;
    end
  end

  // Events into the counters and the interrupt status
  always_comb begin
    events               = '0;
    events.lock_gained   = lock_gained;
    events.lock_lost     = lock_lost;
    events.frame_done    = sched_events.frame_done;
    events.frame_drop    = sched_events.frame_drop;
    events.fifo_flush    = flush_all;
    events.fifo_overflow = |fifo_overflow;
    events.deadline_miss = trk_deadline_miss || sched_events.deadline_miss || upd_late;
    events.span_warn     = cir_done_valid && cir_done.span_warn;
    events.long_echo     = cir_done_valid && cir_done.long_echo;
    events.boundary_move = boundary_move;
    events.false_lock    = false_lock;
    events.ident_retry   = ident_retry;
    events.ident_fail    = ident_fail;
    events.mode_discard  = sched_events.mode_discard;
    events.report_lost   = trk_report_lost || drift_lost;
  end

  // Registers
  hfs_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk        (clk_core),
      .rst_n      (core_rst_n),
      .paddr      (paddr),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .irq        (irq),
      .cfg        (cfg),
      .cfg_commit (cfg_commit),
      .mode_commit(mode_commit),
      .frame_valid(frame_valid),
      .frame      (frame_event),
      .fe_status  (fe_status),
      .acq_status (acq_status),
      .trk_status (trk_status),
      .mer        (eq_rsp.mer),
      .events     (events),
      .tap_valid  (tap_valid),
      .tap        (tap),
      .tbl_acq_rd (tbl_acq_rd),
      .tbl_acq_rsp(tbl_acq_rsp),
      .tbl_pnr_rd (tbl_pnr_rd),
      .tbl_pnr_rsp(tbl_pnr_rsp),
      .slip_rd    (slip_rd),
      .slip_rsp   (slip_rsp)
  );

`ifndef SYNTHESIS
  // Assertions
  logic               stalled;
  logic [AXIS_DW-1:0] stalled_data;
  logic [AXIS_UW-1:0] stalled_user;
  logic               stalled_last;

  always_ff @(posedge clk_core) begin
    stalled      <= m_axis_tvalid && !m_axis_tready;
    stalled_data <= m_axis_tdata;
    stalled_user <= m_axis_tuser;
    stalled_last <= m_axis_tlast;
  end

  a_stream_held :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      stalled |-> m_axis_tvalid && m_axis_tdata == stalled_data && m_axis_tuser == stalled_user &&
      m_axis_tlast == stalled_last);
`endif

endmodule
