// Timing and carrier NCOs of the resampler with their symbol-indexed updates
//
// The NCO places one 2-sps sample at a time: it holds the base advance, the
// fractional delay and the derotation phase of the next sample until the issue
// strobe takes them, and then spends three cycles placing the sample after it.
// Each NCO keeps one pending update, which is applied to the increment into half
// sample 2 * apply_at, so positions and phases are never reloaded. A timing step
// also turns the derotation phase by the carrier advance over the step, so the
// carrier loop never sees the sampling instants move.
module hfs_rsmp_nco
  import hfs_pkg::*;
#(
    parameter  type         TNCO_UPD_T = hfs_tnco_upd_t,
    parameter  type         CNCO_UPD_T = hfs_cnco_upd_t,
    localparam int unsigned MU_W       = 16,
    localparam int unsigned ADVANCE_W  = 3
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic      [   TNCO_W-1:0] tnco_nominal,
    input  logic                      tnco_upd_valid,
    input  TNCO_UPD_T                 tnco_upd,
    input  logic                      cnco_upd_valid,
    input  CNCO_UPD_T                 cnco_upd,
    output logic                      place_valid,
    output logic      [ADVANCE_W-1:0] place_advance,
    output logic      [     MU_W-1:0] place_mu,
    output logic      [  ANGLE_W-1:0] place_angle,
    input  logic                      issue,
    output logic      [   TNCO_W-1:0] tnco_rate,
    output logic      [   CNCO_W-1:0] cnco_freq,
    output logic                      upd_late,
    input  logic                      upd_late_clear
);

  localparam int unsigned FRAC_W = TNCO_FRAC_W;
  localparam int unsigned HALF_W = SYM_IDX_W + 1;
  localparam int unsigned STEP_W = 16;
  localparam int unsigned INC_W = TNCO_W + 2;
  localparam int unsigned POS_W = FRAC_W + ADVANCE_W;

  typedef enum logic [1:0] {
    PLACE_READY  = 2'd0,
    PLACE_SELECT = 2'd1,
    PLACE_TURN   = 2'd2,
    PLACE_ADD    = 2'd3
  } place_state_e;

  // Timing update: convert the step, then post it
  logic                        tnco_in_valid_q;
  logic                        tnco_mul_valid_q;
  logic        [   TNCO_W-1:0] tnco_in_rate_q;
  logic signed [   STEP_W-1:0] tnco_in_step_q;
  logic        [SYM_IDX_W-1:0] tnco_in_at_q;
  logic        [   TNCO_W-1:0] tnco_mul_rate_q;
  logic signed [   2*STEP_W:0] tnco_mul_step_q;
  logic signed [   STEP_W-1:0] tnco_mul_half_q;
  logic        [SYM_IDX_W-1:0] tnco_mul_at_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tnco_in_valid_q  <= 1'b0;
      tnco_mul_valid_q <= 1'b0;
    end else begin
      tnco_in_valid_q  <= tnco_upd_valid;
      tnco_mul_valid_q <= tnco_in_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    tnco_in_rate_q  <= tnco_upd.rate;
    tnco_in_step_q  <= tnco_upd.phase_step[TNCO_FRAC_W-:STEP_W];
    tnco_in_at_q    <= tnco_upd.apply_at;
    tnco_mul_rate_q <= tnco_in_rate_q;
    tnco_mul_step_q <= tnco_in_step_q * $signed({1'b0, tnco_in_rate_q[TNCO_W-1-:STEP_W]});
    tnco_mul_half_q <= tnco_in_step_q;
    tnco_mul_at_q   <= tnco_in_at_q;
  end

  // Carrier update: register it once
  logic                 cnco_in_valid_q;
  logic [   CNCO_W-1:0] cnco_in_freq_q;
  logic [SYM_IDX_W-1:0] cnco_in_at_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnco_in_valid_q <= 1'b0;
    end else begin
      cnco_in_valid_q <= cnco_upd_valid;
    end
  end

  always_ff @(posedge clk) begin
    cnco_in_freq_q <= cnco_upd.freq;
    cnco_in_at_q   <= cnco_upd.apply_at;
  end

  // Placement state
  place_state_e                 state_q;
  logic         [   HALF_W-1:0] next_half_q;
  logic         [   FRAC_W-1:0] mu_q;
  logic         [   CNCO_W-1:0] phase_q;
  logic         [ADVANCE_W-1:0] advance_q;
  logic         [    INC_W-1:0] inc_q;
  logic         [   CNCO_W-1:0] freq_step_q;
  logic signed  [   STEP_W-1:0] turn_freq_q;
  logic signed  [   STEP_W-1:0] turn_step_q;
  logic signed  [   CNCO_W-1:0] turn_q;
  logic                         selecting;
  logic         [    POS_W-1:0] position;

  assign selecting = state_q == PLACE_SELECT;

  // Lateness at posting: the target half sample was already selected or is being selected now
  logic [HALF_W-1:0] tnco_target;
  logic [HALF_W-1:0] cnco_target;
  logic [HALF_W-1:0] tnco_lead;
  logic [HALF_W-1:0] cnco_lead;
  logic              tnco_late;
  logic              cnco_late;

  assign tnco_target = {tnco_mul_at_q, 1'b0};
  assign cnco_target = {cnco_in_at_q, 1'b0};
  assign tnco_lead   = tnco_target - next_half_q;
  assign cnco_lead   = cnco_target - next_half_q;
  assign tnco_late   = tnco_lead[HALF_W-1] || (selecting && tnco_lead == '0);
  assign cnco_late   = cnco_lead[HALF_W-1] || (selecting && cnco_lead == '0);

  // Pending updates
  logic              tnco_pend_q;
  logic [HALF_W-1:0] tnco_pend_target_q;
  logic [TNCO_W-1:0] tnco_pend_rate_q;
  logic [ INC_W-1:0] tnco_pend_first_q;
  logic [STEP_W-1:0] tnco_pend_step_q;
  logic              cnco_pend_q;
  logic [HALF_W-1:0] cnco_pend_target_q;
  logic [CNCO_W-1:0] cnco_pend_freq_q;
  logic              tnco_apply;
  logic              cnco_apply;
  logic [ INC_W-1:0] tnco_first;

  assign tnco_apply = selecting && tnco_pend_q && tnco_pend_target_q == next_half_q;
  assign cnco_apply = selecting && cnco_pend_q && cnco_pend_target_q == next_half_q;
  assign tnco_first = INC_W'(tnco_mul_rate_q) + INC_W'({tnco_mul_step_q, 1'b0});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tnco_pend_q <= 1'b0;
      cnco_pend_q <= 1'b0;
      upd_late    <= 1'b0;
    end else begin
      if (tnco_mul_valid_q && !tnco_late) begin
        tnco_pend_q <= 1'b1;
      end else if (tnco_apply) begin
        tnco_pend_q <= 1'b0;
      end

      if (cnco_in_valid_q && !cnco_late) begin
        cnco_pend_q <= 1'b1;
      end else if (cnco_apply) begin
        cnco_pend_q <= 1'b0;
      end

      if ((tnco_mul_valid_q && tnco_late) || (cnco_in_valid_q && cnco_late)) begin
        upd_late <= 1'b1;
      end else if (upd_late_clear) begin
        upd_late <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tnco_mul_valid_q && !tnco_late) begin
      tnco_pend_target_q <= tnco_target;
      tnco_pend_rate_q   <= tnco_mul_rate_q;
      tnco_pend_first_q  <= tnco_first;
      tnco_pend_step_q   <= tnco_mul_half_q;
    end
    if (cnco_in_valid_q && !cnco_late) begin
      cnco_pend_target_q <= cnco_target;
      cnco_pend_freq_q   <= cnco_in_freq_q;
    end
  end

  // Words in force
  logic              rate_owned_q;
  logic [TNCO_W-1:0] rate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_owned_q <= 1'b0;
      rate_q       <= '0;
      cnco_freq    <= '0;
    end else begin
      if (tnco_apply) begin
        rate_owned_q <= 1'b1;
        rate_q       <= tnco_pend_rate_q;
      end
      if (cnco_apply) begin
        cnco_freq <= cnco_pend_freq_q;
      end
    end
  end

  assign tnco_rate = rate_owned_q ? rate_q : tnco_nominal;

  // Placement: select the increments, then add them
  assign position  = POS_W'(mu_q) + POS_W'(inc_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= PLACE_READY;
      next_half_q <= HALF_W'(1);
      mu_q        <= '0;
      phase_q     <= '0;
      advance_q   <= ADVANCE_W'(1);
      inc_q       <= '0;
      freq_step_q <= '0;
      turn_freq_q <= '0;
      turn_step_q <= '0;
      turn_q      <= '0;
    end else begin
      unique case (state_q)
        PLACE_READY: begin
          if (issue) begin
            state_q <= PLACE_SELECT;
          end
        end
        PLACE_SELECT: begin
          inc_q <= tnco_apply ? tnco_pend_first_q : INC_W'(tnco_rate);
          freq_step_q <= cnco_apply ? cnco_pend_freq_q : cnco_freq;
          turn_freq_q <= cnco_apply ? cnco_pend_freq_q[CNCO_W-1-:STEP_W] : cnco_freq[CNCO_W-1-:STEP_W];
          turn_step_q <= tnco_apply ? tnco_pend_step_q : '0;
          next_half_q <= next_half_q + HALF_W'(1);
          state_q <= PLACE_TURN;
        end
        PLACE_TURN: begin
          turn_q  <= CNCO_W'(turn_freq_q * turn_step_q) <<< 1;
          phase_q <= phase_q - freq_step_q;
          state_q <= PLACE_ADD;
        end
        PLACE_ADD: begin
          mu_q      <= position[FRAC_W-1:0];
          advance_q <= position[POS_W-1:FRAC_W];
          phase_q   <= phase_q - turn_q;
          state_q   <= PLACE_READY;
        end
        default: state_q <= PLACE_READY;
      endcase
    end
  end

  assign place_valid   = state_q == PLACE_READY;
  assign place_advance = advance_q;
  assign place_mu      = mu_q[FRAC_W-1-:MU_W];
  assign place_angle   = phase_q[CNCO_W-1-:ANGLE_W];

`ifndef SYNTHESIS
  // Issue only a placed sample
  a_issue_placed :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> place_valid);

  // A pending update is never passed over
  logic [HALF_W-1:0] tnco_pend_lead;
  logic [HALF_W-1:0] cnco_pend_lead;

  assign tnco_pend_lead = tnco_pend_target_q - next_half_q;
  assign cnco_pend_lead = cnco_pend_target_q - next_half_q;

  a_tnco_not_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
    selecting && tnco_pend_q |-> !tnco_pend_lead[HALF_W-1]);
  a_cnco_not_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
    selecting && cnco_pend_q |-> !cnco_pend_lead[HALF_W-1]);

  // A producer sends an update only after the previous one of its kind has applied
  a_tnco_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
    tnco_mul_valid_q && !tnco_late |-> !tnco_pend_q || tnco_apply);
  a_cnco_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
    cnco_in_valid_q && !cnco_late |-> !cnco_pend_q || cnco_apply);

  // The increment stays inside the rate range of the specification
  a_increment_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == PLACE_ADD |-> inc_q[INC_W-1] == 1'b0 && position[POS_W-1:FRAC_W] <= 3'd5);
`endif

endmodule
