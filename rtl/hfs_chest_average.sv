// Recursive average of one lane in the combine pass.
//
// Each lag takes three slots: the raw value, the re-indexed old average and the write of the
// result two lags later. We rotate the old average by the head's phasor and step it towards
// the raw value by 2^-shift, or take the raw value when the average restarts.
module hfs_chest_average
  import hfs_pkg::*;
  import hfs_chest_pkg::*;
(
    input logic clk,

    input logic                    active,
    input logic        [      1:0] slot,
    input logic                    restart,
    input logic        [      3:0] shift,
    input logic signed [CIR_W-1:0] sample_re,
    input logic signed [CIR_W-1:0] sample_im,
    input logic signed [     15:0] w_re,
    input logic signed [     15:0] w_im,

    output logic signed [CIR_W-1:0] combined_re,
    output logic signed [CIR_W-1:0] combined_im
);

  // Raw value, old average, rotation and step, one lag every three slots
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

  always_ff @(posedge clk) begin
    if (active) begin
      unique case (slot)
        2'd0: begin
          fresh_re_1  <= fresh_re;
          fresh_im_1  <= fresh_im;
          old_re_w_re <= 34'(old_re) * 34'(w_re);
          old_im_w_im <= 34'(old_im) * 34'(w_im);
          old_re_w_im <= 34'(old_re) * 34'(w_im);
          old_im_w_re <= 34'(old_im) * 34'(w_re);
          if (restart) begin
            combined_re <= fresh_re_3;
            combined_im <= fresh_im_3;
          end else begin
            combined_re <= sat_tap(36'(rotated_hold_re) + 36'(update_re));
            combined_im <= sat_tap(36'(rotated_hold_im) + 36'(update_im));
          end
        end
        2'd1: begin
          fresh_re   <= sample_re;
          fresh_im   <= sample_im;
          fresh_re_2 <= fresh_re_1;
          fresh_im_2 <= fresh_im_1;
          rotated_re <= round_tap(36'(old_re_w_re) - 36'(old_im_w_im));
          rotated_im <= round_tap(36'(old_re_w_im) + 36'(old_im_w_re));
        end
        default: begin
          old_re          <= sample_re;
          old_im          <= sample_im;
          fresh_re_3      <= fresh_re_2;
          fresh_im_3      <= fresh_im_2;
          rotated_hold_re <= rotated_re;
          rotated_hold_im <= rotated_im;
          update_re       <= average_step(rotated_re, fresh_re_2, shift);
          update_im       <= average_step(rotated_im, fresh_im_2, shift);
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  // Assertions
  function automatic logic between(input tap_t value, input tap_t bound_a, input tap_t bound_b);
    return (value >= bound_a && value <= bound_b) || (value >= bound_b && value <= bound_a);
  endfunction

  logic step_in_range;

  assign step_in_range = between(
      combined_re, rotated_hold_re, fresh_re_3
  ) && between(
      combined_im, rotated_hold_im, fresh_im_3
  );

  a_slot_known :
  assert property (@(posedge clk) active |-> slot != 2'd3);

  // The step moves the rotated average towards the raw value and never past it. The
  // antecedent starts on the third slot, so the registers before reset are never read.
  a_step_between :
  assert property (@(posedge clk)
                   active && slot == 2'd2 ##1 active && slot == 2'd0 && !restart
                   |=> step_in_range);
`endif

endmodule
