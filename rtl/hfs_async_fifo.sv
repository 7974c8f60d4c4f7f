// Gray-pointer asynchronous FIFO with a flush handshake.
//
// Words cross from the write clock to the read clock through a flop array,
// with each side's pointer passed to the other in gray code. A reset of either
// side starts a four-phase flush handshake that clears both sides' pointers
// while neither uses the other's, and the first word written after the flush
// carries the break mark.
module hfs_async_fifo #(
    parameter type         data_t = logic [31:0],
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned STAGES = 2
) (
    input  logic  wclk,
    input  logic  wrst_n,
    input  logic  wvalid,
    input  data_t wdata,
    output logic  wfull,
    output logic  wflush,
    output logic  overflow,

    input  logic  rclk,
    input  logic  rrst_n,
    output logic  rvalid,
    input  logic  rready,
    output data_t rdata,
    output logic  rbrk,
    output logic  rflush
);

  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned PW = AW + 1;
  localparam int unsigned PTR_STAGES = STAGES + 2;
  localparam int unsigned SETTLE = STAGES + 2;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

  typedef struct packed {
    logic  brk;
    data_t data;
  } entry_t;

  function automatic logic [PW-1:0] gray_to_bin(logic [PW-1:0] gray);
    logic [PW-1:0] bin;
    bin[PW-1] = gray[PW-1];
    for (int i = PW - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  entry_t          mem           [DEPTH];

  // Signals crossing between the two sides
  logic            flush_request;
  logic            read_request;
  logic            read_ack;
  logic   [PW-1:0] wgray;
  logic   [PW-1:0] rgray;

  // Write side
  typedef enum logic [1:0] {
    W_FLUSH,
    W_RELEASE,
    W_SETTLE,
    W_RUN
  } write_state_e;

  write_state_e                wstate;
  logic         [SETTLE_W-1:0] wsettle;
  logic                        read_request_w;
  logic                        read_ack_w;
  logic         [      PW-1:0] rgray_w;
  logic         [      PW-1:0] wbin;
  logic                        brk_armed;
  logic                        wrun;
  logic                        push;

  hfs_sync #(
      .WIDTH (2),
      .STAGES(STAGES)
  ) u_ctrl_to_w (
      .clk  (wclk),
      .rst_n(wrst_n),
      .d    ({read_request, read_ack}),
      .q    ({read_request_w, read_ack_w})
  );

  hfs_sync #(
      .WIDTH (PW),
      .STAGES(PTR_STAGES)
  ) u_ptr_to_w (
      .clk  (wclk),
      .rst_n(wrst_n),
      .d    (rgray),
      .q    (rgray_w)
  );

  assign wfull  = (wgray == {~rgray_w[PW-1:PW-2], rgray_w[PW-3:0]});
  assign wrun   = (wstate == W_RUN) && !read_request_w;
  assign push   = wvalid && wrun && !wfull;
  assign wflush = !wrun;

  always_ff @(posedge wclk or negedge wrst_n) begin
    if (!wrst_n) begin
      wstate        <= W_FLUSH;
      wsettle       <= '0;
      flush_request <= 1'b1;
      wbin          <= '0;
      wgray         <= '0;
      brk_armed     <= 1'b1;
      overflow      <= 1'b0;
    end else begin
      overflow <= wvalid && wrun && wfull;

      case (wstate)
        W_FLUSH: begin
          if (read_ack_w) begin
            flush_request <= 1'b0;
            wstate        <= W_RELEASE;
          end
        end
        W_RELEASE: begin
          if (!read_ack_w) begin
            wsettle <= '0;
            wstate  <= W_SETTLE;
          end
        end
        W_SETTLE: begin
          wsettle <= wsettle + SETTLE_W'(1);
          if (wsettle == SETTLE_W'(SETTLE)) begin
            wstate <= W_RUN;
          end
        end
        default: ;
      endcase

      // A read-side reset restarts the flush from any later state
      if ((wstate == W_SETTLE || wstate == W_RUN) && read_request_w) begin
        wstate        <= W_FLUSH;
        flush_request <= 1'b1;
      end

      if (wstate == W_FLUSH) begin
        wbin      <= '0;
        wgray     <= '0;
        brk_armed <= 1'b1;
      end else if (push) begin
        wbin      <= wbin + PW'(1);
        wgray     <= (wbin + PW'(1)) ^ ((wbin + PW'(1)) >> 1);
        brk_armed <= 1'b0;
      end
    end
  end

  always_ff @(posedge wclk) begin
    if (push) begin
      mem[wbin[AW-1:0]] <= '{brk: brk_armed, data: wdata};
    end
  end

  // Read side
  typedef enum logic [1:0] {
    R_WAIT,
    R_SETTLE,
    R_RUN
  } read_state_e;

  read_state_e                rstate;
  logic        [SETTLE_W-1:0] rsettle;
  logic                       flush_request_r;
  logic        [      PW-1:0] wgray_r;
  logic        [      PW-1:0] rbin;
  logic                       rrun;
  logic                       pop;
  entry_t                     head;

  hfs_sync #(
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_ctrl_to_r (
      .clk  (rclk),
      .rst_n(rrst_n),
      .d    (flush_request),
      .q    (flush_request_r)
  );

  hfs_sync #(
      .WIDTH (PW),
      .STAGES(PTR_STAGES)
  ) u_ptr_to_r (
      .clk  (rclk),
      .rst_n(rrst_n),
      .d    (wgray),
      .q    (wgray_r)
  );

  assign rrun   = (rstate == R_RUN) && !flush_request_r;
  assign rvalid = rrun && (rgray != wgray_r);
  assign pop    = rvalid && rready;
  assign head   = mem[rbin[AW-1:0]];

  // The array has no reset, so the read port is zero while nothing is valid.
  // Otherwise an entry not yet written reaches the port after reset.
  assign rdata  = rvalid ? head.data : '0;
  assign rbrk   = rvalid && head.brk;

  always_ff @(posedge rclk or negedge rrst_n) begin
    if (!rrst_n) begin
      rstate       <= R_WAIT;
      rsettle      <= '0;
      read_request <= 1'b1;
      read_ack     <= 1'b0;
      rbin         <= '0;
      rgray        <= '0;
      rflush       <= 1'b0;
    end else begin
      rflush <= 1'b0;

      if (flush_request_r) begin
        rstate       <= R_WAIT;
        read_request <= 1'b0;
        read_ack     <= 1'b1;
        rbin         <= '0;
        rgray        <= '0;
      end else begin
        read_ack <= 1'b0;

        case (rstate)
          R_WAIT: begin
            if (read_ack) begin
              rsettle <= '0;
              rstate  <= R_SETTLE;
            end
          end
          R_SETTLE: begin
            rsettle <= rsettle + SETTLE_W'(1);
            if (rsettle == SETTLE_W'(SETTLE)) begin
              rstate <= R_RUN;
              rflush <= 1'b1;
            end
          end
          default: ;
        endcase

        if (pop) begin
          rbin  <= rbin + PW'(1);
          rgray <= (rbin + PW'(1)) ^ ((rbin + PW'(1)) >> 1);
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Write side
  a_w_no_overrun :
  assert property (@(posedge wclk) disable iff (!wrst_n) wrun |-> (PW'(wbin - gray_to_bin(
      rgray_w
  )) <= PW'(DEPTH)))
  else $error("hfs_async_fifo write pointer overran the read pointer");

  a_w_gray_step :
  assert property (@(posedge wclk) disable iff (!wrst_n) (wstate == W_RUN) && $past(
      wstate == W_RUN
  ) |-> $onehot0(
      wgray ^ $past(wgray)
  ))
  else $error("hfs_async_fifo write gray pointer changed by more than one bit");

  a_w_overflow_cause :
  assert property (@(posedge wclk) disable iff (!wrst_n) overflow |-> $past(
      wvalid && wrun && wfull
  ))
  else $error("hfs_async_fifo overflow without a dropped word");

  a_w_no_write_in_flush :
  assert property (@(posedge wclk) disable iff (!wrst_n) !wrun |-> !push)
  else $error("hfs_async_fifo wrote during a flush");

  // Read side
  a_r_no_underflow :
  assert property (@(posedge rclk) disable iff (!rrst_n) rrun |-> (PW'(gray_to_bin(
      wgray_r
  ) - rbin) <= PW'(DEPTH)))
  else $error("hfs_async_fifo read pointer passed the write pointer");

  a_r_gray_step :
  assert property (@(posedge rclk) disable iff (!rrst_n) (rstate == R_RUN) && $past(
      rstate == R_RUN
  ) |-> $onehot0(
      rgray ^ $past(rgray)
  ))
  else $error("hfs_async_fifo read gray pointer changed by more than one bit");

  a_r_pop_only_running :
  assert property (@(posedge rclk) disable iff (!rrst_n) pop |-> rrun)
  else $error("hfs_async_fifo popped during a flush");

  a_r_flush_pulse :
  assert property (@(posedge rclk) disable iff (!rrst_n) rflush |=> !rflush)
  else $error("hfs_async_fifo flush pulse longer than one cycle");

  initial begin
    assert (DEPTH >= 4 && (1 << AW) == DEPTH)
    else $fatal(1, "hfs_async_fifo depth must be a power of two, at least 4");
  end
`endif

endmodule
