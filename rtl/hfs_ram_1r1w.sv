// One-read one-write RAM wrapper on one clock with one cycle of read latency.
//
// A read of the address written in the same cycle returns the old word, and rdata
// holds its value while ren is low. With HFS_ASAP7_MACROS defined, an array above
// 4,096 bits is tiled from the ASAP7 fakeregfile macro of least total placed area.
module hfs_ram_1r1w #(
    parameter  int unsigned DEPTH = 64,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned AW    = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             wen,
    input  logic [   AW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata,
    input  logic             ren,
    input  logic [   AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata
);

  // Macro catalogue: depth, width, and area with its 2 um placement halo in 0.01 um2
  localparam int unsigned KINDS = 3;
  localparam int unsigned KIND_DEPTH[KINDS] = '{128, 64, 32};
  localparam int unsigned KIND_WIDTH[KINDS] = '{64, 64, 46};
  localparam int unsigned KIND_AREA[KINDS] = '{46474, 39552, 20966};

  function automatic int unsigned tile_count(logic [1:0] kind);
    return ((DEPTH + KIND_DEPTH[kind] - 1) / KIND_DEPTH[kind]) *
        ((WIDTH + KIND_WIDTH[kind] - 1) / KIND_WIDTH[kind]);
  endfunction

  function automatic int unsigned best_kind();
    int unsigned best = 0;
    for (int unsigned kind = 1; kind < KINDS; kind++) begin
      if (tile_count(2'(kind)) * KIND_AREA[kind] < tile_count(2'(best)) * KIND_AREA[best]) begin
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
      if (wen) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (ren) begin
        rdata <= mem[raddr];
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

    logic [ TILE_AW-1:0]               tile_waddr;
    logic [ TILE_AW-1:0]               tile_raddr;
    logic [   ROW_W-1:0]               wrow;
    logic [   ROW_W-1:0]               rrow;
    logic [   ROW_W-1:0]               rrow_q;
    logic                              read_q;
    logic [PADDED_W-1:0]               padded_wdata;
    logic [    ROWS-1:0][PADDED_W-1:0] row_rdata;
    logic [   WIDTH-1:0]               tile_word;
    logic [   WIDTH-1:0]               held_word;

    assign tile_waddr   = TILE_AW'(waddr);
    assign tile_raddr   = TILE_AW'(raddr);
    assign padded_wdata = PADDED_W'(wdata);

    if (ROWS > 1) begin : g_rows
      assign wrow = ROW_W'(waddr >> TILE_AW);
      assign rrow = ROW_W'(raddr >> TILE_AW);
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
    end

    // Output row select follows the read it belongs to
    always_ff @(posedge clk) begin
      read_q <= ren;
      if (ren) begin
        rrow_q <= rrow;
      end
    end

    assign tile_word = WIDTH'(row_rdata[rrow_q]);

    // A macro drives unknown read data after every edge with ren_in low, so we
    // keep the word of the last read and pass it on until the next read.
    always_ff @(posedge clk) begin
      if (read_q) begin
        held_word <= tile_word;
      end
    end

    assign rdata = read_q ? tile_word : held_word;

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_wen;
      logic tile_ren;

      assign tile_wen = wen && (wrow == ROW_W'(r));
      assign tile_ren = ren && (rrow == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata                             = padded_wdata[c*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (KIND)
          0: begin : g_128x64
            fakeregfile_128x64 u_ram (
                .wclk     (clk),
                .wen_in   (tile_wen),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (tile_ren),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_ram (
                .wclk     (clk),
                .wen_in   (tile_wen),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (tile_ren),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_ram (
                .wclk     (clk),
                .wen_in   (tile_wen),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (tile_ren),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata)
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

  a_waddr_range :
  assert property (@(posedge clk) checking && wen |-> (32'(waddr) < DEPTH))
  else $error("hfs_ram_1r1w write address out of range");

  a_raddr_range :
  assert property (@(posedge clk) checking && ren |-> (32'(raddr) < DEPTH))
  else $error("hfs_ram_1r1w read address out of range");
`endif

endmodule
