// Head-chip generator: chip i of a head for i = 0, 1, ... in order
module hfs_chipgen
  import hfs_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [  PN_DEG_W-1:0] degree,
    input  logic [PN_MAX_DEG-1:0] taps,
    input  logic [PN_MAX_DEG-1:0] init_state,
    input  logic [HEAD_LEN_W-1:0] head_len,
    input  logic                  start,
    output logic                  valid,
    input  logic                  ready,
    output logic                  chip,
    output logic [HEAD_LEN_W-1:0] index,
    output logic                  last
);

  logic take;

  assign take = valid && ready;
  assign last = valid && (index == head_len - HEAD_LEN_W'(1));

  hfs_lfsr u_lfsr (
      .clk       (clk),
      .rst_n     (rst_n),
      .degree    (degree),
      .taps      (taps),
      .load      (start),
      .load_state(init_state),
      .step      (take),
      .chip      (chip),
      .state     ()
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= 1'b0;
      index <= '0;
    end else if (start) begin
      valid <= (head_len != '0);
      index <= '0;
    end else if (take) begin
      valid <= !last;
      index <= index + HEAD_LEN_W'(1);
    end
  end

`ifndef SYNTHESIS
  a_index_in_head :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> (index < head_len))
  else $error("hfs_chipgen index beyond the head");
`endif

endmodule
