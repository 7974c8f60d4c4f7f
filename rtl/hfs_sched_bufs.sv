// Frame buffers of the scheduler with their ownership muxes.
//
// Every buffer takes its port from the one source named by its owner code,
// through a request register, so a job sees its read data JOB_RD_LAT cycles
// after the request. The owner travels with each request, and read data goes
// back to the source that issued the read even when the owner has moved on.
module hfs_sched_bufs
  import hfs_pkg::*;
#(
    parameter  hfs_cfg_t    CFG      = HFS_CFG_BUILD,
    localparam int unsigned ANTENNAS = CFG.antennas
) (
    input logic clk,
    input logic rst_n,

    // Owners and the window of the frame in processing
    input hfs_owner_e [ANTENNAS-1:0][1:0] store_owner,
    input hfs_owner_e [ANTENNAS-1:0]      chan_owner,
    input hfs_owner_e                     scratch_owner,
    input hfs_owner_e                     out_owner,
    input logic       [MARGIN_W-1:0]      margin,

    // Internal sources
    input  hfs_mem_req_t  [ ANTENNAS-1:0][1:0] writer_req,
    input  hfs_mem_req_t                       load_req,
    output logic          [   MEM_DW-1:0]      load_rdata,
    input  logic                               read_en,
    input  logic          [CARRIER_W-1:0]      read_addr,
    output hfs_out_word_t                      read_rdata,

    // Job ports
    input  hfs_mem_req_t                              pnr_mem,
    output logic          [   MEM_DW-1:0]             pnr_rdata,
    input  hfs_mem_req_t                              fft_op_mem,
    output logic          [   MEM_DW-1:0]             fft_op_rdata,
    input  hfs_mem_req_t                              fft_scr_mem,
    output logic          [   MEM_DW-1:0]             fft_scr_rdata,
    input  hfs_mem_req_t  [ ANTENNAS-1:0]             eq_y_mem,
    output logic          [ ANTENNAS-1:0][MEM_DW-1:0] eq_y_rdata,
    input  hfs_mem_req_t  [ ANTENNAS-1:0]             eq_h_mem,
    output logic          [ ANTENNAS-1:0][MEM_DW-1:0] eq_h_rdata,
    input  logic                                      eq_out_valid,
    input  logic          [CARRIER_W-1:0]             eq_out_addr,
    input  hfs_out_word_t                             eq_out_word
);

  localparam int unsigned STORE_AW = $clog2(STORE_ROWS);
  localparam int unsigned BODY_AW = $clog2(BODY_LEN);
  localparam int unsigned OUT_DW = $bits(hfs_out_word_t);

  typedef struct packed {
    logic en;
    logic we;
    logic [MEM_AW-1:0] addr;
    logic [OUT_DW-1:0] wdata;
  } out_req_t;

  // Request registers
  hfs_mem_req_t [ANTENNAS-1:0][       1:0]             store_req_q;
  hfs_owner_e   [ANTENNAS-1:0][       1:0]             store_src_q;
  hfs_owner_e   [ANTENNAS-1:0][       1:0]             store_src_qq;
  logic         [ANTENNAS-1:0][       1:0][MEM_DW-1:0] store_rdata;

  hfs_mem_req_t [ANTENNAS-1:0]                         chan_req_q;
  hfs_owner_e   [ANTENNAS-1:0]                         chan_src_q;
  hfs_owner_e   [ANTENNAS-1:0]                         chan_src_qq;
  logic         [ANTENNAS-1:0][MEM_DW-1:0]             chan_rdata;

  hfs_mem_req_t                                        scratch_req_q;
  logic                                                scratch_read_q;
  logic         [  MEM_DW-1:0]                         scratch_rdata;

  out_req_t                                            out_req_q;
  hfs_owner_e                                          out_src_q;
  hfs_owner_e                                          out_src_qq;
  logic         [  OUT_DW-1:0]                         out_rdata;

  // Frame stores
  for (genvar a = 0; a < ANTENNAS; a++) begin : g_store_ant
    for (genvar s = 0; s < 2; s++) begin : g_store_slot
      hfs_mem_req_t              selected;
      logic         [MEM_AW-1:0] offset;

      always_comb begin
        selected = '0;
        offset   = '0;
        unique case (store_owner[a][s])
          HFS_OWN_WRITER: selected = writer_req[a][s];
          HFS_OWN_PNR: selected = pnr_mem;
          HFS_OWN_FFT: begin
            selected = fft_op_mem;
            offset   = MEM_AW'(margin);
          end
          HFS_OWN_EQ: begin
            selected = eq_y_mem[a];
            offset   = MEM_AW'(margin);
          end
          default: selected = '0;
        endcase
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          store_req_q[a][s]  <= '0;
          store_src_q[a][s]  <= HFS_OWN_NONE;
          store_src_qq[a][s] <= HFS_OWN_NONE;
        end else begin
          store_req_q[a][s].en    <= selected.en;
          store_req_q[a][s].we    <= selected.we;
          store_req_q[a][s].addr  <= selected.addr + offset;
          store_req_q[a][s].wdata <= selected.wdata;
          store_src_q[a][s]       <= store_owner[a][s];
          store_src_qq[a][s]      <= store_src_q[a][s];
        end
      end

      hfs_ram_sp #(
          .DEPTH(STORE_ROWS),
          .WIDTH(MEM_DW)
      ) u_store (
          .clk  (clk),
          .en   (store_req_q[a][s].en),
          .we   (store_req_q[a][s].we),
          .addr (store_req_q[a][s].addr[STORE_AW-1:0]),
          .wdata(store_req_q[a][s].wdata),
          .rdata(store_rdata[a][s])
      );
    end
  end

  // Channel buffers
  for (genvar a = 0; a < ANTENNAS; a++) begin : g_chan
    hfs_mem_req_t selected;

    always_comb begin
      unique case (chan_owner[a])
        HFS_OWN_LOAD: selected = load_req;
        HFS_OWN_FFT: selected = fft_op_mem;
        HFS_OWN_EQ: selected = eq_h_mem[a];
        default: selected = '0;
      endcase
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chan_req_q[a]  <= '0;
        chan_src_q[a]  <= HFS_OWN_NONE;
        chan_src_qq[a] <= HFS_OWN_NONE;
      end else begin
        chan_req_q[a]  <= selected;
        chan_src_q[a]  <= chan_owner[a];
        chan_src_qq[a] <= chan_src_q[a];
      end
    end

    hfs_ram_sp #(
        .DEPTH(BODY_LEN),
        .WIDTH(MEM_DW)
    ) u_chan (
        .clk  (clk),
        .en   (chan_req_q[a].en),
        .we   (chan_req_q[a].we),
        .addr (chan_req_q[a].addr[BODY_AW-1:0]),
        .wdata(chan_req_q[a].wdata),
        .rdata(chan_rdata[a])
    );
  end

  // FFT scratch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_req_q  <= '0;
      scratch_read_q <= 1'b0;
    end else begin
      scratch_req_q  <= (scratch_owner == HFS_OWN_FFT) ? fft_scr_mem : '0;
      scratch_read_q <= scratch_req_q.en && !scratch_req_q.we;
    end
  end

  hfs_ram_sp #(
      .DEPTH(BODY_LEN),
      .WIDTH(MEM_DW)
  ) u_scratch (
      .clk  (clk),
      .en   (scratch_req_q.en),
      .we   (scratch_req_q.we),
      .addr (scratch_req_q.addr[BODY_AW-1:0]),
      .wdata(scratch_req_q.wdata),
      .rdata(scratch_rdata)
  );

  // Output buffer
  out_req_t out_selected;

  always_comb begin
    out_selected = '0;
    unique case (out_owner)
      HFS_OWN_EQ: begin
        out_selected.en    = eq_out_valid;
        out_selected.we    = 1'b1;
        out_selected.addr  = MEM_AW'(eq_out_addr);
        out_selected.wdata = eq_out_word;
      end
      HFS_OWN_READ: begin
        out_selected.en   = read_en;
        out_selected.addr = MEM_AW'(read_addr);
      end
      default: out_selected = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_req_q  <= '0;
      out_src_q  <= HFS_OWN_NONE;
      out_src_qq <= HFS_OWN_NONE;
    end else begin
      out_req_q  <= out_selected;
      out_src_q  <= out_owner;
      out_src_qq <= out_src_q;
    end
  end

  hfs_ram_sp #(
      .DEPTH(BODY_LEN),
      .WIDTH(OUT_DW)
  ) u_out (
      .clk  (clk),
      .en   (out_req_q.en),
      .we   (out_req_q.we),
      .addr (out_req_q.addr[BODY_AW-1:0]),
      .wdata(out_req_q.wdata),
      .rdata(out_rdata)
  );

  // Read data back to the issuing source
  always_comb begin
    pnr_rdata    = '0;
    fft_op_rdata = '0;
    eq_y_rdata   = '0;
    eq_h_rdata   = '0;
    load_rdata   = '0;
    for (int a = 0; a < ANTENNAS; a++) begin
      for (int s = 0; s < 2; s++) begin
        if (store_src_qq[a][s] == HFS_OWN_PNR) pnr_rdata |= store_rdata[a][s];
        if (store_src_qq[a][s] == HFS_OWN_FFT) fft_op_rdata |= store_rdata[a][s];
        if (store_src_qq[a][s] == HFS_OWN_EQ) eq_y_rdata[a] |= store_rdata[a][s];
      end
      if (chan_src_qq[a] == HFS_OWN_FFT) fft_op_rdata |= chan_rdata[a];
      if (chan_src_qq[a] == HFS_OWN_EQ) eq_h_rdata[a] = chan_rdata[a];
      if (chan_src_qq[a] == HFS_OWN_LOAD) load_rdata |= chan_rdata[a];
    end
  end

  // The scratch word is passed only in the cycle of its read, because the macro
  // output is unknown until its first read and the FFT samples it every cycle.
  assign fft_scr_rdata = scratch_read_q ? scratch_rdata : '0;
  assign read_rdata    = (out_src_qq == HFS_OWN_READ) ? out_rdata : '0;

