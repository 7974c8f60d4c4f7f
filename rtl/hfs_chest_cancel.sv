// Far taps taken out of the retained circular lags before the bias step.
//
// A far tap's own head chips reach into the end of the CIR window, and their
// partial correlation with the window's chips lands on every lag. For each
// retained lag we sum the rotated sent value of every far tap of the antenna
// times that correlation, which hfs_chest_zech looks up in one pass per tap,
// and write a(i) - rnd(sum, d) into the corrected bank. The far taps are
// listed once per head, and a lag takes at least three cycles so that the
// read of its average and the write of its result never meet on the RAM port.
module hfs_chest_cancel
  import hfs_pkg::*;
  import hfs_chest_pkg::*;
#(
    parameter int unsigned TAPS    = 64,
    parameter int unsigned COUNT_W = TAP_IDX_W + 1,
    parameter int unsigned LAGS    = FAR_LAGS
) (
    input logic clk,
    input logic rst_n,

    // Head setup, on the first beat
    input logic                  setup,
    input logic                  degree_nine,
    input logic [   AMBLE_W-1:0] pre_len,
    input logic [   AMBLE_W-1:0] post_len,
    input logic [  MARGIN_W-1:0] margin,
    input logic [PN_MAX_DEG-1:0] chip_taps,
    input logic [PN_MAX_DEG-1:0] chip_state,

    // Far taps of the antenna on this head, final once the selection is done
    input logic     [ECHO_FAR_SLOTS-1:0]            far_sent,
    input logic     [ECHO_FAR_SLOTS-1:0][LAG_W-1:0] far_delay,
    input logic     [ECHO_FAR_SLOTS-1:0][ LAGS-1:0] far_used,
    input hfs_cir_t [ECHO_FAR_SLOTS-1:0][ LAGS-1:0] far_value,

    // Retained lags
    input logic [COUNT_W-1:0]               kept,
    input logic [   TAPS-1:0][PN_LEN_W-1:0] entry_index,

    // Pass control: needed is valid once the selection is done
    output logic needed,
    input  logic start,
    output logic done,

    // Average in, corrected value out, through the lane's RAM port
    output logic                       ram_read,
    output logic                       ram_write,
    output logic        [PN_LEN_W-1:0] ram_lag,
    input  logic signed [   CIR_W-1:0] average_re,
    input  logic signed [   CIR_W-1:0] average_im,
    output logic signed [   CIR_W-1:0] corrected_re,
    output logic signed [   CIR_W-1:0] corrected_im
);

  localparam int unsigned HALF = (LAGS - 1) / 2;
  localparam int unsigned SLOT_W = (ECHO_FAR_SLOTS > 1) ? $clog2(ECHO_FAR_SLOTS) : 1;
  localparam int unsigned LAG_IDX_W = $clog2(LAGS);
  localparam int unsigned FAR_TAPS = ECHO_FAR_SLOTS * LAGS;
  localparam int unsigned SCAN_W = $clog2(FAR_TAPS + 1);
  localparam int unsigned LIST_W = $clog2(FAR_TAPS + 1);
  localparam int unsigned POS_W = LAG_W + 2;
  localparam int unsigned SUM_W = CIR_W + PN_LEN_W + $clog2(FAR_TAPS);
  localparam int unsigned DELTA_W = SUM_W - 8;
  localparam int unsigned LOOKUP_DELAY = 5;
  localparam int unsigned DRAIN = LOOKUP_DELAY + 10;

  typedef logic signed [POS_W-1:0] pos_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SCAN,
    ST_WAIT,
    ST_RUN,
    ST_DRAIN,
    ST_DONE
  } state_e;

  // Head constants
  logic                nine;
  logic [PN_LEN_W-1:0] length;
  pos_t                window_end;
  logic [MARGIN_W-1:0] margin_used;

  always_ff @(posedge clk) begin
    if (setup) begin
      nine <= degree_nine;
      length <= degree_nine ? PN_LEN_W'(511) : PN_LEN_W'(255);
      // G - m, the first head chip past the CIR window
      window_end  <= pos_t'(pre_len) + pos_t'(post_len)
          + (degree_nine ? pos_t'(511) : pos_t'(255)) - pos_t'(margin);
      margin_used <= margin;
    end
  end

  // Tables
  logic                       tables_ready;
  logic                       tables_maximal;
  logic                       lookup_valid;
  logic        [PN_LEN_W-1:0] lookup_shift;
  logic signed [  PN_LEN_W:0] lookup_count;
  logic                       sum_valid;
  logic signed [  PN_LEN_W:0] lookup_sum;

  hfs_chest_zech u_zech (
      .clk         (clk),
      .rst_n       (rst_n),
      .setup       (setup),
      .degree_nine (degree_nine),
      .chip_taps   (chip_taps),
      .chip_state  (chip_state),
      .ready       (tables_ready),
      .maximal     (tables_maximal),
      .lookup_valid(lookup_valid),
      .lookup_shift(lookup_shift),
      .lookup_count(lookup_count),
      .sum_valid   (sum_valid),
      .lookup_sum  (lookup_sum)
  );

  // Far taps of this antenna, slot by slot in ascending lag
  logic [FAR_TAPS-1:0] far_mask;

  always_comb begin
    for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
      far_mask[j*LAGS+:LAGS] = far_sent[j] ? far_used[j] : '0;
    end
  end

  // Taps whose generator gives no m-sequence have no Zech table, so they are left alone
  assign needed = (far_mask != '0) && tables_maximal && (kept != '0);

  // Sequencing
  state_e                                       state;
  logic   [   SCAN_W-1:0]                       scan;
  logic   [   SLOT_W-1:0]                       scan_slot;
  logic   [LAG_IDX_W-1:0]                       scan_lag;
  logic   [   LIST_W-1:0]                       list_count;
  logic   [ FAR_TAPS-1:0][SLOT_W+LAG_IDX_W-1:0] list;
  logic   [   LIST_W-1:0]                       pick;
  logic   [  COUNT_W-1:0]                       entry;
  logic                                         issue_tap;
  logic                                         issue_last;
  logic   [          4:0]                       drain;

  assign issue_tap = (state == ST_RUN) && (pick < list_count);
  // A lag lasts as many cycles as there are taps, and at least three
  assign issue_last = (state == ST_RUN) && (pick + LIST_W'(1) >= list_count)
      && (pick >= LIST_W'(2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= ST_IDLE;
      scan       <= '0;
      scan_slot  <= '0;
      scan_lag   <= '0;
      list_count <= '0;
      pick       <= '0;
      entry      <= '0;
      drain      <= '0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (start) begin
            state      <= ST_SCAN;
            scan       <= '0;
            scan_slot  <= '0;
            scan_lag   <= '0;
            list_count <= '0;
          end
        end
        ST_SCAN: begin
          if (far_mask[scan]) begin
            list_count <= list_count + LIST_W'(1);
          end
          scan <= scan + SCAN_W'(1);
          if (scan_lag == LAG_IDX_W'(LAGS - 1)) begin
            scan_lag  <= '0;
            scan_slot <= scan_slot + SLOT_W'(1);
          end else begin
            scan_lag <= scan_lag + LAG_IDX_W'(1);
          end
          if (scan == SCAN_W'(FAR_TAPS - 1)) begin
            state <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (tables_ready) begin
            state <= ST_RUN;
            pick  <= '0;
            entry <= '0;
          end
        end
        ST_RUN: begin
          if (issue_last) begin
            pick  <= '0;
            entry <= entry + COUNT_W'(1);
            if (entry + COUNT_W'(1) == kept) begin
              state <= ST_DRAIN;
              drain <= '0;
            end
          end else begin
            pick <= pick + LIST_W'(1);
          end
        end
        ST_DRAIN: begin
          drain <= drain + 5'd1;
          if (drain == 5'(DRAIN)) begin
            state <= ST_DONE;
          end
        end
        ST_DONE: state <= ST_IDLE;
        default: state <= ST_IDLE;
      endcase
      if (setup) begin
        state <= ST_IDLE;
      end
    end
  end

  assign done = (state == ST_DONE);

  // Compact list of the far taps
  always_ff @(posedge clk) begin
    if (state == ST_SCAN && far_mask[scan]) begin
      list[list_count] <= {scan_slot, scan_lag};
    end
  end

  // Window image and chip count of each slot's first sent lag, reduced modulo L while scanning
  pos_t [ECHO_FAR_SLOTS-1:0] slot_image;
  pos_t [ECHO_FAR_SLOTS-1:0] slot_chips;

  always_ff @(posedge clk) begin
    for (int j = 0; j < ECHO_FAR_SLOTS; j++) begin
      if (state == ST_IDLE) begin
        slot_image[j] <= pos_t'(far_delay[j]) - pos_t'(HALF) + pos_t'(margin_used);
        slot_chips[j] <= window_end - pos_t'(far_delay[j]) + pos_t'(HALF);
      end else if (slot_image[j] < 0) begin
        slot_image[j] <= slot_image[j] + pos_t'(length);
      end else if (slot_image[j] >= pos_t'(length)) begin
        slot_image[j] <= slot_image[j] - pos_t'(length);
      end
    end
  end

  // Issue: tap of the list and lag of the entry
  logic                     tap_valid_1;
  logic                     tap_first_1;
  logic                     tap_last_1;
  logic     [   SLOT_W-1:0] tap_slot_1;
  logic     [LAG_IDX_W-1:0] tap_lag_1;
  logic     [ PN_LEN_W-1:0] lag_1;
  logic                     tap_valid_2;
  logic                     tap_first_2;
  logic                     tap_last_2;
  hfs_cir_t                 tap_value_2;
  pos_t                     tap_image_2;
  pos_t                     tap_chips_2;
  logic     [ PN_LEN_W-1:0] lag_2;
  logic                     tap_valid_3;
  logic                     tap_first_3;
  logic                     tap_last_3;
  hfs_cir_t                 tap_value_3;
  pos_t                     tap_offset_3;
  pos_t                     tap_chips_3;
  logic     [ PN_LEN_W-1:0] lag_3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid_1  <= 1'b0;
      tap_first_1  <= 1'b0;
      tap_last_1   <= 1'b0;
      tap_valid_2  <= 1'b0;
      tap_first_2  <= 1'b0;
      tap_last_2   <= 1'b0;
      tap_valid_3  <= 1'b0;
      tap_first_3  <= 1'b0;
      tap_last_3   <= 1'b0;
      lookup_valid <= 1'b0;
    end else begin
      tap_valid_1  <= issue_tap;
      tap_first_1  <= (state == ST_RUN) && (pick == '0);
      tap_last_1   <= issue_last;
      tap_valid_2  <= tap_valid_1;
      tap_first_2  <= tap_first_1;
      tap_last_2   <= tap_last_1;
      tap_valid_3  <= tap_valid_2;
      tap_first_3  <= tap_first_2;
      tap_last_3   <= tap_last_2;
      lookup_valid <= tap_valid_3;
    end
  end

  always_ff @(posedge clk) begin
    {tap_slot_1, tap_lag_1} <= list[pick];
    lag_1                   <= entry_index[entry];

    // Sent value, window image and chip count of the tap
    tap_value_2             <= far_value[tap_slot_1][tap_lag_1];
    tap_image_2             <= slot_image[tap_slot_1] + pos_t'(tap_lag_1);
    tap_chips_2             <= slot_chips[tap_slot_1] - pos_t'(tap_lag_1);
    lag_2                   <= lag_1;

    // e = image - i before the wrap
    tap_value_3             <= tap_value_2;
    tap_offset_3            <= tap_image_2 - pos_t'(lag_2);
    tap_chips_3             <= tap_chips_2;
    lag_3                   <= lag_2;

    if (tap_offset_3 < 0) begin
      lookup_shift <= PN_LEN_W'(tap_offset_3 + pos_t'(length));
    end else if (tap_offset_3 >= pos_t'(length)) begin
      lookup_shift <= PN_LEN_W'(tap_offset_3 - pos_t'(length));
    end else begin
      lookup_shift <= PN_LEN_W'(tap_offset_3);
    end
    lookup_count <= (tap_chips_3 < 0) ? '0 : (PN_LEN_W + 1)'(tap_chips_3);
  end

  // Value, lag and flags wait for the lookup
  logic     [LOOKUP_DELAY:0]               wait_valid;
  logic     [LOOKUP_DELAY:0]               wait_first;
  logic     [LOOKUP_DELAY:0]               wait_last;
  hfs_cir_t [LOOKUP_DELAY:0]               wait_value;
  logic     [LOOKUP_DELAY:0][PN_LEN_W-1:0] wait_lag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid <= '0;
      wait_first <= '0;
      wait_last  <= '0;
    end else begin
      wait_valid <= {wait_valid[LOOKUP_DELAY-1:0], tap_valid_3};
      wait_first <= {wait_first[LOOKUP_DELAY-1:0], tap_first_3};
      wait_last  <= {wait_last[LOOKUP_DELAY-1:0], tap_last_3};
    end
  end

  always_ff @(posedge clk) begin
    wait_value <= {wait_value[LOOKUP_DELAY-1:0], tap_value_3};
    wait_lag   <= {wait_lag[LOOKUP_DELAY-1:0], lag_3};
  end

  // Product, sum over the lag's taps, rounding, subtraction
  localparam int unsigned PRODUCT_W = CIR_W + PN_LEN_W + 1;

  logic                        product_valid;
  logic                        product_first;
  logic                        product_last;
  logic signed [PRODUCT_W-1:0] product_re;
  logic signed [PRODUCT_W-1:0] product_im;
  logic        [ PN_LEN_W-1:0] product_lag;
  logic                        sum_done;
  logic signed [    SUM_W-1:0] sum_re;
  logic signed [    SUM_W-1:0] sum_im;
  logic        [ PN_LEN_W-1:0] sum_lag;
  logic                        delta_done;
  logic signed [  DELTA_W-1:0] delta_re;
  logic signed [  DELTA_W-1:0] delta_im;
  logic        [ PN_LEN_W-1:0] delta_lag;
  logic                        result_valid;
  logic        [ PN_LEN_W-1:0] result_lag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
      product_first <= 1'b0;
      product_last  <= 1'b0;
      sum_done      <= 1'b0;
      delta_done    <= 1'b0;
      result_valid  <= 1'b0;
    end else begin
      product_valid <= wait_valid[LOOKUP_DELAY];
      product_first <= wait_first[LOOKUP_DELAY];
      product_last  <= wait_last[LOOKUP_DELAY];
      sum_done      <= product_last;
      delta_done    <= sum_done;
      result_valid  <= delta_done;
    end
  end

  always_ff @(posedge clk) begin
    product_re  <= PRODUCT_W'(wait_value[LOOKUP_DELAY].re) * PRODUCT_W'(lookup_sum);
    product_im  <= PRODUCT_W'(wait_value[LOOKUP_DELAY].im) * PRODUCT_W'(lookup_sum);
    product_lag <= wait_lag[LOOKUP_DELAY];

    // Bubbles between short lags add nothing
    if (product_first) begin
      sum_re <= product_valid ? SUM_W'(product_re) : '0;
      sum_im <= product_valid ? SUM_W'(product_im) : '0;
    end else if (product_valid) begin
      sum_re <= sum_re + SUM_W'(product_re);
      sum_im <= sum_im + SUM_W'(product_im);
    end
    sum_lag <= product_lag;

    // Delta = rnd(sum, d), while the average of the lag is read
    if (nine) begin
      delta_re <= DELTA_W'((sum_re + SUM_W'(256)) >>> 9);
      delta_im <= DELTA_W'((sum_im + SUM_W'(256)) >>> 9);
    end else begin
      delta_re <= DELTA_W'((sum_re + SUM_W'(128)) >>> 8);
      delta_im <= DELTA_W'((sum_im + SUM_W'(128)) >>> 8);
    end
    delta_lag    <= sum_lag;

    corrected_re <= sat_tap(36'(average_re) - 36'(delta_re));
    corrected_im <= sat_tap(36'(average_im) - 36'(delta_im));
    result_lag   <= delta_lag;
  end

  // The read of a lag and the write two cycles later never meet another lag's access
  assign ram_read  = sum_done;
  assign ram_write = result_valid;
  assign ram_lag   = result_valid ? result_lag : sum_lag;

`ifndef SYNTHESIS
  a_list_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state == ST_SCAN && far_mask[scan] |-> int'(list_count) < FAR_TAPS);

  a_no_access_clash :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_read && ram_write));

  a_lookup_has_taps :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_RUN |-> list_count != '0);

  // The tables take 3 L cycles at most and the lane needs 5 L before its selection ends
  a_tables_before_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> tables_ready);

  a_start_when_needed :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> needed && state == ST_IDLE);

  a_sum_follows_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) wait_valid[LOOKUP_DELAY] |-> sum_valid);
`endif

endmodule
