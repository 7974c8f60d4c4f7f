// Probes of the top-level testbench, bound into the units by module name

bind hfs_acq top_acq_probe acq_probe (
    .clk        (clk),
    .rst_n      (rst_n),
    .frame_valid(frame_valid),
    .frame_event(frame_event)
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
    .peak_valid   (peak_valid),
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
    .long_echo     (long_echo),
    .span_echo     (span_echo),
    .corr_rsp_valid(corr_rsp_valid),
    .corr_rsp      (corr_rsp),
    .corr_value    (corr_value),
    .tap_valid     (tap_valid),
    .tap           (tap),
    .cir_done_valid(cir_done_valid),
    .cir_done      (cir_done),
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
// models of top_bittrue, so the other runs do not carry their per-cycle cost.
`ifdef HFS_TOP_LINKS
bind hfs_rsmp top_link_probe #(
    .WIDTH($bits({sym_meta, sym_iq})),
    .NAME ("sym.rsmp")
) link_sym (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sym_valid),
    .data ({sym_meta, sym_iq})
);

bind hfs_corr top_link_probe #(
    .WIDTH($bits({sym_meta, sym})),
    .NAME ("sym.corr")
) link_sym (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sym_valid),
    .data ({sym_meta, sym})
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits({sym_meta, sym_iq})),
    .NAME ("sym.sched")
) link_sym (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sym_valid),
    .data ({sym_meta, sym_iq})
);

bind hfs_rsmp top_link_probe #(
    .WIDTH($bits(sym_meta)),
    .NAME ("sym_meta.rsmp")
) link_sym_meta (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sym_valid),
    .data (sym_meta)
);

bind hfs_acq top_link_probe #(
    .WIDTH($bits(sym_meta)),
    .NAME ("sym_meta.acq")
) link_sym_meta (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sym_valid),
    .data (sym_meta)
);

bind hfs_trk top_link_probe #(
    .WIDTH($bits(sym_meta)),
    .NAME ("sym_meta.trk")
) link_sym_meta (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sym_valid),
    .data (sym_meta)
);

bind hfs_trk top_link_probe #(
    .WIDTH($bits(tnco_upd)),
    .NAME ("tnco.trk")
) link_tnco (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(tnco_valid),
    .data (tnco_upd)
);

bind hfs_rsmp top_link_probe #(
    .WIDTH($bits(tnco_upd)),
    .NAME ("tnco.rsmp")
) link_tnco (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(tnco_upd_valid),
    .data (tnco_upd)
);

bind hfs_trk top_link_probe #(
    .WIDTH($bits(cnco_upd)),
    .NAME ("cnco.trk")
) link_cnco (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cnco_valid),
    .data (cnco_upd)
);

bind hfs_rsmp top_link_probe #(
    .WIDTH($bits(cnco_upd)),
    .NAME ("cnco.rsmp")
) link_cnco (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cnco_upd_valid),
    .data (cnco_upd)
);

bind hfs_acq top_link_probe #(
    .WIDTH($bits(corr_req)),
    .NAME ("corr_req.acq")
) link_corr_req (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(corr_req_valid && corr_req_ready),
    .data (corr_req)
);

bind hfs_corr top_link_probe #(
    .WIDTH($bits(req)),
    .NAME ("corr_req.corr")
) link_corr_req (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(req_valid && req_ready),
    .data (req)
);

bind hfs_acq top_link_probe #(
    .WIDTH($bits({corr_req_valid, corr_req_ready, corr_flush})),
    .NAME("corr_hs.acq"),
    .CHANGES(1'b1)
) link_corr_hs (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data ({corr_req_valid, corr_req_ready, corr_flush})
);

bind hfs_corr top_link_probe #(
    .WIDTH($bits({req_valid, req_ready, flush})),
    .NAME("corr_hs.corr"),
    .CHANGES(1'b1)
) link_corr_hs (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data ({req_valid, req_ready, flush})
);

bind hfs_corr top_link_probe #(
    .WIDTH($bits({rsp, rsp_value})),
    .NAME ("corr_rsp.corr")
) link_corr_rsp (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(rsp_valid),
    .data ({rsp, rsp_value})
);

bind hfs_acq top_link_probe #(
    .WIDTH($bits({corr_rsp, corr_value})),
    .NAME ("corr_rsp.acq")
) link_corr_rsp (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(corr_rsp_valid),
    .data ({corr_rsp, corr_value})
);

bind hfs_chest top_link_probe #(
    .WIDTH($bits({corr_rsp, corr_value})),
    .NAME ("corr_rsp.chest")
) link_corr_rsp (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(corr_rsp_valid),
    .data ({corr_rsp, corr_value})
);

bind hfs_acq top_link_probe #(
    .WIDTH($bits(coarse)),
    .NAME ("coarse.acq")
) link_coarse (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(coarse_valid),
    .data (coarse)
);

bind hfs_trk top_link_probe #(
    .WIDTH($bits(coarse)),
    .NAME ("coarse.trk")
) link_coarse (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(coarse_valid),
    .data (coarse)
);

bind hfs_trk top_link_probe #(
    .WIDTH($bits(coarse_result)),
    .NAME ("coarse_result.trk")
) link_coarse_result (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(coarse_done),
    .data (coarse_result)
);

bind hfs_acq top_link_probe #(
    .WIDTH($bits(coarse_result)),
    .NAME ("coarse_result.acq")
) link_coarse_result (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(coarse_done),
    .data (coarse_result)
);

bind hfs_acq top_link_probe #(
    .WIDTH($bits(peak)),
    .NAME ("peak.acq")
) link_peak (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(peak_valid),
    .data (peak)
);

bind hfs_trk top_link_probe #(
    .WIDTH($bits(peak)),
    .NAME ("peak.trk")
) link_peak (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(peak_valid),
    .data (peak)
);

bind hfs_acq top_link_probe #(
    .WIDTH($bits(frame_event)),
    .NAME ("frame.acq")
) link_frame (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(frame_valid),
    .data (frame_event)
);

bind hfs_chest top_link_probe #(
    .WIDTH($bits(frame_event)),
    .NAME ("frame.chest")
) link_frame (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(frame_valid),
    .data (frame_event)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits(frame)),
    .NAME ("frame.sched")
) link_frame (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(frame_valid),
    .data (frame)
);

bind hfs_regs top_link_probe #(
    .WIDTH($bits(frame)),
    .NAME ("frame.regs")
) link_frame (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(frame_valid),
    .data (frame)
);

bind hfs_chest top_link_probe #(
    .WIDTH($bits(tap)),
    .NAME ("tap.chest")
) link_tap (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(tap_valid),
    .data (tap)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits(tap)),
    .NAME ("tap.sched")
) link_tap (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(tap_valid),
    .data (tap)
);

bind hfs_regs top_link_probe #(
    .WIDTH($bits(tap)),
    .NAME ("tap.regs")
) link_tap (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(tap_valid),
    .data (tap)
);

bind hfs_chest top_link_probe #(
    .WIDTH($bits(cir_done)),
    .NAME ("cir_done.chest")
) link_cir_done (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cir_done_valid),
    .data (cir_done)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits(cir_done)),
    .NAME ("cir_done.sched")
) link_cir_done (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cir_done_valid),
    .data (cir_done)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits(pnr_req)),
    .NAME ("pnr_req.sched")
) link_pnr_req (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(pnr_req_valid && pnr_req_ready),
    .data (pnr_req)
);

bind hfs_pnr top_link_probe #(
    .WIDTH($bits(req)),
    .NAME ("pnr_req.pnr")
) link_pnr_req (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(req_valid && req_ready),
    .data (req)
);

bind hfs_pnr top_link_probe #(
    .WIDTH($bits(rsp)),
    .NAME ("pnr_rsp.pnr")
) link_pnr_rsp (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(rsp_valid),
    .data (rsp)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits(pnr_rsp)),
    .NAME ("pnr_rsp.sched")
) link_pnr_rsp (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(pnr_rsp_valid),
    .data (pnr_rsp)
);

bind hfs_pnr top_link_probe #(
    .WIDTH($bits(mem)),
    .NAME ("pnr_mem.pnr")
) link_pnr_mem (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(mem.en),
    .data (mem)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits(pnr_mem)),
    .NAME ("pnr_mem.sched")
) link_pnr_mem (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(pnr_mem.en),
    .data (pnr_mem)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits(pnr_rdata)),
    .NAME ("pnr_rdata.sched"),
    .DELAY(JOB_RD_LAT)
) link_pnr_rdata (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(pnr_mem.en && !pnr_mem.we),
    .data (pnr_rdata)
);

bind hfs_pnr top_link_probe #(
    .WIDTH($bits(mem_rdata)),
    .NAME ("pnr_rdata.pnr"),
    .DELAY(JOB_RD_LAT)
) link_pnr_rdata (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(mem.en && !mem.we),
    .data (mem_rdata)
);

bind hfs_pnr top_link_probe #(
    .WIDTH($bits(tap_rd)),
    .NAME ("tap_rd.pnr")
) link_tap_rd (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(tap_rd_valid),
    .data (tap_rd)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits(tap_rd)),
    .NAME ("tap_rd.sched")
) link_tap_rd (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(tap_rd_valid),
    .data (tap_rd)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits(tap_rd_data)),
    .NAME ("tap_rd_data.sched"),
    .DELAY(TAP_RD_LAT)
) link_tap_rd_data (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(tap_rd_valid),
    .data (tap_rd_data)
);

bind hfs_pnr top_link_probe #(
    .WIDTH($bits(tap_rd_data)),
    .NAME ("tap_rd_data.pnr"),
    .DELAY(TAP_RD_LAT)
) link_tap_rd_data (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(tap_rd_valid),
    .data (tap_rd_data)
);

bind hfs_pnr top_link_probe #(
    .WIDTH($bits(tbl_rd)),
    .NAME("tbl_pnr_rd.pnr"),
    .CHANGES(1'b1)
) link_tbl_rd (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (tbl_rd)
);

bind hfs_regs top_link_probe #(
    .WIDTH($bits(tbl_pnr_rd)),
    .NAME("tbl_pnr_rd.regs"),
    .CHANGES(1'b1)
) link_tbl_pnr_rd (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (tbl_pnr_rd)
);

bind hfs_regs top_link_probe #(
    .WIDTH($bits(tbl_pnr_rsp)),
    .NAME("tbl_pnr_rsp.regs"),
    .CHANGES(1'b1)
) link_tbl_pnr_rsp (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (tbl_pnr_rsp)
);

bind hfs_pnr top_link_probe #(
    .WIDTH($bits(tbl_rsp)),
    .NAME("tbl_pnr_rsp.pnr"),
    .CHANGES(1'b1)
) link_tbl_rsp (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (tbl_rsp)
);

bind hfs_acq top_link_probe #(
    .WIDTH($bits(tbl_rd)),
    .NAME("tbl_acq_rd.acq"),
    .CHANGES(1'b1)
) link_tbl_rd (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (tbl_rd)
);

bind hfs_regs top_link_probe #(
    .WIDTH($bits(tbl_acq_rd)),
    .NAME("tbl_acq_rd.regs"),
    .CHANGES(1'b1)
) link_tbl_acq_rd (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (tbl_acq_rd)
);

bind hfs_regs top_link_probe #(
    .WIDTH($bits(tbl_acq_rsp)),
    .NAME("tbl_acq_rsp.regs"),
    .CHANGES(1'b1)
) link_tbl_acq_rsp (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (tbl_acq_rsp)
);

bind hfs_acq top_link_probe #(
    .WIDTH($bits(tbl_rsp)),
    .NAME("tbl_acq_rsp.acq"),
    .CHANGES(1'b1)
) link_tbl_rsp (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (tbl_rsp)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits(fft_req)),
    .NAME ("fft_req.sched")
) link_fft_req (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(fft_req_valid && fft_req_ready),
    .data (fft_req)
);

bind hfs_fft top_link_probe #(
    .WIDTH($bits(req)),
    .NAME ("fft_req.fft")
) link_fft_req (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(req_valid && req_ready),
    .data (req)
);

bind hfs_fft top_link_probe #(
    .WIDTH($bits(rsp)),
    .NAME ("fft_rsp.fft")
) link_fft_rsp (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(rsp_valid),
    .data (rsp)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits(fft_rsp)),
    .NAME ("fft_rsp.sched")
) link_fft_rsp (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(fft_rsp_valid),
    .data (fft_rsp)
);

bind hfs_fft top_link_probe #(
    .WIDTH($bits(operand_req)),
    .NAME ("fft_op_mem.fft")
) link_fft_op_mem (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(operand_req.en),
    .data (operand_req)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits(fft_op_mem)),
    .NAME ("fft_op_mem.sched")
) link_fft_op_mem (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(fft_op_mem.en),
    .data (fft_op_mem)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits(fft_op_rdata)),
    .NAME ("fft_op_rdata.sched"),
    .DELAY(JOB_RD_LAT)
) link_fft_op_rdata (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(fft_op_mem.en && !fft_op_mem.we),
    .data (fft_op_rdata)
);

bind hfs_fft top_link_probe #(
    .WIDTH($bits(operand_rdata)),
    .NAME ("fft_op_rdata.fft"),
    .DELAY(JOB_RD_LAT)
) link_fft_op_rdata (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(operand_req.en && !operand_req.we),
    .data (operand_rdata)
);

bind hfs_fft top_link_probe #(
    .WIDTH($bits(scratch_req)),
    .NAME ("fft_scr_mem.fft")
) link_fft_scr_mem (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(scratch_req.en),
    .data (scratch_req)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits(fft_scr_mem)),
    .NAME ("fft_scr_mem.sched")
) link_fft_scr_mem (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(fft_scr_mem.en),
    .data (fft_scr_mem)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits(fft_scr_rdata)),
    .NAME ("fft_scr_rdata.sched"),
    .DELAY(JOB_RD_LAT)
) link_fft_scr_rdata (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(fft_scr_mem.en && !fft_scr_mem.we),
    .data (fft_scr_rdata)
);

bind hfs_fft top_link_probe #(
    .WIDTH($bits(scratch_rdata)),
    .NAME ("fft_scr_rdata.fft"),
    .DELAY(JOB_RD_LAT)
) link_fft_scr_rdata (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(scratch_req.en && !scratch_req.we),
    .data (scratch_rdata)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits({eq_req, eq_ant})),
    .NAME ("eq_req.sched")
) link_eq_req (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(eq_req_valid && eq_req_ready),
    .data ({eq_req, eq_ant})
);

bind hfs_eq top_link_probe #(
    .WIDTH($bits({req, ant})),
    .NAME ("eq_req.eq")
) link_eq_req (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(req_valid && req_ready),
    .data ({req, ant})
);

bind hfs_eq top_link_probe #(
    .WIDTH($bits(rsp)),
    .NAME ("eq_rsp.eq")
) link_eq_rsp (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(rsp_valid),
    .data (rsp)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits(eq_rsp)),
    .NAME ("eq_rsp.sched")
) link_eq_rsp (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(eq_rsp_valid),
    .data (eq_rsp)
);

bind hfs_eq top_link_probe #(
    .WIDTH($bits(y_mem)),
    .NAME ("eq_y_mem.eq")
) link_eq_y_mem (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(y_mem[0].en),
    .data (y_mem)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits(eq_y_mem)),
    .NAME ("eq_y_mem.sched")
) link_eq_y_mem (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(eq_y_mem[0].en),
    .data (eq_y_mem)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits(eq_y_rdata)),
    .NAME ("eq_y_rdata.sched"),
    .DELAY(JOB_RD_LAT)
) link_eq_y_rdata (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(eq_y_mem[0].en && !eq_y_mem[0].we),
    .data (eq_y_rdata)
);

bind hfs_eq top_link_probe #(
    .WIDTH($bits(y_rdata)),
    .NAME ("eq_y_rdata.eq"),
    .DELAY(JOB_RD_LAT)
) link_eq_y_rdata (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(y_mem[0].en && !y_mem[0].we),
    .data (y_rdata)
);

bind hfs_eq top_link_probe #(
    .WIDTH($bits(h_mem)),
    .NAME ("eq_h_mem.eq")
) link_eq_h_mem (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(h_mem[0].en),
    .data (h_mem)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits(eq_h_mem)),
    .NAME ("eq_h_mem.sched")
) link_eq_h_mem (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(eq_h_mem[0].en),
    .data (eq_h_mem)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits(eq_h_rdata)),
    .NAME ("eq_h_rdata.sched"),
    .DELAY(JOB_RD_LAT)
) link_eq_h_rdata (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(eq_h_mem[0].en && !eq_h_mem[0].we),
    .data (eq_h_rdata)
);

bind hfs_eq top_link_probe #(
    .WIDTH($bits(h_rdata)),
    .NAME ("eq_h_rdata.eq"),
    .DELAY(JOB_RD_LAT)
) link_eq_h_rdata (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(h_mem[0].en && !h_mem[0].we),
    .data (h_rdata)
);

bind hfs_eq top_link_probe #(
    .WIDTH($bits({out_addr, out_word})),
    .NAME ("eq_out.eq")
) link_eq_out (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(out_valid),
    .data ({out_addr, out_word})
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits({eq_out_addr, eq_out_word})),
    .NAME ("eq_out.sched")
) link_eq_out (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(eq_out_valid),
    .data ({eq_out_addr, eq_out_word})
);

bind hfs_eq top_link_probe #(
    .WIDTH($bits(rsp.mer)),
    .NAME("mer.eq"),
    .CHANGES(1'b1)
) link_mer (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (rsp.mer)
);

bind hfs_regs top_link_probe #(
    .WIDTH($bits(mer)),
    .NAME("mer.regs"),
    .CHANGES(1'b1)
) link_mer (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (mer)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits({m_axis_tdata, m_axis_tuser, m_axis_tlast})),
    .NAME ("axis.sched")
) link_axis (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_axis_tvalid && m_axis_tready),
    .data ({m_axis_tdata, m_axis_tuser, m_axis_tlast})
);

bind hfs_top top_link_probe #(
    .WIDTH($bits({m_axis_tdata, m_axis_tuser, m_axis_tlast})),
    .NAME ("axis.top")
) link_axis (
    .clk  (clk_core),
    .rst_n(core_rst_n),
    .valid(m_axis_tvalid && m_axis_tready),
    .data ({m_axis_tdata, m_axis_tuser, m_axis_tlast})
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits({m_axis_tvalid, m_axis_tready})),
    .NAME("axis_hs.sched"),
    .CHANGES(1'b1)
) link_axis_hs (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data ({m_axis_tvalid, m_axis_tready})
);

bind hfs_top top_link_probe #(
    .WIDTH($bits({m_axis_tvalid, m_axis_tready})),
    .NAME("axis_hs.top"),
    .CHANGES(1'b1)
) link_axis_hs (
    .clk  (clk_core),
    .rst_n(core_rst_n),
    .valid(1'b1),
    .data ({m_axis_tvalid, m_axis_tready})
);

bind hfs_regs top_link_probe #(
    .WIDTH($bits(cfg.fe)),
    .NAME("cfg_fe.regs"),
    .CHANGES(1'b1)
) link_cfg_fe (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (cfg.fe)
);

bind hfs_regs top_link_probe #(
    .WIDTH($bits(cfg.rsmp)),
    .NAME("cfg_rsmp.regs"),
    .CHANGES(1'b1)
) link_cfg_rsmp (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (cfg.rsmp)
);

bind hfs_rsmp top_link_probe #(
    .WIDTH($bits(cfg)),
    .NAME("cfg_rsmp.rsmp"),
    .CHANGES(1'b1)
) link_cfg (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (cfg)
);

bind hfs_regs top_link_probe #(
    .WIDTH($bits(cfg.rsmp.tnco_nominal)),
    .NAME("tnco_nominal.regs"),
    .CHANGES(1'b1)
) link_tnco_nominal (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (cfg.rsmp.tnco_nominal)
);

bind hfs_trk top_link_probe #(
    .WIDTH($bits(tnco_nominal)),
    .NAME("tnco_nominal.trk"),
    .CHANGES(1'b1)
) link_tnco_nominal (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (tnco_nominal)
);

bind hfs_regs top_link_probe #(
    .WIDTH($bits(cfg.acq)),
    .NAME("cfg_acq.regs"),
    .CHANGES(1'b1)
) link_cfg_acq (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (cfg.acq)
);

bind hfs_acq top_link_probe #(
    .WIDTH($bits(cfg)),
    .NAME("cfg_acq.acq"),
    .CHANGES(1'b1)
) link_cfg (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (cfg)
);

bind hfs_corr top_link_probe #(
    .WIDTH($bits(cfg)),
    .NAME("cfg_acq.corr"),
    .CHANGES(1'b1)
) link_cfg (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (cfg)
);

bind hfs_regs top_link_probe #(
    .WIDTH($bits(cfg.acq.margin)),
    .NAME("margin.regs"),
    .CHANGES(1'b1)
) link_margin (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (cfg.acq.margin)
);

bind hfs_chest top_link_probe #(
    .WIDTH($bits(margin)),
    .NAME("margin.chest"),
    .CHANGES(1'b1)
) link_margin (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (margin)
);

bind hfs_regs top_link_probe #(
    .WIDTH($bits(cfg.trk)),
    .NAME("cfg_trk.regs"),
    .CHANGES(1'b1)
) link_cfg_trk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (cfg.trk)
);

bind hfs_trk top_link_probe #(
    .WIDTH($bits(cfg)),
    .NAME("cfg_trk.trk"),
    .CHANGES(1'b1)
) link_cfg (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (cfg)
);

bind hfs_regs top_link_probe #(
    .WIDTH($bits(cfg.chest)),
    .NAME("cfg_chest.regs"),
    .CHANGES(1'b1)
) link_cfg_chest (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (cfg.chest)
);

bind hfs_chest top_link_probe #(
    .WIDTH($bits(cfg)),
    .NAME("cfg_chest.chest"),
    .CHANGES(1'b1)
) link_cfg (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (cfg)
);

bind hfs_regs top_link_probe #(
    .WIDTH($bits(cfg)),
    .NAME("cfg.regs"),
    .CHANGES(1'b1)
) link_cfg_all (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (cfg)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits(cfg)),
    .NAME("cfg.sched"),
    .CHANGES(1'b1)
) link_cfg (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (cfg)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits(frame_cfg.acq)),
    .NAME("frame_cfg_acq.sched"),
    .CHANGES(1'b1)
) link_frame_cfg_acq (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (frame_cfg.acq)
);

bind hfs_pnr top_link_probe #(
    .WIDTH($bits(cfg)),
    .NAME("frame_cfg_acq.pnr"),
    .CHANGES(1'b1)
) link_cfg (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (cfg)
);

bind hfs_sched top_link_probe #(
    .WIDTH($bits(frame_cfg.eq)),
    .NAME("frame_cfg_eq.sched"),
    .CHANGES(1'b1)
) link_frame_cfg_eq (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (frame_cfg.eq)
);

bind hfs_eq top_link_probe #(
    .WIDTH($bits(cfg)),
    .NAME("frame_cfg_eq.eq"),
    .CHANGES(1'b1)
) link_cfg (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (cfg)
);

bind hfs_acq top_link_probe #(
    .WIDTH($bits(status)),
    .NAME("acq_status.acq"),
    .CHANGES(1'b1)
) link_status (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (status)
);

bind hfs_regs top_link_probe #(
    .WIDTH($bits(acq_status)),
    .NAME("acq_status.regs"),
    .CHANGES(1'b1)
) link_acq_status (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (acq_status)
);

bind hfs_trk top_link_probe #(
    .WIDTH($bits(status)),
    .NAME("trk_status.trk"),
    .CHANGES(1'b1)
) link_status (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (status)
);

bind hfs_regs top_link_probe #(
    .WIDTH($bits(trk_status)),
    .NAME("trk_status.regs"),
    .CHANGES(1'b1)
) link_trk_status (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (trk_status)
);

bind hfs_eq top_link_probe #(
    .WIDTH($bits({rsp.frame, rsp.mer})),
    .NAME ("mer_acq.eq")
) link_mer_acq (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(rsp_valid),
    .data ({rsp.frame, rsp.mer})
);

bind hfs_acq top_link_probe #(
    .WIDTH($bits({mer_frame, mer})),
    .NAME ("mer_acq.acq")
) link_mer_acq (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(mer_valid),
    .data ({mer_frame, mer})
);

bind hfs_acq top_link_probe #(
    .WIDTH($bits(slip_rd)),
    .NAME("slip_rd.acq"),
    .CHANGES(1'b1)
) link_slip_rd (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (slip_rd)
);

bind hfs_regs top_link_probe #(
    .WIDTH($bits(slip_rd)),
    .NAME("slip_rd.regs"),
    .CHANGES(1'b1)
) link_slip_rd (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (slip_rd)
);

bind hfs_regs top_link_probe #(
    .WIDTH($bits(slip_rsp)),
    .NAME("slip_rsp.regs"),
    .CHANGES(1'b1)
) link_slip_rsp (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (slip_rsp)
);

bind hfs_acq top_link_probe #(
    .WIDTH($bits(slip_rsp)),
    .NAME("slip_rsp.acq"),
    .CHANGES(1'b1)
) link_slip_rsp (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (slip_rsp)
);

bind hfs_regs top_link_probe #(
    .WIDTH($bits(mode_commit)),
    .NAME("mode_commit.regs"),
    .CHANGES(1'b1)
) link_mode_commit (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (mode_commit)
);

bind hfs_acq top_link_probe #(
    .WIDTH($bits(mode_commit)),
    .NAME("mode_commit.acq"),
    .CHANGES(1'b1)
) link_mode_commit (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data (mode_commit)
);

bind hfs_acq top_link_probe #(
    .WIDTH($bits({long_echo, span_echo})),
    .NAME("echo.acq"),
    .CHANGES(1'b1)
) link_echo (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data ({long_echo, span_echo})
);

bind hfs_chest top_link_probe #(
    .WIDTH($bits({long_echo, span_echo})),
    .NAME("echo.chest"),
    .CHANGES(1'b1)
) link_echo (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(1'b1),
    .data ({long_echo, span_echo})
);

`endif