`ifndef SYNTHESIS
  // Ownership and address checks
  logic [ANTENNAS-1:0][1:0] store_pnr;
  logic [ANTENNAS-1:0][1:0] store_fft;
  logic [ANTENNAS-1:0][1:0] store_eq;
  logic [ANTENNAS-1:0]      chan_fft;
  logic [ANTENNAS-1:0]      chan_eq;
  logic [ANTENNAS-1:0]      chan_load;

  always_comb begin
    for (int a = 0; a < ANTENNAS; a++) begin
      for (int s = 0; s < 2; s++) begin
        store_pnr[a][s] = store_owner[a][s] == HFS_OWN_PNR;
        store_fft[a][s] = store_owner[a][s] == HFS_OWN_FFT;
        store_eq[a][s]  = store_owner[a][s] == HFS_OWN_EQ;
      end
      chan_fft[a]  = chan_owner[a] == HFS_OWN_FFT;
      chan_eq[a]   = chan_owner[a] == HFS_OWN_EQ;
      chan_load[a] = chan_owner[a] == HFS_OWN_LOAD;
    end
  end

  a_pnr_one_store :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(store_pnr));
  a_fft_one_operand :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({store_fft, chan_fft}));
  a_load_one_chan :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(chan_load));
  a_pnr_owns :
  assert property (@(posedge clk) disable iff (!rst_n) pnr_mem.en |-> |store_pnr);
  a_pnr_addr :
  assert property (@(posedge clk) disable iff (!rst_n) pnr_mem.en |-> int'(pnr_mem.addr) < STORE_ROWS);
  a_fft_op_owns :
  assert property (@(posedge clk) disable iff (!rst_n) fft_op_mem.en |-> |{store_fft, chan_fft});
  a_fft_op_addr :
  assert property (@(posedge clk) disable iff (!rst_n) fft_op_mem.en |-> int'(fft_op_mem.addr) < BODY_LEN);
  a_fft_scr_owns :
  assert property (@(posedge clk) disable iff (!rst_n)
    fft_scr_mem.en |-> scratch_owner == HFS_OWN_FFT);
  a_fft_scr_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
    fft_scr_mem.en |-> int'(fft_scr_mem.addr) < BODY_LEN);
  a_load_owns :
  assert property (@(posedge clk) disable iff (!rst_n) load_req.en |-> |chan_load);
  a_eq_out_owns :
  assert property (@(posedge clk) disable iff (!rst_n) eq_out_valid |-> out_owner == HFS_OWN_EQ);
  a_eq_out_addr :
  assert property (@(posedge clk) disable iff (!rst_n) eq_out_valid |-> int'(eq_out_addr) < BODY_LEN);
  a_read_owns :
  assert property (@(posedge clk) disable iff (!rst_n) read_en |-> out_owner == HFS_OWN_READ);

  for (genvar a = 0; a < ANTENNAS; a++) begin : g_assert_ant
    a_eq_y_owns :
    assert property (@(posedge clk) disable iff (!rst_n) eq_y_mem[a].en |-> $onehot(store_eq[a]));
    a_eq_y_addr :
    assert property (@(posedge clk) disable iff (!rst_n) eq_y_mem[a].en |-> int'(eq_y_mem[a].addr) < BODY_LEN);
    a_eq_h_owns :
    assert property (@(posedge clk) disable iff (!rst_n) eq_h_mem[a].en |-> chan_eq[a]);
    a_eq_h_addr :
    assert property (@(posedge clk) disable iff (!rst_n) eq_h_mem[a].en |-> int'(eq_h_mem[a].addr) < BODY_LEN);
    for (genvar s = 0; s < 2; s++) begin : g_assert_slot
      a_writer_owns :
      assert property (@(posedge clk) disable iff (!rst_n)
        writer_req[a][s].en |-> store_owner[a][s] == HFS_OWN_WRITER);
      a_store_row :
      assert property (@(posedge clk) disable iff (!rst_n)
        store_req_q[a][s].en |-> int'(store_req_q[a][s].addr) < STORE_ROWS);
    end
  end
`endif

endmodule
