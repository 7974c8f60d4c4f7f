// PN removal on one antenna's frame store.
//
// Head k+1's chips, convolved with its sparse CIR, come off the rows around the
// body end first. Then head k's come off the rows at the body start, and in the
// same pass every spill row is folded onto the row 3,780 away, which leaves
// the body cyclic. Each pass runs in blocks of four rows, one lane per row,
// with the head's taps streamed through all four lanes back to back, while the
// store port reads the rows of the block in the taps and writes the results of
// the block before it. Both passes reach as far as the latest tap of either head.
module hfs_pnr
  import hfs_pkg::*;
#(
    parameter hfs_cfg_t CFG   = HFS_CFG_BUILD,
    parameter type      REQ_T = hfs_pnr_req_t,
    parameter type      RSP_T = hfs_pnr_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input hfs_acq_cfg_t cfg,

    // Job
    input  logic req_valid,
    output logic req_ready,
    input  REQ_T req,
    output logic rsp_valid,
    output RSP_T rsp,

    // Frame store
    output hfs_mem_req_t              mem,
    input  logic         [MEM_DW-1:0] mem_rdata,

    // Taps of heads k and k+1
    output logic        tap_rd_valid,
    output hfs_tap_rd_t tap_rd,
    input  hfs_tap_t    tap_rd_data,

    // Phase table
    output hfs_tbl_rd_t  tbl_rd,
    input  hfs_tbl_rsp_t tbl_rsp,

    output logic busy
);

  localparam int unsigned LANES = 4;
  localparam int unsigned TAPS = CFG.cir_taps;
  localparam int unsigned ROW_W = 14;
  localparam int unsigned ACC_W = 24;
  localparam int unsigned WRAP = BODY_LEN;
  localparam int unsigned REACH_MAX = STORE_ROWS - BODY_LEN;
  localparam int unsigned BEAT_W = TAP_IDX_W + 1;

  // Store port plan of a block period, in beats from the block's first tap.
  // The reads of a block start once the block before has been finished from
  // its words, and its writes follow the reads, so the period must cover both.
  localparam int unsigned READ_FIRST = 3;
  localparam int unsigned ROUND_BEAT = 4;
  localparam int unsigned FINISH_BEAT = 5;
  localparam int unsigned END_READS = LANES;
  localparam int unsigned START_READS = 2 * LANES;

  typedef logic signed [ROW_W-1:0] row_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic [BEAT_W-1:0] beat_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_PASS,
    ST_GAP,
    ST_DONE
  } state_e;

  // Job registers
  state_e                   state;
  logic                     start_pass;
  logic   [FRAME_IDX_W-1:0] frame_q;
  logic                     antenna_q;
  logic   [   PN_DEG_W-1:0] degree_q;
  logic   [ PN_MAX_DEG-1:0] pn_taps_q;
  logic   [PHASE_IDX_W-1:0] phase_this_q;
  logic   [PHASE_IDX_W-1:0] phase_next_q;
  logic   [   MARGIN_W-1:0] margin_q;
  logic   [ PN_MAX_DEG-1:0] state_this;
  logic   [ PN_MAX_DEG-1:0] state_next;
  logic   [ HEAD_LEN_W-1:0] head_len;
  logic   [   PN_LEN_W-1:0] length;

  assign req_ready = (state == ST_IDLE);
  assign busy      = (state != ST_IDLE);

  // Job fields that reach an output before the first job are reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q      <= '0;
      antenna_q    <= 1'b0;
      phase_this_q <= '0;
      phase_next_q <= '0;
    end else if (req_valid && req_ready) begin
      frame_q      <= req.frame;
      antenna_q    <= req.antenna;
      phase_this_q <= req.phase_this;
      phase_next_q <= req.phase_next;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) begin
      logic [PN_LEN_W-1:0] sequence_length;
      sequence_length = (req.mode.degree == PN_DEG_W'(8)) ? PN_LEN_W'(255) : PN_LEN_W'(511);
      degree_q <= req.mode.degree;
      pn_taps_q <= cfg.pn_taps;
      margin_q <= req.margin;
      length <= sequence_length;
      head_len     <= HEAD_LEN_W'(req.mode.pre_len) + HEAD_LEN_W'(sequence_length)
                    + HEAD_LEN_W'(req.mode.post_len);
    end
  end

  // Phase-table states, read one after the other. Each index is held until its
  // answer arrives, so the table may answer up to TBL_RD_LAT cycles late.
  localparam int unsigned TABLE_STEP_W = $clog2(2 * TBL_RD_LAT + 3);
  localparam logic [TABLE_STEP_W-1:0] NEXT_READY = TABLE_STEP_W'(TBL_RD_LAT);
  localparam logic [TABLE_STEP_W-1:0] THIS_READY = TABLE_STEP_W'(2 * TBL_RD_LAT + 1);

  logic [TABLE_STEP_W-1:0] table_step;
  logic                    table_done;

  assign tbl_rd.index = (table_step > NEXT_READY) ? phase_this_q : phase_next_q;
  assign table_done   = table_step > THIS_READY;

  always_ff @(posedge clk) begin
    if (state == ST_SETUP) begin
      if (table_step == THIS_READY) begin
        state_this <= tbl_rsp.state;
      end
      if (table_step == NEXT_READY) begin
        state_next <= tbl_rsp.state;
      end
    end
  end

  // Chips of both heads: head k+1 first, for the end pass, then head k into
  // its own buffer while the end pass runs
  logic                    chips_start;
  logic                    chips_for_this;
  logic                    chips_valid;
  logic                    chips_bit;
  logic                    chips_last;
  logic                    chips_next_done;
  logic                    chips_this_done;
  logic [  HEAD_LEN_W-1:0] chips_index;
  logic [HEAD_MAX_LEN-1:0] chips_next;
  logic [HEAD_MAX_LEN-1:0] chips_this;

  hfs_chipgen u_chips (
      .clk       (clk),
      .rst_n     (rst_n),
      .degree    (degree_q),
      .taps      (pn_taps_q),
      .init_state(chips_for_this ? state_this : state_next),
      .head_len  (head_len),
      .start     (chips_start),
      .valid     (chips_valid),
      .ready     (1'b1),
      .chip      (chips_bit),
      .index     (chips_index),
      .last      (chips_last)
  );

  always_ff @(posedge clk) begin
    if (chips_valid && chips_for_this) begin
      chips_this[chips_index] <= chips_bit;
    end
    if (chips_valid && !chips_for_this) begin
      chips_next[chips_index] <= chips_bit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chips_start     <= 1'b0;
      chips_for_this  <= 1'b0;
      chips_next_done <= 1'b0;
      chips_this_done <= 1'b0;
    end else begin
      chips_start <= 1'b0;
      if (req_valid && req_ready) begin
        chips_for_this  <= 1'b0;
        chips_next_done <= 1'b0;
        chips_this_done <= 1'b0;
      end else if (state == ST_SETUP && table_step == NEXT_READY) begin
        chips_start <= 1'b1;
      end else if (chips_valid && chips_last && !chips_for_this) begin
        chips_start     <= 1'b1;
        chips_for_this  <= 1'b1;
        chips_next_done <= 1'b1;
      end else if (chips_valid && chips_last) begin
        chips_this_done <= 1'b1;
      end
    end
  end

  // Reach of the passes: the latest tap of either head, so that echoes past L - m
  // are removed and folded back as far as their spill goes
  localparam int unsigned REACH_READS = 2 * TAPS;

  logic [TAP_IDX_W+1:0] reach_count;
  logic                 reach_done;
  logic [ TAP_RD_LAT:0] reach_pipe;
  row_t                 reach_pos;
  row_t                 reach;
  row_t                 reach_need;

  assign reach_need = reach_pos + row_t'(margin_q);
  assign reach_done = int'(reach_count) == REACH_READS + TAP_RD_LAT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reach_pipe <= '0;
    end else begin
      reach_pipe <= {
        reach_pipe[TAP_RD_LAT-1:0], (state == ST_SETUP) && (int'(reach_count) < REACH_READS)
      };
    end
  end

  // Taps past the last nonzero one of a head add nothing, so the passes stream up to it only
  logic [  TAP_IDX_W:0] reach_index;
  logic [TAP_IDX_W-1:0] last_this;
  logic [TAP_IDX_W-1:0] last_next;
  logic                 tap_nonzero;

  assign tap_nonzero = (tap_rd_data.pos != '0) || (tap_rd_data.value != '0);

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) begin
      reach_pos   <= '0;
      reach_index <= '0;
      last_this   <= '0;
      last_next   <= '0;
    end else if (reach_pipe[TAP_RD_LAT-1]) begin
      reach_index <= reach_index + 1'b1;
      if (row_t'(tap_rd_data.pos) > reach_pos) begin
        reach_pos <= row_t'(tap_rd_data.pos);
      end
      if (tap_nonzero && int'(reach_index) < TAPS) begin
        last_next <= TAP_IDX_W'(reach_index);
      end else if (tap_nonzero) begin
        last_this <= TAP_IDX_W'(int'(reach_index) - TAPS);
      end
    end
  end

  // Block periods: the taps of the head, and never fewer beats than the port needs
  beat_t taps_end;
  beat_t taps_start;
  beat_t period_end;
  beat_t period_start;

  assign taps_end = beat_t'(last_next) + 1'b1;
  assign taps_start = beat_t'(last_this) + 1'b1;
  assign period_end   = (taps_end > beat_t'(END_READS + LANES)) ? taps_end
                      : beat_t'(END_READS + LANES);
  assign period_start = (taps_start > beat_t'(START_READS + LANES)) ? taps_start
                      : beat_t'(START_READS + LANES);

  // Pass sequencing. A block that has run its taps becomes the previous block,
  // which is rounded, finished and written during the next period; the last
  // block of a pass gets a closing period with no taps and no reads.
  row_t        block_row;
  row_t        prev_row;
  row_t        pass_end;
  row_t        offset;
  beat_t       beat;
  beat_t       period;
  beat_t       taps_pass;
  beat_t       reads_pass;
  logic        block_real;
  logic        have_prev;
  logic        closing_done;
  logic        write_active;
  logic  [1:0] write_lane;
  row_t        write_base;

  // Start pass: j = r + G - m - p. End pass: j = r - (3780 + m) - p.
  assign offset = start_pass ? row_t'(head_len) - row_t'(margin_q) : -row_t'(WRAP) - row_t'(margin_q);
  assign reads_pass = start_pass ? beat_t'(START_READS) : beat_t'(END_READS);
  assign closing_done = !block_real && beat == beat_t'(READ_FIRST + LANES - 1) + reads_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= ST_IDLE;
      start_pass  <= 1'b0;
      table_step  <= '0;
      block_row   <= '0;
      prev_row    <= '0;
      pass_end    <= '0;
      reach       <= '0;
      reach_count <= '0;
      beat        <= '0;
      period      <= '0;
      taps_pass   <= '0;
      block_real  <= 1'b0;
      have_prev   <= 1'b0;
      rsp_valid   <= 1'b0;
    end else begin
      rsp_valid <= 1'b0;
      unique case (state)
        ST_IDLE: begin
          reach_count <= '0;
          if (req_valid) begin
            state      <= ST_SETUP;
            table_step <= '0;
            start_pass <= 1'b0;
          end
        end
        ST_SETUP: begin
          if (!table_done) begin
            table_step <= table_step + 1'b1;
          end
          if (!reach_done) begin
            reach_count <= reach_count + 1'b1;
          end
          if (table_done && reach_done && chips_next_done) begin
            state      <= ST_PASS;
            block_row  <= row_t'(WRAP - 1);
            beat       <= '0;
            block_real <= 1'b1;
            have_prev  <= 1'b0;
            period     <= period_end;
            taps_pass  <= taps_end;
            if (reach_need > row_t'(REACH_MAX)) begin
              reach    <= row_t'(REACH_MAX);
              pass_end <= row_t'(STORE_ROWS);
            end else if (reach_need > row_t'(length)) begin
              reach    <= reach_need;
              pass_end <= row_t'(WRAP) + reach_need;
            end else begin
              reach    <= row_t'(length);
              pass_end <= row_t'(WRAP) + row_t'(length);
            end
          end
        end
        ST_PASS: begin
          beat <= beat + 1'b1;
          if (block_real && beat == period - 1'b1) begin
            beat      <= '0;
            have_prev <= 1'b1;
            prev_row  <= block_row;
            if (block_row + row_t'(LANES) < pass_end) begin
              block_row <= block_row + row_t'(LANES);
            end else begin
              block_real <= 1'b0;
            end
          end
          if (closing_done) begin
            state <= start_pass ? ST_DONE : ST_GAP;
          end
        end
        ST_GAP: begin
          if (chips_this_done) begin
            state      <= ST_PASS;
            start_pass <= 1'b1;
            block_row  <= '0;
            pass_end   <= reach;
            beat       <= '0;
            block_real <= 1'b1;
            have_prev  <= 1'b0;
            period     <= period_start;
            taps_pass  <= taps_start;
          end
        end
        ST_DONE: begin
          state     <= ST_IDLE;
          rsp_valid <= 1'b1;
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp <= '0;
    end else begin
      if (state == ST_DONE) begin
        rsp.frame   <= frame_q;
        rsp.antenna <= antenna_q;
      end
    end
  end

  // Lane rows of the block in the reads
  row_t [LANES-1:0] lane_row;
  logic [LANES-1:0] lane_active;

  for (genvar l = 0; l < LANES; l++) begin : g_row
    assign lane_row[l]    = block_row + row_t'(l);
    assign lane_active[l] = lane_row[l] < pass_end;
  end

  // Reads: own row, and in the start pass the partner row 3,780 further on
  beat_t                           read_step;
  logic      [           1:0]      read_lane;
  logic                            read_partner;
  logic                            read_issue;
  logic      [JOB_RD_LAT-1:0]      data_valid;
  logic      [JOB_RD_LAT-1:0][1:0] data_lane;
  logic      [JOB_RD_LAT-1:0]      data_partner;

  hfs_cplx_t [     LANES-1:0]      own_word;
  hfs_cplx_t [     LANES-1:0]      partner_word;

  assign read_step = beat - beat_t'(READ_FIRST);
  assign read_lane = start_pass ? read_step[2:1] : read_step[1:0];
  assign read_partner = start_pass && read_step[0];
  assign read_issue   = (state == ST_PASS) && block_real && beat >= beat_t'(READ_FIRST)
                      && read_step < reads_pass && lane_active[read_lane];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid <= '0;
    end else begin
      data_valid <= {data_valid[JOB_RD_LAT-2:0], read_issue};
    end
  end

  always_ff @(posedge clk) begin
    data_lane    <= {data_lane[JOB_RD_LAT-2:0], read_lane};
    data_partner <= {data_partner[JOB_RD_LAT-2:0], read_partner};
  end

  // Both words are reset. The end pass never reads a partner, yet the netlist
  // of finish lets an unloaded partner word through into the write data.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_word     <= '0;
      partner_word <= '0;
    end else if (data_valid[JOB_RD_LAT-1]) begin
      if (data_partner[JOB_RD_LAT-1]) begin
        partner_word[data_lane[JOB_RD_LAT-1]] <= hfs_cplx_t'(mem_rdata);
      end else begin
        own_word[data_lane[JOB_RD_LAT-1]] <= hfs_cplx_t'(mem_rdata);
      end
    end
  end

  // Taps: read, place in the chip buffer, accumulate. The block row travels
  // with each tap, because the last taps of a block are placed after the next
  // period has begun.
  logic                                         tap_issue;
  logic        [TAP_RD_LAT-1:0]                 tap_valid_pipe;
  logic        [TAP_RD_LAT-1:0]                 tap_first_pipe;
  row_t        [TAP_RD_LAT-1:0]                 tap_row_pipe;
  logic                                         place_valid;
  logic                                         place_first;
  logic signed [     CIR_W-1:0]                 place_re;
  logic signed [     CIR_W-1:0]                 place_im;
  logic        [     LANES-1:0]                 place_hit;
  logic        [     LANES-1:0][HEAD_LEN_W-1:0] place_index;
  logic                                         add_valid;
  logic                                         add_first;
  logic        [     LANES-1:0]                 add_hit;
  logic        [     LANES-1:0]                 add_negate;
  logic signed [     CIR_W-1:0]                 add_re;
  logic signed [     CIR_W-1:0]                 add_im;
  acc_t        [     LANES-1:0]                 acc_re;
  acc_t        [     LANES-1:0]                 acc_im;

  assign tap_issue = (state == ST_PASS) && block_real && beat < taps_pass;
  assign tap_rd_valid = tap_issue || ((state == ST_SETUP) && (int'(reach_count) < REACH_READS));
  assign tap_rd.next = (state == ST_SETUP) ? (int'(reach_count) < TAPS) : !start_pass;
  assign tap_rd.antenna = antenna_q;
  assign tap_rd.index = (state != ST_SETUP) ? TAP_IDX_W'(beat)
      : (int'(reach_count) < TAPS) ? TAP_IDX_W'(reach_count)
      : TAP_IDX_W'(reach_count - (TAP_IDX_W + 2)'(TAPS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid_pipe <= '0;
      place_valid    <= 1'b0;
      add_valid      <= 1'b0;
    end else begin
      tap_valid_pipe <= {tap_valid_pipe[TAP_RD_LAT-2:0], tap_issue};
      place_valid    <= tap_valid_pipe[TAP_RD_LAT-1];
      add_valid      <= place_valid;
    end
  end

  always_ff @(posedge clk) begin
    tap_first_pipe <= {tap_first_pipe[TAP_RD_LAT-2:0], beat == '0};
    tap_row_pipe   <= {tap_row_pipe[TAP_RD_LAT-2:0], block_row};
  end

  // Chip index of the tap in every lane
  always_ff @(posedge clk) begin
    place_first <= tap_first_pipe[TAP_RD_LAT-1];
    place_re    <= tap_rd_data.value.re;
    place_im    <= tap_rd_data.value.im;
    for (int l = 0; l < LANES; l++) begin
      row_t row;
      row_t chip_index;
      row        = tap_row_pipe[TAP_RD_LAT-1] + row_t'(l);
      chip_index = row + offset - row_t'(tap_rd_data.pos);
      place_hit[l]   <= row < pass_end && chip_index >= 0 && chip_index < row_t'(head_len);
      place_index[l] <= HEAD_LEN_W'(chip_index);
    end
  end

  // Chip value: bit 0 is +1, so the tap adds, bit 1 subtracts. A lane without
  // a hit reads no chip, because its index may point at a bit never written.
  always_ff @(posedge clk) begin
    add_first <= place_first;
    add_re    <= place_re;
    add_im    <= place_im;
    for (int l = 0; l < LANES; l++) begin
      add_hit[l] <= place_hit[l];
      add_negate[l] <= place_hit[l]
          && (start_pass ? chips_this[place_index[l]] : chips_next[place_index[l]]);
    end
  end

  // The first tap of a block starts its sum afresh, in the cycle the sum of
  // the block before is taken for rounding. The sums are reset all the same,
  // because the netlist feeds an unknown sum bit back into its own next value.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_re <= '0;
      acc_im <= '0;
    end else if (add_valid) begin
      for (int l = 0; l < LANES; l++) begin
        acc_t base_re;
        acc_t base_im;
        base_re = add_first ? '0 : acc_re[l];
        base_im = add_first ? '0 : acc_im[l];
        if (add_hit[l]) begin
          acc_re[l] <= add_negate[l] ? base_re - acc_t'(add_re) : base_re + acc_t'(add_re);
          acc_im[l] <= add_negate[l] ? base_im - acc_t'(add_im) : base_im + acc_t'(add_im);
        end else begin
          acc_re[l] <= base_re;
          acc_im[l] <= base_im;
        end
      end
    end
  end

  // Results: the accumulator is rounded first, then folded and saturated
  acc_t      [LANES-1:0] rounded_re;
  acc_t      [LANES-1:0] rounded_im;
  hfs_cplx_t [LANES-1:0] result;
  logic                  round_now;
  logic                  finish_now;

  assign round_now  = (state == ST_PASS) && have_prev && beat == beat_t'(ROUND_BEAT);
  assign finish_now = (state == ST_PASS) && have_prev && beat == beat_t'(FINISH_BEAT);

  function automatic logic signed [IQ_W-1:0] finish(input logic signed [IQ_W-1:0] own,
                                                    input logic signed [IQ_W-1:0] partner,
                                                    input acc_t rounded, input logic fold);
    logic signed [ACC_W+1:0] value;
    logic signed [ IQ_W-1:0] sample;
    value  = (ACC_W + 2)'(own) - (ACC_W + 2)'(rounded) + (fold ? (ACC_W + 2)'(partner) : '0);
    sample = value[IQ_W-1:0];
    if (value > (ACC_W + 2)'(32767)) begin
      sample = IQ_W'(32767);
    end else if (value < -(ACC_W + 2)'(32768)) begin
      sample = -IQ_W'(32768);
    end
    return sample;
  endfunction

  always_ff @(posedge clk) begin
    if (round_now) begin
      for (int l = 0; l < LANES; l++) begin
        rounded_re[l] <= (acc_re[l] + acc_t'(2)) >>> 2;
        rounded_im[l] <= (acc_im[l] + acc_t'(2)) >>> 2;
      end
    end
    if (finish_now) begin
      write_base <= prev_row;
      for (int l = 0; l < LANES; l++) begin
        result[l].re <= finish(own_word[l].re, partner_word[l].re, rounded_re[l], start_pass);
        result[l].im <= finish(own_word[l].im, partner_word[l].im, rounded_im[l], start_pass);
      end
    end
  end

  // Writes of the previous block follow the reads of this one and may run
  // into the first beats of the next period
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_active <= 1'b0;
      write_lane   <= '0;
    end else if (state == ST_PASS && have_prev && !write_active
                 && beat == beat_t'(READ_FIRST - 1) + reads_pass) begin
      write_active <= 1'b1;
      write_lane   <= '0;
    end else if (write_active) begin
      write_lane <= write_lane + 2'd1;
      if (write_lane == 2'(LANES - 1)) begin
        write_active <= 1'b0;
      end
    end
  end

  hfs_cplx_t              write_word;
  row_t                   write_lane_row;
  logic      [MEM_AW-1:0] write_row;
  logic                   write_issue;

  assign write_lane_row = write_base + row_t'(write_lane);
  assign write_issue = write_active && write_lane_row < pass_end;
  assign write_word = result[write_lane];
  assign write_row      = MEM_AW'((start_pass && write_lane_row < row_t'(margin_q))
                        ? write_lane_row + row_t'(WRAP) : write_lane_row);

  // Memory port
  always_comb begin
    mem = '0;
    if (read_issue) begin
      mem.en   = 1'b1;
      mem.addr = MEM_AW'(read_partner ? lane_row[read_lane] + row_t'(WRAP) : lane_row[read_lane]);
    end else if (write_issue) begin
      mem.en    = 1'b1;
      mem.we    = 1'b1;
      mem.addr  = write_row;
      mem.wdata = write_word;
    end
  end

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> $stable(req));

  a_rows_in_store :
  assert property (@(posedge clk) disable iff (!rst_n) mem.en |-> int'(mem.addr) < STORE_ROWS);

  a_rows_of_the_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mem.en |-> int'(mem.addr) < int'(reach) || int'(mem.addr) >= int'(WRAP) - 1);

  a_no_port_access_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_IDLE |-> !mem.en && !tap_rd_valid);

  a_one_port_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_issue && write_issue));

  a_writes_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) write_active |-> state == ST_PASS);

  a_chips_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state == ST_PASS && !start_pass |-> chips_next_done);

  a_start_chips_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state == ST_PASS && start_pass |-> chips_this_done && !chips_valid);
`endif

endmodule
