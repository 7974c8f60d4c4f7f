// Probes of the top-level testbench, bound into the units by module name

bind hfs_acq top_acq_probe acq_probe (
    .clk        (clk),
    .rst_n      (rst_n),
    .frame_valid(frame_valid),
    .frame_event(frame_event),
    .lock_lost  (lock_lost)
);

bind hfs_eq top_eq_probe #(
    .CFG(CFG)
) eq_probe (
    .clk      (clk),
    .rst_n    (rst_n),
    .cfg      (cfg),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req      (req),
    .ant      (ant),
    .y_mem    (y_mem),
    .y_rdata  (y_rdata),
    .h_mem    (h_mem),
    .h_rdata  (h_rdata),
    .out_valid(out_valid),
    .out_addr (out_addr),
    .out_word (out_word),
    .rsp_valid(rsp_valid),
    .rsp      (rsp)
);

bind hfs_fft top_fft_probe fft_probe (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid    (req_valid),
    .req_ready    (req_ready),
    .req          (req),
    .rsp_valid    (rsp_valid),
    .rsp          (rsp),
    .operand_req  (operand_req),
    .operand_rdata(operand_rdata)
);

bind hfs_rsmp top_rsmp_probe #(
    .CFG(CFG)
) rsmp_probe (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg           (cfg),
    .fifo_rvalid   (fifo_rvalid),
    .fifo_rready   (fifo_rready),
    .fifo_rdata    (fifo_rdata),
    .tnco_upd_valid(tnco_upd_valid),
    .tnco_upd      (tnco_upd),
    .cnco_upd_valid(cnco_upd_valid),
    .cnco_upd      (cnco_upd),
    .half_valid    (half_valid),
    .half_on_time  (half_on_time),
    .half_iq       (half_iq),
    .sym_valid     (sym_valid),
    .sym_meta      (sym_meta),
    .sym_iq        (sym_iq)
);

bind hfs_acq top_state_probe state_probe (
    .clk        (clk),
    .rst_n      (rst_n),
    .mode_commit(mode_commit),
    .lock_lost  (lock_lost),
    .status     (status)
);

bind hfs_trk top_report_probe report_probe (
    .clk        (clk),
    .rst_n      (rst_n),
    .report_lost(report_lost)
);

bind hfs_trk top_cnco_probe cnco_probe (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg        (cfg),
    .sym_valid  (sym_valid),
    .sym_meta   (sym_meta),
    .peak_valid (peak_valid),
    .peak       (peak),
    .drift_taken(drift_valid && drift_ready),
    .drift      (drift),
    .cnco_valid (cnco_valid),
    .cnco_upd   (cnco_upd)
);

bind hfs_chest top_far_probe far_probe (
    .clk      (clk),
    .rst_n    (rst_n),
    .far_paths(far_paths)
);

// Unit vectors for the chain comparison (with +chain)
bind hfs_fe top_fe_probe fe_vectors (
    .clk        (clk),
    .rst_n      (rst_n),
    .adc        (adc),
    .agc_gain   (agc_gain),
    .core_clk   (core_clk),
    .core_rst_n (core_rst_n),
    .cfg        (cfg),
    .cfg_adc    (cfg_adc),
    .iq_hold_adc(iq_hold_adc),
    .fifo_rvalid(fifo_rvalid),
    .fifo_rready(fifo_rready),
    .fifo_rdata (fifo_rdata)
);

bind hfs_corr top_corr_probe #(
    .CFG(CFG),
    .DIR("corr")
) corr_vectors (
    .clk      (clk),
    .rst_n    (rst_n),
    .cfg      (cfg),
    .sym_valid(sym_valid),
    .sym_meta (sym_meta),
    .sym      (sym),
    .off_valid(off_valid),
    .off      (off),
    .flush    (flush),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req      (req),
    .rsp_valid(rsp_valid),
    .rsp      (rsp),
    .rsp_value(rsp_value)
);

