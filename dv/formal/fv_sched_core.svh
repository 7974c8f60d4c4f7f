// Job models and the scheduler, shared by the scheduler proofs
  fv_job u_eq (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (eq_req_valid),
      .ready_choice(ready_choice[2]),
      .done_choice (done_choice[2]),
      .req_ready   (eq_req_ready),
      .accept      (eq_accept),
      .busy        (eq_busy),
      .rsp_valid   (eq_rsp_valid),
      .window      (eq_window)
  );

  always_ff @(posedge clk) begin
    if (pnr_accept) pnr_held <= pnr_req;
    if (fft_accept) fft_held <= fft_req;
    if (eq_accept) eq_held <= eq_req;
  end

  assign pnr_job = pnr_accept ? pnr_req : pnr_held;
  assign fft_job = fft_accept ? fft_req : fft_held;
  assign eq_job  = eq_accept ? eq_req : eq_held;

  // Responses name their job, and buffer accesses stay inside the job window
  always_comb begin
    pnr_rsp = '{frame: pnr_held.frame, antenna: pnr_held.antenna};
    fft_rsp = '{exponent: exponent_choice, frame: fft_held.frame, antenna: fft_held.antenna};
    eq_rsp = '0;
    eq_rsp.frame = eq_held.frame;
    eq_rsp.exponent = exponent_choice;

    pnr_mem = pnr_choice;
    pnr_mem.en = pnr_choice.en && pnr_window;
    tap_rd_valid = tap_rd_choice && pnr_window;
    fft_op_mem = fft_op_choice;
    fft_op_mem.en = fft_op_choice.en && fft_window;
    fft_scr_mem = fft_scr_choice;
    fft_scr_mem.en = fft_scr_choice.en && fft_window;
    for (int a = 0; a < ANTENNAS; a++) begin
      eq_y_mem[a]    = eq_y_choice[a];
      eq_y_mem[a].en = eq_y_choice[a].en && eq_window;
      eq_h_mem[a]    = eq_h_choice[a];
      eq_h_mem[a].en = eq_h_choice[a].en && eq_window;
    end
    eq_out_valid = eq_out_choice && eq_window;
  end

  // Scheduler
  hfs_frame_cfg_t                            frame_cfg;
  logic           [  MEM_DW-1:0]             pnr_rdata;
  hfs_tap_t                                  tap_rd_data;
  logic           [  MEM_DW-1:0]             fft_op_rdata;
  logic           [  MEM_DW-1:0]             fft_scr_rdata;
  hfs_eq_ant_t    [ANTENNAS-1:0]             eq_ant;
  logic           [ANTENNAS-1:0][MEM_DW-1:0] eq_y_rdata;
  logic           [ANTENNAS-1:0][MEM_DW-1:0] eq_h_rdata;
  logic                                      m_axis_tvalid;
  hfs_axis_data_t                            m_axis_tdata;
  hfs_axis_user_t                            m_axis_tuser;
  logic                                      m_axis_tlast;
  hfs_event_t                                evt;

  hfs_sched #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .frame_cfg     (frame_cfg),
      .sym_valid     (sym_valid),
      .sym_meta      (sym_meta),
      .sym_iq        (sym_iq),
      .frame_valid   (frame_valid),
      .frame         (frame),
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
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tlast  (m_axis_tlast),
      .evt           (evt)
  );
