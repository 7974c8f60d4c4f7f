// RAM wrappers against a reference array: random access, read-before-write, held read data
`timescale 1ns / 1ps
`include "hfs_tb_check_pkg.svh"
module tb_hfs_ram;
  import hfs_tb_check_pkg::*;

  parameter int DEPTH = 4352;
  parameter int WIDTH = 32;
  localparam int AW = $clog2(DEPTH);
  localparam int ACCESSES = 60000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // Single port
  logic             en;
  logic             we;
  logic [   AW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  hfs_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_sp (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // One read, one write
  logic             wen;
  logic [   AW-1:0] waddr;
  logic [WIDTH-1:0] wdata2;
  logic             ren;
  logic [   AW-1:0] raddr;
  logic [WIDTH-1:0] rdata2;

  hfs_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_1r1w (
      .clk  (clk),
      .wen  (wen),
      .waddr(waddr),
      .wdata(wdata2),
      .ren  (ren),
      .raddr(raddr),
      .rdata(rdata2)
  );

  logic [WIDTH-1:0] model_sp  [DEPTH];
  logic [WIDTH-1:0] model_rf  [DEPTH];
  int               reads = 0;

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    });
  endfunction

  initial begin
    logic [WIDTH-1:0] expect_sp;
    logic [WIDTH-1:0] expect_rf;
    bit               known_sp;
    bit               known_rf;
    bit               hold_sp;
    bit               hold_rf;
    void'($urandom(5));
    en       = 1'b0;
    we       = 1'b0;
    wen      = 1'b0;
    ren      = 1'b0;
    addr     = '0;
    waddr    = '0;
    raddr    = '0;
    wdata    = '0;
    wdata2   = '0;
    known_sp = 1'b0;
    known_rf = 1'b0;
    hold_sp  = 1'b0;
    hold_rf  = 1'b0;

    // Fill both, so that every later read has a known answer
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      en          = 1'b1;
      we          = 1'b1;
      addr        = AW'(a);
      wdata       = random_word();
      model_sp[a] = wdata;
      wen         = 1'b1;
      waddr       = AW'(a);
      wdata2      = random_word();
      model_rf[a] = wdata2;
    end

    // Held read data in the first, a middle and the last tile row. The 1r1w side
    // writes its held address again while it waits.
    for (int row = 0; row < 3; row++) begin
      int unsigned held_addr;
      held_addr = (row == 0) ? 5 : (row == 1) ? DEPTH / 2 + 3 : DEPTH - 1;

      @(negedge clk);
      en                  = 1'b1;
      we                  = 1'b1;
      addr                = AW'(held_addr);
      wdata               = random_word();
      model_sp[held_addr] = wdata;
      ren                 = 1'b0;
      wen                 = 1'b1;
      waddr               = AW'(held_addr);
      wdata2              = random_word();
      model_rf[held_addr] = wdata2;

      @(negedge clk);
      we        = 1'b0;
      wen       = 1'b0;
      ren       = 1'b1;
      raddr     = AW'(held_addr);
      expect_sp = model_sp[held_addr];
      expect_rf = model_rf[held_addr];

      for (int wait_cycle = 0; wait_cycle < 6; wait_cycle++) begin
        @(negedge clk);
        check(rdata === expect_sp, $sformatf("sp held word at %0d", held_addr));
        check(rdata2 === expect_rf, $sformatf("1r1w held word at %0d", held_addr));
        if (wait_cycle > 0) reads++;
        en     = 1'b0;
        ren    = 1'b0;
        addr   = AW'($urandom_range(0, DEPTH - 1));
        raddr  = AW'($urandom_range(0, DEPTH - 1));
        wen    = (wait_cycle % 2 == 1);
        waddr  = (wait_cycle == 3) ? AW'(held_addr) : AW'($urandom_range(0, DEPTH - 1));
        wdata2 = random_word();
        if (wen) model_rf[waddr] = wdata2;
      end
    end
    known_sp = 1'b1;
    known_rf = 1'b1;

    for (int n = 0; n < ACCESSES; n++) begin
      @(negedge clk);
      // Results of the previous cycle's reads, or held data
      if (known_sp) check(rdata == expect_sp, $sformatf("sp read %0d", n));
      if (known_rf) check(rdata2 == expect_rf, $sformatf("1r1w read %0d", n));
      if (hold_sp || hold_rf) reads++;

      en     = ($urandom_range(0, 3) != 0);
      we     = ($urandom_range(0, 2) == 0);
      addr   = AW'($urandom_range(0, DEPTH - 1));
      wdata  = random_word();
      wen    = ($urandom_range(0, 2) == 0);
      ren    = ($urandom_range(0, 3) != 0);
      waddr  = AW'($urandom_range(0, DEPTH - 1));
      raddr  = ($urandom_range(0, 3) == 0) ? waddr : AW'($urandom_range(0, DEPTH - 1));
      wdata2 = random_word();

      // Read before write on the same address; held data while not enabled
      if (en) begin
        expect_sp = model_sp[addr];
        if (we) model_sp[addr] = wdata;
        known_sp = 1'b1;
      end
      if (ren) begin
        expect_rf = model_rf[raddr];
        known_rf  = 1'b1;
      end
      if (wen) model_rf[waddr] = wdata2;
      hold_sp = !en;
      hold_rf = !ren;
    end

    $display("%0d accesses on %0d x %0d, %0d checks", ACCESSES, DEPTH, WIDTH, checks);
    if (failures != 0) $display("RESULT: FAIL %0d of %0d checks failed", failures, checks);
    else if (checks < 2 * ACCESSES - 20 || reads == 0)
      $display("RESULT: FAIL only %0d checks ran", checks);
    else $display("RESULT: PASS");
    $finish;
  end

endmodule
