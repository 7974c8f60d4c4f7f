// Single-port RAM wrapper with one cycle of read latency.
//
// Reads return the old word when the same address is written in the same cycle,
// and rdata holds its value while en is low. With HFS_ASAP7_MACROS defined, an
// array above 4,096 bits is tiled from the ASAP7 fakeram7 macro of least total
// placed area; otherwise, and in every simulation and elaboration build, it is an array.
module hfs_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  // Macro catalogue: depth, width, and area with its 2 um placement halo in 0.01 um2
  localparam int unsigned KINDS = 9;
  localparam int unsigned KIND_DEPTH[KINDS] = '{2048, 256, 64, 128, 256, 256, 64, 64, 64};
  localparam int unsigned KIND_WIDTH[KINDS] = '{39, 256, 256, 64, 32, 34, 21, 25, 28};
  localparam int unsigned KIND_AREA[KINDS] = '{
      415070,
      327800,
      189230,
      53043,
      56856,
      59478,
      14455,
      17110,
      18630
  };

  function automatic int unsigned tile_count(logic [3:0] kind);
    return ((DEPTH + KIND_DEPTH[kind] - 1) / KIND_DEPTH[kind]) *
        ((WIDTH + KIND_WIDTH[kind] - 1) / KIND_WIDTH[kind]);
  endfunction

  function automatic int unsigned best_kind();
    int unsigned best = 0;
    for (int unsigned kind = 1; kind < KINDS; kind++) begin
      if (tile_count(4'(kind)) * KIND_AREA[kind] < tile_count(4'(best)) * KIND_AREA[best]) begin
        best = kind;
      end
    end
    return best;
  endfunction

`ifdef HFS_ASAP7_MACROS
  localparam bit USE_MACRO = (DEPTH * WIDTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end
        rdata <= mem[addr];
      end
    end
  end else begin : g_macro
    localparam int unsigned KIND = best_kind();
    localparam int unsigned TILE_DEPTH = KIND_DEPTH[KIND];
    localparam int unsigned TILE_WIDTH = KIND_WIDTH[KIND];
    localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLS * TILE_WIDTH;

    logic [ TILE_AW-1:0]               tile_addr;
    logic [   ROW_W-1:0]               row;
    logic [   ROW_W-1:0]               row_q;
    logic                              read_q;
    logic [PADDED_W-1:0]               padded_wdata;
    logic [    ROWS-1:0][PADDED_W-1:0] row_rdata;
    logic [   WIDTH-1:0]               tile_word;
    logic [   WIDTH-1:0]               held_word;

    assign tile_addr    = TILE_AW'(addr);
    assign padded_wdata = PADDED_W'(wdata);

    if (ROWS > 1) begin : g_rows
      assign row = ROW_W'(addr >> TILE_AW);
    end else begin : g_one_row
      assign row = '0;
    end

    // Output row select follows the read it belongs to
    always_ff @(posedge clk) begin
      read_q <= en;
      if (en) begin
        row_q <= row;
      end
    end

    assign tile_word = WIDTH'(row_rdata[row_q]);

    // A macro drives unknown read data after every edge with ce_in low, so we
    // keep the word of the last read and pass it on until the next read.
    always_ff @(posedge clk) begin
      if (read_q) begin
        held_word <= tile_word;
      end
    end

    assign rdata = read_q ? tile_word : held_word;

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_en;

      assign tile_en = en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata                             = padded_wdata[c*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (KIND)
          0: begin : g_2048x39
            fakeram7_2048x39 u_ram (
                .clk    (clk),
                .ce_in  (tile_en),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_ram (
                .clk    (clk),
                .ce_in  (tile_en),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_64x256
            fakeram7_64x256 u_ram (
                .clk    (clk),
                .ce_in  (tile_en),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_128x64
            fakeram7_128x64 u_ram (
                .clk    (clk),
                .ce_in  (tile_en),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : g_256x32
            fakeram7_256x32 u_ram (
                .clk    (clk),
                .ce_in  (tile_en),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          5: begin : g_256x34
            fakeram7_256x34 u_ram (
                .clk    (clk),
                .ce_in  (tile_en),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          6: begin : g_64x21
            fakeram7_64x21 u_ram (
                .clk    (clk),
                .ce_in  (tile_en),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          7: begin : g_64x25
            fakeram7_64x25 u_ram (
                .clk    (clk),
                .ce_in  (tile_en),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_64x28
            fakeram7_64x28 u_ram (
                .clk    (clk),
                .ce_in  (tile_en),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  // The requesting logic may hold random values until its reset is seen at the
  // first edge, so the checks start one edge later.
  bit checking;

  initial checking = 1'b0;

  always @(posedge clk) checking <= 1'b1;

  a_addr_range :
  assert property (@(posedge clk) checking && en |-> (32'(addr) < DEPTH))
  else $error("hfs_ram_sp address out of range");
`endif

endmodule
