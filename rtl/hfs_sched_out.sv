// AXI4-Stream output stage of the scheduler.
//
// One frame is fetched from the output buffer, carrier 0 first, into a
// four-beat skid buffer that feeds the stream. A read is issued only when the
// skid buffer has room for it and for every read still in flight, so TREADY
// can drop at any beat without losing a carrier.
module hfs_sched_out
  import hfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame to send
    input  logic                          start,
    input  logic        [FRAME_IDX_W-1:0] frame,
    input  logic        [PHASE_IDX_W-1:0] phase,
    input  logic signed [      EXP_W-1:0] exponent,
    output logic                          fetch_done,
    output logic                          frame_done,

    // Output buffer reads
    output logic                          read_en,
    output logic          [CARRIER_W-1:0] read_addr,
    input  hfs_out_word_t                 read_rdata,

    // Stream
    output logic           m_axis_tvalid,
    input  logic           m_axis_tready,
    output hfs_axis_data_t m_axis_tdata,
    output hfs_axis_user_t m_axis_tuser,
    output logic           m_axis_tlast
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  typedef struct packed {
    hfs_axis_data_t data;
    hfs_axis_user_t user;
    logic last;
  } beat_t;

  // Fetch
  logic                                         fetching;
  logic        [  CARRIER_W-1:0]                carrier;
  logic        [FRAME_IDX_W-1:0]                frame_q;
  logic        [PHASE_IDX_W-1:0]                phase_q;
  logic signed [      EXP_W-1:0]                exponent_q;
  logic        [            1:0]                in_flight;
  logic        [            1:0][CARRIER_W-1:0] flight_carrier;
  logic        [        PTR_W:0]                count;
  logic                                         issue;
  logic                                         push;
  logic                                         pop;

  assign issue = fetching && (int'(count) + int'(in_flight[0]) + int'(in_flight[1])) < DEPTH;
  assign push  = in_flight[1];
  assign pop   = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetching       <= 1'b0;
      carrier        <= '0;
      frame_q        <= '0;
      phase_q        <= '0;
      exponent_q     <= '0;
      in_flight      <= '0;
      flight_carrier <= '0;
    end else begin
      if (start) begin
        fetching   <= 1'b1;
        carrier    <= '0;
        frame_q    <= frame;
        phase_q    <= phase;
        exponent_q <= exponent;
      end else if (issue) begin
        carrier <= carrier + 1'b1;
        if (carrier == CARRIER_W'(BODY_LEN - 1)) begin
          fetching <= 1'b0;
        end
      end
      in_flight         <= {in_flight[0], issue};
      flight_carrier[0] <= carrier;
      flight_carrier[1] <= flight_carrier[0];
    end
  end

  assign fetch_done = issue && (carrier == CARRIER_W'(BODY_LEN - 1));

  assign read_en    = issue;
  assign read_addr  = carrier;

  // Skid buffer
  beat_t             entry     [DEPTH];
  beat_t             arriving;
  logic  [PTR_W-1:0] write_ptr;
  logic  [PTR_W-1:0] read_ptr;

  always_comb begin
    arriving.data = '{exponent: exponent_q, csi: read_rdata.csi, q: read_rdata.q, i: read_rdata.i};
    arriving.user = '{phase: phase_q, frame: frame_q, start: flight_carrier[1] == '0};
    arriving.last = flight_carrier[1] == CARRIER_W'(BODY_LEN - 1);
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry[write_ptr] <= arriving;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push) write_ptr <= write_ptr + 1'b1;
      if (pop) read_ptr <= read_ptr + 1'b1;
      count <= count + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop);
    end
  end

  // The skid entries have no reset, so the beat is gated by TVALID and reads 0
  // while the buffer is empty.
  assign m_axis_tvalid = count != '0;
  assign m_axis_tdata  = m_axis_tvalid ? entry[read_ptr].data : '0;
  assign m_axis_tuser  = m_axis_tvalid ? entry[read_ptr].user : '0;
  assign m_axis_tlast  = m_axis_tvalid && entry[read_ptr].last;
  assign frame_done    = pop && m_axis_tlast;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !fetching);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (int'(count) < DEPTH) || pop);
  a_tvalid_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);
  a_tdata_holds :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      {m_axis_tdata, m_axis_tuser, m_axis_tlast}
  ));
`endif

endmodule
