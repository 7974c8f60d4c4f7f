// Simulation twins of the hfs_sched formal properties, bound into the scheduler
module hfs_sched_sva
  import hfs_pkg::*;
#(
    parameter int unsigned ANTENNAS = 2
) (
    input logic clk,
    input logic rst_n,

    // Job ports
    input logic                                pnr_req_valid,
    input logic                                pnr_req_ready,
    input hfs_pnr_req_t                        pnr_req,
    input logic                                pnr_rsp_valid,
    input hfs_mem_req_t                        pnr_mem,
    input logic          [   MEM_DW-1:0]       pnr_rdata,
    input logic                                fft_req_valid,
    input logic                                fft_req_ready,
    input hfs_fft_req_t                        fft_req,
    input logic                                fft_rsp_valid,
    input hfs_mem_req_t                        fft_op_mem,
    input logic          [   MEM_DW-1:0]       fft_op_rdata,
    input hfs_mem_req_t                        fft_scr_mem,
    input logic                                eq_req_valid,
    input logic                                eq_req_ready,
    input hfs_eq_req_t                         eq_req,
    input logic                                eq_rsp_valid,
    input hfs_mem_req_t  [ ANTENNAS-1:0]       eq_y_mem,
    input logic          [ ANTENNAS-1:0][31:0] eq_y_rdata,
    input hfs_mem_req_t  [ ANTENNAS-1:0]       eq_h_mem,
    input logic          [ ANTENNAS-1:0][31:0] eq_h_rdata,
    input logic                                eq_out_valid,
    input logic          [CARRIER_W-1:0]       eq_out_addr,
    input hfs_out_word_t                       eq_out_word,

    // Internal agents and RAM ports
    input logic                                                  writing_0,
    input logic                                                  writing_1,
    input hfs_mem_req_t  [ ANTENNAS-1:0][       1:0]             writer_req,
    input logic                                                  load_active,
    input logic                                                  load_antenna,
    input hfs_mem_req_t                                          load_req,
    input logic                                                  fetching,
    input logic                                                  read_en,
    input logic          [CARRIER_W-1:0]                         read_addr,
    input logic          [ MARGIN_W-1:0]                         margin,
    input hfs_mem_req_t  [ ANTENNAS-1:0][       1:0]             store_req_q,
    input hfs_mem_req_t  [ ANTENNAS-1:0]                         chan_req_q,
    input hfs_mem_req_t                                          scratch_req_q,
    input logic                                                  out_en_q,
    input logic                                                  out_we_q,
    input logic          [   MEM_AW-1:0]                         out_addr_q,
    input hfs_out_word_t                                         out_wdata_q,
    input logic          [ ANTENNAS-1:0][       1:0][MEM_DW-1:0] store_rdata,
    input logic          [ ANTENNAS-1:0][MEM_DW-1:0]             chan_rdata
);

  // Job windows, from acceptance up to and including the response
  logic         pnr_busy;
  logic         fft_busy;
  logic         eq_busy;
  logic         pnr_window;
  logic         fft_window;
  logic         eq_window;
  hfs_pnr_req_t pnr_held;
  hfs_fft_req_t fft_held;
  hfs_eq_req_t  eq_held;
  // Only the frame parity, antenna and kind of a job matter here
  /* verilator lint_off UNUSEDSIGNAL */
  hfs_pnr_req_t pnr_job;
  hfs_fft_req_t fft_job;
  hfs_eq_req_t  eq_job;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pnr_busy <= 1'b0;
      fft_busy <= 1'b0;
      eq_busy  <= 1'b0;
      pnr_held <= '0;
      fft_held <= '0;
      eq_held  <= '0;
    end else begin
      if (pnr_req_valid && pnr_req_ready) begin
        pnr_busy <= 1'b1;
        pnr_held <= pnr_req;
      end else if (pnr_rsp_valid) begin
        pnr_busy <= 1'b0;
      end
      if (fft_req_valid && fft_req_ready) begin
        fft_busy <= 1'b1;
        fft_held <= fft_req;
      end else if (fft_rsp_valid) begin
        fft_busy <= 1'b0;
      end
      if (eq_req_valid && eq_req_ready) begin
        eq_busy <= 1'b1;
        eq_held <= eq_req;
      end else if (eq_rsp_valid) begin
        eq_busy <= 1'b0;
      end
    end
  end

  assign pnr_window = (pnr_req_valid && pnr_req_ready) || pnr_busy;
  assign fft_window = (fft_req_valid && fft_req_ready) || fft_busy;
  assign eq_window  = (eq_req_valid && eq_req_ready) || eq_busy;
  assign pnr_job    = pnr_busy ? pnr_held : pnr_req;
  assign fft_job    = fft_busy ? fft_held : fft_req;
  assign eq_job     = eq_busy ? eq_held : eq_req;

  // Claims on every buffer
  logic [ANTENNAS-1:0][1:0][3:0] store_claim;
  logic [ANTENNAS-1:0][3:0]      chan_claim;
  logic [         3:0]           out_claim;

  always_comb begin
    for (int a = 0; a < ANTENNAS; a++) begin
      for (int s = 0; s < 2; s++) begin
        store_claim[a][s][0] = (s == 0) ? writing_0 : writing_1;
        store_claim[a][s][1] = pnr_window && int'(pnr_job.antenna) == a
            && int'(pnr_job.frame[0]) == s;
        store_claim[a][s][2] = fft_window && fft_job.kind == HFS_FFT_BODY
            && int'(fft_job.antenna) == a && int'(fft_job.frame[0]) == s;
        store_claim[a][s][3] = eq_window && int'(eq_job.frame[0]) == s;
      end
      chan_claim[a] = {
        1'b0,
        eq_window,
        fft_window && fft_job.kind == HFS_FFT_CHANNEL && int'(fft_job.antenna) == a,
        load_active && int'(load_antenna) == a
      };
    end
    out_claim = {2'b00, fetching, eq_window};
  end

  function automatic logic at_most_one(input logic [3:0] claims);
    return (claims & (claims - 1'b1)) == '0;
  endfunction

  // RAM requests expected from the claimants, one cycle later
  function automatic hfs_mem_req_t shifted(input hfs_mem_req_t req,
                                           input logic [MEM_AW-1:0] offset);
    shifted      = req;
    shifted.addr = req.addr + offset;
  endfunction

  function automatic logic same_access(input hfs_mem_req_t ram, input hfs_mem_req_t wanted);
    return ram.en == wanted.en && (!ram.en || (ram.we == wanted.we && ram.addr == wanted.addr
        && (!ram.we || ram.wdata == wanted.wdata)));
  endfunction

  hfs_mem_req_t  [ ANTENNAS-1:0][1:0] store_expect;
  hfs_mem_req_t  [ ANTENNAS-1:0]      chan_expect;
  hfs_mem_req_t                       scratch_expect;
  logic                               out_expect_en;
  logic                               out_expect_we;
  logic          [CARRIER_W-1:0]      out_expect_addr;
  hfs_out_word_t                      out_expect_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_expect    <= '0;
      chan_expect     <= '0;
      scratch_expect  <= '0;
      out_expect_en   <= 1'b0;
      out_expect_we   <= 1'b0;
      out_expect_addr <= '0;
      out_expect_word <= '0;
    end else begin
      for (int a = 0; a < ANTENNAS; a++) begin
        for (int s = 0; s < 2; s++) begin
          store_expect[a][s] <= '0;
          if (store_claim[a][s][0]) store_expect[a][s] <= writer_req[a][s];
          if (store_claim[a][s][1]) store_expect[a][s] <= pnr_mem;
          if (store_claim[a][s][2]) store_expect[a][s] <= shifted(fft_op_mem, MEM_AW'(margin));
          if (store_claim[a][s][3]) store_expect[a][s] <= shifted(eq_y_mem[a], MEM_AW'(margin));
        end
        chan_expect[a] <= '0;
        if (chan_claim[a][0]) chan_expect[a] <= load_req;
        if (chan_claim[a][1]) chan_expect[a] <= fft_op_mem;
        if (chan_claim[a][2]) chan_expect[a] <= eq_h_mem[a];
      end
      scratch_expect  <= fft_window ? fft_scr_mem : '0;
      out_expect_en   <= (out_claim[0] && eq_out_valid) || (out_claim[1] && read_en);
      out_expect_we   <= out_claim[0];
      out_expect_addr <= out_claim[0] ? eq_out_addr : read_addr;
      out_expect_word <= eq_out_word;
    end
  end

  // Read data goes back to the job that read
  typedef struct packed {
    logic valid;
    logic chan;
    logic antenna;
    logic slot;
  } read_tag_t;

  read_tag_t [         1:0]      pnr_read;
  read_tag_t [         1:0]      fft_read;
  read_tag_t [ANTENNAS-1:0][1:0] eq_y_read;
  read_tag_t [ANTENNAS-1:0][1:0] eq_h_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pnr_read  <= '0;
      fft_read  <= '0;
      eq_y_read <= '0;
      eq_h_read <= '0;
    end else begin
      pnr_read <= {pnr_read[0], read_tag_t'{pnr_mem.en, 1'b0, pnr_job.antenna, pnr_job.frame[0]}};
      fft_read <= {
        fft_read[0],
        read_tag_t
'{fft_op_mem.en, fft_job.kind == HFS_FFT_CHANNEL, fft_job.antenna, fft_job.frame[0]}
      };
      for (int a = 0; a < ANTENNAS; a++) begin
        eq_y_read[a] <= {
          eq_y_read[a][0], read_tag_t'{eq_y_mem[a].en, 1'b0, 1'(a), eq_job.frame[0]}
        };
        eq_h_read[a] <= {eq_h_read[a][0], read_tag_t'{eq_h_mem[a].en, 1'b1, 1'(a), 1'b0}};
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [MEM_DW-1:0] ram_rdata(input read_tag_t tag);
    return tag.chan ? chan_rdata[tag.antenna] : store_rdata[tag.antenna][tag.slot];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Exclusive ownership
  for (genvar a = 0; a < ANTENNAS; a++) begin : g_ant
    for (genvar s = 0; s < 2; s++) begin : g_slot
      a_store_one_owner :
      assert property (@(posedge clk) disable iff (!rst_n) at_most_one(store_claim[a][s]));
      a_store_owner_port :
      assert property (@(posedge clk) disable iff (!rst_n) same_access(
          store_req_q[a][s], store_expect[a][s]
      ));
    end
    a_chan_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) at_most_one(chan_claim[a]));
    a_chan_owner_port :
    assert property (@(posedge clk) disable iff (!rst_n) same_access(
        chan_req_q[a], chan_expect[a]
    ));
    a_eq_y_rdata :
    assert property (@(posedge clk) disable iff (!rst_n)
      eq_y_read[a][1].valid |-> eq_y_rdata[a] == ram_rdata(
        eq_y_read[a][1]
    ));
    a_eq_h_rdata :
    assert property (@(posedge clk) disable iff (!rst_n)
      eq_h_read[a][1].valid |-> eq_h_rdata[a] == ram_rdata(
        eq_h_read[a][1]
    ));
  end

  a_out_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) at_most_one(out_claim));
  a_scratch_owner_port :
  assert property (@(posedge clk) disable iff (!rst_n) same_access(scratch_req_q, scratch_expect));
  a_out_owner_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_en_q == out_expect_en && (!out_en_q || (out_we_q == out_expect_we
      && out_addr_q == MEM_AW'(out_expect_addr) && (!out_we_q || out_wdata_q == out_expect_word))));
  a_pnr_rdata :
  assert property (@(posedge clk) disable iff (!rst_n) pnr_read[1].valid |-> pnr_rdata == ram_rdata(
      pnr_read[1]
  ));
  a_fft_rdata :
  assert property (@(posedge clk) disable iff (!rst_n)
    fft_read[1].valid |-> fft_op_rdata == ram_rdata(
      fft_read[1]
  ));

  // An FFT request never waits on an FFT job of its own
  a_fft_req_idle :
  assert property (@(posedge clk) disable iff (!rst_n) fft_req_valid |-> !fft_busy);
  a_fft_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    fft_req_valid && !fft_req_ready |=> fft_req_valid && $stable(
      fft_req
  ));

endmodule

bind hfs_sched hfs_sched_sva #(
    .ANTENNAS(ANTENNAS)
) u_formal_twins (
    .clk          (clk),
    .rst_n        (rst_n),
    .pnr_req_valid(pnr_req_valid),
    .pnr_req_ready(pnr_req_ready),
    .pnr_req      (pnr_req),
    .pnr_rsp_valid(pnr_rsp_valid),
    .pnr_mem      (pnr_mem),
    .pnr_rdata    (pnr_rdata),
    .fft_req_valid(fft_req_valid),
    .fft_req_ready(fft_req_ready),
    .fft_req      (fft_req),
    .fft_rsp_valid(fft_rsp_valid),
    .fft_op_mem   (fft_op_mem),
    .fft_op_rdata (fft_op_rdata),
    .fft_scr_mem  (fft_scr_mem),
    .eq_req_valid (eq_req_valid),
    .eq_req_ready (eq_req_ready),
    .eq_req       (eq_req),
    .eq_rsp_valid (eq_rsp_valid),
    .eq_y_mem     (eq_y_mem),
    .eq_y_rdata   (eq_y_rdata),
    .eq_h_mem     (eq_h_mem),
    .eq_h_rdata   (eq_h_rdata),
    .eq_out_valid (eq_out_valid),
    .eq_out_addr  (eq_out_addr),
    .eq_out_word  (eq_out_word),
    .writing_0    (slot_state[0] == SLOT_WRITE),
    .writing_1    (slot_state[1] == SLOT_WRITE),
    .writer_req   (writer_req),
    .load_active  (load_start || u_load.state != u_load.LOAD_IDLE),
    .load_antenna (1'(job_ant)),
    .load_req     (load_req),
    .fetching     (u_out.fetching),
    .read_en      (read_en),
    .read_addr    (read_addr),
    .margin       (proc_desc.margin),
    .store_req_q  (u_bufs.store_req_q),
    .chan_req_q   (u_bufs.chan_req_q),
    .scratch_req_q(u_bufs.scratch_req_q),
    .out_en_q     (u_bufs.out_req_q.en),
    .out_we_q     (u_bufs.out_req_q.we),
    .out_addr_q   (u_bufs.out_req_q.addr),
    .out_wdata_q  (u_bufs.out_req_q.wdata),
    .store_rdata  (u_bufs.store_rdata),
    .chan_rdata   (u_bufs.chan_rdata)
);
