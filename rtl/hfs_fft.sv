// Memory-based 3780-point FFT in six radix passes (4, 3, 3, 3, 5, 7), one point per cycle.
// Each pass reads one buffer in butterfly order, rotates every input by its twiddle, runs the
// Winograd kernel and writes the other buffer, so the last pass lands in the operand buffer in
// natural order. The output shift of a pass comes from the headroom that the previous pass left,
// and the shifts add up to the block exponent of the response.
module hfs_fft
  import hfs_pkg::*;
  import hfs_fft_pkg::*;
#(
    parameter type REQ_T = hfs_fft_req_t,
    parameter type RSP_T = hfs_fft_rsp_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      req_valid,
    output logic                      req_ready,
    input  REQ_T                      req,
    output logic                      rsp_valid,
    output RSP_T                      rsp,
    output hfs_mem_req_t              operand_req,
    input  logic         [MEM_DW-1:0] operand_rdata,
    output hfs_mem_req_t              scratch_req,
    input  logic         [MEM_DW-1:0] scratch_rdata
);

  localparam int unsigned DATA_LAT = TWIDDLE_LAT - JOB_RD_LAT;
  localparam int unsigned TAG_LAT = TWIDDLE_LAT + CMUL_LAT + 1;
  localparam int unsigned KERNEL_FRAC = 4;

  typedef enum logic [1:0] {
    FFT_IDLE  = 2'd0,
    FFT_RUN   = 2'd1,
    FFT_DRAIN = 2'd2,
    FFT_NEXT  = 2'd3
  } fft_state_e;

  typedef struct packed {
    logic valid;
    logic last;
    logic [MEM_AW-1:0] addr;
  } write_tag_t;

  fft_state_e                                           state;
  logic          [     FFT_PASS_W-1:0]                  pass;
  hfs_fft_pass_t                                        cur;
  logic                                                 reads_operand;
  logic                                                 final_pass;

  logic          [          EXP_W-1:0]                  job_exponent;
  logic          [    FRAME_IDX_W-1:0]                  job_frame;
  logic                                                 job_antenna;
  logic signed   [FFT_HEADROOM_SW-1:0]                  headroom_next;
  logic signed   [    FFT_SHIFT_W-1:0]                  pass_shift;
  logic signed   [FFT_HEADROOM_SW-1:0]                  headroom_used;
  logic          [          EXP_W-1:0]                  pass_exponent;
  logic          [    FFT_BOUND_W-1:0]                  bound_or;
  logic          [                1:0]                  drain_count;
  logic                                                 accept;
  logic                                                 pass_start;
  logic                                                 out_of_reset;

  // Read side counters
  logic                                                 reading;
  logic          [    FFT_DIGIT_W-1:0]                  read_digit;
  logic          [    FFT_COUNT_W-1:0]                  read_j;
  logic          [    FFT_COUNT_W-1:0]                  read_q;
  logic          [    FFT_COUNT_W-1:0]                  group_base;
  logic          [    FFT_COUNT_W-1:0]                  butterfly_base;
  logic          [    FFT_COUNT_W-1:0]                  digit_offset;
  logic          [    FFT_COUNT_W-1:0]                  q_stride;
  logic          [  FFT_EXP_IDX_W-1:0]                  twiddle_exp;
  logic                                                 read_digit_last;
  logic                                                 read_j_last;
  logic                                                 read_q_last;

  hfs_mem_req_t                                         read_req;
  logic          [  FFT_EXP_IDX_W-1:0]                  read_exp;
  logic          [        TAG_LAT-1:0]                  tag_valid;
  logic          [        TAG_LAT-1:0][FFT_DIGIT_W-1:0] tag_digit;

  // Rotation
  logic          [         MEM_DW-1:0]                  read_word;
  logic          [       DATA_LAT-1:0][     MEM_DW-1:0] read_delay;
  hfs_cplx_t                                            read_data;
  hfs_fft_w_t                                           twiddle;
  hfs_fft_u_t                                           rotated;
  logic                                                 rotated_valid;
  logic          [    FFT_DIGIT_W-1:0]                  rotated_digit;

  // Kernels
  hfs_fft_u_t    [  FFT_RADIX_MAX-2:0]                  held;
  logic                                                 kernel_launch;
  logic          [                3:0]                  kernel_in_valid;
  logic          [                3:0]                  kernel_out_valid;
  hfs_fft_y_t    [                3:0]                  kernel4_y;
  hfs_fft_y_t    [                2:0]                  kernel3_y;
  hfs_fft_y_t    [                4:0]                  kernel5_y;
  hfs_fft_y_t    [                6:0]                  kernel7_y;
  logic                                                 kernel_valid;
  hfs_fft_y_t    [  FFT_RADIX_MAX-1:0]                  kernel_y;

  // Write side
  hfs_fft_y_t    [  FFT_RADIX_MAX-1:0]                  serial;
  logic          [    FFT_DIGIT_W-1:0]                  serial_count;
  logic                                                 serial_valid;
  logic          [    FFT_DIGIT_W-1:0]                  write_digit;
  logic          [    FFT_COUNT_W-1:0]                  write_b;
  logic          [    FFT_COUNT_W-1:0]                  write_offset;
  logic                                                 write_last;
  write_tag_t                                           write_tag_1;
  write_tag_t                                           write_tag_2;
  hfs_cplx_t                                            write_data;
  hfs_mem_req_t                                         write_req;
  logic          [      BOUND_LAT-1:0]                  bound_valid;
  logic          [    FFT_BOUND_W-1:0]                  bound;

  RSP_T                                                 rsp_q;

  // Headroom from the OR of the magnitude bounds
  function automatic logic signed [FFT_HEADROOM_SW-1:0] headroom_of(
      input logic [FFT_BOUND_W-1:0] bits);
    headroom_of = FFT_HEADROOM_SW'(15);
    for (int i = 0; i < FFT_BOUND_W; i++) begin
      if (bits[i]) headroom_of = FFT_HEADROOM_SW'(14 - i);
    end
  endfunction

  assign cur = fft_pass(pass);
  assign reads_operand = !pass[0];
  assign final_pass = pass == FFT_PASS_W'(FFT_PASSES - 1);
  assign req_ready = out_of_reset && state == FFT_IDLE;
  assign accept = req_valid && req_ready;
  assign headroom_next = headroom_of(bound_or);
  assign pass_start = accept || state == FFT_NEXT;

  // Output shift and exponent of the running pass
  assign pass_shift    = FFT_SHIFT_W'(cur.growth) + FFT_SHIFT_W'(KERNEL_FRAC) -
      FFT_SHIFT_W'(headroom_used);
  assign pass_exponent = job_exponent + EXP_W'(cur.growth) - EXP_W'(headroom_used);

  // Ready stays low through reset and its first cycle after, so no request lands mid-reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  // Job and pass control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= FFT_IDLE;
      pass          <= '0;
      job_exponent  <= '0;
      job_frame     <= '0;
      job_antenna   <= 1'b0;
      headroom_used <= '0;
      drain_count   <= '0;
      rsp_valid     <= 1'b0;
      rsp_q         <= '0;
    end else begin
      rsp_valid <= 1'b0;
      case (state)
        FFT_IDLE: begin
          if (accept) begin
            state         <= FFT_RUN;
            job_frame     <= req.frame;
            job_antenna   <= req.antenna;
            job_exponent  <= '0;
            // Parts within 2^(15-H) bound the magnitude only by 2^(16-H), hence one bit less
            headroom_used <= FFT_HEADROOM_SW'(req.headroom) - FFT_HEADROOM_SW'(1);
          end
        end
        FFT_RUN: begin
          if (write_tag_2.valid && write_tag_2.last) begin
            job_exponent <= pass_exponent;
            if (final_pass) begin
              state          <= FFT_IDLE;
              pass           <= '0;
              rsp_valid      <= 1'b1;
              rsp_q.exponent <= pass_exponent;
              rsp_q.frame    <= job_frame;
              rsp_q.antenna  <= job_antenna;
            end else begin
              state       <= FFT_DRAIN;
              drain_count <= 2'(BOUND_LAT);
            end
          end
        end
        FFT_DRAIN: begin
          drain_count <= drain_count - 1'b1;
          if (drain_count == 2'd1) state <= FFT_NEXT;
        end
        default: begin
          state         <= FFT_RUN;
          pass          <= pass + 1'b1;
          headroom_used <= headroom_next;
        end
      endcase
    end
  end

  assign rsp             = rsp_q;

  // Read address and twiddle exponent counters
  assign read_digit_last = read_digit == cur.radix - 1'b1;
  assign read_j_last     = read_j == cur.stride - 1'b1;
  assign read_q_last     = read_q == cur.groups - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading        <= 1'b0;
      read_digit     <= '0;
      read_j         <= '0;
      read_q         <= '0;
      group_base     <= '0;
      butterfly_base <= '0;
      digit_offset   <= '0;
      q_stride       <= '0;
      twiddle_exp    <= '0;
    end else if (pass_start) begin
      reading        <= 1'b1;
      read_digit     <= '0;
      read_j         <= '0;
      read_q         <= '0;
      group_base     <= '0;
      butterfly_base <= '0;
      digit_offset   <= '0;
      q_stride       <= '0;
      twiddle_exp    <= '0;
    end else if (reading) begin
      if (!read_digit_last) begin
        read_digit   <= read_digit + 1'b1;
        digit_offset <= digit_offset + cur.stride;
        twiddle_exp  <= twiddle_exp + q_stride;
      end else begin
        read_digit   <= '0;
        digit_offset <= '0;
        twiddle_exp  <= '0;
        if (!read_j_last) begin
          read_j         <= read_j + 1'b1;
          butterfly_base <= butterfly_base + 1'b1;
        end else begin
          read_j         <= '0;
          read_q         <= read_q + 1'b1;
          group_base     <= group_base + cur.group_step;
          butterfly_base <= group_base + cur.group_step;
          q_stride       <= q_stride + cur.stride;
          if (read_q_last) reading <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_req  <= '0;
      read_exp  <= '0;
      tag_valid <= '0;
      tag_digit <= '0;
    end else begin
      read_req.en    <= reading && state == FFT_RUN;
      read_req.we    <= 1'b0;
      read_req.addr  <= MEM_AW'(butterfly_base + digit_offset);
      read_req.wdata <= '0;
      read_exp       <= twiddle_exp;
      tag_valid      <= {tag_valid[TAG_LAT-2:0], reading && state == FFT_RUN};
      tag_digit      <= {tag_digit[TAG_LAT-2:0], read_digit};
    end
  end

  // Rotation by the twiddle
  assign read_word = reads_operand ? operand_rdata : scratch_rdata;

  // The read word waits for its twiddle
  always_ff @(posedge clk) begin
    read_delay <= {read_delay[DATA_LAT-2:0], read_word};
  end

  assign read_data = read_delay[DATA_LAT-1];

  hfs_fft_twiddle u_twiddle (
      .clk     (clk),
      .exponent(read_exp),
      .twiddle (twiddle)
  );

  hfs_fft_cmul u_cmul (
      .clk    (clk),
      .valid  (tag_valid[TWIDDLE_LAT]),
      .data   (read_data),
      .twiddle(twiddle),
      .product(rotated)
  );

  assign rotated_valid = tag_valid[TAG_LAT-1];
  assign rotated_digit = tag_digit[TAG_LAT-1];

  // Butterfly assembly
  always_ff @(posedge clk) begin
    if (rotated_valid && rotated_digit != cur.radix - 1'b1) begin
      held[rotated_digit] <= rotated;
    end
  end

  assign kernel_launch      = rotated_valid && rotated_digit == cur.radix - 1'b1;
  assign kernel_in_valid[0] = kernel_launch && cur.radix == 3'd4;
  assign kernel_in_valid[1] = kernel_launch && cur.radix == 3'd3;
  assign kernel_in_valid[2] = kernel_launch && cur.radix == 3'd5;
  assign kernel_in_valid[3] = kernel_launch && cur.radix == 3'd7;

  hfs_fft_kernel4 u_kernel4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (kernel_in_valid[0]),
      .u        ({rotated, held[2:0]}),
      .out_valid(kernel_out_valid[0]),
      .y        (kernel4_y)
  );

  hfs_fft_kernel3 u_kernel3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (kernel_in_valid[1]),
      .u        ({rotated, held[1:0]}),
      .out_valid(kernel_out_valid[1]),
      .y        (kernel3_y)
  );

  hfs_fft_kernel5 u_kernel5 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (kernel_in_valid[2]),
      .u        ({rotated, held[3:0]}),
      .out_valid(kernel_out_valid[2]),
      .y        (kernel5_y)
  );

  hfs_fft_kernel7 u_kernel7 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (kernel_in_valid[3]),
      .u        ({rotated, held[5:0]}),
      .out_valid(kernel_out_valid[3]),
      .y        (kernel7_y)
  );

  always_comb begin
    kernel_valid = |kernel_out_valid;
    kernel_y     = '0;
    case (cur.radix)
      3'd4: kernel_y[3:0] = kernel4_y;
      3'd3: kernel_y[2:0] = kernel3_y;
      3'd5: kernel_y[4:0] = kernel5_y;
      default: kernel_y = kernel7_y;
    endcase
  end

  // Output serializer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serial_count <= '0;
    end else if (kernel_valid) begin
      serial_count <= cur.radix;
    end else if (serial_count != '0) begin
      serial_count <= serial_count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (kernel_valid) begin
      serial <= kernel_y;
    end else begin
      serial <= {hfs_fft_y_t'('0), serial[FFT_RADIX_MAX-1:1]};
    end
  end

  assign serial_valid = serial_count != '0;

  // Write address counters
  assign write_last   = write_digit == cur.radix - 1'b1 && write_b == cur.butterflies - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_digit  <= '0;
      write_b      <= '0;
      write_offset <= '0;
    end else if (pass_start) begin
      write_digit  <= '0;
      write_b      <= '0;
      write_offset <= '0;
    end else if (serial_valid) begin
      if (write_digit == cur.radix - 1'b1) begin
        write_digit  <= '0;
        write_b      <= write_b + 1'b1;
        write_offset <= '0;
      end else begin
        write_digit  <= write_digit + 1'b1;
        write_offset <= write_offset + cur.butterflies;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_tag_1 <= '0;
      write_tag_2 <= '0;
    end else begin
      write_tag_1.valid <= serial_valid && state == FFT_RUN;
      write_tag_1.last  <= write_last;
      write_tag_1.addr  <= MEM_AW'(write_b + write_offset);
      write_tag_2       <= write_tag_1;
    end
  end

  // Block floating point scaling
  hfs_fft_scale u_scale (
      .clk  (clk),
      .valid(write_tag_1.valid),
      .y    (serial[0]),
      .shift(pass_shift),
      .z    (write_data)
  );

  always_comb begin
    write_req.en    = write_tag_2.valid;
    write_req.we    = write_tag_2.valid;
    write_req.addr  = write_tag_2.addr;
    write_req.wdata = write_tag_2.valid ? write_data : '0;
  end

  assign operand_req = reads_operand ? read_req : write_req;
  assign scratch_req = reads_operand ? write_req : read_req;

  // Headroom measurement
  hfs_fft_bound u_bound (
      .clk  (clk),
      .z    (write_data),
      .bound(bound)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_valid <= '0;
      bound_or    <= '0;
    end else begin
      // A job accepted in the response cycle would otherwise still collect the bounds of
      // the previous job's last writes, so a pass start flushes the pipeline with the sum.
      if (pass_start) begin
        bound_valid <= '0;
        bound_or    <= '0;
      end else begin
        bound_valid <= {bound_valid[BOUND_LAT-2:0], write_tag_2.valid};
        if (bound_valid[BOUND_LAT-1]) begin
          bound_or <= bound_or | bound;
        end
      end
    end
  end

  if (DATA_LAT < 2) begin : g_latency_check
    $error("the twiddle must arrive at least two cycles after the read data");
  end

`ifndef SYNTHESIS
  logic [FFT_COUNT_W:0] reads_in_pass;
  logic [FFT_COUNT_W:0] writes_in_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_in_pass  <= '0;
      writes_in_pass <= '0;
    end else if (pass_start) begin
      reads_in_pass  <= '0;
      writes_in_pass <= '0;
    end else begin
      if (read_req.en) reads_in_pass <= reads_in_pass + 1'b1;
      if (write_req.en) writes_in_pass <= writes_in_pass + 1'b1;
    end
  end

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
      req
  ));

  a_rsp_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |=> !rsp_valid);

  a_rsp_after_job :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(state) == FFT_RUN);

  a_operand_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    operand_req.en |-> operand_req.addr < MEM_AW'(FFT_POINTS));

  a_scratch_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    scratch_req.en |-> scratch_req.addr < MEM_AW'(FFT_POINTS));

  // One buffer is read and the other written, one access each per cycle
  a_source_reads_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    (reads_operand ? operand_req.en : scratch_req.en) |->
      !(reads_operand ? operand_req.we : scratch_req.we));

  a_destination_writes_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    (reads_operand ? scratch_req.en : operand_req.en) |->
      (reads_operand ? scratch_req.we : operand_req.we));

  a_quiet_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == FFT_IDLE |-> !operand_req.en && !scratch_req.en);

  a_reads_per_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_req.en && write_tag_2.last |-> reads_in_pass == (FFT_COUNT_W + 1)'(FFT_POINTS));

  a_writes_per_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_req.en && write_tag_2.last |-> writes_in_pass == (FFT_COUNT_W + 1)'(FFT_POINTS - 1));

  a_serializer_free :
  assert property (@(posedge clk) disable iff (!rst_n) kernel_valid |-> serial_count <= 1);

  a_one_kernel :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(kernel_out_valid));
`endif

endmodule