// The acquisition files take no symbol values
bind hfs_acq top_corr_probe #(
    .CFG(CFG),
    .DIR("acq")
) corr_vectors (
    .clk      (clk),
    .rst_n    (rst_n),
    .cfg      (cfg),
    .sym_valid(sym_valid),
    .sym_meta (sym_meta),
    .sym      ('0),
    .off_valid(1'b0),
    .off      ('0),
    .flush    (corr_flush),
    .req_valid(corr_req_valid),
    .req_ready(corr_req_ready),
    .req      (corr_req),
    .rsp_valid(corr_rsp_valid),
    .rsp      (corr_rsp),
    .rsp_value(corr_value)
);

bind hfs_acq top_meas_probe #(
    .DIR("acq")
) meas_vectors (
    .clk         (clk),
    .rst_n       (rst_n),
    .coarse_valid(coarse_valid),
    .coarse      (coarse),
    .peak_valid  (peak_valid),
    .peak        (peak),
    .drift_taken (1'b0),
    .drift       ('0),
    .frame_valid (frame_valid),
    .frame_event (frame_event)
);

bind hfs_trk top_meas_probe #(
    .DIR("trk")
) meas_vectors (
    .clk         (clk),
    .rst_n       (rst_n),
    .coarse_valid(coarse_valid),
    .coarse      (coarse),
    .peak_valid  (peak_valid),
    .peak        (peak),
    .drift_taken (drift_valid && drift_ready),
    .drift       (drift),
    .frame_valid (1'b0),
    .frame_event ('0)
);

bind hfs_trk top_trk_probe trk_vectors (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg          (cfg),
    .tnco_nominal (tnco_nominal),
    .sym_valid    (sym_valid),
    .sym_meta     (sym_meta),
    .coarse_valid (coarse_valid),
    .coarse       (coarse),
    .peak_valid   (peak_valid),
    .peak         (peak),
    .drift_taken  (drift_valid && drift_ready),
    .drift        (drift),
    .busy         (busy),
    .report_lost  (report_lost),
    .cnco_valid   (cnco_valid),
    .cnco_upd     (cnco_upd),
    .tnco_valid   (tnco_valid),
    .tnco_upd     (tnco_upd),
    .deadline_miss(deadline_miss)
);

bind hfs_chest top_chest_probe #(
    .CFG(CFG)
) chest_vectors (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg           (cfg),
    .margin        (margin),
    .frame_valid   (frame_valid),
    .frame_event   (frame_event),
    .lock_gained   (lock_gained),
    .long_echo     (long_echo),
    .span_echo     (span_echo),
    .far_paths     (far_paths),
    .corr_rsp_valid(corr_rsp_valid),
    .corr_rsp      (corr_rsp),
    .corr_value    (corr_value),
    .tap_valid     (tap_valid),
    .tap           (tap),
    .cir_done_valid(cir_done_valid),
    .cir_done      (cir_done),
    .pn_taps       (pn_taps),
    .cir_req_valid (cir_req_valid),
    .cir_req_state (cir_req_state),
    .drift_valid   (drift_valid),
    .drift_ready   (drift_ready),
    .drift         (drift),
    .drift_lost    (drift_lost),
    .busy          (busy)
);

bind hfs_pnr top_pnr_probe #(
    .CFG(CFG)
) pnr_vectors (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg         (cfg),
    .req_valid   (req_valid),
    .req_ready   (req_ready),
    .req         (req),
    .rsp_valid   (rsp_valid),
    .mem         (mem),
    .mem_rdata   (mem_rdata),
    .tap_rd_valid(tap_rd_valid),
    .tap_rd      (tap_rd),
    .tap_rd_data (tap_rd_data),
    .tbl_rd      (tbl_rd),
    .tbl_rsp     (tbl_rsp)
);

bind hfs_sched top_axis_probe axis_vectors (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_axis_tvalid),
    .tready(m_axis_tready),
    .tdata (m_axis_tdata),
    .tuser (m_axis_tuser),
    .tlast (m_axis_tlast)
);

// Both ends of every connection in hfs_top (with +chain). They are built only into the
// models of top_bittrue, so the other runs do not carry their per-cycle cost. Each line
// names the unit at one end, the connection, and the strobe and value seen there.
`ifdef HFS_TOP_LINKS

// Frame-store rows from the writer (with +chain) and busy cycles of the shared resources
// (with +occupancy)
bind hfs_sched top_store_probe #(
    .CFG(CFG)
) store_vectors (
    .clk       (clk),
    .rst_n     (rst_n),
    .writer_req(writer_req),
    .slot_frame({slot_desc[1].frame, slot_desc[0].frame})
);

bind hfs_ram_sp top_busy_probe port_busy (
    .clk  (clk),
    .rst_n(1'b1),
    .busy (en)
);

bind hfs_ram_1r1w top_busy_probe read_busy (
    .clk  (clk),
    .rst_n(1'b1),
    .busy (ren)
);

bind hfs_ram_1r1w top_busy_probe write_busy (
    .clk  (clk),
    .rst_n(1'b1),
    .busy (wen)
);

bind hfs_corr top_busy_probe corr_busy (
    .clk  (clk),
    .rst_n(rst_n),
    .busy (busy)
);

bind hfs_fft top_busy_probe fft_busy (
    .clk  (clk),
    .rst_n(rst_n),
    .busy (!req_ready)
);

bind hfs_pnr top_busy_probe pnr_busy (
    .clk  (clk),
    .rst_n(rst_n),
    .busy (busy)
);

bind hfs_eq top_busy_probe eq_busy (
    .clk  (clk),
    .rst_n(rst_n),
    .busy (busy)
);

bind hfs_pnr top_job_probe pnr_jobs (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_taken(req_valid && req_ready),
    .rsp_valid(rsp_valid)
);

bind hfs_chest top_tap_count_probe #(
    .CFG(CFG)
) tap_count (
    .clk           (clk),
    .rst_n         (rst_n),
    .cir_done_valid(cir_done_valid),
    .cir_done      (cir_done)
);

bind hfs_sched top_store_reuse_probe store_reuse (
    .clk         (clk),
    .rst_n       (rst_n),
    .margin      (cfg.acq.margin),
    .frame_valid (frame_valid),
    .frame       (frame),
    .sym_valid   (sym_valid),
    .sym_meta    (sym_meta),
    .eq_rsp_valid(eq_rsp_valid),
    .eq_frame    (eq_rsp.frame)
);

bind hfs_sched top_busy_report busy_report ();

// verilog_format: off
`define HFS_LINK_PROBE(SIDE, LINK, CLOCK, RESET, STROBE, VALUE, LATENCY, LEVEL) \
  bind hfs_``SIDE top_link_probe #( \
      .WIDTH  ($bits(VALUE)), \
      .NAME   (`"LINK.SIDE`"), \
      .DELAY  (LATENCY), \
      .CHANGES(LEVEL) \
  ) link_``LINK ( \
      .clk  (CLOCK), \
      .rst_n(RESET), \
      .valid(STROBE), \
      .data (VALUE) \
  );
`define HFS_LINK(SIDE, LINK, STROBE, VALUE) \
  `HFS_LINK_PROBE(SIDE, LINK, clk, rst_n, STROBE, VALUE, 0, 1'b0)
`define HFS_LINK_READ(SIDE, LINK, LATENCY, STROBE, VALUE) \
  `HFS_LINK_PROBE(SIDE, LINK, clk, rst_n, STROBE, VALUE, LATENCY, 1'b0)
`define HFS_LINK_LEVEL(SIDE, LINK, VALUE) \
  `HFS_LINK_PROBE(SIDE, LINK, clk, rst_n, 1'b1, VALUE, 0, 1'b1)
`define HFS_LINK_CORE(LINK, STROBE, VALUE) \
  `HFS_LINK_PROBE(top, LINK, clk_core, core_rst_n, STROBE, VALUE, 0, 1'b0)
`define HFS_LINK_CORE_LEVEL(LINK, VALUE) \
  `HFS_LINK_PROBE(top, LINK, clk_core, core_rst_n, 1'b1, VALUE, 0, 1'b1)
// verilog_format: on

// Symbol stream and loop updates
`HFS_LINK(rsmp, sym, sym_valid, {sym_meta, sym_iq})
`HFS_LINK(corr, sym, sym_valid, {sym_meta, sym})
`HFS_LINK(sched, sym, sym_valid, {sym_meta, sym_iq})

`HFS_LINK(rsmp, sym_meta, sym_valid, sym_meta)
`HFS_LINK(acq, sym_meta, sym_valid, sym_meta)
`HFS_LINK(trk, sym_meta, sym_valid, sym_meta)

`HFS_LINK(trk, tnco, tnco_valid, tnco_upd)
`HFS_LINK(rsmp, tnco, tnco_upd_valid, tnco_upd)

`HFS_LINK(trk, cnco, cnco_valid, cnco_upd)
`HFS_LINK(rsmp, cnco, cnco_upd_valid, cnco_upd)

// Correlator and acquisition
`HFS_LINK(acq, corr_req, corr_req_valid && corr_req_ready, corr_req)
`HFS_LINK(corr, corr_req, req_valid && req_ready, req)

`HFS_LINK_LEVEL(acq, corr_hs, {corr_req_valid, corr_req_ready, corr_flush})
`HFS_LINK_LEVEL(corr, corr_hs, {req_valid, req_ready, flush})

`HFS_LINK(corr, corr_rsp, rsp_valid, {rsp, rsp_value})
`HFS_LINK(acq, corr_rsp, corr_rsp_valid, {corr_rsp, corr_value})
`HFS_LINK(chest, corr_rsp, corr_rsp_valid, {corr_rsp, corr_value})

`HFS_LINK(acq, coarse, coarse_valid, coarse)
`HFS_LINK(trk, coarse, coarse_valid, coarse)

`HFS_LINK(trk, coarse_result, coarse_done, coarse_result)
`HFS_LINK(acq, coarse_result, coarse_done, coarse_result)

`HFS_LINK(acq, peak, peak_valid, peak)
`HFS_LINK(trk, peak, peak_valid, peak)

// Frame events and channel taps
`HFS_LINK(acq, frame, frame_valid, frame_event)
`HFS_LINK(chest, frame, frame_valid, frame_event)
`HFS_LINK(sched, frame, frame_valid, frame)
`HFS_LINK(regs, frame, frame_valid, frame)

`HFS_LINK(chest, tap, tap_valid, tap)
`HFS_LINK(sched, tap, tap_valid, tap)
`HFS_LINK(regs, tap, tap_valid, tap)

`HFS_LINK(chest, cir_done, cir_done_valid, cir_done)
`HFS_LINK(sched, cir_done, cir_done_valid, cir_done)

// PN removal
`HFS_LINK(sched, pnr_req, pnr_req_valid && pnr_req_ready, pnr_req)
`HFS_LINK(pnr, pnr_req, req_valid && req_ready, req)

`HFS_LINK(pnr, pnr_rsp, rsp_valid, rsp)
`HFS_LINK(sched, pnr_rsp, pnr_rsp_valid, pnr_rsp)

`HFS_LINK(pnr, pnr_mem, mem.en, mem)
`HFS_LINK(sched, pnr_mem, pnr_mem.en, pnr_mem)

`HFS_LINK_READ(sched, pnr_rdata, JOB_RD_LAT, pnr_mem.en && !pnr_mem.we, pnr_rdata)
`HFS_LINK_READ(pnr, pnr_rdata, JOB_RD_LAT, mem.en && !mem.we, mem_rdata)

`HFS_LINK(pnr, tap_rd, tap_rd_valid, tap_rd)
`HFS_LINK(sched, tap_rd, tap_rd_valid, tap_rd)

`HFS_LINK_READ(sched, tap_rd_data, TAP_RD_LAT, tap_rd_valid, tap_rd_data)
`HFS_LINK_READ(pnr, tap_rd_data, TAP_RD_LAT, tap_rd_valid, tap_rd_data)

// Table reads
`HFS_LINK_LEVEL(pnr, tbl_pnr_rd, tbl_rd)
`HFS_LINK_LEVEL(regs, tbl_pnr_rd, tbl_pnr_rd)

`HFS_LINK_LEVEL(regs, tbl_pnr_rsp, tbl_pnr_rsp)
`HFS_LINK_LEVEL(pnr, tbl_pnr_rsp, tbl_rsp)

`HFS_LINK_LEVEL(acq, tbl_acq_rd, tbl_rd)
`HFS_LINK_LEVEL(regs, tbl_acq_rd, tbl_acq_rd)

`HFS_LINK_LEVEL(regs, tbl_acq_rsp, tbl_acq_rsp)
`HFS_LINK_LEVEL(acq, tbl_acq_rsp, tbl_rsp)

// FFT jobs and buffers
`HFS_LINK(sched, fft_req, fft_req_valid && fft_req_ready, fft_req)
`HFS_LINK(fft, fft_req, req_valid && req_ready, req)

`HFS_LINK(fft, fft_rsp, rsp_valid, rsp)
`HFS_LINK(sched, fft_rsp, fft_rsp_valid, fft_rsp)

`HFS_LINK(fft, fft_op_mem, operand_req.en, operand_req)
`HFS_LINK(sched, fft_op_mem, fft_op_mem.en, fft_op_mem)

`HFS_LINK_READ(sched, fft_op_rdata, JOB_RD_LAT, fft_op_mem.en && !fft_op_mem.we, fft_op_rdata)
`HFS_LINK_READ(fft, fft_op_rdata, JOB_RD_LAT, operand_req.en && !operand_req.we, operand_rdata)

`HFS_LINK(fft, fft_scr_mem, scratch_req.en, scratch_req)
`HFS_LINK(sched, fft_scr_mem, fft_scr_mem.en, fft_scr_mem)

`HFS_LINK_READ(sched, fft_scr_rdata, JOB_RD_LAT, fft_scr_mem.en && !fft_scr_mem.we, fft_scr_rdata)
`HFS_LINK_READ(fft, fft_scr_rdata, JOB_RD_LAT, scratch_req.en && !scratch_req.we, scratch_rdata)

// Equalizer
`HFS_LINK(sched, eq_req, eq_req_valid && eq_req_ready, {eq_req, eq_ant})
`HFS_LINK(eq, eq_req, req_valid && req_ready, {req, ant})

`HFS_LINK(eq, eq_rsp, rsp_valid, rsp)
`HFS_LINK(sched, eq_rsp, eq_rsp_valid, eq_rsp)

`HFS_LINK(eq, eq_y_mem, y_mem[0].en, y_mem)
`HFS_LINK(sched, eq_y_mem, eq_y_mem[0].en, eq_y_mem)

`HFS_LINK_READ(sched, eq_y_rdata, JOB_RD_LAT, eq_y_mem[0].en && !eq_y_mem[0].we, eq_y_rdata)
`HFS_LINK_READ(eq, eq_y_rdata, JOB_RD_LAT, y_mem[0].en && !y_mem[0].we, y_rdata)

`HFS_LINK(eq, eq_h_mem, h_mem[0].en, h_mem)
`HFS_LINK(sched, eq_h_mem, eq_h_mem[0].en, eq_h_mem)

`HFS_LINK_READ(sched, eq_h_rdata, JOB_RD_LAT, eq_h_mem[0].en && !eq_h_mem[0].we, eq_h_rdata)
`HFS_LINK_READ(eq, eq_h_rdata, JOB_RD_LAT, h_mem[0].en && !h_mem[0].we, h_rdata)

`HFS_LINK(eq, eq_out, out_valid, {out_addr, out_word})
`HFS_LINK(sched, eq_out, eq_out_valid, {eq_out_addr, eq_out_word})

`HFS_LINK_LEVEL(eq, mer, rsp.mer)
`HFS_LINK_LEVEL(regs, mer, mer)

// Output stream
`HFS_LINK(sched, axis, m_axis_tvalid && m_axis_tready, {m_axis_tdata, m_axis_tuser, m_axis_tlast})
`HFS_LINK_CORE(axis, m_axis_tvalid && m_axis_tready, {m_axis_tdata, m_axis_tuser, m_axis_tlast})

`HFS_LINK_LEVEL(sched, axis_hs, {m_axis_tvalid, m_axis_tready})
`HFS_LINK_CORE_LEVEL(axis_hs, {m_axis_tvalid, m_axis_tready})

// Configuration
`HFS_LINK_LEVEL(regs, cfg_fe, cfg.fe)

`HFS_LINK_LEVEL(regs, cfg_rsmp, cfg.rsmp)
`HFS_LINK_LEVEL(rsmp, cfg_rsmp, cfg)

`HFS_LINK_LEVEL(regs, tnco_nominal, cfg.rsmp.tnco_nominal)
`HFS_LINK_LEVEL(trk, tnco_nominal, tnco_nominal)

`HFS_LINK_LEVEL(regs, cfg_acq, cfg.acq)
`HFS_LINK_LEVEL(acq, cfg_acq, cfg)
`HFS_LINK_LEVEL(corr, cfg_acq, cfg)

`HFS_LINK_LEVEL(regs, margin, cfg.acq.margin)
`HFS_LINK_LEVEL(chest, margin, margin)

`HFS_LINK_LEVEL(regs, cfg_trk, cfg.trk)
`HFS_LINK_LEVEL(trk, cfg_trk, cfg)

`HFS_LINK_LEVEL(regs, cfg_chest, cfg.chest)
`HFS_LINK_LEVEL(chest, cfg_chest, cfg)

`HFS_LINK_LEVEL(regs, cfg, cfg)
`HFS_LINK_LEVEL(sched, cfg, cfg)

`HFS_LINK_LEVEL(sched, frame_cfg_acq, frame_cfg.acq)
`HFS_LINK_LEVEL(pnr, frame_cfg_acq, cfg)

`HFS_LINK_LEVEL(sched, frame_cfg_eq, frame_cfg.eq)
`HFS_LINK_LEVEL(eq, frame_cfg_eq, cfg)

// Status, MER and slips
`HFS_LINK_LEVEL(acq, acq_status, status)
`HFS_LINK_LEVEL(regs, acq_status, acq_status)

`HFS_LINK_LEVEL(trk, trk_status, status)
`HFS_LINK_LEVEL(regs, trk_status, trk_status)

`HFS_LINK(eq, mer_acq, rsp_valid, {rsp.frame, rsp.mer})
`HFS_LINK(acq, mer_acq, mer_valid, {mer_frame, mer})

`HFS_LINK_LEVEL(acq, slip_rd, slip_rd)
`HFS_LINK_LEVEL(regs, slip_rd, slip_rd)

`HFS_LINK_LEVEL(regs, slip_rsp, slip_rsp)
`HFS_LINK_LEVEL(acq, slip_rsp, slip_rsp)

`HFS_LINK_LEVEL(regs, mode_commit, mode_commit)
`HFS_LINK_LEVEL(acq, mode_commit, mode_commit)

`HFS_LINK_LEVEL(acq, echo, {long_echo, span_echo})
`HFS_LINK_LEVEL(chest, echo, {long_echo, span_echo})

`HFS_LINK_LEVEL(acq, echo_far, echo_far)
`HFS_LINK_LEVEL(chest, echo_far, far_paths)

`undef HFS_LINK_PROBE
`undef HFS_LINK
`undef HFS_LINK_READ
`undef HFS_LINK_LEVEL
`undef HFS_LINK_CORE
`undef HFS_LINK_CORE_LEVEL
`endif
