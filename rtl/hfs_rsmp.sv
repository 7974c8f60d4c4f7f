// Resampler: 30.4 MS/s samples to the 2-sps and symbol streams
//
// We pop every antenna FIFO together into a 16-entry sample ring, and the timing
// NCO places each 2-sps sample on it as a base sample and a fractional delay.
// A placed sample is issued to the Farrow interpolators once its four taps are in
// the ring and the matched filter has an input slot reserved for it, then each
// antenna is derotated by the shared carrier phase and filtered. The output
// counter stamps the on-time samples with the symbol index.
module hfs_rsmp
  import hfs_pkg::*;
#(
    parameter hfs_cfg_t CFG         = HFS_CFG_BUILD,
    parameter type      FIFO_WORD_T = hfs_fifo_word_t,
    parameter type      TNCO_UPD_T  = hfs_tnco_upd_t,
    parameter type      CNCO_UPD_T  = hfs_cnco_upd_t,
    parameter type      SYM_META_T  = hfs_sym_meta_t
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  hfs_rsmp_cfg_t                    cfg,
    input  logic          [CFG.antennas-1:0] fifo_rvalid,
    output logic          [CFG.antennas-1:0] fifo_rready,
    input  FIFO_WORD_T    [CFG.antennas-1:0] fifo_rdata,
    input  logic                             tnco_upd_valid,
    input  TNCO_UPD_T                        tnco_upd,
    input  logic                             cnco_upd_valid,
    input  CNCO_UPD_T                        cnco_upd,
    output logic                             half_valid,
    output logic                             half_on_time,
    output hfs_cplx_t     [CFG.antennas-1:0] half_iq,
    output logic                             sym_valid,
    output SYM_META_T                        sym_meta,
    output hfs_cplx_t     [CFG.antennas-1:0] sym_iq,
    output logic          [      TNCO_W-1:0] tnco_rate,
    output logic          [      CNCO_W-1:0] cnco_freq,
    output logic                             upd_late,
    input  logic                             upd_late_clear
);

  localparam int unsigned ANTENNAS = CFG.antennas;
  localparam int unsigned LANES = 2 * ANTENNAS;
  localparam int unsigned RING = 16;
  localparam int unsigned RING_W = $clog2(RING);
  localparam int unsigned PTR_W = RING_W + 1;
  localparam int unsigned MU_W = 16;
  localparam int unsigned ADVANCE_W = 3;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned SLOT_W = $clog2(SLOTS + 1);
  localparam int unsigned MIN_GAP = 25;

  typedef struct packed {
    logic mark;
    logic [ANGLE_W-1:0] angle;
  } farrow_tag_t;

  // Lockstep pop into the sample ring through the anti-alias filter
  logic                    running_q;
  logic     [   PTR_W-1:0] popped_q;
  logic     [   PTR_W-1:0] write_q;
  logic     [   PTR_W-1:0] base_prev_q;
  logic     [   PTR_W-1:0] newest_q;
  logic                    pop;
  logic     [   PTR_W-1:0] fill;
  hfs_adc_t [ANTENNAS-1:0] ring_q      [RING];
  logic     [    RING-1:0] ring_brk_q;
  logic                    word_brk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // Words still in the filter count as taken, so the ring never overflows
  assign fill = popped_q - base_prev_q;
  assign pop  = running_q && &fifo_rvalid && fill < PTR_W'(RING - 1);

  always_comb begin
    word_brk = 1'b0;
    for (int a = 0; a < ANTENNAS; a++) begin
      fifo_rready[a] = pop;
      word_brk       = word_brk | fifo_rdata[a].brk;
    end
  end

  hfs_adc_t [ANTENNAS-1:0] word_iq;
  logic                    filtered_valid;
  logic                    filtered_brk;
  hfs_adc_t [ANTENNAS-1:0] filtered_iq;

  always_comb begin
    for (int a = 0; a < ANTENNAS; a++) begin
      word_iq[a] = fifo_rdata[a].iq;
    end
  end

  hfs_rsmp_aa #(
      .ANTENNAS(ANTENNAS)
  ) u_aa (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pop),
      .in_brk   (word_brk),
      .in_iq    (word_iq),
      .out_valid(filtered_valid),
      .out_brk  (filtered_brk),
      .out_iq   (filtered_iq)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_q <= '0;
    end else if (pop) begin
      popped_q <= popped_q + PTR_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q    <= '0;
      ring_brk_q <= '0;
    end else if (filtered_valid) begin
      write_q                         <= write_q + PTR_W'(1);
      ring_brk_q[write_q[RING_W-1:0]] <= filtered_brk;
    end
  end

  always_ff @(posedge clk) begin
    if (filtered_valid) begin
      ring_q[write_q[RING_W-1:0]] <= filtered_iq;
    end
  end

  // Timing and carrier NCOs
  logic                 place_valid;
  logic [ADVANCE_W-1:0] place_advance;
  logic [     MU_W-1:0] place_mu;
  logic [  ANGLE_W-1:0] place_angle;
  logic                 issue;

  hfs_rsmp_nco #(
      .TNCO_UPD_T(TNCO_UPD_T),
      .CNCO_UPD_T(CNCO_UPD_T)
  ) u_nco (
      .clk           (clk),
      .rst_n         (rst_n),
      .tnco_nominal  (cfg.tnco_nominal),
      .tnco_upd_valid(tnco_upd_valid),
      .tnco_upd      (tnco_upd),
      .cnco_upd_valid(cnco_upd_valid),
      .cnco_upd      (cnco_upd),
      .place_valid   (place_valid),
      .place_advance (place_advance),
      .place_mu      (place_mu),
      .place_angle   (place_angle),
      .issue         (issue),
      .tnco_rate     (tnco_rate),
      .cnco_freq     (cnco_freq),
      .upd_late      (upd_late),
      .upd_late_clear(upd_late_clear)
  );

  // Issue when the taps are in and a filter slot is free
  logic        [ PTR_W-1:0] base;
  logic signed [ PTR_W-1:0] ahead;
  logic        [SLOT_W-1:0] reserved_q;
  logic                     filter_take;

  assign base  = base_prev_q + PTR_W'(place_advance);
  assign ahead = write_q - base;
  assign issue = place_valid && ahead >= PTR_W'(3) && reserved_q < SLOT_W'(SLOTS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q  <= '0;
      base_prev_q <= '0;
      newest_q    <= '1;
    end else begin
      reserved_q <= reserved_q + SLOT_W'(issue) - SLOT_W'(filter_take);
      if (issue) begin
        base_prev_q <= base;
        newest_q    <= base + PTR_W'(2);
      end
    end
  end

  // Taps, with everything before a break in the window read as zero
  logic [       3:0][RING_W-1:0] tap_slot;
  logic [       3:1]             tap_brk;
  logic [       2:0]             tap_keep;
  logic [RING_W-1:0]             seen_first;
  logic [ PTR_W-1:0]             seen_count;
  logic                          issue_mark;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      tap_slot[k] = RING_W'(base - PTR_W'(1) + PTR_W'(k));
    end
    for (int k = 1; k < 4; k++) begin
      tap_brk[k] = ring_brk_q[tap_slot[k]];
    end
    tap_keep[2] = !tap_brk[3];
    tap_keep[1] = !tap_brk[3] && !tap_brk[2];
    tap_keep[0] = !tap_brk[3] && !tap_brk[2] && !tap_brk[1];
  end

  // Mark the first sample whose window reaches a break sample
  assign seen_first = RING_W'(newest_q + PTR_W'(1));
  assign seen_count = base + PTR_W'(2) - newest_q;

  always_comb begin
    issue_mark = 1'b0;
    for (int j = 0; j < RING; j++) begin
      if (PTR_W'(RING_W'(RING_W'(j) - seen_first)) < seen_count && ring_brk_q[j]) begin
        issue_mark = 1'b1;
      end
    end
  end

  logic                               farrow_in_valid_q;
  logic signed [LANES-1:0][ADC_W-1:0] tap_a_q;
  logic signed [LANES-1:0][ADC_W-1:0] tap_b_q;
  logic signed [LANES-1:0][ADC_W-1:0] tap_c_q;
  logic signed [LANES-1:0][ADC_W-1:0] tap_d_q;
  logic        [ MU_W-1:0]            mu_q;
  farrow_tag_t                        farrow_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      farrow_in_valid_q <= 1'b0;
    end else begin
      farrow_in_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      for (int a = 0; a < ANTENNAS; a++) begin
        tap_a_q[2*a]   <= tap_keep[0] ? ring_q[tap_slot[0]][a].re : '0;
        tap_a_q[2*a+1] <= tap_keep[0] ? ring_q[tap_slot[0]][a].im : '0;
        tap_b_q[2*a]   <= tap_keep[1] ? ring_q[tap_slot[1]][a].re : '0;
        tap_b_q[2*a+1] <= tap_keep[1] ? ring_q[tap_slot[1]][a].im : '0;
        tap_c_q[2*a]   <= tap_keep[2] ? ring_q[tap_slot[2]][a].re : '0;
        tap_c_q[2*a+1] <= tap_keep[2] ? ring_q[tap_slot[2]][a].im : '0;
        tap_d_q[2*a]   <= ring_q[tap_slot[3]][a].re;
        tap_d_q[2*a+1] <= ring_q[tap_slot[3]][a].im;
      end
      mu_q         <= place_mu;
      farrow_tag_q <= '{mark: issue_mark, angle: place_angle};
    end
  end

  // Interpolation
  logic                              farrow_valid;
  logic signed [LANES-1:0][IQ_W-1:0] farrow_y;
  farrow_tag_t                       farrow_tag;

  hfs_rsmp_farrow #(
      .LANES(LANES),
      .tag_t(farrow_tag_t)
  ) u_farrow (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (farrow_in_valid_q),
      .in_a     (tap_a_q),
      .in_b     (tap_b_q),
      .in_c     (tap_c_q),
      .in_d     (tap_d_q),
      .in_mu    (mu_q),
      .in_tag   (farrow_tag_q),
      .out_valid(farrow_valid),
      .out_y    (farrow_y),
      .out_tag  (farrow_tag)
  );

  // Derotation per antenna
  logic      [ANTENNAS-1:0]              cordic_valid;
  logic      [ANTENNAS-1:0]              cordic_mark;
  logic      [ANTENNAS-1:0][ANGLE_W-1:0] cordic_angle;
  hfs_cplx_t [ANTENNAS-1:0]              cordic_iq;

  for (genvar a = 0; a < ANTENNAS; a++) begin : g_derotate
    hfs_cordic #(
        .WIDTH  (IQ_W),
        .ANGLE_W(ANGLE_W),
        .tag_t  (logic)
    ) u_cordic (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (farrow_valid),
        .in_vector(1'b0),
        .in_x     (farrow_y[2*a]),
        .in_y     (farrow_y[2*a+1]),
        .in_angle (farrow_tag.angle),
        .in_tag   (farrow_tag.mark),
        .out_valid(cordic_valid[a]),
        .out_x    (cordic_iq[a].re),
        .out_y    (cordic_iq[a].im),
        .out_angle(cordic_angle[a]),
        .out_tag  (cordic_mark[a])
    );
  end

  // Matched filter
  logic                     filter_valid;
  hfs_cplx_t [ANTENNAS-1:0] filter_iq;
  logic                     filter_mark;

  hfs_rsmp_mf #(
      .CFG(CFG)
  ) u_mf (
      .clk      (clk),
      .rst_n    (rst_n),
      .fir_taps (cfg.fir_taps),
      .fir_coef (cfg.fir_coef),
      .in_valid (cordic_valid[0]),
      .in_iq    (cordic_iq),
      .in_mark  (cordic_mark[0]),
      .in_take  (filter_take),
      .out_valid(filter_valid),
      .out_iq   (filter_iq),
      .out_mark (filter_mark)
  );

  // Output stamping
  logic                 odd_q;
  logic                 carry_mark_q;
  logic [SYM_IDX_W-1:0] sym_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid   <= 1'b0;
      half_on_time <= 1'b0;
      sym_valid    <= 1'b0;
      odd_q        <= 1'b0;
      carry_mark_q <= 1'b0;
      sym_count_q  <= '0;
      sym_meta     <= '0;
    end else begin
      half_valid <= filter_valid;
      sym_valid  <= filter_valid && !odd_q;
      if (filter_valid) begin
        half_on_time <= !odd_q;
        odd_q        <= !odd_q;
        if (odd_q) begin
          carry_mark_q <= filter_mark;
        end else begin
          carry_mark_q <= 1'b0;
          sym_meta.idx <= sym_count_q;
          sym_meta.brk <= filter_mark || carry_mark_q;
          sym_count_q  <= sym_count_q + SYM_IDX_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_iq <= '0;
    end else if (filter_valid) begin
      half_iq <= filter_iq;
    end
  end

  assign sym_iq = half_iq;

`ifndef SYNTHESIS
  // Lockstep pop
  a_pop_together :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_rready == '0 || fifo_rready == '1);
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) |fifo_rready |-> &fifo_rvalid);

  // The ring still holds the oldest tap of the sample being placed
  a_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n) fill <= PTR_W'(RING - 1));
  a_taps_written :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> ahead <= $signed(fill));
  a_slots :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_q <= SLOT_W'(SLOTS));
  a_take_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) filter_take |-> reserved_q != '0);

  // Every antenna leaves the CORDIC together
  a_cordic_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) cordic_valid == '0 || cordic_valid == '1);
  a_cordic_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
    cordic_valid[0] |-> cordic_mark == '0 || cordic_mark == '1);

  // Output spacing and symbol beats
  logic [4:0] since_half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_half_q <= 5'(MIN_GAP);
    end else if (half_valid) begin
      since_half_q <= 5'd1;
    end else if (since_half_q != 5'(MIN_GAP)) begin
      since_half_q <= since_half_q + 5'd1;
    end
  end

  a_half_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) half_valid |-> since_half_q == 5'(MIN_GAP));
  a_sym_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) sym_valid |-> half_valid && half_on_time);
`endif

endmodule
