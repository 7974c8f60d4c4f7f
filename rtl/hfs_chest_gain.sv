// Gain that restores a circular tap past the clean span to the whole path
module hfs_chest_gain
  import hfs_pkg::*;
(
    input  logic                nine,
    input  logic [  PN_LEN_W:0] ambles,
    input  logic [PN_LEN_W-1:0] index,
    output logic [        15:0] gain
);

  localparam logic [15:0] UNITY = 16'd16384;

  logic [PN_LEN_W-1:0] chips;
  logic [PN_LEN_W-1:0] chips_least;
  logic [        15:0] table_gain;

  // k = G - i, at least (L + 1) / 2 so the gain stays below two
  always_comb begin
    logic [PN_LEN_W:0] remaining;
    remaining   = ambles + (nine ? (PN_LEN_W + 1)'(511) : (PN_LEN_W + 1)'(255))
        - (PN_LEN_W + 1)'(index);
    chips_least = nine ? PN_LEN_W'(256) : PN_LEN_W'(128);
    chips = (remaining < (PN_LEN_W + 1)'(chips_least)) ? chips_least : PN_LEN_W'(remaining);
  end

  hfs_chest_gain_rom u_rom (
      .chips(chips),
      .gain (table_gain)
  );

  assign gain = ((PN_LEN_W + 1)'(index) > ambles) ? table_gain : UNITY;

`ifndef SYNTHESIS
  // Assertions
  // The unit has no clock, so these are deferred immediate assertions. They hold for lags of
  // the window (index below L), where the table covers k from (L + 1) / 2 to L - 1.
  always_comb begin
    if (index < (nine ? PN_LEN_W'(511) : PN_LEN_W'(255))) begin
      a_chips_in_table :
      assert final ((PN_LEN_W + 1)'(index) <= ambles
                    || chips <= (nine ? PN_LEN_W'(510) : PN_LEN_W'(254)));
      a_gain_below_two : assert final (gain >= UNITY && gain <= 2 * UNITY);
    end
  end
`endif

endmodule
