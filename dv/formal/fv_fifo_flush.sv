// Formal harness: hfs_async_fifo flush handshake under resets of either side
module fv_fifo_flush (
    input logic wclk,
    input logic rclk,
    input logic wrst_n,
    input logic rrst_n,
    input logic wvalid,
    input logic payload,
    input logic rready
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned STAGES = 2;
  localparam int unsigned EPOCH_W = 6;

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic               payload;
  } word_t;

  word_t wdata;
  word_t rdata;
  logic  wfull;
  logic  wflush;
  logic  overflow;
  logic  rvalid;
  logic  rbrk;
  logic  rflush;

  hfs_async_fifo #(
      .data_t(word_t),
      .DEPTH (DEPTH),
      .STAGES(STAGES)
  ) u_fifo (
      .wclk    (wclk),
      .wrst_n  (wrst_n),
      .wvalid  (wvalid),
      .wdata   (wdata),
      .wfull   (wfull),
      .wflush  (wflush),
      .overflow(overflow),
      .rclk    (rclk),
      .rrst_n  (rrst_n),
      .rvalid  (rvalid),
      .rready  (rready),
      .rdata   (rdata),
      .rbrk    (rbrk),
      .rflush  (rflush)
  );

  // Both sides start in reset, and either may be reset again at any time
  logic w_started = 1'b0;
  logic r_started = 1'b0;

  always_comb begin
    if (!w_started) assume (!wrst_n);
    if (!r_started) assume (!rrst_n);
  end

  // Every word carries the number of write-side pointer clears before it. The count
  // cannot wrap within the proof depth, because each clear takes a write clock edge.
  logic [EPOCH_W-1:0] write_epoch = '0;
  logic               clearing_seen = 1'b1;
  logic               clearing;

  assign clearing = u_fifo.wstate == 2'd0;
  assign wdata    = '{epoch: write_epoch, payload: payload};

  always_ff @(posedge wclk) begin
    w_started     <= 1'b1;
    clearing_seen <= clearing;
    if (clearing && !clearing_seen) write_epoch <= write_epoch + 1'b1;
  end

  // When the read side sees a flush request it takes that count as its floor, and no
  // word from before that clear may follow. A later count is allowed, because a write
  // reset that arrives while the read side still holds the previous acknowledge can
  // complete its flush without the read side seeing the request.
  logic [EPOCH_W-1:0] read_floor = '0;
  logic               read_fresh = 1'b0;
  logic               pop;

  assign pop = rvalid && rready;

  always_ff @(posedge rclk) begin
    r_started <= 1'b1;
    if (u_fifo.flush_request_r) read_floor <= write_epoch;
    if (!rrst_n || !u_fifo.rrun) read_fresh <= 1'b1;
    else if (pop) read_fresh <= 1'b0;
  end

  // Properties
  always_comb begin
    if (w_started && r_started) begin
      if (wflush) assert (!u_fifo.push);
      if (!rrst_n || u_fifo.flush_request_r || u_fifo.rstate != 2'd2) assert (!rvalid);
      if (rrst_n && pop) begin
        assert (rdata.epoch >= read_floor);
        assert (rbrk == read_fresh);
      end
    end
  end

  // Reachability of words read after a later flush, and after the read side saw it
  always_comb begin
    if (w_started && r_started) begin
      cover (pop && rdata.epoch != '0);
      cover (pop && read_floor != '0);
    end
  end

endmodule
