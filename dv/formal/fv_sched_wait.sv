// Formal harness: bounded wait of an hfs_sched FFT request
module fv_sched_wait
  import hfs_pkg::*;
#(
    parameter  hfs_cfg_t    CFG           = HFS_CFG_LARGE,
    // The FFT unit raises ready within this many cycles while idle
    parameter  int unsigned FFT_READY_MAX = 2,
    localparam int unsigned ANTENNAS      = CFG.antennas
) (
    input logic clk,
    input logic rst_n,

    // Stream side, all free
    input hfs_regset_t                     cfg,
    input logic                            sym_valid,
    input hfs_sym_meta_t                   sym_meta,
    input hfs_cplx_t        [ANTENNAS-1:0] sym_iq,
    input logic                            frame_valid,
    input hfs_frame_event_t                frame,
    input logic                            tap_valid,
    input hfs_tap_beat_t                   tap,
    input logic                            cir_done_valid,
    input hfs_cir_done_t                   cir_done,
    input logic                            m_axis_tready,

    // Job unit choices
    input logic          [          2:0] ready_choice,
    input logic          [          2:0] done_choice,
    input logic signed   [    EXP_W-1:0] exponent_choice,
    input hfs_mem_req_t                  pnr_choice,
    input hfs_mem_req_t                  fft_op_choice,
    input hfs_mem_req_t                  fft_scr_choice,
    input hfs_mem_req_t  [ ANTENNAS-1:0] eq_y_choice,
    input hfs_mem_req_t  [ ANTENNAS-1:0] eq_h_choice,
    input logic                          eq_out_choice,
    input logic          [CARRIER_W-1:0] eq_out_addr,
    input hfs_out_word_t                 eq_out_word,
    input logic                          tap_rd_choice,
    input hfs_tap_rd_t                   tap_rd
);

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Job units
  logic                        pnr_req_valid;
  logic                        pnr_req_ready;
  hfs_pnr_req_t                pnr_req;
  logic                        pnr_rsp_valid;
  hfs_pnr_rsp_t                pnr_rsp;
  logic                        pnr_accept;
  logic                        pnr_busy;
  logic                        pnr_window;
  hfs_pnr_req_t                pnr_held;
  hfs_pnr_req_t                pnr_job;
  hfs_mem_req_t                pnr_mem;
  logic                        tap_rd_valid;

  logic                        fft_req_valid;
  logic                        fft_req_ready;
  hfs_fft_req_t                fft_req;
  logic                        fft_rsp_valid;
  hfs_fft_rsp_t                fft_rsp;
  logic                        fft_accept;
  logic                        fft_busy;
  logic                        fft_window;
  hfs_fft_req_t                fft_held;
  hfs_fft_req_t                fft_job;
  hfs_mem_req_t                fft_op_mem;
  hfs_mem_req_t                fft_scr_mem;

  logic                        eq_req_valid;
  logic                        eq_req_ready;
  hfs_eq_req_t                 eq_req;
  logic                        eq_rsp_valid;
  hfs_eq_rsp_t                 eq_rsp;
  logic                        eq_accept;
  logic                        eq_busy;
  logic                        eq_window;
  hfs_eq_req_t                 eq_held;
  hfs_eq_req_t                 eq_job;
  hfs_mem_req_t [ANTENNAS-1:0] eq_y_mem;
  hfs_mem_req_t [ANTENNAS-1:0] eq_h_mem;
  logic                        eq_out_valid;

  fv_job u_pnr (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (pnr_req_valid),
      .ready_choice(ready_choice[0]),
      .done_choice (done_choice[0]),
      .req_ready   (pnr_req_ready),
      .accept      (pnr_accept),
      .busy        (pnr_busy),
      .rsp_valid   (pnr_rsp_valid),
      .window      (pnr_window)
  );

  fv_job #(
      .READY_MAX(FFT_READY_MAX)
  ) u_fft (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (fft_req_valid),
      .ready_choice(ready_choice[1]),
      .done_choice (done_choice[1]),
      .req_ready   (fft_req_ready),
      .accept      (fft_accept),
      .busy        (fft_busy),
      .rsp_valid   (fft_rsp_valid),
      .window      (fft_window)
  );

  `include "fv_sched_core.svh"

  // Cycles the present FFT request has waited, and its value when it arrived
  logic         [15:0] fft_wait;
  logic                fft_waiting;
  hfs_fft_req_t        fft_waiting_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_wait        <= '0;
      fft_waiting     <= 1'b0;
      fft_waiting_req <= '0;
    end else begin
      fft_wait        <= (fft_req_valid && !fft_req_ready) ? fft_wait + 1'b1 : '0;
      fft_waiting     <= fft_req_valid && !fft_req_ready;
      fft_waiting_req <= fft_req;
    end
  end

  // Cycles since the step before an FFT job finished, until the FFT accepts or the
  // sequencer moves on to a step that is not an FFT (load, equalizer or release)
  logic [15:0] step_wait;
  logic        step_open;
  logic        other_step;

  assign other_step = u_dut.seq_state == 4'd3 || u_dut.seq_state >= 4'd8 || u_dut.seq_state == 4'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_wait <= '0;
      step_open <= 1'b0;
    end else if (u_dut.load_done || fft_rsp_valid) begin
      step_wait <= '0;
      step_open <= 1'b1;
    end else if (step_open && !fft_accept && !other_step) begin
      step_wait <= step_wait + 1'b1;
    end else begin
      step_wait <= '0;
      step_open <= 1'b0;
    end
  end

  // Properties
  always_comb begin
    if (started && rst_n) begin
      assert (fft_wait < 16'(FFT_READY_MAX));
      assert (step_wait <= 16'(FFT_READY_MAX));
      if (fft_req_valid) assert (!fft_busy);
      if (fft_waiting) assert (fft_req_valid && fft_req == fft_waiting_req);
    end
  end

`ifndef FV_PROPERTIES_ONLY
  // Induction lemmas: the job units agree with the sequencer
  localparam logic [3:0] SEQ_IDLE = 4'd0;
  localparam logic [3:0] SEQ_PNR_REQ = 4'd1;
  localparam logic [3:0] SEQ_PNR_WAIT = 4'd2;
  localparam logic [3:0] SEQ_LOAD = 4'd3;
  localparam logic [3:0] SEQ_CFFT_REQ = 4'd4;
  localparam logic [3:0] SEQ_CFFT_WAIT = 4'd5;
  localparam logic [3:0] SEQ_BFFT_REQ = 4'd6;
  localparam logic [3:0] SEQ_BFFT_WAIT = 4'd7;
  localparam logic [3:0] SEQ_EQ_HOLD = 4'd8;
  localparam logic [3:0] SEQ_EQ_REQ = 4'd9;
  localparam logic [3:0] SEQ_EQ_WAIT = 4'd10;
  localparam logic [3:0] SEQ_RELEASE = 4'd11;
  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_PROC = 2'd3;

  logic [3:0] seq;
  logic       proc_slot;

  assign seq       = u_dut.seq_state;
  assign proc_slot = u_dut.proc_slot;

  always_comb begin
    if (started && rst_n) begin
      assert (seq <= SEQ_RELEASE);
      assert (pnr_busy == (seq == SEQ_PNR_WAIT));
      assert (fft_busy == (seq == SEQ_CFFT_WAIT || seq == SEQ_BFFT_WAIT));
      assert (eq_busy == (seq == SEQ_EQ_WAIT));
      if (pnr_busy)
        assert (pnr_held.antenna == u_dut.job_ant && pnr_held.frame == u_dut.proc_desc.frame);
      if (fft_busy) begin
        assert (fft_held.antenna == u_dut.job_ant && fft_held.frame == u_dut.proc_desc.frame);
        assert ((fft_held.kind == HFS_FFT_CHANNEL) == (seq == SEQ_CFFT_WAIT));
      end
      if (eq_busy) assert (eq_held.frame == u_dut.proc_desc.frame);
      if (seq != SEQ_IDLE) begin
        assert (u_dut.slot_state[proc_slot] == SLOT_PROC);
        assert (u_dut.slot_state[!proc_slot] != SLOT_PROC);
      end else begin
        assert (u_dut.slot_state[0] != SLOT_PROC && u_dut.slot_state[1] != SLOT_PROC);
      end
      for (int s = 0; s < 2; s++) begin
        if (u_dut.slot_state[s] != SLOT_FREE) assert (int'(u_dut.slot_desc[s].frame[0]) == s);
      end
      if (u_dut.u_load.state != 3'd0) assert (seq == SEQ_LOAD && !u_dut.load_start);
      if (u_dut.load_start) assert (seq == SEQ_LOAD);
      if (seq == SEQ_LOAD) assert (u_dut.load_start || u_dut.u_load.state != 3'd0);
      assert (u_dut.out_fetching == u_dut.u_out.fetching);
      if (u_dut.out_fetching) assert (seq != SEQ_EQ_REQ && seq != SEQ_EQ_WAIT);
    end
  end

`endif

endmodule
