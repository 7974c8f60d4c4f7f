// One antenna of the channel estimate.
//
// The scaled CIR beats of a head go into the raw bank. We correlate them with
// the previous average for the frame-to-frame phase, then rotate, re-index and
// average into the other average bank. The off-window noise floor sets the
// threshold of the top-N register, and the retained taps leave with the
// m-sequence bias of their sum added back. When a path may reach past the clean
// span, the noise variance comes from the last window samples instead, rebuilt
// from the raw lags less the estimate.
module hfs_chest_lane
  import hfs_pkg::*;
#(
    parameter int unsigned TAPS = 64,
    parameter int unsigned Z_W  = 33
) (
    input logic clk,
    input logic rst_n,

    // Head setup, on the first beat
    input logic                         setup,
    input logic                         degree_nine,
    input logic        [   AMBLE_W-1:0] pre_len,
    input logic        [   AMBLE_W-1:0] post_len,
    input logic        [  MARGIN_W-1:0] margin,
    input logic        [           3:0] avg_shift,
    input logic        [           7:0] thr_factor,
    input logic        [   TAP_IDX_W:0] tap_limit,
    input logic signed [           3:0] move,
    input logic                         restart,
    input logic                         align,
    input logic                         residual,
    input logic                         late,
    input logic        [PN_MAX_DEG-1:0] chip_taps,
    input logic        [PN_MAX_DEG-1:0] chip_state,

    // Image lags of the far taps sent on this head, held through the head
    input logic [ECHO_FAR_SLOTS-1:0]               image_valid,
    input logic [ECHO_FAR_SLOTS-1:0][PN_LEN_W-1:0] image_index,

    // Far taps of this head, rotated once far_ready is set
    input logic                          far_ready,
    input hfs_cir_t [ECHO_FAR_SLOTS-1:0] far_value,

    // CIR beats
    input logic                         beat_valid,
    input logic        [  PN_LEN_W-1:0] beat_index,
    input logic signed [CORR_ACC_W-1:0] beat_re,
    input logic signed [CORR_ACC_W-1:0] beat_im,
    input logic                         beat_last,

    // Results
    output logic                     ready,
    input  logic                     out_start,
    output logic                     tap_valid,
    output hfs_tap_t                 tap,
    output logic     [TAP_IDX_W-1:0] tap_index,
    output logic                     tap_last,
    output logic                     done_valid,
    output logic     [  NOISE_W-1:0] noise_var,
    output logic     [  TAP_IDX_W:0] tap_count,
    output logic                     span_warn,
    output logic                     idle,

    // Phasor of the head, held until the next head finds its own
    output logic               phase_valid,
    output logic signed [15:0] phase_re,
    output logic signed [15:0] phase_im,

    // Frame-to-frame correlation of the head, once it is complete
    output logic                  z_valid,
    output logic signed [Z_W-1:0] z_re,
    output logic signed [Z_W-1:0] z_im
);

  localparam int unsigned ROWS = 2048;
  localparam int unsigned ROW_W = 2 * CIR_W;
  localparam int unsigned SUM_W = 24;
  localparam int unsigned COUNT_W = TAP_IDX_W + 1;
  localparam int unsigned NORM_CYCLES = 26;
  localparam int unsigned SAMPLES = 16;
  localparam int unsigned OUT_DRAIN = 2;
  localparam logic [1:0] RAW_BANK = 2'd2;

  typedef logic signed [CIR_W-1:0] tap_t;
  typedef logic signed [15:0] top_t;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_WRITE,
    ST_ROTATE,
    ST_NORM,
    ST_COMBINE,
    ST_FLOOR,
    ST_SELECT,
    ST_SUM,
    ST_BIAS,
    ST_RESID,
    ST_RESID_SUM,
    ST_WAIT,
    ST_OUT,
    ST_DONE
  } state_e;

  // Helpers
  function automatic tap_t sat_tap(input logic signed [31:0] value);
    if (value > 32'sd131071) begin
      return tap_t'(131071);
    end else if (value < -32'sd131072) begin
      return tap_t'(-131072);
    end
    return tap_t'(value);
  endfunction

  // Head constants
  state_e                     state;
  logic                       nine;
  logic        [PN_LEN_W-1:0] length;
  logic        [  PN_LEN_W:0] span_index;
  logic        [  PN_LEN_W:0] noise_first;
  logic        [  PN_LEN_W:0] noise_end;
  logic        [         2:0] noise_shift;
  logic                       noise_on;
  logic        [         3:0] average_shift;
  logic        [         7:0] threshold_factor;
  logic        [ COUNT_W-1:0] limit;
  logic signed [         3:0] move_used;
  logic                       restart_used;
  logic                       align_used;
  logic        [MARGIN_W-1:0] margin_used;
  logic                       residual_used;
  logic                       late_used;
  logic                       bank;

  always_ff @(posedge clk) begin
    if (setup) begin
      logic signed [PN_LEN_W+1:0] off_window;
      logic        [  PN_LEN_W:0] ambles;
      nine   <= degree_nine;
      length <= degree_nine ? PN_LEN_W'(511) : PN_LEN_W'(255);
      ambles = (PN_LEN_W + 1)'(pre_len) + (PN_LEN_W + 1)'(post_len);
      span_index  <= ambles;
      noise_first <= ambles + (PN_LEN_W + 1)'(1);
      off_window         = (degree_nine ? (PN_LEN_W + 2)'(511) : (PN_LEN_W + 2)'(255))
                       - (PN_LEN_W + 2)'(ambles) - (PN_LEN_W + 2)'(1);
      noise_on <= 1'b1;
      if (off_window >= (PN_LEN_W + 2)'(64)) begin
        noise_shift <= 3'd6;
        noise_end   <= ambles + (PN_LEN_W + 1)'(65);
      end else if (off_window >= (PN_LEN_W + 2)'(32)) begin
        noise_shift <= 3'd5;
        noise_end   <= ambles + (PN_LEN_W + 1)'(33);
      end else if (off_window >= (PN_LEN_W + 2)'(16)) begin
        noise_shift <= 3'd4;
        noise_end   <= ambles + (PN_LEN_W + 1)'(17);
      end else if (off_window >= (PN_LEN_W + 2)'(8)) begin
        noise_shift <= 3'd3;
        noise_end   <= ambles + (PN_LEN_W + 1)'(9);
      end else begin
        noise_shift <= 3'd0;
        noise_end   <= '0;
        noise_on    <= 1'b0;
      end
      average_shift    <= avg_shift;
      threshold_factor <= thr_factor;
      limit            <= (tap_limit == '0 || int'(tap_limit) > TAPS) ? COUNT_W'(TAPS) : tap_limit;
      move_used        <= move;
      restart_used     <= restart;
      align_used       <= align;
      margin_used      <= margin;
      // The last SAMPLES window samples need chips from G - L - SAMPLES + 1 on
      residual_used    <= residual && (ambles >= (PN_LEN_W + 1)'(SAMPLES));
      late_used        <= late;
    end
  end

  // Sequencing
  logic [  PN_LEN_W:0] step;
  logic [         1:0] slot;
  logic [         4:0] micro;
  logic                write_end;
  logic [PN_LEN_W-1:0] step_index;
  logic [PN_LEN_W-1:0] moved_index;
  logic [PN_LEN_W-1:0] resid_index;
  logic [ COUNT_W-1:0] kept;

  assign step_index = step[PN_LEN_W-1:0];

  // Re-index distance applied modulo L
  always_comb begin
    logic signed [PN_LEN_W+1:0] sum;
    sum = (PN_LEN_W + 2)'(step_index) + (PN_LEN_W + 2)'(move_used);
    if (sum < 0) begin
      sum = sum + (PN_LEN_W + 2)'(length);
    end else if (sum >= (PN_LEN_W + 2)'(length)) begin
      sum = sum - (PN_LEN_W + 2)'(length);
    end
    moved_index = PN_LEN_W'(sum);
  end

  assign idle  = (state == ST_IDLE);
  assign ready = (state == ST_WAIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      step  <= '0;
      slot  <= '0;
      micro <= '0;
      bank  <= 1'b0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (setup) begin
            state <= ST_WRITE;
          end
        end
        ST_WRITE: begin
          if (setup) begin
            state <= ST_WRITE;
          end else if (write_end) begin
            state <= align_used ? ST_ROTATE : ST_COMBINE;
            step  <= '0;
            slot  <= '0;
            micro <= '0;
          end
        end
        ST_ROTATE: begin
          slot <= slot + 2'd1;
          if (slot == 2'd1) begin
            slot <= '0;
            step <= step + 1'b1;
            if (step == (PN_LEN_W + 1)'(length) + (PN_LEN_W + 1)'(1)) begin
              state <= ST_NORM;
              micro <= '0;
            end
          end
        end
        ST_NORM: begin
          micro <= micro + 5'd1;
          if (micro == 5'(NORM_CYCLES)) begin
            state <= ST_COMBINE;
            step  <= '0;
            slot  <= '0;
          end
        end
        ST_COMBINE: begin
          slot <= slot + 2'd1;
          if (slot == 2'd2) begin
            slot <= '0;
            step <= step + 1'b1;
            if (step == (PN_LEN_W + 1)'(length) + (PN_LEN_W + 1)'(1)) begin
              state <= ST_FLOOR;
              micro <= '0;
              bank  <= ~bank;
            end
          end
        end
        ST_FLOOR: begin
          micro <= micro + 5'd1;
          if (micro == 5'd4) begin
            state <= ST_SELECT;
            step  <= '0;
          end
        end
        ST_SELECT: begin
          step <= step + 1'b1;
          if (step == (PN_LEN_W + 1)'(length) + (PN_LEN_W + 1)'(4)) begin
            state <= ST_SUM;
            step  <= '0;
          end
        end
        ST_SUM: begin
          step <= step + 1'b1;
          if (step == (PN_LEN_W + 1)'(kept)) begin
            state <= ST_BIAS;
            micro <= '0;
          end
        end
        ST_BIAS: begin
          if (micro != 5'd7) begin
            micro <= micro + 5'd1;
          end else if (!residual_used) begin
            state <= ST_WAIT;
          end else if (far_ready) begin
            state <= ST_RESID;
            step  <= '0;
            slot  <= '0;
          end
        end
        ST_RESID: begin
          slot <= slot + 2'd1;
          if (slot == 2'd1) begin
            slot <= '0;
            step <= step + 1'b1;
            if (step == (PN_LEN_W + 1)'(length) + (PN_LEN_W + 1)'(2)) begin
              state <= ST_RESID_SUM;
              micro <= '0;
            end
          end
        end
        ST_RESID_SUM: begin
          micro <= micro + 5'd1;
          if (micro == 5'(SAMPLES + 4)) begin
            state <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (out_start) begin
            state <= ST_OUT;
            step  <= '0;
          end
        end
        ST_OUT: begin
          step <= step + 1'b1;
          if (step == (PN_LEN_W + 1)'(kept) + (PN_LEN_W + 1)'(OUT_DRAIN)) begin
            state <= ST_DONE;
          end
        end
        ST_DONE: state <= ST_IDLE;
        default: state <= ST_IDLE;
      endcase
    end
  end

  // CIR RAM: {im, re} in banks of 512 rows, two for the averages and one raw
  logic                    ram_en;
  logic                    ram_we;
  logic [$clog2(ROWS)-1:0] ram_addr;
  logic [       ROW_W-1:0] ram_wdata;
  logic [       ROW_W-1:0] ram_rdata;
  tap_t                    ram_re;
  tap_t                    ram_im;

  hfs_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(ROW_W)
  ) u_average (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign ram_re = tap_t'(ram_rdata[CIR_W-1:0]);
  assign ram_im = tap_t'(ram_rdata[2*CIR_W-1:CIR_W]);

  // Write pass: scale and store, raw noise floor
  tap_t                beat_tap_re;
  tap_t                beat_tap_im;
  logic                write_valid;
  logic [PN_LEN_W-1:0] write_index;
  tap_t                write_re;
  tap_t                write_im;

  hfs_chest_scale u_scale (
      .degree_nine(nine),
      .beat_re    (beat_re),
      .beat_im    (beat_im),
      .tap_re     (beat_tap_re),
      .tap_im     (beat_tap_im)
  );

  // The last beat is written one cycle after it arrives, so the pass ends then
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      write_end   <= 1'b0;
    end else begin
      write_valid <= (state == ST_WRITE) && beat_valid && !setup;
      write_end   <= (state == ST_WRITE) && beat_valid && beat_last && !setup;
    end
  end

  always_ff @(posedge clk) begin
    write_index <= beat_index;
    write_re    <= beat_tap_re;
    write_im    <= beat_tap_im;
  end

  // Combine pass registers
  logic [PN_LEN_W-1:0]               combine_index;
  tap_t                              combined_re;
  tap_t                              combined_im;
  logic                              combine_write;
  logic [ COUNT_W-1:0]               entry_pick;
  logic [    TAPS-1:0][PN_LEN_W-1:0] entry_index;

  // RAM port
  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    unique case (state)
      ST_WRITE: begin
        ram_en    = write_valid;
        ram_we    = 1'b1;
        ram_addr  = {RAW_BANK, write_index};
        ram_wdata = {write_im, write_re};
      end
      ST_ROTATE: begin
        ram_en   = step < (PN_LEN_W + 1)'(length);
        ram_addr = (slot == 2'd0) ? {RAW_BANK, step_index} : {1'b0, bank, moved_index};
      end
      ST_COMBINE: begin
        if (slot == 2'd2) begin
          ram_en    = combine_write;
          ram_we    = 1'b1;
          ram_addr  = {1'b0, ~bank, combine_index};
          ram_wdata = {combined_im, combined_re};
        end else begin
          ram_en   = step < (PN_LEN_W + 1)'(length);
          ram_addr = (slot == 2'd0) ? {RAW_BANK, step_index} : {1'b0, bank, moved_index};
        end
      end
      ST_SELECT: begin
        ram_en   = step < (PN_LEN_W + 1)'(length);
        ram_addr = {1'b0, bank, step_index};
      end
      ST_SUM, ST_OUT: begin
        ram_en   = step < (PN_LEN_W + 1)'(kept);
        ram_addr = {1'b0, bank, entry_index[entry_pick]};
      end
      ST_RESID: begin
        ram_en   = step < (PN_LEN_W + 1)'(length);
        ram_addr = (slot == 2'd0) ? {RAW_BANK, resid_index} : {1'b0, bank, resid_index};
      end
      default: ;
    endcase
  end

  assign entry_pick = COUNT_W'(step);

  // Rotation estimate: z = sum x16 conj(a16), products and sums in separate slots
  logic signed [15:0] phase_new_re;
  logic signed [15:0] phase_new_im;
  logic signed [15:0] phase_old_re;
  logic signed [15:0] phase_old_im;
  logic signed [31:0] phase_rr;
  logic signed [31:0] phase_ii;
  logic signed [31:0] phase_ir;
  logic signed [31:0] phase_ri;
  logic signed [32:0] phase_sum_re;
  logic signed [32:0] phase_sum_im;

  always_ff @(posedge clk) begin
    if (state == ST_ROTATE) begin
      if (slot == 2'd1) begin
        phase_new_re <= top_t'(ram_re >>> 2);
        phase_new_im <= top_t'(ram_im >>> 2);
        phase_rr     <= 32'(phase_new_re) * 32'(phase_old_re);
        phase_ii     <= 32'(phase_new_im) * 32'(phase_old_im);
        phase_ir     <= 32'(phase_new_im) * 32'(phase_old_re);
        phase_ri     <= 32'(phase_new_re) * 32'(phase_old_im);
      end else begin
        phase_old_re <= top_t'(ram_re >>> 2);
        phase_old_im <= top_t'(ram_im >>> 2);
        phase_sum_re <= 33'(phase_rr) + 33'(phase_ii) + 33'sd512;
        phase_sum_im <= 33'(phase_ir) - 33'(phase_ri) + 33'sd512;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_WRITE) begin
      z_re <= '0;
      z_im <= '0;
    end else if (state == ST_ROTATE && slot == 2'd1 && step >= (PN_LEN_W + 1)'(2)) begin
      z_re <= z_re + Z_W'(phase_sum_re >>> 10);
      z_im <= z_im + Z_W'(phase_sum_im >>> 10);
    end
  end

  // A head whose average restarts sends no z, even when it is aligned for the far slots
  assign z_valid = (state == ST_NORM) && (micro == 5'd0) && !restart_used;

  // Unit phasor from z
  logic signed [15:0] w_re;
  logic signed [15:0] w_im;

  hfs_chest_phasor #(
      .Z_W(Z_W)
  ) u_phasor (
      .clk  (clk),
      .rst_n(rst_n),
      .start(state == ST_NORM && micro == 5'd0),
      .z_re (z_re),
      .z_im (z_im),
      .w_re (w_re),
      .w_im (w_im)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_valid <= 1'b0;
    end else if (setup) begin
      phase_valid <= 1'b0;
    end else if (state == ST_NORM && micro == 5'(NORM_CYCLES)) begin
      phase_valid <= 1'b1;
    end
  end

  assign phase_re = w_re;
  assign phase_im = w_im;

  // Combine pass: rotate the old average, average, write over the raw values
  tap_t                    fresh_re;
  tap_t                    fresh_im;
  tap_t                    old_re;
  tap_t                    old_im;
  tap_t                    fresh_re_1;
  tap_t                    fresh_im_1;
  tap_t                    fresh_re_2;
  tap_t                    fresh_im_2;
  tap_t                    fresh_re_3;
  tap_t                    fresh_im_3;
  logic signed [     33:0] old_re_w_re;
  logic signed [     33:0] old_im_w_im;
  logic signed [     33:0] old_re_w_im;
  logic signed [     33:0] old_im_w_re;
  tap_t                    rotated_re;
  tap_t                    rotated_im;
  tap_t                    rotated_hold_re;
  tap_t                    rotated_hold_im;
  logic signed [CIR_W+1:0] update_re;
  logic signed [CIR_W+1:0] update_im;

  // rnd(fresh - old, shift)
  function automatic logic signed [CIR_W+1:0] update(input tap_t old, input tap_t fresh,
                                                     input logic [3:0] shift);
    logic signed [CIR_W+1:0] delta;
    delta = (CIR_W + 2)'(fresh) - (CIR_W + 2)'(old);
    if (shift == '0) begin
      return delta;
    end
    return (delta + ((CIR_W + 2)'(1) <<< (shift - 4'd1))) >>> shift;
  endfunction

  always_ff @(posedge clk) begin
    if (state == ST_COMBINE) begin
      unique case (slot)
        2'd0: begin
          fresh_re_1  <= fresh_re;
          fresh_im_1  <= fresh_im;
          old_re_w_re <= 34'(old_re) * 34'(w_re);
          old_im_w_im <= 34'(old_im) * 34'(w_im);
          old_re_w_im <= 34'(old_re) * 34'(w_im);
          old_im_w_re <= 34'(old_im) * 34'(w_re);
          if (restart_used) begin
            combined_re <= fresh_re_3;
            combined_im <= fresh_im_3;
          end else begin
            combined_re <= sat_tap(32'(rotated_hold_re) + 32'(update_re));
            combined_im <= sat_tap(32'(rotated_hold_im) + 32'(update_im));
          end
        end
        2'd1: begin
          fresh_re   <= ram_re;
          fresh_im   <= ram_im;
          fresh_re_2 <= fresh_re_1;
          fresh_im_2 <= fresh_im_1;
          rotated_re <= sat_tap(32'((35'(old_re_w_re) - 35'(old_im_w_im) + 35'sd8192) >>> 14));
          rotated_im <= sat_tap(32'((35'(old_re_w_im) + 35'(old_im_w_re) + 35'sd8192) >>> 14));
        end
        default: begin
          old_re          <= ram_re;
          old_im          <= ram_im;
          fresh_re_3      <= fresh_re_2;
          fresh_im_3      <= fresh_im_2;
          rotated_hold_re <= rotated_re;
          rotated_hold_im <= rotated_im;
          update_re       <= update(rotated_re, fresh_re_2, average_shift);
          update_im       <= update(rotated_im, fresh_im_2, average_shift);
        end
      endcase
    end
  end

  // The value combined in iteration j is written in iteration j + 2
  assign combine_index = PN_LEN_W'(step - (PN_LEN_W + 1)'(2));
  assign combine_write = (step >= (PN_LEN_W + 1)'(2));

  // Noise floors over the first K off-window lags
  logic signed [       15:0] noise_top_re;
  logic signed [       15:0] noise_top_im;
  logic                      noise_take;
  logic                      noise_take_raw;
  logic        [       31:0] noise_square;
  logic                      noise_add;
  logic                      raw_phase;
  logic signed [       15:0] mean_avg_re;
  logic signed [       15:0] mean_avg_im;
  logic        [       31:0] threshold;
  logic        [NOISE_W-1:0] noise_var_value;
  logic signed [       15:0] noise_top_re_1;
  logic signed [       15:0] noise_top_im_1;

  function automatic logic in_noise(input logic [PN_LEN_W-1:0] index,
                                    input logic [PN_LEN_W:0] first, input logic [PN_LEN_W:0] stop,
                                    input logic enable);
    return enable && (PN_LEN_W + 1)'(index) >= first && (PN_LEN_W + 1)'(index) < stop;
  endfunction

  // One shared square stage: raw values in the write pass, averages in the combine pass
  always_ff @(posedge clk) begin
    if (state == ST_WRITE) begin
      noise_top_re   <= top_t'(write_re >>> 2);
      noise_top_im   <= top_t'(write_im >>> 2);
      noise_take     <= write_valid && in_noise(write_index, noise_first, noise_end, noise_on);
      noise_take_raw <= 1'b1;
    end else begin
      noise_take_raw <= 1'b0;
      noise_top_re <= top_t'(combined_re >>> 2);
      noise_top_im <= top_t'(combined_im >>> 2);
      noise_take <= (state == ST_COMBINE) && (slot == 2'd1) && combine_write && in_noise(
          combine_index, noise_first, noise_end, noise_on
      );
    end
    noise_square  <= 32'(32'(noise_top_re) * 32'(noise_top_re)) + 32'(32'(noise_top_im) * 32'(noise_top_im));
    noise_add <= noise_take;
    raw_phase <= noise_take_raw;
  end

  hfs_chest_floor u_floor (
      .clk        (clk),
      .clear      (setup),
      .sample     (noise_add),
      .sample_raw (raw_phase),
      .sample_re  (noise_top_re_1),
      .sample_im  (noise_top_im_1),
      .sample_sq  (noise_square),
      .compute    (state == ST_FLOOR),
      .step       (micro[1:0]),
      .shift      (noise_shift),
      .enable     (noise_on),
      .degree_nine(nine),
      .thr_factor (threshold_factor),
      .mean_re    (mean_avg_re),
      .mean_im    (mean_avg_im),
      .threshold  (threshold),
      .noise_var  (noise_var_value)
  );

  always_ff @(posedge clk) begin
    noise_top_re_1 <= noise_top_re;
    noise_top_im_1 <= noise_top_im;
  end

  // Selection pass: power of every new average, offered in ascending lag
  logic                       select_read_valid;
  logic                       select_diff_valid;
  logic                       select_square_valid;
  logic                       select_offer;
  logic        [PN_LEN_W-1:0] select_index_1;
  logic        [PN_LEN_W-1:0] select_index_2;
  logic        [PN_LEN_W-1:0] select_index_3;
  logic        [PN_LEN_W-1:0] select_index_4;
  logic signed [        15:0] select_diff_re;
  logic signed [        15:0] select_diff_im;
  logic        [        31:0] select_square_re;
  logic        [        31:0] select_square_im;
  logic        [        31:0] select_power;
  logic                       select_image_3;
  logic        [        31:0] span_threshold;
  logic                       span_seen;

  function automatic logic signed [15:0] centred(input tap_t value, input top_t mean);
    logic signed [16:0] difference;
    difference = 17'(top_t'(value >>> 2)) - 17'(mean);
    if (difference > 17'sd32767) begin
      return 16'sd32767;
    end else if (difference < -17'sd32768) begin
      return -16'sd32768;
    end
    return difference[15:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_read_valid   <= 1'b0;
      select_diff_valid   <= 1'b0;
      select_square_valid <= 1'b0;
      select_offer        <= 1'b0;
    end else begin
      select_read_valid <= (state == ST_SELECT) && step < (PN_LEN_W + 1)'(length);
      select_diff_valid <= select_read_valid;
      select_square_valid <= select_diff_valid;
      select_offer <= select_square_valid && !select_image_3
          && (select_square_re + select_square_im > threshold);
    end
  end

  // Only a lag well above the tap threshold counts past the clean span, because
  // noise lags that just pass it would raise the warning on a clean channel
  assign span_threshold = (threshold[31:30] != '0) ? 32'hffff_ffff : (threshold << 2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_seen <= 1'b0;
    end else if (setup) begin
      span_seen <= 1'b0;
    end else if (select_square_valid && ((PN_LEN_W + 1)'(select_index_3) > span_index)
                 && (select_square_re + select_square_im > span_threshold)) begin
      span_seen <= 1'b1;
    end
  end

  // The off-window mean is the m-sequence bias, so it comes off before the square
  always_ff @(posedge clk) begin
    select_index_1 <= step_index;
    select_index_2 <= select_index_1;
    select_index_3 <= select_index_2;
    select_index_4 <= select_index_3;
    select_image_3 <= 1'b0;
    for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
      if (image_valid[j] && image_index[j] == select_index_2) begin
        select_image_3 <= 1'b1;
      end
    end
    select_diff_re   <= centred(ram_re, mean_avg_re);
    select_diff_im   <= centred(ram_im, mean_avg_im);
    select_square_re <= 32'(32'(select_diff_re) * 32'(select_diff_re));
    select_square_im <= 32'(32'(select_diff_im) * 32'(select_diff_im));
    select_power     <= select_square_re + select_square_im;
  end

  hfs_chest_topn #(
      .ENTRIES(TAPS),
      .POWER_W(32),
      .INDEX_W(PN_LEN_W),
      .COUNT_W(COUNT_W)
  ) u_topn (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (setup),
      .limit      (limit),
      .offer      (select_offer),
      .power      (select_power),
      .index      (select_index_4),
      .count      (kept),
      .entry_index(entry_index)
  );

  // Bias from the retained taps: b = (S + n b) / (L + 1), four iterations
  logic                    sum_read_valid;
  logic signed [SUM_W-1:0] bias_sum_re;
  logic signed [SUM_W-1:0] bias_sum_im;
  logic signed [SUM_W+7:0] bias_product_re;
  logic signed [SUM_W+7:0] bias_product_im;
  logic signed [SUM_W-1:0] bias_re;
  logic signed [SUM_W-1:0] bias_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_read_valid <= 1'b0;
    end else begin
      sum_read_valid <= (state == ST_SUM) && step < (PN_LEN_W + 1)'(kept);
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_FLOOR) begin
      bias_sum_re <= '0;
      bias_sum_im <= '0;
      bias_re     <= '0;
      bias_im     <= '0;
    end else if (sum_read_valid) begin
      bias_sum_re <= bias_sum_re + SUM_W'(ram_re);
      bias_sum_im <= bias_sum_im + SUM_W'(ram_im);
    end else if (state == ST_BIAS) begin
      if (!micro[0]) begin
        bias_product_re <= (SUM_W + 8)'(bias_re) * (SUM_W + 8)'($signed({1'b0, kept}));
        bias_product_im <= (SUM_W + 8)'(bias_im) * (SUM_W + 8)'($signed({1'b0, kept}));
      end else if (nine) begin
        bias_re <= SUM_W'(((SUM_W + 8)'(bias_sum_re) + bias_product_re + (SUM_W + 8)'(256)) >>> 9);
        bias_im <= SUM_W'(((SUM_W + 8)'(bias_sum_im) + bias_product_im + (SUM_W + 8)'(256)) >>> 9);
      end else begin
        bias_re <= SUM_W'(((SUM_W + 8)'(bias_sum_re) + bias_product_re + (SUM_W + 8)'(128)) >>> 8);
        bias_im <= SUM_W'(((SUM_W + 8)'(bias_sum_im) + bias_product_im + (SUM_W + 8)'(128)) >>> 8);
      end
    end
  end

  // Window residual
  logic [NOISE_W-1:0] resid_noise;

  assign resid_index = PN_LEN_W'((PN_LEN_W + 1)'(length) - (PN_LEN_W + 1)'(1) - step);

  hfs_chest_resid #(
      .TAPS   (TAPS),
      .SAMPLES(SAMPLES)
  ) u_resid (
      .clk        (clk),
      .rst_n      (rst_n),
      .setup      (setup),
      .residual   (residual),
      .degree_nine(degree_nine),
      .pre_len    (pre_len),
      .post_len   (post_len),
      .chip_taps  (chip_taps),
      .chip_state (chip_state),
      .clear      (state == ST_BIAS),
      .in_pass    ((state == ST_RESID) || (state == ST_RESID_SUM)),
      .pass_start ((state == ST_RESID) && (step == '0) && (slot == '0)),
      .take       ((state == ST_RESID) && (slot == 2'd1)),
      .take_valid ((state == ST_RESID) && (slot == 2'd1) && (step < (PN_LEN_W + 1)'(length))),
      .lag_index  (resid_index),
      .raw_re     (ram_re),
      .raw_im     (ram_im),
      .average_re (ram_re),
      .average_im (ram_im),
      .kept       (kept),
      .entry_index(entry_index),
      .image_valid(image_valid),
      .image_index(image_index),
      .far_value  (far_value),
      .bias_re    (bias_re),
      .bias_im    (bias_im),
      .sum_valid  ((state == ST_RESID_SUM) && (micro < 5'(SAMPLES))),
      .sum_index  (micro[3:0]),
      .finish     ((state == ST_RESID_SUM) && (micro == 5'(SAMPLES + 4))),
      .noise      (resid_noise)
  );

  // Output pass: one tap per cycle, then the done beat
  logic                        out_read_valid;
  logic                        out_sum_valid;
  logic                        out_product_valid;
  logic        [ PN_LEN_W-1:0] out_index_1;
  logic        [TAP_IDX_W-1:0] out_count_1;
  logic        [TAP_IDX_W-1:0] out_count_2;
  logic        [TAP_IDX_W-1:0] out_count_3;
  logic        [    LAG_W-1:0] out_pos_2;
  logic        [    LAG_W-1:0] out_pos_3;
  tap_t                        out_sum_re;
  tap_t                        out_sum_im;
  logic        [         15:0] out_gain_1;
  logic        [         15:0] out_gain_2;
  logic signed [         34:0] out_product_re;
  logic signed [         34:0] out_product_im;

  hfs_chest_gain u_out_gain (
      .nine  (nine),
      .ambles(span_index),
      .index (out_index_1),
      .gain  (out_gain_1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_read_valid    <= 1'b0;
      out_sum_valid     <= 1'b0;
      out_product_valid <= 1'b0;
      tap_valid         <= 1'b0;
      done_valid        <= 1'b0;
    end else begin
      out_read_valid    <= (state == ST_OUT) && step < (PN_LEN_W + 1)'(kept);
      out_sum_valid     <= out_read_valid;
      out_product_valid <= out_sum_valid;
      tap_valid         <= out_product_valid;
      done_valid        <= (state == ST_DONE);
    end
  end

  // Bias, then the gain of a lag past the clean span
  always_ff @(posedge clk) begin
    out_index_1    <= entry_index[entry_pick];
    out_count_1    <= TAP_IDX_W'(step);
    out_sum_re     <= sat_tap(32'(ram_re) + 32'(bias_re));
    out_sum_im     <= sat_tap(32'(ram_im) + 32'(bias_im));
    out_gain_2     <= out_gain_1;
    out_pos_2      <= LAG_W'(out_index_1) - LAG_W'(margin_used);
    out_count_2    <= out_count_1;
    out_product_re <= 35'(out_sum_re) * 35'($signed({1'b0, out_gain_2}));
    out_product_im <= 35'(out_sum_im) * 35'($signed({1'b0, out_gain_2}));
    out_pos_3      <= out_pos_2;
    out_count_3    <= out_count_2;
    if (out_product_valid) begin
      tap.pos      <= out_pos_3;
      tap.value.re <= sat_tap(32'((out_product_re + 35'sd8192) >>> 14));
      tap.value.im <= sat_tap(32'((out_product_im + 35'sd8192) >>> 14));
      tap_index    <= out_count_3;
      tap_last     <= (COUNT_W'(out_count_3) + COUNT_W'(1) == kept);
    end
  end

  // Noise variance held over late heads
  logic               noise_held_valid;
  logic [NOISE_W-1:0] noise_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_held_valid <= 1'b0;
      noise_held       <= '0;
    end else if (done_valid && residual_used && !late_used) begin
      noise_held_valid <= 1'b1;
      noise_held       <= resid_noise;
    end
  end

  assign noise_var = !residual_used ? noise_var_value
      : (late_used && noise_held_valid) ? noise_held : resid_noise;
  assign tap_count = kept;
  assign span_warn = span_seen;

`ifndef SYNTHESIS
  a_beat_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_valid && state == ST_WRITE |-> beat_index < length);

  a_taps_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) kept <= limit);

  a_tap_inside_lag_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tap_valid |-> int'(tap.pos) >= -int'(margin_used)
                   && int'(tap.pos) < int'(length) - int'(margin_used));
`endif

endmodule
