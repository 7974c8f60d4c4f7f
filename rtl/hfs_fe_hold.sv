// Hold of the blind IQ loop over the frame heads, in the core domain.
//
// The real BPSK frame head is not a proper signal, so the IQ loop must not adapt on it.
// The hold is raised until the acquisition locks, and from then on over a window around
// the current and the next head of the latest frame event. The IQ stage works about 36
// symbols ahead of the symbol counter, so the window opens that far ahead of the head.
module hfs_fe_hold
  import hfs_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             sym_valid,
    input  hfs_sym_meta_t    sym_meta,
    input  logic             frame_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The event passes whole, and only its start and head mode are used
    input  hfs_frame_event_t frame_event,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             lock_gained,
    input  logic             lock_lost,
    output logic             iq_hold
);

  // Window edges in symbols against t0, as seen at the symbol counter
  localparam int unsigned LEAD = 52;
  localparam int unsigned LAG = 28;
  localparam int unsigned SPAN_W = 13;

  // Symbols the loop may run after the lock before its first frame event. The next head
  // reaches the IQ stage about 3,750 symbols after the lock.
  localparam int unsigned LOCK_RUN = 3000;
  localparam int unsigned RUN_W = $clog2(LOCK_RUN + 1);

  // Latest frame event
  logic                  event_valid;
  logic [ SYM_IDX_W-1:0] event_t0;
  logic [HEAD_LEN_W-1:0] event_head_len;
  logic [HEAD_LEN_W-1:0] head_len_next;

  assign head_len_next = HEAD_LEN_W'(frame_event.mode.pre_len) + HEAD_LEN_W'(frame_event.mode.post_len)
      + ((frame_event.mode.degree == PN_DEG_W'(8)) ? HEAD_LEN_W'(255) : HEAD_LEN_W'(511));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid    <= 1'b0;
      event_t0       <= '0;
      event_head_len <= '0;
    end else begin
      event_valid <= frame_valid;
      if (frame_valid) begin
        event_t0       <= frame_event.t0;
        event_head_len <= head_len_next;
      end
    end
  end

  // Window geometry. Between the lock and its first frame event the loop runs for LOCK_RUN
  // symbols without a window, which lets it start a frame earlier.
  logic                 active;
  logic                 known;
  logic [SYM_IDX_W-1:0] window_start;
  logic [   SPAN_W-1:0] span;
  logic [   SPAN_W-1:0] next_start;
  logic [   SPAN_W-1:0] next_end;
  logic                 forget;

  assign forget = lock_lost || (sym_valid && sym_meta.brk);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active       <= 1'b0;
      known        <= 1'b0;
      window_start <= '0;
      span         <= '0;
      next_start   <= '0;
      next_end     <= '0;
    end else begin
      if (forget) begin
        active <= 1'b0;
        known  <= 1'b0;
      end else if (event_valid) begin
        active <= 1'b1;
        known  <= 1'b1;
      end else if (lock_gained) begin
        active <= 1'b1;
      end
      if (event_valid) begin
        window_start <= event_t0 - SYM_IDX_W'(LEAD);
        span         <= SPAN_W'(event_head_len) + SPAN_W'(LEAD - LAG);
        next_start   <= SPAN_W'(event_head_len) + SPAN_W'(BODY_LEN);
        next_end     <= SPAN_W'(2 * event_head_len) + SPAN_W'(BODY_LEN + LEAD - LAG);
      end
    end
  end

  // Symbols since the lock
  logic [RUN_W-1:0] run_count;
  logic             run_over;

  assign run_over = (run_count == RUN_W'(LOCK_RUN));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_count <= '0;
    end else if (!active) begin
      run_count <= '0;
    end else if (sym_valid && !run_over) begin
      run_count <= run_count + 1'b1;
    end
  end

  // Symbol position in the window
  logic                 position_valid;
  logic [SYM_IDX_W-1:0] position;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_valid <= 1'b0;
      position       <= '0;
    end else begin
      position_valid <= sym_valid;
      if (sym_valid) begin
        position <= sym_meta.idx - window_start;
      end
    end
  end

  logic near;
  logic in_head;
  logic in_next;

  assign near = (position[SYM_IDX_W-1:SPAN_W] == '0);
  assign in_head = near && (position[SPAN_W-1:0] < span);
  assign in_next = near && (position[SPAN_W-1:0] >= next_start) && (position[SPAN_W-1:0] < next_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_hold <= 1'b1;
    end else if (forget || !active) begin
      iq_hold <= 1'b1;
    end else if (!known) begin
      iq_hold <= run_over;
    end else if (position_valid) begin
      iq_hold <= in_head || in_next;
    end
  end

`ifndef SYNTHESIS
  // Once a frame event is known, a hold never outlasts one head and its margins
  int unsigned held_symbols;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_symbols <= 0;
    end else if (!iq_hold || !known) begin
      held_symbols <= 0;
    end else if (sym_valid) begin
      held_symbols <= held_symbols + 1;
    end
  end

  a_hold_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_symbols <= HEAD_MAX_LEN + LEAD - LAG + 1)
  else $error("hfs_fe_hold held the IQ loop for %0d symbols", held_symbols);

  a_hold_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(active) |-> iq_hold)
  else $error("hfs_fe_hold released the IQ loop before a lock");
`endif

endmodule
