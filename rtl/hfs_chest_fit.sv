// Pulse fit of the far slots.
//
// After a block is committed, we correlate the slot's averages with the raised-cosine pulse at
// each of 64 fractions, one lag per cycle, and keep the fraction whose amplitude has the most
// power over the antennas. The centre fraction stands unless another one gains more than the
// outer lags of the block hold, and when the pulse holds three quarters of the block's power
// a write pass stores the fitted pulse over every sent lag beside the averages. Slots wait their
// turn in slot order.
module hfs_chest_fit
  import hfs_pkg::*;
  import hfs_chest_pkg::*;
#(
    parameter int unsigned ANTENNAS = 1
) (
    input logic clk,
    input logic rst_n,

    // A CIR pass drops the fits that have not begun to write
    input logic cancel,

    // Blocks committed by the far units, with the lags inside the far range
    input logic                                    commit_valid,
    input logic [$clog2(ECHO_FAR_SLOTS)-1:0]       commit_slot,
    input logic [              FAR_SENT-1:0]       commit_inside,
    input logic [              ANTENNAS-1:0][36:0] commit_energy,
    input logic [              ANTENNAS-1:0][34:0] commit_reference,

    // One lag per cycle towards the far units
    output logic                                     step_valid,
    output logic                                     step_write,
    output logic        [$clog2(ECHO_FAR_SLOTS)-1:0] step_slot,
    output logic        [            FAR_SENT_W-1:0] step_lag,
    output logic signed [                      15:0] step_pulse,
    output logic                                     step_first,
    output logic                                     step_last,
    output logic                                     step_centre,

    // Amplitude powers of the antennas, one per fraction
    input  logic [ANTENNAS-1:0]       score_valid,
    input  logic [ANTENNAS-1:0][35:0] score,
    output logic                      take_best,
    output logic                      take_centre,

    // A fitted slot and the lags it uses
    output logic                              done_valid,
    output logic [$clog2(ECHO_FAR_SLOTS)-1:0] done_slot,
    output logic [              FAR_SENT-1:0] done_used
);

  localparam int unsigned SLOT_W = $clog2(ECHO_FAR_SLOTS);
  localparam int unsigned FRACTIONS = 64;
  localparam int unsigned CENTRE = FRACTIONS / 2;
  localparam int unsigned FRACTION_W = $clog2(FRACTIONS);
  localparam int unsigned SCORE_W = 37;
  localparam int unsigned FIT_ENERGY_W = 38;
  localparam int unsigned REFERENCE_W = 36;
  localparam int unsigned CENTRE_MARGIN_W = REFERENCE_W + 5;
  localparam int unsigned CHECK_W = FIT_ENERGY_W + 6;

  typedef enum logic [2:0] {
    FIT_IDLE,
    FIT_SCORE,
    FIT_DRAIN,
    FIT_MARGIN,
    FIT_CHOOSE,
    FIT_CHECK,
    FIT_WRITE,
    FIT_LAND
  } fit_state_e;

  // Blocks waiting for their fit
  logic        [ ECHO_FAR_SLOTS-1:0]                   pending;
  logic        [ ECHO_FAR_SLOTS-1:0][FIT_ENERGY_W-1:0] slot_energy;
  logic        [ ECHO_FAR_SLOTS-1:0][ REFERENCE_W-1:0] slot_reference;
  logic        [ ECHO_FAR_SLOTS-1:0][    FAR_SENT-1:0] slot_inside;
  logic        [         SLOT_W-1:0]                   next_slot;
  logic        [   FIT_ENERGY_W-1:0]                   energy_now;
  logic        [    REFERENCE_W-1:0]                   reference_now;

  fit_state_e                                          state;
  logic        [         SLOT_W-1:0]                   slot;
  logic        [     FRACTION_W-1:0]                   fraction;
  logic        [     FAR_SENT_W-1:0]                   lag;
  logic        [     FAR_SENT_W-1:0]                   table_lag;
  logic        [       FRACTION_W:0]                   scored;
  logic        [     FRACTION_W-1:0]                   best_fraction;
  logic        [        SCORE_W-1:0]                   best_score;
  logic        [        SCORE_W-1:0]                   centre_score;
  logic        [        SCORE_W-1:0]                   final_score;
  logic        [     FRACTION_W-1:0]                   final_fraction;
  logic                                                final_centre;
  logic        [        CHECK_W-1:0]                   energy_three;
  logic        [CENTRE_MARGIN_W-1:0]                   centre_margin;
  logic        [       FAR_SENT-1:0]                   shape;
  logic        [                2:0]                   drain;
  logic signed [               15:0]                   pulse;

  always_comb begin
    next_slot = '0;
    for (int j = ECHO_FAR_SLOTS - 1; j >= 0; j--) begin
      if (pending[j]) begin
        next_slot = SLOT_W'(j);
      end
    end
    energy_now    = '0;
    reference_now = '0;
    for (int a = 0; a < ANTENNAS; a++) begin
      energy_now    = energy_now + FIT_ENERGY_W'(commit_energy[a]);
      reference_now = reference_now + REFERENCE_W'(commit_reference[a]);
    end
  end

  // Scores read the measured lags, which sit FAR_OFFSET into the table's sent lags
  assign table_lag = (state == FIT_WRITE) ? lag : lag + FAR_SENT_W'(FAR_OFFSET);

  hfs_chest_pulse_rom u_rom (
      .fraction((state == FIT_WRITE) ? final_fraction : fraction),
      .lag     (table_lag),
      .value   (pulse)
  );

  // Summed score of one fraction, then the running best
  logic               sum_valid;
  logic [SCORE_W-1:0] sum_score;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= score_valid[0];
    end
  end

  always_ff @(posedge clk) begin
    logic [SCORE_W-1:0] total;
    total = '0;
    for (int a = 0; a < ANTENNAS; a++) begin
      total = total + SCORE_W'(score[a]);
    end
    sum_score <= total;
  end

  // Sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= FIT_IDLE;
      pending        <= '0;
      slot_energy    <= '0;
      slot_reference <= '0;
      slot_inside    <= '0;
      slot           <= '0;
      fraction       <= '0;
      lag            <= '0;
      scored         <= '0;
      best_fraction  <= '0;
      best_score     <= '0;
      centre_score   <= '0;
      final_score    <= '0;
      final_fraction <= '0;
      final_centre   <= 1'b0;
      energy_three   <= '0;
      centre_margin  <= '0;
      shape          <= '0;
      drain          <= '0;
      step_valid     <= 1'b0;
      step_write     <= 1'b0;
      step_slot      <= '0;
      step_lag       <= '0;
      step_pulse     <= '0;
      step_first     <= 1'b0;
      step_last      <= 1'b0;
      step_centre    <= 1'b0;
      take_best      <= 1'b0;
      take_centre    <= 1'b0;
      done_valid     <= 1'b0;
      done_slot      <= '0;
      done_used      <= '0;
    end else begin
      step_valid  <= 1'b0;
      step_write  <= 1'b0;
      take_best   <= 1'b0;
      take_centre <= 1'b0;
      done_valid  <= 1'b0;

      // Scores come back in fraction order
      if (sum_valid) begin
        scored <= scored + 1'b1;
        if (scored == '0 || sum_score > best_score) begin
          best_score    <= sum_score;
          best_fraction <= FRACTION_W'(scored);
          take_best     <= 1'b1;
        end
        if (scored == (FRACTION_W + 1)'(CENTRE)) begin
          centre_score <= sum_score;
          take_centre  <= 1'b1;
        end
      end

      unique case (state)
        FIT_IDLE: begin
          if (pending != '0 && !cancel) begin
            state              <= FIT_SCORE;
            slot               <= next_slot;
            pending[next_slot] <= 1'b0;
            fraction           <= '0;
            lag                <= '0;
            scored             <= '0;
          end
        end
        FIT_SCORE: begin
          step_valid <= 1'b1;
          step_slot  <= slot;
          step_lag   <= lag;
          step_pulse <= pulse;
          step_first <= (lag == '0);
          step_last  <= (lag == FAR_SENT_W'(FAR_LAGS - 1));
          if (lag == FAR_SENT_W'(FAR_LAGS - 1)) begin
            lag      <= '0;
            fraction <= fraction + 1'b1;
            if (fraction == FRACTION_W'(FRACTIONS - 1)) begin
              state <= FIT_DRAIN;
            end
          end else begin
            lag <= lag + 1'b1;
          end
        end
        FIT_DRAIN: begin
          if (scored == (FRACTION_W + 1)'(FRACTIONS) && !sum_valid) begin
            state <= FIT_MARGIN;
          end
        end
        FIT_MARGIN: begin
          // The reference and the energy are powers of the amplitude's top 16 bits
          centre_margin <= CENTRE_MARGIN_W'(centre_score) + (CENTRE_MARGIN_W'(slot_reference[slot]) << 4);
          energy_three <= (CHECK_W'(slot_energy[slot]) << 4) + (CHECK_W'(slot_energy[slot]) << 5);
          state <= FIT_CHOOSE;
        end
        // The centre stands unless another fraction gains more than the outer lags hold
        FIT_CHOOSE: begin
          final_centre <= CENTRE_MARGIN_W'(best_score) <= centre_margin;
          if (CENTRE_MARGIN_W'(best_score) <= centre_margin) begin
            final_fraction <= FRACTION_W'(CENTRE);
            final_score    <= centre_score;
          end else begin
            final_fraction <= best_fraction;
            final_score    <= best_score;
          end
          state <= FIT_CHECK;
        end
        FIT_CHECK: begin
          shape <= '0;
          state <= ((CHECK_W'(final_score) << 2) > energy_three) ? FIT_WRITE : FIT_IDLE;
        end
        FIT_WRITE: begin
          step_valid  <= 1'b1;
          step_write  <= 1'b1;
          step_slot   <= slot;
          step_lag    <= lag;
          step_pulse  <= pulse;
          step_centre <= final_centre;
          shape[lag]  <= (pulse != '0);
          if (lag == FAR_SENT_W'(FAR_SENT - 1)) begin
            lag   <= '0;
            drain <= '0;
            state <= FIT_LAND;
          end else begin
            lag <= lag + 1'b1;
          end
        end
        // The last fitted lag lands in its slot three cycles after its step
        FIT_LAND: begin
          drain <= drain + 1'b1;
          if (drain == 3'd2) begin
            done_valid <= 1'b1;
            done_slot  <= slot;
            done_used  <= slot_inside[slot] & shape;
            state      <= FIT_IDLE;
          end
        end
        default: state <= FIT_IDLE;
      endcase

      // A CIR pass stops every fit that has not begun to write
      if (cancel) begin
        pending <= '0;
        if (state inside {FIT_SCORE, FIT_DRAIN, FIT_MARGIN, FIT_CHOOSE, FIT_CHECK}) begin
          state <= FIT_IDLE;
        end
      end else if (commit_valid) begin
        pending[commit_slot]        <= 1'b1;
        slot_energy[commit_slot]    <= energy_now;
        slot_reference[commit_slot] <= reference_now;
        slot_inside[commit_slot]    <= commit_inside;
      end
    end
  end

`ifndef SYNTHESIS
  a_commit_apart_from_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit_valid && state != FIT_IDLE |-> commit_slot != slot);

  a_scores_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) score_valid == '0 || (&score_valid));

  a_scores_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sum_valid |-> scored < (FRACTION_W + 1)'(FRACTIONS));
`endif

endmodule
