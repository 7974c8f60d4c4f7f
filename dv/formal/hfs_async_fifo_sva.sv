// Simulation twins of the hfs_async_fifo formal properties, bound into the FIFO
module hfs_async_fifo_sva #(
    parameter  int unsigned DEPTH  = 16,
    parameter  int unsigned STAGES = 2,
    localparam int unsigned AW     = $clog2(DEPTH)
) (
    input logic          wclk,
    input logic          wrst_n,
    input logic          push,
    input logic          wflush,
    input logic          wrun,
    input logic [  AW:0] write_ptr,
    input logic          rclk,
    input logic          rrst_n,
    input logic          pop,
    input logic          rvalid,
    input logic          rbrk,
    input logic          rrun,
    input logic          read_clearing,
    input logic [AW-1:0] read_slot,
    input logic          pending
);

  localparam int unsigned VISIBLE = STAGES + 2;

  // Each stored word is tagged with the write flush it follows and its place after it.
  // The counters start once and ignore resets, so a flush never reuses an epoch.
  /* verilator lint_off PROCASSINIT */
  int unsigned write_epoch = 0;
  int unsigned write_seq = 0;
  logic        wflush_seen = 1'b1;
  int unsigned tag_epoch          [DEPTH];
  int unsigned tag_seq            [DEPTH];

  always @(posedge wclk) begin
    wflush_seen <= wflush;
    if (wflush && !wflush_seen) write_epoch <= write_epoch + 1;
    if (wflush) write_seq <= 0;
    else if (wrst_n && push) write_seq <= write_seq + 1;
    if (wrst_n && push) begin
      tag_epoch[write_ptr[AW-1:0]] <= write_epoch;
      tag_seq[write_ptr[AW-1:0]]   <= write_seq;
    end
  end

  // The read side expects the next word of its epoch, or the first word of a later one
  int unsigned        read_epoch = 0;
  int unsigned        last_epoch = 0;
  int unsigned        last_seq = 0;
  logic               have_last = 1'b0;
  int unsigned        head_epoch;
  int unsigned        head_seq;
  logic               in_order;
  int unsigned        quiet = 0;
  logic        [AW:0] write_ptr_seen = '0;
  logic               visible_due = 1'b0;

  assign head_epoch = tag_epoch[read_slot];
  assign head_seq = tag_seq[read_slot];
  assign in_order       = (have_last && head_epoch == last_epoch) ? head_seq == last_seq + 1
                                                                 : head_seq == 0;

  always @(posedge rclk) begin
    if (read_clearing) read_epoch <= write_epoch;
    if (rrst_n && pop) begin
      last_epoch <= head_epoch;
      last_seq   <= head_seq;
      have_last  <= 1'b1;
    end
    // Sampled here, so that a write clock edge at the same time cannot race the check
    write_ptr_seen <= write_ptr;
    if (write_ptr == write_ptr_seen && wrun && rrun) begin
      quiet       <= quiet + 1;
      visible_due <= quiet + 1 >= VISIBLE && pending && !pop;
    end else begin
      quiet       <= 0;
      visible_due <= 1'b0;
    end
  end

  a_fifo_order :
  assert property (@(posedge rclk) disable iff (!rrst_n) pop |-> in_order)
  else $error("hfs_async_fifo word out of order, lost or repeated");

  a_fifo_break_mark :
  assert property (@(posedge rclk) disable iff (!rrst_n) pop |-> rbrk == (head_seq == 0))
  else $error("hfs_async_fifo break mark not on the first word after a flush");

  a_fifo_flushed_words :
  assert property (@(posedge rclk) disable iff (!rrst_n) pop |-> head_epoch >= read_epoch)
  else $error("hfs_async_fifo returned a word from before a flush");

  a_fifo_no_write_in_flush :
  assert property (@(posedge wclk) disable iff (!wrst_n) wflush |-> !push)
  else $error("hfs_async_fifo wrote during a flush");

  a_fifo_no_read_in_flush :
  assert property (@(posedge rclk) disable iff (!rrst_n) !rrun |-> !rvalid)
  else $error("hfs_async_fifo offered a word during a flush");

  a_fifo_visible :
  assert property (@(posedge rclk) disable iff (!rrst_n) visible_due |-> rvalid)
  else $error("hfs_async_fifo held back a stored word");

endmodule

bind hfs_async_fifo hfs_async_fifo_sva #(
    .DEPTH (DEPTH),
    .STAGES(STAGES)
) u_formal_twins (
    .wclk         (wclk),
    .wrst_n       (wrst_n),
    .push         (push),
    .wflush       (wflush),
    .wrun         (wrun),
    .write_ptr    (wbin),
    .rclk         (rclk),
    .rrst_n       (rrst_n),
    .pop          (pop),
    .rvalid       (rvalid),
    .rbrk         (rbrk),
    .rrun         (rrun),
    .read_clearing(flush_request_r),
    .read_slot    (rbin[AW-1:0]),
    .pending      (wbin != rbin)
);
