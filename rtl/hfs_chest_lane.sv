// One antenna of the channel estimate.
//
// The scaled CIR beats of a head go into the raw bank. We correlate them with
// the previous average for the frame-to-frame phase, then rotate, re-index and
// average into the other average bank. The off-window noise floor sets the
// threshold of the top-N register, and the retained taps leave with the
// m-sequence bias of their sum added back, after the far taps of the head are
// taken out of them. When a path may reach past the clean
// span, the noise variance comes from the last window samples instead, rebuilt
// from the raw lags less the estimate.
module hfs_chest_lane
  import hfs_pkg::*;
  import hfs_chest_pkg::*;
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
    input logic                         limit_load,
    input logic        [   TAP_IDX_W:0] tap_limit,
    input logic signed [           3:0] move,
    input logic                         restart,
    input logic                         align,
    input logic                         residual,
    input logic                         late,
    input logic        [PN_MAX_DEG-1:0] chip_taps,
    input logic        [PN_MAX_DEG-1:0] chip_state,

    // Image lags of the far slots sent on this head, held through the head
    input logic [ECHO_FAR_SLOTS-1:0]               image_valid,
    input logic [ECHO_FAR_SLOTS-1:0][PN_LEN_W-1:0] image_first,
    input logic [ECHO_FAR_SLOTS-1:0][FAR_SENT-1:0] image_used,

    // Far taps of this head, rotated once far_ready is set
    input logic                                      far_ready,
    input logic      [ECHO_FAR_SLOTS-1:0][LAG_W-1:0] far_delay,
    input far_sent_t [ECHO_FAR_SLOTS-1:0]            far_value,

    // CIR beats
    input logic                         beat_valid,
    input logic        [  PN_LEN_W-1:0] beat_index,
    input logic signed [CORR_ACC_W-1:0] beat_re,
    input logic signed [CORR_ACC_W-1:0] beat_im,
    input logic                         beat_last,

    // Results
    output logic                                        ready,
    input  logic                                        out_start,
    output logic                                        tap_valid,
    output hfs_tap_t                                    tap,
    output logic     [     TAP_IDX_W-1:0]               tap_index,
    output logic                                        tap_last,
    output logic                                        done_valid,
    output logic     [       NOISE_W-1:0]               noise_var,
    output logic     [       TAP_IDX_W:0]               tap_count,
    output logic                                        span_warn,
    output logic     [ECHO_FAR_SLOTS-1:0][FAR_SENT-1:0] far_lost,
    output logic                                        idle,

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
  localparam logic [1:0] CORRECTED_BANK = 2'd3;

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
    ST_CANCEL,
    ST_SUM,
    ST_BIAS,
    ST_RESID,
    ST_RESID_SUM,
    ST_WAIT,
    ST_OUT,
    ST_DONE
  } state_e;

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
      move_used        <= move;
      restart_used     <= restart;
      align_used       <= align;
      margin_used      <= margin;
      // The last SAMPLES window samples need chips from G - L - SAMPLES + 1 on
      residual_used    <= residual && (ambles >= (PN_LEN_W + 1)'(SAMPLES));
      late_used        <= late;
    end
  end

  // The tap limit follows the far slots' send decision, which is registered after setup
  always_ff @(posedge clk) begin
    if (limit_load) begin
      limit <= (tap_limit == '0 || int'(tap_limit) > TAPS) ? COUNT_W'(TAPS) : tap_limit;
    end
  end

  // Far-tap correction of the retained lags
  logic                cancel_needed;
  logic                cancel_start;
  logic                cancel_done;
  logic                cancel_used;
  logic                cancel_read;
  logic                cancel_write;
  logic [PN_LEN_W-1:0] cancel_lag;
  tap_t                corrected_re;
  tap_t                corrected_im;
  logic [         1:0] taps_bank;

  // Sequencing
  logic [  PN_LEN_W:0] step;
  logic [         1:0] slot;
  logic                step_wrap;
  logic                step_clear;
  logic                step_advance;
  logic [         1:0] slot_last;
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

  // Two reads per lag in the correlation and residual passes, three in the combine pass
  always_comb begin
    unique case (state)
      ST_ROTATE, ST_RESID: slot_last = 2'd1;
      ST_COMBINE:          slot_last = 2'd2;
      default:             slot_last = 2'd0;
    endcase
  end

  assign step_advance = (state == ST_ROTATE) || (state == ST_COMBINE) || (state == ST_SELECT)
      || (state == ST_SUM) || (state == ST_RESID) || (state == ST_OUT);
  assign step_clear = ((state == ST_WRITE) && !setup && write_end)
      || ((state == ST_NORM) && (micro == 5'(NORM_CYCLES)))
      || ((state == ST_FLOOR) && (micro == 5'd4))
      || ((state == ST_SELECT) && (step == (PN_LEN_W + 1)'(length) + (PN_LEN_W + 1)'(4)))
      || ((state == ST_BIAS) && (micro == 5'd7) && residual_used && far_ready)
      || ((state == ST_WAIT) && out_start);

  hfs_chest_sweep #(
      .STEP_W(PN_LEN_W + 1)
  ) u_sweep (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (step_clear),
      .advance  (step_advance),
      .slot_last(slot_last),
      .step     (step),
      .slot     (slot),
      .wrap     (step_wrap)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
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
            micro <= '0;
          end
        end
        ST_ROTATE: begin
          if (step_wrap && step == (PN_LEN_W + 1)'(length) + (PN_LEN_W + 1)'(1)) begin
            state <= ST_NORM;
            micro <= '0;
          end
        end
        ST_NORM: begin
          micro <= micro + 5'd1;
          if (micro == 5'(NORM_CYCLES)) begin
            state <= ST_COMBINE;
          end
        end
        ST_COMBINE: begin
          if (step_wrap && step == (PN_LEN_W + 1)'(length) + (PN_LEN_W + 1)'(1)) begin
            state <= ST_FLOOR;
            micro <= '0;
            bank  <= ~bank;
          end
        end
        ST_FLOOR: begin
          micro <= micro + 5'd1;
          if (micro == 5'd4) begin
            state <= ST_SELECT;
          end
        end
        ST_SELECT: begin
          if (step == (PN_LEN_W + 1)'(length) + (PN_LEN_W + 1)'(4)) begin
            state <= cancel_needed ? ST_CANCEL : ST_SUM;
          end
        end
        ST_CANCEL: begin
          if (cancel_done) begin
            state <= ST_SUM;
          end
        end
        ST_SUM: begin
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
          end
        end
        ST_RESID: begin
          if (step_wrap && step == (PN_LEN_W + 1)'(length) + (PN_LEN_W + 1)'(2)) begin
            state <= ST_RESID_SUM;
            micro <= '0;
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
          end
        end
        ST_OUT: begin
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
      ST_CANCEL: begin
        ram_en    = cancel_read || cancel_write;
        ram_we    = cancel_write;
        ram_addr  = cancel_write ? {CORRECTED_BANK, cancel_lag} : {1'b0, bank, cancel_lag};
        ram_wdata = {corrected_im, corrected_re};
      end
      ST_SUM, ST_OUT: begin
        ram_en   = step < (PN_LEN_W + 1)'(kept);
        ram_addr = {taps_bank, entry_index[entry_pick]};
      end
      ST_RESID: begin
        ram_en   = step < (PN_LEN_W + 1)'(length);
        ram_addr = (slot == 2'd0) ? {RAW_BANK, resid_index} : {taps_bank, resid_index};
      end
      default: ;
    endcase
  end

  assign entry_pick = COUNT_W'(step);

  // Frame-to-frame correlation and the head's phasor
  logic signed [15:0] w_re;
  logic signed [15:0] w_im;

  hfs_chest_align #(
      .Z_W(Z_W)
  ) u_align (
      .clk        (clk),
      .rst_n      (rst_n),
      .setup      (setup),
      .clear      (state == ST_WRITE),
      .active     (state == ST_ROTATE),
      .second     (slot == 2'd1),
      .summing    (step >= (PN_LEN_W + 1)'(2)),
      .norm_start (state == ST_NORM && micro == 5'd0),
      .norm_done  (state == ST_NORM && micro == 5'(NORM_CYCLES)),
      .restart    (restart_used),
      .sample_re  (ram_re),
      .sample_im  (ram_im),
      .w_re       (w_re),
      .w_im       (w_im),
      .phase_valid(phase_valid),
      .z_valid    (z_valid),
      .z_re       (z_re),
      .z_im       (z_im)
  );

  assign phase_re = w_re;
  assign phase_im = w_im;

  // Rotate the old average and step it towards the new head
  hfs_chest_average u_average_step (
      .clk        (clk),
      .active     (state == ST_COMBINE),
      .slot       (slot),
      .restart    (restart_used),
      .shift      (average_shift),
      .sample_re  (ram_re),
      .sample_im  (ram_im),
      .w_re       (w_re),
      .w_im       (w_im),
      .combined_re(combined_re),
      .combined_im(combined_im)
  );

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

  // Selection pass
  logic span_seen;

  hfs_chest_select #(
      .TAPS   (TAPS),
      .COUNT_W(COUNT_W)
  ) u_select (
      .clk        (clk),
      .rst_n      (rst_n),
      .setup      (setup),
      .limit      (limit),
      .span_index (span_index),
      .length     (length),
      .threshold  (threshold),
      .mean_re    (mean_avg_re),
      .mean_im    (mean_avg_im),
      .image_valid(image_valid),
      .image_first(image_first),
      .image_used (image_used),
      .far_value  (far_value),
      .far_lost   (far_lost),
      .read       ((state == ST_SELECT) && step < (PN_LEN_W + 1)'(length)),
      .index      (step_index),
      .sample_re  (ram_re),
      .sample_im  (ram_im),
      .span_seen  (span_seen),
      .kept       (kept),
      .entry_index(entry_index)
  );

  // Retained lags less the far taps, written into the corrected bank. Every later pass reads
  // the retained lags there, and the residual pass reads no other lag of that bank.
  assign cancel_start = (state == ST_SELECT) && (step == (PN_LEN_W + 1)'(length) + (PN_LEN_W + 1)'(4))
      && cancel_needed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_used <= 1'b0;
    end else if (setup) begin
      cancel_used <= 1'b0;
    end else if (cancel_start) begin
      cancel_used <= 1'b1;
    end
  end

  assign taps_bank = cancel_used ? CORRECTED_BANK : {1'b0, bank};

  hfs_chest_cancel #(
      .TAPS   (TAPS),
      .COUNT_W(COUNT_W),
      .LAGS   ($bits(image_used) / ECHO_FAR_SLOTS)
  ) u_cancel (
      .clk         (clk),
      .rst_n       (rst_n),
      .setup       (setup),
      .degree_nine (degree_nine),
      .pre_len     (pre_len),
      .post_len    (post_len),
      .margin      (margin),
      .chip_taps   (chip_taps),
      .chip_state  (chip_state),
      .far_sent    (image_valid),
      .far_delay   (far_delay),
      .far_used    (image_used & ~far_lost),
      .far_value   (far_value),
      .kept        (kept),
      .entry_index (entry_index),
      .needed      (cancel_needed),
      .start       (cancel_start),
      .done        (cancel_done),
      .ram_read    (cancel_read),
      .ram_write   (cancel_write),
      .ram_lag     (cancel_lag),
      .average_re  (ram_re),
      .average_im  (ram_im),
      .corrected_re(corrected_re),
      .corrected_im(corrected_im)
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
      .length     (length),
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
      .image_first(image_first),
      .image_used (image_used & ~far_lost),
      .far_value  (far_value),
      .bias_re    (bias_re),
      .bias_im    (bias_im),
      .sum_valid  ((state == ST_RESID_SUM) && (micro < 5'(SAMPLES))),
      .sum_index  (micro[3:0]),
      .finish     ((state == ST_RESID_SUM) && (micro == 5'(SAMPLES + 4))),
      .noise      (resid_noise)
  );

  // Output pass
  hfs_chest_emit #(
      .COUNT_W(COUNT_W)
  ) u_emit (
      .clk       (clk),
      .rst_n     (rst_n),
      .nine      (nine),
      .ambles    (span_index),
      .margin    (margin_used),
      .kept      (kept),
      .bias_re   (bias_re),
      .bias_im   (bias_im),
      .read      ((state == ST_OUT) && step < (PN_LEN_W + 1)'(kept)),
      .index     (entry_index[entry_pick]),
      .count     (TAP_IDX_W'(step)),
      .sample_re (ram_re),
      .sample_im (ram_im),
      .done      (state == ST_DONE),
      .tap_valid (tap_valid),
      .tap       (tap),
      .tap_index (tap_index),
      .tap_last  (tap_last),
      .done_valid(done_valid)
  );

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
    end else if (done_valid && !align_used) begin
      noise_held_valid <= 1'b0;
    end
  end

  // A head that is not aligned may start a new lock, so it never takes the held value
  assign noise_var = !residual_used ? noise_var_value
      : (late_used && noise_held_valid && align_used) ? noise_held : resid_noise;
  assign tap_count = kept;
  assign span_warn = span_seen;

`ifndef SYNTHESIS
  a_beat_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_valid && state == ST_WRITE |-> beat_index < length);

  // The far slots are rotated before the selection compares them with their images
  a_far_rotated_before_select :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_SELECT |-> far_ready);

  a_cancel_only_in_its_state :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (cancel_read || cancel_write) |-> state == ST_CANCEL);

  a_taps_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) kept <= limit);

  a_tap_inside_lag_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tap_valid |-> int'(tap.pos) >= -int'(margin_used)
                   && int'(tap.pos) < int'(length) - int'(margin_used));
`endif

endmodule
