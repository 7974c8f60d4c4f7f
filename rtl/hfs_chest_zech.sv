// Partial correlations of the head's chips through a Zech table and prefix sums.
//
// For an m-sequence, chip x times chip x + e is chip x + z(e), so a run of
// such products is a run of chips, which is the difference of two prefix sums.
// The Zech table depends on the generator alone and is rebuilt when the degree
// or taps change, with a log table parked in the prefix RAM. The prefix sums
// follow the head's first chip and are rebuilt on every head.
module hfs_chest_zech
  import hfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Head setup, on the first beat
    input logic                  setup,
    input logic                  degree_nine,
    input logic [PN_MAX_DEG-1:0] chip_taps,
    input logic [PN_MAX_DEG-1:0] chip_state,

    // Tables of this head in place, and whether the taps give an m-sequence
    output logic ready,
    output logic maximal,

    // Lookup: the sum of chips z(shift) .. z(shift) + count - 1, or count for shift 0
    input  logic                       lookup_valid,
    input  logic        [PN_LEN_W-1:0] lookup_shift,
    input  logic signed [  PN_LEN_W:0] lookup_count,
    output logic                       sum_valid,
    output logic signed [  PN_LEN_W:0] lookup_sum
);

  localparam int unsigned ROWS = 2 ** PN_MAX_DEG;
  localparam int unsigned PREFIX_W = PN_LEN_W + 1;
  localparam logic [PN_MAX_DEG-1:0] FIRST_STATE = PN_MAX_DEG'(1);

  typedef logic signed [PREFIX_W-1:0] prefix_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_START,
    ST_LOG,
    ST_ZECH_LOAD,
    ST_ZECH,
    ST_ZECH_DRAIN,
    ST_PREFIX,
    ST_READY
  } state_e;

  state_e                   state;
  logic                     built;
  logic                     built_nine;
  logic    [PN_MAX_DEG-1:0] built_taps;
  logic                     same_generator;
  logic                     head_nine;
  logic    [PN_MAX_DEG-1:0] head_taps;
  logic    [PN_MAX_DEG-1:0] head_state;
  logic    [  PN_LEN_W-1:0] length;
  logic    [  PN_LEN_W-1:0] count;
  logic                     count_end;
  logic                     walk_load;
  logic    [PN_MAX_DEG-1:0] walk_start;
  logic                     walk_step;
  logic                     walk_chip;
  logic    [PN_MAX_DEG-1:0] walk_state;
  logic                     zech_write;
  logic    [  PN_LEN_W-1:0] zech_index;
  prefix_t                  running;
  prefix_t                  running_next;
  prefix_t                  period_sum;

  // Head constants
  always_ff @(posedge clk) begin
    if (setup) begin
      head_nine  <= degree_nine;
      head_taps  <= chip_taps;
      head_state <= chip_state;
      length     <= degree_nine ? PN_LEN_W'(511) : PN_LEN_W'(255);
    end
  end

  assign same_generator = built && (built_nine == head_nine) && (built_taps == head_taps);
  assign count_end      = (count == length - PN_LEN_W'(1));

  // Generator walk
  hfs_lfsr u_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .degree    (head_nine ? PN_DEG_W'(9) : PN_DEG_W'(8)),
      .taps      (head_taps),
      .load      (walk_load),
      .load_state(walk_start),
      .step      (walk_step),
      .chip      (walk_chip),
      .state     (walk_state)
  );

  // Build sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= ST_IDLE;
      built      <= 1'b0;
      built_nine <= 1'b0;
      built_taps <= '0;
      maximal    <= 1'b0;
      count      <= '0;
      zech_write <= 1'b0;
      zech_index <= '0;
    end else begin
      zech_write <= (state == ST_ZECH);
      zech_index <= count;
      unique case (state)
        ST_IDLE, ST_READY: ;
        ST_START: begin
          count <= '0;
          if (same_generator) begin
            state <= ST_PREFIX;
          end else begin
            state   <= ST_LOG;
            built   <= 1'b0;
            maximal <= 1'b1;
          end
        end
        ST_LOG: begin
          // A state that comes back early means the taps give no m-sequence
          if (walk_state == '0 || (count != '0 && walk_state == FIRST_STATE)) begin
            maximal <= 1'b0;
          end
          count <= count + PN_LEN_W'(1);
          if (count_end) begin
            state <= ST_ZECH_LOAD;
          end
        end
        ST_ZECH_LOAD: begin
          state <= ST_ZECH;
          count <= PN_LEN_W'(1);
        end
        ST_ZECH: begin
          count <= count + PN_LEN_W'(1);
          if (count_end) begin
            state <= ST_ZECH_DRAIN;
          end
        end
        ST_ZECH_DRAIN: begin
          state      <= ST_PREFIX;
          count      <= '0;
          built      <= 1'b1;
          built_nine <= head_nine;
          built_taps <= head_taps;
        end
        ST_PREFIX: begin
          count <= count + PN_LEN_W'(1);
          if (count_end) begin
            state <= ST_READY;
          end
        end
        default:           state <= ST_IDLE;
      endcase
      if (setup) begin
        state <= ST_START;
      end
    end
  end

  assign ready = (state == ST_READY);

  // Each pass loads the walk in the cycle before it
  always_comb begin
    walk_load  = 1'b0;
    walk_start = FIRST_STATE;
    unique case (state)
      ST_START: begin
        walk_load  = 1'b1;
        walk_start = same_generator ? head_state : FIRST_STATE;
      end
      ST_LOG:  walk_load = count_end;
      ST_ZECH_DRAIN: begin
        walk_load  = 1'b1;
        walk_start = head_state;
      end
      default: ;
    endcase
  end

  assign walk_step = (state == ST_LOG) || (state == ST_ZECH_LOAD) || (state == ST_ZECH)
      || (state == ST_PREFIX);

  // Prefix sums of (-1)^chip from the head's first chip
  assign running_next = walk_chip ? running - prefix_t'(1) : running + prefix_t'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running    <= '0;
      period_sum <= '0;
    end else if (state == ST_START || state == ST_ZECH_DRAIN) begin
      running <= '0;
    end else if (state == ST_PREFIX) begin
      running <= running_next;
      if (count_end) begin
        period_sum <= running_next;
      end
    end
  end

  // Lookup pipeline: Zech read, both ends of the run, prefix reads, difference
  logic                         zech_en;
  logic                         zech_we;
  logic        [PN_MAX_DEG-1:0] zech_addr;
  logic        [PN_MAX_DEG-1:0] zech_rdata;
  logic                         low_en;
  logic                         low_we;
  logic        [PN_MAX_DEG-1:0] low_addr;
  logic        [  PREFIX_W-1:0] low_wdata;
  logic        [  PREFIX_W-1:0] low_rdata;
  logic                         high_en;
  logic        [PN_MAX_DEG-1:0] high_addr;
  logic        [  PREFIX_W-1:0] high_rdata;

  logic                         read_valid;
  logic                         read_zero;
  logic                         read_empty;
  logic signed [    PN_LEN_W:0] read_count;
  logic                         end_valid;
  logic                         end_zero;
  logic                         end_empty;
  logic signed [    PN_LEN_W:0] end_count;
  logic        [  PN_LEN_W-1:0] end_low;
  logic        [    PN_LEN_W:0] end_high;
  logic                         end_over;
  logic                         wrap_valid;
  logic                         wrap_zero;
  logic                         wrap_empty;
  logic signed [    PN_LEN_W:0] wrap_count;
  logic        [  PN_LEN_W-1:0] wrap_low;
  logic        [  PN_LEN_W-1:0] wrap_high;
  logic                         wrap_over;
  logic                         prefix_valid;
  logic                         prefix_zero;
  logic                         prefix_empty;
  logic                         prefix_over;
  logic signed [    PN_LEN_W:0] prefix_count;

  // Zech table: z(n) at row n
  assign zech_en   = (state == ST_READY) ? lookup_valid : zech_write;
  assign zech_we   = (state != ST_READY);
  assign zech_addr = (state == ST_READY) ? PN_MAX_DEG'(lookup_shift) : PN_MAX_DEG'(zech_index);

  hfs_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(PN_MAX_DEG)
  ) u_zech (
      .clk  (clk),
      .en   (zech_en),
      .we   (zech_we),
      .addr (zech_addr),
      .wdata(PN_MAX_DEG'(low_rdata)),
      .rdata(zech_rdata)
  );

  // Low end: the log table while building, then the prefix sums
  always_comb begin
    low_en    = 1'b0;
    low_we    = 1'b0;
    low_addr  = '0;
    low_wdata = '0;
    unique case (state)
      ST_LOG: begin
        low_en    = 1'b1;
        low_we    = 1'b1;
        low_addr  = walk_state;
        low_wdata = PREFIX_W'(count);
      end
      ST_ZECH: begin
        low_en   = 1'b1;
        low_addr = walk_state ^ FIRST_STATE;
      end
      ST_PREFIX: begin
        low_en    = 1'b1;
        low_we    = 1'b1;
        low_addr  = PN_MAX_DEG'(count);
        low_wdata = running;
      end
      ST_READY: begin
        low_en   = wrap_valid;
        low_addr = PN_MAX_DEG'(wrap_low);
      end
      default: ;
    endcase
  end

  hfs_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(PREFIX_W)
  ) u_low (
      .clk  (clk),
      .en   (low_en),
      .we   (low_we),
      .addr (low_addr),
      .wdata(low_wdata),
      .rdata(low_rdata)
  );

  // High end: a second copy of the prefix sums
  assign high_en   = (state == ST_PREFIX) || (state == ST_READY && wrap_valid);
  assign high_addr = (state == ST_PREFIX) ? PN_MAX_DEG'(count) : PN_MAX_DEG'(wrap_high);

  hfs_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(PREFIX_W)
  ) u_high (
      .clk  (clk),
      .en   (high_en),
      .we   (state == ST_PREFIX),
      .addr (high_addr),
      .wdata(running),
      .rdata(high_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid   <= 1'b0;
      end_valid    <= 1'b0;
      wrap_valid   <= 1'b0;
      prefix_valid <= 1'b0;
      sum_valid    <= 1'b0;
    end else begin
      read_valid   <= lookup_valid && ready;
      end_valid    <= read_valid;
      wrap_valid   <= end_valid;
      prefix_valid <= wrap_valid;
      sum_valid    <= prefix_valid;
    end
  end

  assign end_over = (end_high >= (PN_LEN_W + 1)'(length));

  always_ff @(posedge clk) begin
    read_zero  <= (lookup_shift == '0);
    read_empty <= (lookup_count <= 0);
    read_count <= lookup_count;

    end_zero   <= read_zero;
    end_empty  <= read_empty;
    end_count  <= read_count;
    // Row 0 of the Zech table is never written, so a run that needs no table reads row 0 of
    // the prefix sums instead of an unwritten address
    if (read_zero || read_empty) begin
      end_low  <= '0;
      end_high <= '0;
    end else begin
      end_low  <= PN_LEN_W'(zech_rdata);
      end_high <= (PN_LEN_W + 1)'(zech_rdata) + (PN_LEN_W + 1)'(unsigned'(read_count));
    end

    wrap_zero    <= end_zero;
    wrap_empty   <= end_empty;
    wrap_count   <= end_count;
    wrap_low     <= end_low;
    wrap_over    <= end_over;
    wrap_high    <= end_over ? PN_LEN_W'(end_high - (PN_LEN_W + 1)'(length)) : PN_LEN_W'(end_high);

    prefix_zero  <= wrap_zero;
    prefix_empty <= wrap_empty;
    prefix_count <= wrap_count;
    prefix_over  <= wrap_over;
  end

  // A run past the end of the period takes the whole period's sum once more
  always_ff @(posedge clk) begin
    if (prefix_empty) begin
      lookup_sum <= '0;
    end else if (prefix_zero) begin
      lookup_sum <= prefix_count;
    end else begin
      lookup_sum <= prefix_t'(high_rdata) - prefix_t'(low_rdata)
          + (prefix_over ? period_sum : prefix_t'(0));
    end
  end

`ifndef SYNTHESIS
  a_lookup_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> ready);

  a_zech_in_period :
  assert property (@(posedge clk) disable iff (!rst_n)
                   end_valid && !end_zero && !end_empty && maximal
                   |-> end_low != '0 && end_low < length);

  a_run_within_period :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> lookup_count < $signed(
      {1'b0, length}
  ));
`endif

endmodule
