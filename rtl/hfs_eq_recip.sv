// Pipelined Newton-Raphson reciprocal of the equalizer, seven cycles deep
module hfs_eq_recip (
    input  logic        clk,
    input  logic [15:0] q,
    output logic [15:0] r
);

  localparam int unsigned STEPS = 2;

  logic [     15:0]       seed;
  logic [     15:0]       q_seed;
  logic [     15:0]       r_seed;

  logic [STEPS-2:0][15:0] q_prod;
  logic [STEPS-1:0][15:0] r_prod;
  logic [STEPS-1:0][15:0] p_prod;
  logic [STEPS-2:0][15:0] q_diff;
  logic [STEPS-1:0][15:0] r_diff;
  logic [STEPS-1:0][16:0] t_diff;
  logic [STEPS-1:0][15:0] r_next;
  logic [STEPS-2:0][15:0] q_next;

  hfs_eq_seed_rom u_seed (
      .index(q[14:9]),
      .seed (seed)
  );

  always_ff @(posedge clk) begin
    q_seed <= q;
    r_seed <= seed;
  end

  for (genvar s = 0; s < STEPS; s++) begin : g_step
    logic [15:0] q_in;
    logic [15:0] r_in;
    logic [17:0] r_full;

    if (s == 0) begin : g_first
      assign q_in = q_seed;
      assign r_in = r_seed;
    end else begin : g_later
      assign q_in = q_next[s-1];
      assign r_in = r_next[s-1];
    end

    // p = q r
    always_ff @(posedge clk) begin
      r_prod[s] <= r_in;
      p_prod[s] <= 16'((32'(q_in) * 32'(r_in)) >> 16);
    end

    // t = 2 - p
    always_ff @(posedge clk) begin
      r_diff[s] <= r_prod[s];
      t_diff[s] <= 17'h10000 - 17'(p_prod[s]);
    end

    // r = r t, saturated below 1
    assign r_full = 18'((33'(r_diff[s]) * 33'(t_diff[s])) >> 15);
    always_ff @(posedge clk) begin
      r_next[s] <= (r_full > 18'd65535) ? 16'hffff : r_full[15:0];
    end

    // Only the first step passes q on
    if (s < STEPS - 1) begin : g_pass
      always_ff @(posedge clk) begin
        q_prod[s] <= q_in;
        q_diff[s] <= q_prod[s];
        q_next[s] <= q_diff[s];
      end
    end
  end

  assign r = r_next[STEPS-1];

`ifndef SYNTHESIS
  // Assertions
  function automatic logic within_two_lsb(input logic [15:0] divisor, input logic [15:0] result);
    longint error;
    error = longint'(result) * longint'(divisor) - 64'sd2147483648;
    return error <= 2 * longint'(divisor) && error >= -2 * longint'(divisor);
  endfunction

  logic seed_close;

  // The seed is 1/q at the middle of its interval, so q r0 lies within 2^15 / 129 of 1.0
  assign seed_close = p_prod[0] >= 16'd32512 && p_prod[0] <= 16'd33024;

  // Without a reset or a valid, each check looks back from a cycle that the pipeline has
  // filled, and only at inputs in [2^15, 2^16)
  a_seed_close :
  assert property (@(posedge clk) 1'b1 |-> ##2 !$past(q[15], 2) || seed_close);

  a_within_two_lsb :
  assert property (@(posedge clk) 1'b1 |-> ##7 !$past(q[15], 7) || within_two_lsb($past(q, 7), r));
`endif

endmodule
